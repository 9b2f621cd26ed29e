// Survivor memory: register-exchange tails, decision ring and block traceback.
// Every survivor slot holds its last labels as a tail, read at issue for the branch lanes and
// rebuilt at select from the winner's tail and the winning label. Each select lane of a TRAIN,
// DATA or TAIL step also stores its decision in the ring of its column, which is banked by step
// parity and split into groups that each have their own registered ports, and the traceback
// walkers follow the path back from a start state and hand the block to egress.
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
  localparam int unsigned RingAddrW = RowBits + RingRowW;
  localparam int unsigned BankAddrW = RingAddrW - 1;
  localparam int unsigned BankDepth = 1 << BankAddrW;
  localparam int unsigned GroupDepth = (BankDepth < RingGroupDepth) ? BankDepth : RingGroupDepth;
  localparam int unsigned GroupAddrW = $clog2(GroupDepth);
  localparam int unsigned Groups = BankDepth / GroupDepth;
  localparam int unsigned GroupSelW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned DigitW = $clog2(int'(CFG.m_max));
  localparam int unsigned TailStage = 2;

  typedef logic [TailBits-1:0] tail_t;
  typedef logic [TailAddrW-1:0] tail_addr_t;
  typedef logic [RingAddrW-1:0] ring_addr_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;
  typedef logic [GroupAddrW-1:0] group_addr_t;
  typedef logic [GroupSelW-1:0] group_sel_t;

  // One decision of the ring, sized to the build's largest label
  typedef struct packed {
    logic [DigitW-1:0] y;
    logic [DigitW-1:0] label;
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

  tail_t [GMaxAll-1:0][0:0] unused_buf_reads;

  fm_survivor_buf #(
      .CFG    (CFG),
      .state_t(tail_t),
      .InStage(TailStage)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .issue     (issue),
      .src_state (src_tail),
      .sel       (sel),
      .win_state (win_tail),
      .read_state(unused_buf_reads)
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
      lane_s15[c].init   <= sel.step == StepInit;
      lane_s15[c].bank   <= sel.bank;
      lane_s15[c].row    <= sel.lane[c].row[RowBits-1:0];
      lane_s15[c].label  <= sel.lane[c].label;
      entry_s15[c].y     <= DigitW'(sel.lane[c].y);
      entry_s15[c].label <= DigitW'(sel.lane[c].label);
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

  // Decision ring, logical write address per column
  logic       [Cols-1:0] ring_wr_en;
  ring_addr_t [Cols-1:0] ring_wr_addr;

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      ring_wr_en[c]   = ring_write_s15[c];
      ring_wr_addr[c] = {lane_s15[c].row, ring_row_s15};
    end
  end

  // Traceback reads, one per bank
  logic        [RingBanks-1:0]                            trace_rd_valid;
  logic        [RingBanks-1:0][     ColW-1:0]             trace_rd_col;
  logic        [RingBanks-1:0][BankAddrW-1:0]             trace_rd_addr;
  logic        [RingBanks-1:0][     Cols-1:0][LabelW-1:0] ring_y;
  logic        [RingBanks-1:0][     Cols-1:0][LabelW-1:0] ring_label;

  // Every group has its own registered copy of both ports, so that no address, data or enable
  // net drives more than one group's tiles. Writes land one cycle after the logical address.
  logic        [RingBanks-1:0][     Cols-1:0][Groups-1:0] group_rd_en_q;
  group_addr_t [RingBanks-1:0][     Cols-1:0][Groups-1:0] group_rd_addr_q;
  logic        [RingBanks-1:0][     Cols-1:0][Groups-1:0] group_wr_en_q;
  group_addr_t [RingBanks-1:0][     Cols-1:0][Groups-1:0] group_wr_addr_q;
  ring_entry_t [RingBanks-1:0][     Cols-1:0][Groups-1:0] group_wr_data_q;
  ring_entry_t [RingBanks-1:0][     Cols-1:0][Groups-1:0] group_rd_data;
  group_sel_t  [RingBanks-1:0]                            read_group_q;
  group_sel_t  [RingBanks-1:0]                            data_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_rd_en_q <= '0;
      group_wr_en_q <= '0;
    end else begin
      for (int b = 0; b < RingBanks; b++) begin
        for (int c = 0; c < Cols; c++) begin
          for (int g = 0; g < Groups; g++) begin
            group_rd_en_q[b][c][g] <= trace_rd_valid[b] && trace_rd_col[b] == ColW'(c) &&
                (Groups == 1 || GroupSelW'(trace_rd_addr[b] >> GroupAddrW) == GroupSelW'(g));
            group_wr_en_q[b][c][g] <= ring_wr_en[c] && ring_row_s15[0] == 1'(b) &&
                (Groups == 1 || GroupSelW'(ring_wr_addr[c] >> (GroupAddrW + 1)) == GroupSelW'(g));
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < RingBanks; b++) begin
      read_group_q[b] <= GroupSelW'(trace_rd_addr[b] >> GroupAddrW);
      data_group_q[b] <= read_group_q[b];
      for (int c = 0; c < Cols; c++) begin
        for (int g = 0; g < Groups; g++) begin
          group_rd_addr_q[b][c][g] <= GroupAddrW'(trace_rd_addr[b]);
          group_wr_addr_q[b][c][g] <= GroupAddrW'(ring_wr_addr[c] >> 1);
          group_wr_data_q[b][c][g] <= entry_s15[c];
        end
      end
    end
  end

  // Read data of the group read in each bank
  always_comb begin
    ring_y     = '0;
    ring_label = '0;
    for (int b = 0; b < RingBanks; b++) begin
      for (int c = 0; c < Cols; c++) begin
        for (int g = 0; g < Groups; g++) begin
          if (Groups == 1 || data_group_q[b] == GroupSelW'(g)) begin
            ring_y[b][c]     = LabelW'(group_rd_data[b][c][g].y);
            ring_label[b][c] = LabelW'(group_rd_data[b][c][g].label);
          end
        end
      end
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

    for (genvar b = 0; b < RingBanks; b++) begin : g_bank
      for (genvar g = 0; g < Groups; g++) begin : g_group
        fm_ram_1r1w #(
            .Depth (GroupDepth),
            .data_t(ring_entry_t)
        ) u_ring (
            .clk    (clk),
            .rd_en  (group_rd_en_q[b][c][g]),
            .rd_addr(group_rd_addr_q[b][c][g]),
            .rd_data(group_rd_data[b][c][g]),
            .wr_en  (group_wr_en_q[b][c][g]),
            .wr_addr(group_wr_addr_q[b][c][g]),
            .wr_data(group_wr_data_q[b][c][g])
        );
      end
    end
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
      .rd_valid     (trace_rd_valid),
      .rd_col       (trace_rd_col),
      .rd_addr      (trace_rd_addr),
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

  for (genvar b = 0; b < RingBanks; b++) begin : g_sva_bank
    a_one_group_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_rd_en_q[b]));
  end

  for (genvar c = 0; c < Cols; c++) begin : g_sva_ring
    a_ring_entry_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel_decide && sel.lane[c].valid |->
        32'(sel.lane[c].y) < (1 << DigitW) && 32'(sel.lane[c].label) < (1 << DigitW));
  end
`endif

endmodule
