// Per-survivor channel estimator with copy-on-select
//
// Every source's taps are read from the current bank when its step issues, give the
// residual ISI of its tail and f_0 on the forward bus, and travel with the tail through
// the butterfly buffer to the select stage. There each destination takes its winner's
// taps, adds the LMS gradient of the winning branch and is written to the other bank. A
// two-antenna context keeps antenna 1's taps in the upper half of the slot's taps.
module fm_est
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  fm_issue_t                            issue,
    input  fm_tail_t  [             GMaxAll-1:0] tail,
    input  fm_sel_t                              sel,
    input  logic                                 saved_wr_en,
    input  logic      [$clog2(CFG.contexts)-1:0] saved_wr_ctx,
    output fm_isi_t   [             GMaxAll-1:0] fwd_isi,
    output fm_tap_t   [             GMaxAll-1:0] fwd_f0,
    output fm_isi_t   [             GMaxAll-1:0] fwd_ant1_isi,
    output fm_tap_t   [             GMaxAll-1:0] fwd_ant1_f0,
    output fm_taps_t                             final_taps,
    output logic                                 sat_valid,
    output logic      [                CtxW-1:0] sat_ctx,
    output logic      [   $clog2(GMaxAll+1)-1:0] sat_count,
    output logic                                 rls_sat_valid,
    output logic      [                CtxW-1:0] rls_sat_ctx,
    output logic      [   $clog2(GMaxAll+1)-1:0] rls_sat_count
);

  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned Taps = int'(CFG.taps);
  localparam int unsigned Rows = int'(CFG.slots) / Columns;
  localparam int unsigned RowsW = $clog2(Rows);
  localparam int unsigned Depth = 2 * Rows;
  localparam int unsigned TailStage = 2;
  localparam int unsigned FinalDelay = StFinal - TailStage;

  typedef fm_tap_t [Taps-1:0] taps_t;

  typedef struct packed {
    fm_tail_t tail;
    taps_t    taps;
  } survivor_t;

  typedef struct packed {
    logic [GMaxAll-1:0] valid;
    logic               final_step;
    logic               rls;
    logic               two_antennas;
    logic [2:0]         l;
    logic [2:0]         m_log;
  } meta_t;

  // Issue side
  meta_t issue_meta;
  meta_t meta1_q;
  meta_t meta2_q;

  always_comb begin
    issue_meta = '0;
    if (issue.valid) begin
      for (int c = 0; c < Columns; c++) begin
        issue_meta.valid[c] = issue.src[c].valid;
      end
    end
    issue_meta.final_step = issue.valid && issue.step == StepFinal;
    issue_meta.rls = issue.cfg.est == EstRls;
    issue_meta.two_antennas = issue.cfg.two_antennas;
    issue_meta.l = issue.cfg.l;
    issue_meta.m_log = issue.cfg.m_log;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta1_q <= '0;
      meta2_q <= '0;
    end else begin
      meta1_q <= issue_meta;
      meta2_q <= meta1_q;
    end
  end

  // Tap memories, one per column
  logic    [GMaxAll-1:0]            lms_wr_en;
  logic                             lms_wr_bank;
  logic    [GMaxAll-1:0][RowsW-1:0] lms_wr_row;
  fm_tap_t [GMaxAll-1:0][ Taps-1:0] lms_wr_taps;
  taps_t   [GMaxAll-1:0]            read_taps;
  taps_t   [GMaxAll-1:0]            src_taps_q;

  for (genvar c = 0; c < GMaxAll; c++) begin : g_memory
    if (c < Columns) begin : g_used
      fm_ram_1r1w #(
          .Depth (Depth),
          .data_t(taps_t)
      ) u_taps (
          .clk    (clk),
          .rd_en  (issue_meta.valid[c]),
          .rd_addr({issue.bank, RowsW'(issue.src[c].row)}),
          .rd_data(read_taps[c]),
          .wr_en  (lms_wr_en[c]),
          .wr_addr({lms_wr_bank, lms_wr_row[c]}),
          .wr_data(lms_wr_taps[c])
      );

      always_ff @(posedge clk) begin
        if (meta1_q.valid[c]) begin
          src_taps_q[c] <= read_taps[c];
        end
      end
    end else begin : g_unused
      assign read_taps[c]  = '0;
      assign src_taps_q[c] = '0;
    end
  end

  // RLS contexts keep their taps with P in the RLS memory
  fm_tap_t [RlsLanes-1:0][RlsTaps-1:0] rls_taps;
  fm_tap_t [RlsLanes-1:0][RlsTaps-1:0] rls_ant1_taps;
  taps_t   [ GMaxAll-1:0]              used_taps;

  if (CFG.rls) begin : g_rls
    fm_est_rls #(
        .CFG(CFG)
    ) u_rls (
        .clk          (clk),
        .rst_n        (rst_n),
        .issue        (issue),
        .tail         (tail),
        .sel          (sel),
        .saved_wr_en  (saved_wr_en),
        .saved_wr_ctx (saved_wr_ctx),
        .src_taps     (rls_taps),
        .src_ant1_taps(rls_ant1_taps),
        .sat_valid    (rls_sat_valid),
        .sat_ctx      (rls_sat_ctx),
        .sat_count    (rls_sat_count)
    );
  end else begin : g_no_rls
    assign rls_taps      = '0;
    assign rls_ant1_taps = '0;
    assign rls_sat_valid = 1'b0;
    assign rls_sat_ctx   = '0;
    assign rls_sat_count = '0;
  end

  // Taps above the RLS taps stay in the tap memory, where the LMS path copies them. Only
  // a two-antenna context takes antenna 1's taps from the RLS memory.
  always_comb begin
    used_taps = src_taps_q;
    if (meta2_q.rls) begin
      for (int c = 0; c < RlsLanes; c++) begin
        for (int i = 0; i < RlsTaps; i++) begin
          used_taps[c][i] = rls_taps[c][i];
        end
      end
    end
    if (meta2_q.rls && meta2_q.two_antennas && Taps >= 2 * RlsTaps) begin
      for (int c = 0; c < RlsLanes; c++) begin
        for (int i = 0; i < RlsTaps; i++) begin
          used_taps[c][Taps/2+i] = rls_ant1_taps[c][i];
        end
      end
    end
  end

  // Residual ISI and f_0
  fm_est_isi #(
      .CFG(CFG)
  ) u_isi (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (meta2_q.valid),
      .l           (meta2_q.l),
      .m_log       (meta2_q.m_log),
      .two_antennas(meta2_q.two_antennas),
      .taps        (used_taps),
      .tail        (tail),
      .isi         (fwd_isi),
      .f0          (fwd_f0),
      .ant1_isi    (fwd_ant1_isi),
      .ant1_f0     (fwd_ant1_f0)
  );

  // Winner's taps and tail
  survivor_t [GMaxAll-1:0] src_survivor;
  survivor_t [GMaxAll-1:0] win_survivor;
  fm_tail_t [GMaxAll-1:0] win_tail;
  fm_tap_t [GMaxAll-1:0][Taps-1:0] win_taps;

  always_comb begin
    for (int c = 0; c < GMaxAll; c++) begin
      src_survivor[c].tail = tail[c];
      src_survivor[c].taps = used_taps[c];
      win_tail[c] = win_survivor[c].tail;
      win_taps[c] = win_survivor[c].taps;
    end
  end

  fm_survivor_buf #(
      .CFG       (CFG),
      .state_t   (survivor_t),
      .InStage   (TailStage),
      .RamBuffers(CFG.g_max == 4'd1)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .src_state(src_survivor),
      .sel      (sel),
      .win_state(win_survivor)
  );

  // Update and write back
  fm_est_lms #(
      .CFG(CFG)
  ) u_lms (
      .clk      (clk),
      .rst_n    (rst_n),
      .sel      (sel),
      .win_tail (win_tail),
      .win_taps (win_taps),
      .wr_en    (lms_wr_en),
      .wr_bank  (lms_wr_bank),
      .wr_row   (lms_wr_row),
      .wr_taps  (lms_wr_taps),
      .sat_valid(sat_valid),
      .sat_ctx  (sat_ctx),
      .sat_count(sat_count)
  );

  // Terminal survivor taps of a FINAL cycle
  taps_t                  final_pick;
  taps_t                  final_q       [FinalDelay];
  logic  [FinalDelay-1:0] final_valid_q;

  always_comb begin
    final_pick = '0;
    for (int c = 0; c < Columns; c++) begin
      if (meta2_q.valid[c]) begin
        final_pick = final_pick | used_taps[c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= '0;
    end else begin
      final_valid_q <= {final_valid_q[FinalDelay-2:0], meta2_q.final_step};
    end
  end

  always_ff @(posedge clk) begin
    if (meta2_q.final_step) begin
      final_q[0] <= final_pick;
    end
    for (int s = 1; s < FinalDelay; s++) begin
      if (final_valid_q[s-1]) begin
        final_q[s] <= final_q[s-1];
      end
    end
  end

  always_comb begin
    final_taps = '0;
    for (int i = 0; i < Taps; i++) begin
      final_taps[i] = final_q[FinalDelay-1][i];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{issue, read_taps, src_taps_q, lms_wr_en, lms_wr_row, lms_wr_taps,
      saved_wr_en, saved_wr_ctx};

  // Assertions
`ifndef SYNTHESIS
  // Copy-on-select: what is written for a destination is its winner's state, updated.
  for (genvar c = 0; c < GMaxAll; c++) begin : g_check
    if (c < Columns) begin : g_used
      a_write_row_from_select :
      assert property (@(posedge clk) disable iff (!rst_n)
          lms_wr_en[c] |-> lms_wr_row[c] == RowsW'($past(
          sel.lane[c].row, 3
      )) && lms_wr_bank == $past(
          sel.bank, 3
      ) && $past(
          sel.lane[c].valid, 3
      ));

      a_read_row_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue_meta.valid[c] |-> 32'(issue.src[c].row) < Rows);

      a_write_row_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          sel.valid && sel.lane[c].valid |-> 32'(sel.lane[c].row) < Rows);
    end
  end

  a_final_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) issue_meta.final_step |-> $onehot(
      issue_meta.valid
  ));

  a_taps_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> 32'(issue.cfg.l) < Taps);

  a_no_bank_race :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_meta.valid != '0 && lms_wr_en != '0 |-> issue.bank != lms_wr_bank ||
      issue.ctx != $past(
      sel.ctx, 3
  ));
`endif

endmodule
