// Survivor memory: register-exchange tails, decision ring and block traceback.
// Every survivor slot holds its last labels as a tail, read at issue for the branch lanes and
// rebuilt at select from the winner's tail and the winning label. Each select lane of a TRAIN,
// DATA or TAIL step also stores its decision, together with the final reliabilities of the
// symbol leaving its soft-output window, in the ring of its column, which is banked by step
// parity and split into groups that each have their own registered ports, two entries to a
// word (fm_smu_ring). The traceback
// walkers follow the path back from a start state and hand the block to egress, taking the
// last symbols of a burst's soft output from the terminal window that FINAL leaves here.
module fm_smu
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  fm_issue_t                    issue,
    output fm_tail_t       [GMaxAll-1:0] tail,
    input  fm_sel_t                      sel,
    input  fm_rel_t                      rel,
    input  fm_sova_final_t               sova_final,
    input  logic                         tb_valid,
    output logic                         tb_ready,
    input  fm_tb_req_t                   tb_req,
    output logic                         tb_done_valid,
    output logic           [   CtxW-1:0] tb_done_ctx,
    output logic                         sym_valid,
    input  logic                         sym_ready,
    output fm_sym_t                      sym
);

  localparam int unsigned Cols = int'(CFG.g_max);
  localparam int unsigned RowsPerBank = int'(CFG.slots) / Cols;
  localparam int unsigned RowBits = $clog2(RowsPerBank);
  localparam int unsigned TailBits = (int'(CFG.taps) - 1) * LabelW;
  localparam int unsigned TailDepth = 2 * RowsPerBank;
  localparam int unsigned TailAddrW = RowBits + 1;
  localparam int unsigned RingAddrW = RowBits + RingRowW;
  localparam int unsigned BankAddrW = RingAddrW - 1;
  localparam int unsigned Shares = (Cols > 1) ? 2 : 1;  // columns per ring word
  localparam int unsigned ShareLog = $clog2(Shares);
  localparam int unsigned RingRams = Cols >> ShareLog;
  localparam int unsigned DigitW = $clog2(int'(CFG.m_max));
  localparam int unsigned TailStage = 2;
  localparam int unsigned RelLag = StRel - StSel;  // ring write waits for the reliabilities
  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned CtxIdW = $clog2(Contexts);
  localparam int unsigned TermAges = SovaAges - 1;

  typedef logic [TailBits-1:0] tail_t;
  typedef logic [TailAddrW-1:0] tail_addr_t;
  typedef logic [RingAddrW-1:0] ring_addr_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;

  // One decision of the ring, sized to the build's largest label
  typedef struct packed {
    logic [DigitW-1:0] y;
    logic [DigitW-1:0] label;
  } decision_t;

  typedef logic [DigitW-1:0][RelW-1:0] rel_bits_t;

  typedef struct packed {
    decision_t decision;
    rel_bits_t rel;  // symbol W - 1 steps back on this survivor's path
  } ring_entry_t;

  // Terminal window without its oldest age, which the entry of step N - 1 already holds
  typedef rel_bits_t [TermAges-1:0] term_t;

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

  logic      [Cols-1:0] tail_write_s15;
  lane_ctl_t [Cols-1:0] lane_s15;
  logic                 sel_update;
  logic                 sel_decide;

  assign sel_update = sel.valid && sel.step != StepFinal;
  assign sel_decide = sel.valid &&
      (sel.step == StepTrain || sel.step == StepData || sel.step == StepTail);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_write_s15 <= '0;
    end else begin
      for (int c = 0; c < Cols; c++) begin
        tail_write_s15[c] <= sel_update && sel.lane[c].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Cols; c++) begin
      lane_s15[c].init  <= sel.step == StepInit;
      lane_s15[c].bank  <= sel.bank;
      lane_s15[c].row   <= sel.lane[c].row[RowBits-1:0];
      lane_s15[c].label <= sel.lane[c].label;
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

  // Decisions wait for the reliabilities of their select cycle
  typedef struct packed {
    logic [RingRowW-1:0]          ring_row;
    logic [Cols-1:0][RowBits-1:0] row;
    decision_t [Cols-1:0]         decision;
  } ring_stage_t;

  logic        [RelLag-1:0][Cols-1:0] ring_write_q;
  ring_stage_t [RelLag-1:0]           ring_stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_q <= '0;
    end else begin
      for (int c = 0; c < Cols; c++) begin
        ring_write_q[0][c] <= sel_decide && sel.lane[c].valid;
      end
      for (int s = 1; s < RelLag; s++) begin
        ring_write_q[s] <= ring_write_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    ring_stage_q[0].ring_row <= sel.ring_row;
    for (int c = 0; c < Cols; c++) begin
      ring_stage_q[0].row[c]            <= sel.lane[c].row[RowBits-1:0];
      ring_stage_q[0].decision[c].y     <= DigitW'(sel.lane[c].y);
      ring_stage_q[0].decision[c].label <= DigitW'(sel.lane[c].label);
    end
    for (int s = 1; s < RelLag; s++) begin
      ring_stage_q[s] <= ring_stage_q[s-1];
    end
  end

  // Decision ring, logical write address per column
  logic        [    Cols-1:0] ring_wr_en;
  ring_addr_t  [    Cols-1:0] ring_wr_addr;
  ring_entry_t [    Cols-1:0] ring_wr_entry;
  logic        [RingRowW-1:0] ring_wr_row;

  assign ring_wr_row = ring_stage_q[RelLag-1].ring_row;

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      ring_wr_en[c] = ring_write_q[RelLag-1][c];
      ring_wr_addr[c] = {ring_stage_q[RelLag-1].row[c], ring_wr_row};
      ring_wr_entry[c].decision = ring_stage_q[RelLag-1].decision[c];
      for (int b = 0; b < DigitW; b++) begin
        ring_wr_entry[c].rel[b] = rel.rel[c][b];
      end
    end
  end

  // Traceback reads, one per bank
  logic        [RingBanks-1:0]                                      trace_rd_valid;
  logic        [RingBanks-1:0][     ColW-1:0]                       trace_rd_col;
  logic        [RingBanks-1:0][BankAddrW-1:0]                       trace_rd_addr;
  logic        [RingBanks-1:0][     Cols-1:0][LabelW-1:0]           ring_y;
  logic        [RingBanks-1:0][     Cols-1:0][LabelW-1:0]           ring_label;
  logic        [RingBanks-1:0][     Cols-1:0][LabelW-1:0][RelW-1:0] ring_rel;

  ring_entry_t [RingBanks-1:0][     Cols-1:0]                       ring_rd_entry;

  fm_smu_ring #(
      .CFG    (CFG),
      .entry_t(ring_entry_t)
  ) u_ring (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (ring_wr_en),
      .wr_addr (ring_wr_addr),
      .wr_entry(ring_wr_entry),
      .rd_valid(trace_rd_valid),
      .rd_col  (trace_rd_col),
      .rd_addr (trace_rd_addr),
      .rd_entry(ring_rd_entry)
  );

  always_comb begin
    ring_y     = '0;
    ring_label = '0;
    ring_rel   = '0;
    for (int b = 0; b < RingBanks; b++) begin
      for (int c = 0; c < Cols; c++) begin
        ring_y[b][c]     = LabelW'(ring_rd_entry[b][c].decision.y);
        ring_label[b][c] = LabelW'(ring_rd_entry[b][c].decision.label);
        for (int x = 0; x < DigitW; x++) begin
          ring_rel[b][c][x] = ring_rd_entry[b][c].rel[x];
        end
      end
    end
  end

  // Terminal windows, one per context, written by FINAL and read by the output side
  logic                                       term_wr_en;
  logic  [  CtxIdW-1:0]                       term_wr_ctx;
  term_t                                      term_wr_data;
  logic                                       term_rd_en;
  logic  [    CtxW-1:0]                       term_rd_ctx;
  term_t                                      term_rd_data;
  logic  [TermAges-1:0][LabelW-1:0][RelW-1:0] term_rel;

  assign term_wr_en  = sova_final.valid;
  assign term_wr_ctx = sova_final.ctx[CtxIdW-1:0];

  always_comb begin
    for (int a = 0; a < TermAges; a++) begin
      for (int b = 0; b < DigitW; b++) begin
        term_wr_data[a][b] = sova_final.rel[a][b];
      end
    end
  end

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(term_t)
  ) u_term (
      .clk    (clk),
      .rd_en  (term_rd_en),
      .rd_addr(CtxIdW'(term_rd_ctx)),
      .rd_data(term_rd_data),
      .wr_en  (term_wr_en),
      .wr_addr(term_wr_ctx),
      .wr_data(term_wr_data)
  );

  always_comb begin
    term_rel = '0;
    for (int a = 0; a < TermAges; a++) begin
      for (int b = 0; b < DigitW; b++) begin
        term_rel[a][b] = term_rd_data[a][b];
      end
    end
  end

  if (CtxIdW < CtxW) begin : g_term_ctx_high
    logic unused_term_ctx;
    assign unused_term_ctx = ^term_rd_ctx[CtxW-1:CtxIdW];
  end

  // The window's labels repeat the walked path, and the ages above those read are never used
  logic unused_final;
  assign unused_final = ^{sova_final.label, rel.valid};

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
      .ring_rel     (ring_rel),
      .term_rd_en   (term_rd_en),
      .term_rd_ctx  (term_rd_ctx),
      .term_rel     (term_rel),
      .tb_done_valid(tb_done_valid),
      .tb_done_ctx  (tb_done_ctx),
      .sym_valid    (sym_valid),
      .sym_ready    (sym_ready),
      .sym          (sym)
  );

  // Assertions
