// Survivor memory: register-exchange tails, decision ring and block traceback.
// Every survivor slot holds its last labels as a tail, read at issue for the branch lanes and
// rebuilt at select from the winner's tail and the winning label. Each select lane of a TRAIN,
// DATA or TAIL step also stores its decision in the ring memory of its column, where the
// traceback engine follows the path back from a start state and hands the block to egress.
module fm_smu
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  fm_issue_t                issue,
    output fm_tail_t   [GMaxAll-1:0] tail,
    input  fm_sel_t                  sel,
    input  logic                     tb_valid,
    output logic                     tb_ready,
    input  fm_tb_req_t               tb_req,
    output logic                     tb_done_valid,
    output logic       [   CtxW-1:0] tb_done_ctx,
    output logic                     sym_valid,
    input  logic                     sym_ready,
    output fm_sym_t                  sym
);

  localparam int unsigned Cols = int'(CFG.g_max);
  localparam int unsigned RowsPerBank = int'(CFG.slots) / Cols;
  localparam int unsigned RowBits = $clog2(RowsPerBank);
  localparam int unsigned TailBits = (int'(CFG.taps) - 1) * LabelW;
  localparam int unsigned TailDepth = 2 * RowsPerBank;
  localparam int unsigned TailAddrW = RowBits + 1;
  localparam int unsigned RingRows = int'(CFG.ring_rows);
  localparam int unsigned RingDepth = RowsPerBank * RingRows;
  localparam int unsigned RingAddrW = RowBits + RingRowW;
  localparam int unsigned TailStage = 2;

  typedef logic [TailBits-1:0] tail_t;
  typedef logic [TailAddrW-1:0] tail_addr_t;
  typedef logic [RingAddrW-1:0] ring_addr_t;

  // One decision of the ring
  typedef struct packed {
    logic [LabelW-1:0] y;
    logic [LabelW-1:0] label;
    logic [LabelW-1:0] y_ru;
    logic [LabelW-1:0] p_ru;
    logic [DeltaW-1:0] delta;
    logic [DeltaW-1:0] delta_p;
  } ring_entry_t;

  // Source tails

  logic       [Cols-1:0] tail_rd_en;
  tail_addr_t [Cols-1:0] tail_rd_addr;
  tail_t      [Cols-1:0] tail_rd_data;
  tail_t      [Cols-1:0] tail_s2;

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      tail_rd_en[c]   = issue.valid && issue.src[c].valid;
      tail_rd_addr[c] = {issue.bank, issue.src[c].row[RowBits-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    tail_s2 <= tail_rd_data;
  end

  always_comb begin
    tail = '0;
    for (int c = 0; c < Cols; c++) begin
      tail[c] = TailW'(tail_s2[c]);
    end
  end

  // Copy on select

  tail_t [GMaxAll-1:0] src_tail;
  tail_t [GMaxAll-1:0] win_tail;

  always_comb begin
    src_tail = '0;
    for (int c = 0; c < Cols; c++) begin
      src_tail[c] = tail_s2[c];
    end
  end

  fm_survivor_buf #(
      .CFG    (CFG),
      .state_t(tail_t),
      .InStage(TailStage)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .src_state(src_tail),
      .sel      (sel),
      .win_state(win_tail)
  );

  if (Cols < GMaxAll) begin : g_unused_lanes
    logic unused_win;
    assign unused_win = ^win_tail[GMaxAll-1:Cols];
  end

  // Select bus fields, one cycle after the select stage
  typedef struct packed {
    logic               init;
    logic               bank;
    logic [RowBits-1:0] row;
    logic [LabelW-1:0]  label;
  } lane_ctl_t;

  logic        [    Cols-1:0] tail_write_s15;
  logic        [    Cols-1:0] ring_write_s15;
  lane_ctl_t   [    Cols-1:0] lane_s15;
  ring_entry_t [    Cols-1:0] entry_s15;
  logic        [RingRowW-1:0] ring_row_s15;
  logic                       sel_update;
  logic                       sel_decide;

  assign sel_update = sel.valid && sel.step != StepFinal;
  assign sel_decide = sel.valid &&
      (sel.step == StepTrain || sel.step == StepData || sel.step == StepTail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_write_s15 <= '0;
      ring_write_s15 <= '0;
    end else begin
      for (int c = 0; c < Cols; c++) begin
        tail_write_s15[c] <= sel_update && sel.lane[c].valid;
        ring_write_s15[c] <= sel_decide && sel.lane[c].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    ring_row_s15 <= sel.ring_row;
    for (int c = 0; c < Cols; c++) begin
      lane_s15[c].init     <= sel.step == StepInit;
      lane_s15[c].bank     <= sel.bank;
      lane_s15[c].row      <= sel.lane[c].row[RowBits-1:0];
      lane_s15[c].label    <= sel.lane[c].label;
      entry_s15[c].y       <= sel.lane[c].y;
      entry_s15[c].label   <= sel.lane[c].label;
      entry_s15[c].y_ru    <= sel.lane[c].y_ru;
      entry_s15[c].p_ru    <= sel.lane[c].p_ru;
      entry_s15[c].delta   <= sel.lane[c].delta;
      entry_s15[c].delta_p <= sel.lane[c].delta_p;
    end
  end

  // Tail update: shift in the winning label, oldest label drops out
  logic       [Cols-1:0] tail_wr_en;
  tail_addr_t [Cols-1:0] tail_wr_addr;
  tail_t      [Cols-1:0] tail_wr_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_wr_en <= '0;
    end else begin
      tail_wr_en <= tail_write_s15;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Cols; c++) begin
      tail_wr_addr[c] <= {lane_s15[c].bank, lane_s15[c].row};
      if (lane_s15[c].init) begin
        tail_wr_data[c] <= '0;
      end else begin
        tail_wr_data[c] <= {win_tail[c][TailBits-LabelW-1:0], lane_s15[c].label};
      end
    end
  end

  // Decision ring write port
  logic       [Cols-1:0] ring_wr_en;
  ring_addr_t [Cols-1:0] ring_wr_addr;

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      ring_wr_en[c]   = ring_write_s15[c];
      ring_wr_addr[c] = {lane_s15[c].row, ring_row_s15};
    end
  end

  // Traceback read port
  logic        [Cols-1:0]             ring_rd_en;
  ring_addr_t                         ring_rd_addr;
  ring_entry_t [Cols-1:0]             ring_rd_data;
  logic        [Cols-1:0][LabelW-1:0] ring_y;
  logic        [Cols-1:0][LabelW-1:0] ring_label;

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      ring_y[c]     = ring_rd_data[c].y;
      ring_label[c] = ring_rd_data[c].label;
    end
  end

  // Column memories
  for (genvar c = 0; c < Cols; c++) begin : g_col
    fm_ram_1r1w #(
        .Depth (TailDepth),
        .data_t(tail_t)
    ) u_tail (
        .clk    (clk),
        .rd_en  (tail_rd_en[c]),
        .rd_addr(tail_rd_addr[c]),
        .rd_data(tail_rd_data[c]),
        .wr_en  (tail_wr_en[c]),
        .wr_addr(tail_wr_addr[c]),
        .wr_data(tail_wr_data[c])
    );

    fm_ram_1r1w #(
        .Depth (RingDepth),
        .data_t(ring_entry_t)
    ) u_ring (
        .clk    (clk),
        .rd_en  (ring_rd_en[c]),
        .rd_addr(ring_rd_addr),
        .rd_data(ring_rd_data[c]),
        .wr_en  (ring_wr_en[c]),
        .wr_addr(ring_wr_addr[c]),
        .wr_data(entry_s15[c])
    );
  end

  // Traceback
  fm_smu_trace #(
      .CFG(CFG)
  ) u_trace (
      .clk          (clk),
      .rst_n        (rst_n),
      .tb_valid     (tb_valid),
      .tb_ready     (tb_ready),
      .tb_req       (tb_req),
      .ring_rd_en   (ring_rd_en),
      .ring_rd_addr (ring_rd_addr),
      .ring_y       (ring_y),
      .ring_label   (ring_label),
      .tb_done_valid(tb_done_valid),
      .tb_done_ctx  (tb_done_ctx),
      .sym_valid    (sym_valid),
      .sym_ready    (sym_ready),
      .sym          (sym)
  );

  // Assertions
`ifndef SYNTHESIS
  fm_step_e step_s15;

  always_ff @(posedge clk) begin
    step_s15 <= sel.step;
  end

  for (genvar c = 0; c < GMaxAll; c++) begin : g_sva_col
    if (c < Cols) begin : g_used
      a_ring_decision_steps :
      assert property (@(posedge clk) disable iff (!rst_n)
          ring_wr_en[c] |->
          step_s15 == StepTrain || step_s15 == StepData || step_s15 == StepTail);

      a_issue_row_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue.valid && issue.src[c].valid |-> 32'(issue.src[c].row) < RowsPerBank);

      a_sel_row_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          sel.valid && sel.lane[c].valid |-> 32'(sel.lane[c].row) < RowsPerBank);

      a_sel_label_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          sel.valid && sel.lane[c].valid && sel.step != StepInit |->
          !$isunknown(
          {sel.lane[c].label, sel.lane[c].y}
      ));
    end else begin : g_unused
      a_no_select_beyond_build :
      assert property (@(posedge clk) disable iff (!rst_n) sel.valid |-> !sel.lane[c].valid);
    end
  end

  a_one_ring_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ring_rd_en));
`endif

endmodule
