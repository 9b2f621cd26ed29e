// Per-survivor RLS estimator with copy-on-select
//
// An RLS context keeps each survivor's taps and P matrix together in the RLS memory. The
// source entries read at issue travel with their tails through a butterfly buffer of their
// own, and each destination on the select bus takes its winner's entry, runs it through an
// update lane and writes it to the other bank 26 cycles after its select cycle. The
// terminal survivor's P is kept per context as part of the saved state. An entry also holds
// antenna 1's taps, which a two-antenna context updates with the same gain.
module fm_est_rls
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned CtxIdW = $clog2(int'(CFG.contexts)),
    localparam int unsigned CountW = $clog2(GMaxAll + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  fm_issue_t                             issue,
    input  fm_tail_t  [ GMaxAll-1:0]              tail,
    input  fm_sel_t                               sel,
    input  logic                                  saved_wr_en,
    input  logic      [  CtxIdW-1:0]              saved_wr_ctx,
    output fm_tap_t   [RlsLanes-1:0][RlsTaps-1:0] src_taps,
    output fm_tap_t   [RlsLanes-1:0][RlsTaps-1:0] src_ant1_taps,
    output logic                                  sat_valid,
    output logic      [    CtxW-1:0]              sat_ctx,
    output logic      [  CountW-1:0]              sat_count
);

  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned Rows = int'(CFG.rls_slots) / RlsLanes;
  localparam int unsigned AddrW = $clog2(2 * Rows);
  localparam int unsigned RowAW = AddrW - 1;
  localparam int unsigned TailStage = 2;
  localparam int unsigned Last = 26;  // write cycle after the select cycle
  localparam int unsigned WInvStart = 12;  // 1/w enters its reciprocal here
  localparam int unsigned SavedStage = StFinal + 3;  // fm_burst writes the saved state
  localparam logic [PW-1:0] DeltaScale = PW'(1) << 15;

  typedef struct packed {
    fm_tail_t      tail;
    fm_rls_entry_t entry;
  } survivor_t;

  function automatic fm_cfg_t lane_cfg(input fm_cfg_t build);
    fm_cfg_t narrowed;
    narrowed = build;
    narrowed.g_max = 4'(RlsLanes);
    return narrowed;
  endfunction

  localparam fm_cfg_t RlsCfg = lane_cfg(CFG);

  // RLS contexts only
  fm_issue_t rls_issue;
  fm_sel_t   rls_sel;
  logic      sel_writes;

  always_comb begin
    rls_issue = issue;
    rls_issue.valid = issue.valid && issue.cfg.est == EstRls;
    rls_sel = sel;
    rls_sel.valid = sel.valid && sel.cfg.est == EstRls;
  end

  assign sel_writes = rls_sel.valid && sel.step != StepFinal;

  // Issue side
  logic [RlsLanes-1:0] read1_q;
  logic [RlsLanes-1:0] read2_q;
  logic                final1_q;
  logic                final2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read1_q  <= '0;
      read2_q  <= '0;
      final1_q <= 1'b0;
      final2_q <= 1'b0;
    end else begin
      for (int c = 0; c < RlsLanes; c++) begin
        read1_q[c] <= rls_issue.valid && issue.src[c].valid;
      end
      read2_q  <= read1_q;
      final1_q <= issue.valid && issue.step == StepFinal;
      final2_q <= final1_q;
    end
  end

  // Entry memories, one per column
  logic          [RlsLanes-1:0]            wr_en;
  logic          [RlsLanes-1:0][AddrW-1:0] wr_addr;
  fm_rls_entry_t [RlsLanes-1:0]            wr_entry;
  logic          [RlsLanes-1:0]            wr_sat;
  fm_rls_entry_t [RlsLanes-1:0]            read_entry;
  fm_rls_entry_t [RlsLanes-1:0]            src_entry_q;
  survivor_t     [ GMaxAll-1:0]            src_survivor;
  survivor_t     [ GMaxAll-1:0]            win_survivor;

  for (genvar c = 0; c < RlsLanes; c++) begin : g_memory
    logic [RowAW-1:0] read_row;

    assign read_row = RowAW'(issue.cfg.rls_base) + RowAW'(issue.src[c].state >> issue.geom.g_log);

    fm_ram_1r1w #(
        .Depth (2 * Rows),
        .data_t(fm_rls_entry_t)
    ) u_entries (
        .clk    (clk),
        .rd_en  (rls_issue.valid && issue.src[c].valid),
        .rd_addr({issue.bank, read_row}),
        .rd_data(read_entry[c]),
        .wr_en  (wr_en[c]),
        .wr_addr(wr_addr[c]),
        .wr_data(wr_entry[c])
    );

    always_ff @(posedge clk) begin
      if (read1_q[c]) begin
        src_entry_q[c] <= read_entry[c];
      end
    end

    assign src_taps[c] = src_entry_q[c].taps;
    assign src_ant1_taps[c] = src_entry_q[c].ant1_taps;
  end

  always_comb begin
    src_survivor = '0;
    for (int c = 0; c < RlsLanes; c++) begin
      src_survivor[c].tail  = tail[c];
      src_survivor[c].entry = src_entry_q[c];
    end
  end

  fm_survivor_buf #(
      .CFG    (RlsCfg),
      .state_t(survivor_t),
      .InStage(TailStage)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (rls_issue),
      .src_state(src_survivor),
      .sel      (rls_sel),
      .win_state(win_survivor)
  );

  // Select-cycle values shared by the lanes
  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [GainW-1:0] forget;
  } meta_t;

  logic          [      Last:1] meta_valid_q;
  meta_t                        meta_q       [Last:1];
  logic          [    CtxW-1:0] sel_ctx;
  logic                         init_now;
  logic                         use_saved;
  fm_rls_entry_t                init_entry;
  fm_rls_p_t                    saved_p;
  logic          [Contexts-1:0] saved_rls_q;

  assign sel_ctx  = sel.ctx;
  assign init_now = sel_writes && sel.step == StepInit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[Last-1:1], sel_writes};
    end
  end

  always_ff @(posedge clk) begin
    meta_q[1].ctx    <= sel_ctx;
    meta_q[1].forget <= sel.cfg.forget;
    for (int s = 2; s <= Last; s++) begin
      meta_q[s] <= meta_q[s-1];
    end
  end

  // The INIT step's issue says whether its taps come from the saved state. P is restored
  // only with them, so a saved P never meets restarted taps.
  logic [Contexts-1:0] taps_saved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_saved_q <= '0;
    end else if (issue.valid && issue.step == StepInit) begin
      taps_saved_q[CtxIdW'(issue.ctx)] <= issue.init.taps_saved;
    end
  end

  // INIT entry: δ·I or the saved P, with the INIT taps
  logic                  use_saved_q;
  logic    [  GainW-1:0] delta_q;
  fm_tap_t [RlsTaps-1:0] init_taps_q;
  fm_tap_t [RlsTaps-1:0] init_ant1_taps_q;

  assign use_saved = sel.cfg.from_saved && saved_rls_q[CtxIdW'(sel_ctx)] &&
      taps_saved_q[CtxIdW'(sel_ctx)];

  always_ff @(posedge clk) begin
    if (init_now) begin
      use_saved_q <= use_saved;
      delta_q     <= sel.cfg.mu;
      for (int i = 0; i < RlsTaps; i++) begin
        init_taps_q[i] <= sel.init.taps[i];
        init_ant1_taps_q[i] <= sel.init.taps[RlsTaps+i];
      end
    end
  end

  always_comb begin
    init_entry = '0;
    init_entry.taps = init_taps_q;
    init_entry.ant1_taps = init_ant1_taps_q;
    if (use_saved_q) begin
      init_entry.p = saved_p;
    end else begin
      for (int i = 0; i < RlsTaps; i++) begin
        init_entry.p.diag[i] = PW'(delta_q) * DeltaScale;
      end
    end
  end

  // 1/w of the select cycle, taken by the lanes 22 cycles after it
  logic [25:0] w_inv;
  logic [ 5:0] w_exp;

  fm_est_rls_recip #(
      .DW(48)
  ) u_w_recip (
      .clk(clk),
      .d  (48'(meta_q[WInvStart].forget) << 20),
      .y  (w_inv),
      .t  (w_exp)
  );

  // Update lanes
  for (genvar c = 0; c < RlsLanes; c++) begin : g_lane
    logic [RowAW-1:0] dest_row;

    assign dest_row = RowAW'(sel.cfg.rls_base) + RowAW'(sel.lane[c].row - sel.cfg.slot_base);

    fm_est_rls_lane #(
        .RowsW(AddrW)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .sel_valid(sel_writes && sel.lane[c].valid),
        .sel_init(sel.step == StepInit),
        .sel_m_log(sel.cfg.m_log),
        .sel_l(sel.cfg.l),
        .sel_ff_adapt((sel.cfg.ff_mode == FfSurvivor || sel.cfg.ff_mode == FfShared) &&
                      sel.cfg.ff_mu != '0),
        .sel_label(sel.lane[c].label),
        .sel_e(sel.lane[c].e),
        .sel_ant1_e(sel.cfg.two_antennas ? sel.lane[c].ant1_e : '0),
        .sel_addr({sel.bank, dest_row}),
        .win_entry(win_survivor[c].entry),
        .win_tail(win_survivor[c].tail),
        .init_entry(init_entry),
        .w_term(48'(meta_q[7].forget) << 20),
        .w_inv(w_inv),
        .wr_en(wr_en[c]),
        .wr_addr(wr_addr[c]),
        .wr_entry(wr_entry[c]),
        .wr_sat(wr_sat[c])
    );
  end

  // Saturation events, one per written destination that saturated
  logic [CountW-1:0] sat_sum;

  always_comb begin
    sat_sum = '0;
    for (int c = 0; c < RlsLanes; c++) begin
      sat_sum = sat_sum + CountW'(wr_en[c] && wr_sat[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_valid <= 1'b0;
      sat_count <= '0;
    end else begin
      sat_valid <= sat_sum != '0;
      sat_count <= sat_sum;
    end
  end

  always_ff @(posedge clk) begin
    sat_ctx <= meta_q[Last].ctx;
  end

  // Saved P: the terminal survivor's P follows its FINAL step to the saved-state write
  localparam int unsigned FinalDelay = SavedStage - TailStage;

  logic      [FinalDelay-1:0] final_valid_q;
  logic      [FinalDelay-1:0] final_rls_q;
  fm_rls_p_t [FinalDelay-1:0] final_p_q;
  fm_rls_p_t                  final_pick;
  logic                       final_is_rls;

  assign final_is_rls = read2_q != '0;

  always_comb begin
    final_pick = '0;
    for (int c = 0; c < RlsLanes; c++) begin
      if (read2_q[c]) final_pick = final_pick | src_entry_q[c].p;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= '0;
      final_rls_q   <= '0;
      saved_rls_q   <= '0;
    end else begin
      final_valid_q <= {final_valid_q[FinalDelay-2:0], final2_q};
      final_rls_q   <= {final_rls_q[FinalDelay-2:0], final2_q && final_is_rls};
      if (saved_wr_en) begin
        saved_rls_q[saved_wr_ctx] <= final_rls_q[FinalDelay-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    final_p_q[0] <= final_pick;
    for (int s = 1; s < FinalDelay; s++) begin
      final_p_q[s] <= final_p_q[s-1];
    end
  end

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(fm_rls_p_t)
  ) u_saved (
      .clk    (clk),
      .rd_en  (init_now),
      .rd_addr(CtxIdW'(sel_ctx)),
      .rd_data(saved_p),
      .wr_en  (saved_wr_en && final_rls_q[FinalDelay-1]),
      .wr_addr(saved_wr_ctx),
      .wr_data(final_p_q[FinalDelay-1])
  );

  logic unused_inputs;
  assign unused_inputs = ^{issue, sel, tail, win_survivor, w_exp, read_entry};

  // Assertions
`ifndef SYNTHESIS
  // The lanes write exactly the destinations named on the select bus, 26 cycles later.
  logic [Last:1] expect_valid_q[RlsLanes];
  logic [AddrW-1:0] expect_addr_q[RlsLanes][Last:1];

  for (genvar c = 0; c < RlsLanes; c++) begin : g_expect
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expect_valid_q[c] <= '0;
      end else begin
        expect_valid_q[c] <= {expect_valid_q[c][Last-1:1], sel_writes && sel.lane[c].valid};
      end
    end

    always_ff @(posedge clk) begin
      expect_addr_q[c][1] <= {sel.bank, g_lane[c].dest_row};
      for (int s = 2; s <= Last; s++) begin
        expect_addr_q[c][s] <= expect_addr_q[c][s-1];
      end
    end
  end

  for (genvar c = 0; c < RlsLanes; c++) begin : g_check
    a_write_from_select :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_en[c] == expect_valid_q[c][Last] && (!wr_en[c] || wr_addr[c] == expect_addr_q[c][Last]));

    a_read_row_in_pool :
    assert property (@(posedge clk) disable iff (!rst_n)
        rls_issue.valid && issue.src[c].valid |->
        32'(issue.cfg.rls_base) + 32'(issue.src[c].state >> issue.geom.g_log) < Rows);

    a_write_row_in_pool :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel_writes && sel.lane[c].valid |->
        32'(sel.cfg.rls_base) + 32'(sel.lane[c].row - sel.cfg.slot_base) < Rows);
  end

  for (genvar c = RlsLanes; c < GMaxAll; c++) begin : g_unused
    a_no_wide_issue :
    assert property (@(posedge clk) disable iff (!rst_n) rls_issue.valid |-> !issue.src[c].valid);

    a_no_wide_select :
    assert property (@(posedge clk) disable iff (!rst_n) rls_sel.valid |-> !sel.lane[c].valid);
  end

  a_saved_follows_final :
  assert property (@(posedge clk) disable iff (!rst_n) saved_wr_en |-> final_valid_q[FinalDelay-1]);

  a_w_exponent :
  assert property (@(posedge clk) disable iff (!rst_n) meta_valid_q[WInvStart+10] |-> w_exp == 6'd35);

  a_forget_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_writes |-> sel.cfg.forget >= ForgetMin && sel.cfg.forget <= ForgetMax);
`endif

endmodule