`ifndef SYNTHESIS
  fm_step_e [RelLag-1:0] step_q;
  logic     [RelLag-1:0] sel_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= '0;
    end else begin
      sel_valid_q <= {sel_valid_q[RelLag-2:0], sel.valid};
    end
  end

  always_ff @(posedge clk) begin
    step_q <= {step_q[RelLag-2:0], sel.step};
  end

  // Reliabilities belong to the select cycle that the ring stage holds
  a_rel_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rel.valid |-> sel_valid_q[RelLag-1]);

  // A walker never reads an entry whose write is still on its way, from the select bus to the
  // group registers at the RAM pins. Every traceback job starts at a step whose end-of-step
  // record has been seen, which comes after all of that step's select cycles.
  logic       [RingBanks-1:0]                rd_pins_valid_q;
  logic       [RingBanks-1:0][     ColW-1:0] rd_pins_col_q;
  logic       [RingBanks-1:0][BankAddrW-1:0] rd_pins_addr_q;
  logic       [     Cols-1:0]                wr_pins_en_q;
  ring_addr_t [     Cols-1:0]                wr_pins_addr_q;
  logic       [RingBanks-1:0]                read_meets_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pins_valid_q <= '0;
      wr_pins_en_q    <= '0;
    end else begin
      rd_pins_valid_q <= trace_rd_valid;
      wr_pins_en_q    <= ring_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    rd_pins_col_q  <= trace_rd_col;
    rd_pins_addr_q <= trace_rd_addr;
    wr_pins_addr_q <= ring_wr_addr;
  end

  function automatic logic pending_at(input logic bank, input logic [ColW-1:0] rd_col,
                                      input logic [BankAddrW-1:0] rd_addr,
                                      input logic [ColW-1:0] col, input logic [RowBits-1:0] row,
                                      input logic [RingRowW-1:0] ring_row);
    return ring_row[0] == bank && (rd_col >> ShareLog) == (col >> ShareLog) &&
        rd_addr == {row, ring_row[RingRowW-1:1]};
  endfunction

  always_comb begin
    read_meets_write = '0;
    for (int b = 0; b < RingBanks; b++) begin
      for (int c = 0; c < Cols; c++) begin
        if (sel_decide && sel.lane[c].valid && pending_at(
                1'(b),
                rd_pins_col_q[b],
                rd_pins_addr_q[b],
                ColW'(c),
                sel.lane[c].row[RowBits-1:0],
                sel.ring_row
            )) begin
          read_meets_write[b] = 1'b1;
        end
        for (int s = 0; s < RelLag; s++) begin
          if (ring_write_q[s][c] && pending_at(
                  1'(b),
                  rd_pins_col_q[b],
                  rd_pins_addr_q[b],
                  ColW'(c),
                  ring_stage_q[s].row[c],
                  ring_stage_q[s].ring_row
              )) begin
            read_meets_write[b] = 1'b1;
          end
        end
        if (wr_pins_en_q[c] && pending_at(
                1'(b),
                rd_pins_col_q[b],
                rd_pins_addr_q[b],
                ColW'(c),
                wr_pins_addr_q[c][RingAddrW-1:RingRowW],
                wr_pins_addr_q[c][RingRowW-1:0]
            )) begin
          read_meets_write[b] = 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < RingBanks; b++) begin : g_sva_read_order
    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_pins_valid_q[b] |-> !read_meets_write[b]);
  end

  // The terminal window of a context stays until every block that reads it has been sent.
  // Such a block has a window reaching past its first step walked, and done pulses come in job
  // order, so a small ring of flags follows the open jobs.
  localparam int unsigned OpenJobs = 16;
  localparam int unsigned OpenW = $clog2(OpenJobs);

  logic [OpenJobs-1:0] job_reads_q;
  logic [OpenW-1:0] open_wr_q;
  logic [OpenW-1:0] open_rd_q;
  logic [Contexts-1:0][OpenW:0] term_readers_q;
  logic job_in;
  logic job_in_reads;
  logic job_out_reads;

  assign job_in = tb_valid && tb_ready;
  assign job_in_reads = tb_req.count != '0 && 32'(tb_req.sova_win) > 32'(tb_req.skip) + 1;
  assign job_out_reads = tb_done_valid && job_reads_q[open_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_reads_q <= '0;
      open_wr_q <= '0;
      open_rd_q <= '0;
      term_readers_q <= '0;
    end else begin
      if (job_in) begin
        job_reads_q[open_wr_q] <= job_in_reads;
        open_wr_q <= open_wr_q + OpenW'(1);
      end
      if (tb_done_valid) begin
        open_rd_q <= open_rd_q + OpenW'(1);
      end
      for (int x = 0; x < Contexts; x++) begin
        term_readers_q[x] <= term_readers_q[x] +
            (OpenW + 1)'(job_in && job_in_reads && tb_req.ctx[CtxIdW-1:0] == CtxIdW'(x)) -
            (OpenW + 1)'(job_out_reads && tb_done_ctx[CtxIdW-1:0] == CtxIdW'(x));
      end
    end
  end

  a_terminal_window_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      sova_final.valid |-> term_readers_q[sova_final.ctx[CtxIdW-1:0]] == '0);

  // A block that reads the terminal window comes after the FINAL of its own burst. The flag is
  // set by the capture and cleared by the burst's last job.
  logic [Contexts-1:0] term_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_fresh_q <= '0;
    end else begin
      for (int x = 0; x < Contexts; x++) begin
        if (sova_final.valid && sova_final.ctx[CtxIdW-1:0] == CtxIdW'(x)) begin
          term_fresh_q[x] <= 1'b1;
        end else if (job_in && tb_req.last && tb_req.ctx[CtxIdW-1:0] == CtxIdW'(x)) begin
          term_fresh_q[x] <= 1'b0;
        end
      end
    end
  end

  a_terminal_window_captured :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_in && job_in_reads |-> term_fresh_q[tb_req.ctx[CtxIdW-1:0]]);

  for (genvar c = 0; c < GMaxAll; c++) begin : g_sva_col
    if (c < Cols) begin : g_used
      a_ring_decision_steps :
      assert property (@(posedge clk) disable iff (!rst_n)
          ring_wr_en[c] |-> step_q[RelLag-1] == StepTrain || step_q[RelLag-1] == StepData ||
          step_q[RelLag-1] == StepTail);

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

  // Both lanes of a pair write one row, and a pair has one lane only where the context has
  // one column
  if (Shares > 1) begin : g_sva_pairs
    logic [GMaxAll-1:1] upper_lanes_valid;

    always_comb begin
      for (int c = 1; c < GMaxAll; c++) begin
        upper_lanes_valid[c] = sel.lane[c].valid;
      end
    end

    for (genvar p = 0; p < RingRams; p++) begin : g_pair
      a_pair_same_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          sel_decide && sel.lane[2*p].valid && sel.lane[2*p+1].valid |->
          sel.lane[2*p].row == sel.lane[2*p+1].row);

      if (p == 0) begin : g_first
        a_pair_lanes :
        assert property (@(posedge clk) disable iff (!rst_n)
            sel_decide && sel.lane[0].valid != sel.lane[1].valid |->
            sel.lane[0].valid && upper_lanes_valid == '0);
      end else begin : g_other
        a_pair_lanes :
        assert property (@(posedge clk) disable iff (!rst_n)
            sel_decide |-> sel.lane[2*p].valid == sel.lane[2*p+1].valid);
      end
    end
  end

  for (genvar c = 0; c < Cols; c++) begin : g_sva_ring
    a_ring_entry_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel_decide && sel.lane[c].valid |->
        32'(sel.lane[c].y) < (1 << DigitW) && 32'(sel.lane[c].label) < (1 << DigitW));
  end
`endif

endmodule
