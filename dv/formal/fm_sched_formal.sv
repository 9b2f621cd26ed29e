// Fairness and select-bus spacing of fm_sched in the small build
module fm_sched_formal
  import fm_pkg::*;
#(
    parameter int unsigned ContextCount = 8,
    parameter int unsigned StateCount = 16,
    parameter int unsigned Columns = 1,
    parameter bit CheckFairness = 1'b1,
    parameter bit CheckSpacing = 1'b1,
    // Small build, or a smaller trellis, fewer contexts or more columns
    localparam fm_cfg_t CFG = '{
        states: 9'(StateCount),
        m_max: FM_CFG_SMALL.m_max,
        taps: FM_CFG_SMALL.taps,
        ff_taps: FM_CFG_SMALL.ff_taps,
        contexts: 7'(ContextCount),
        lanes: FM_CFG_SMALL.lanes,
        g_max: 4'(Columns),
        rls: FM_CFG_SMALL.rls,
        slots: FM_CFG_SMALL.slots,
        rls_slots: FM_CFG_SMALL.rls_slots,
        ff_slots: FM_CFG_SMALL.ff_slots,
        ring_rows: FM_CFG_SMALL.ring_rows,
        queue_depth: FM_CFG_SMALL.queue_depth
    },
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxIdW = $clog2(Contexts)
) (
    input logic clk,
    input logic rst_n,

    input fm_ctx_cfg_t                            new_cfg,
    input logic                                   take_done,
    input logic        [  CtxIdW-1:0]             take_done_ctx,
    input logic        [Contexts-1:0]             cand_init,
    input logic        [Contexts-1:0]             cand_sym,
    input logic        [Contexts-1:0]             cand_final,
    input logic        [Contexts-1:0]             cand_short,
    input logic                                   short_slot_free,
    input logic                                   act_drop,
    input logic                                   act_as_final,
    input logic        [         1:0]             act_sym_kind,
    input logic        [  LabelW-1:0]             known_rd_label,
    input logic        [TableAll-1:0][LabelW-1:0] table_rd_data,
    input fm_init_t                               init_rd_data,
    input fm_sample_t                             pop_sample,
    input logic        [  StateW-1:0]             act_final_state,
    input logic        [RingRowW-1:0]             act_ring_row,
    input logic                                   act_bank
);

  localparam int unsigned AgeW = 7;
  localparam int unsigned NLogMax = $clog2(int'(CFG.states));
  localparam int unsigned MLogMax = $clog2(int'(CFG.m_max));
  localparam int unsigned TableLog = (NLogMax + 2 < 8) ? NLogMax + 2 : 8;

  // Reset in the first cycle, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Active configuration, replaced only by a take and only with a record the build check passes
  fm_ctx_cfg_t active_cfg[Contexts];
  logic [Contexts-1:0] loaded_q;
  logic [Contexts-1:0] settle_q;
  logic [Contexts-1:0] inflight;

  always_ff @(posedge clk) begin
    for (int c = 0; c < Contexts; c++) begin
      if (take_done && take_done_ctx == CtxIdW'(c)) begin
        active_cfg[c] <= new_cfg;
      end
    end
  end

  always_comb begin
    if (take_done) begin
      assume (new_cfg.m_log != '0 && 32'(new_cfg.m_log) <= MLogMax);
      assume (32'(new_cfg.n) <= NLogMax && new_cfg.k != '0 && 4'(new_cfg.k) <= new_cfg.n);
      assume (new_cfg.k <= 3'd4 && new_cfg.z <= new_cfg.m_log && new_cfg.nu <= new_cfg.n);
      assume (new_cfg.nu != '0 || new_cfg.z == new_cfg.k);
      assume (32'(new_cfg.nu) + 32'(new_cfg.k) <= TableLog);
    end
  end

  // Burst control takes a configuration between bursts, with nothing in flight, and offers
  // the context's first step two cycles after the take (BTake, BSettle, then BInit).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
      settle_q <= '0;
    end else begin
      settle_q <= '0;
      if (take_done) begin
        loaded_q[take_done_ctx] <= 1'b1;
        settle_q[take_done_ctx] <= 1'b1;
      end
    end
  end

  logic [Contexts-1:0] take_now;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      take_now[c] = take_done && take_done_ctx == CtxIdW'(c);
      if (take_now[c]) assume (!inflight[c]);
      if (!loaded_q[c] || settle_q[c] || take_now[c]) begin
        assume (!cand_init[c] && !cand_sym[c] && !cand_final[c] && !cand_short[c]);
      end
      assume (3'(cand_init[c]) + 3'(cand_sym[c]) + 3'(cand_final[c]) + 3'(cand_short[c]) <= 3'd1);
    end
  end

  // Design under proof
  logic                          pick_valid;
  logic      [  CtxIdW-1:0]      pick_ctx;
  logic                          pick_allow_issue;
  logic                          pick_allow_short;
  logic                          act_issue;
  logic                          act_short;
  fm_step_e                      act_step;
  logic                          known_rd_en;
  logic      [  CtxIdW-1:0]      known_rd_ctx;
  logic      [         6:0]      known_rd_index;
  logic                          table_rd_en;
  logic      [  CtxIdW-1:0]      table_rd_ctx;
  logic                          init_rd_en;
  logic      [  CtxIdW-1:0]      init_rd_ctx;
  logic                          short_init_valid;
  logic      [  CtxIdW-1:0]      short_init_ctx;
  fm_init_t                      short_init_data;
  logic      [Contexts-1:0][2:0] ctx_g_log;
  fm_issue_t                     issue;

  // Burst control acts on the kind it offered at the pick. Its state moves on in between only
  // towards a shorter action: an abort turns a symbol step into FINAL or into no step.
  logic      [         3:0]      offered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= '0;
    end else begin
      offered_q <= {
        cand_init[dut.arb_ctx],
        cand_sym[dut.arb_ctx],
        cand_final[dut.arb_ctx],
        cand_short[dut.arb_ctx]
      };
    end
  end

  always_comb begin
    logic is_init;
    logic is_sym;
    logic is_final;
    logic is_short;
    {is_init, is_sym, is_final, is_short} = offered_q;
    act_issue = pick_valid && pick_allow_issue && (is_init || is_sym || is_final) && !act_drop;
    act_short = pick_valid && pick_allow_short && is_short;
    if (is_init) begin
      act_step = StepInit;
    end else if (is_final || (is_sym && act_as_final)) begin
      act_step = StepFinal;
    end else if (act_sym_kind == 2'd0) begin
      act_step = StepTrain;
    end else if (act_sym_kind == 2'd1) begin
      act_step = StepTail;
    end else begin
      act_step = StepData;
    end
  end

  fm_sched #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .active_cfg      (active_cfg),
      .take_done       (take_done),
      .take_done_ctx   (take_done_ctx),
      .cand_init       (cand_init),
      .cand_sym        (cand_sym),
      .cand_final      (cand_final),
      .cand_short      (cand_short),
      .short_slot_free (short_slot_free),
      .pick_valid      (pick_valid),
      .pick_ctx        (pick_ctx),
      .pick_allow_issue(pick_allow_issue),
      .pick_allow_short(pick_allow_short),
      .act_issue       (act_issue),
      .act_short       (act_short),
      .act_step        (act_step),
      .act_ring_row    (act_ring_row),
      .act_bank        (act_bank),
      .act_known_en    (1'b0),
      .act_known_index ('0),
      .act_final_state (act_final_state),
      .known_rd_en     (known_rd_en),
      .known_rd_ctx    (known_rd_ctx),
      .known_rd_index  (known_rd_index),
      .known_rd_label  (known_rd_label),
      .table_rd_en     (table_rd_en),
      .table_rd_ctx    (table_rd_ctx),
      .table_rd_data   (table_rd_data),
      .init_rd_en      (init_rd_en),
      .init_rd_ctx     (init_rd_ctx),
      .init_rd_data    (init_rd_data),
      .pop_sample      (pop_sample),
      .short_init_valid(short_init_valid),
      .short_init_ctx  (short_init_ctx),
      .short_init_data (short_init_data),
      .ctx_g_log       (ctx_g_log),
      .inflight        (inflight),
      .issue           (issue)
  );

  // Fairness: a waiting context is passed over at most Contexts - 1 times
  logic [Contexts-1:0][3:0] passed_over_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (inflight[c] || !(cand_init[c] || cand_sym[c] || cand_final[c]) ||
            (dut.arb_valid && dut.arb_ctx == CtxIdW'(c))) begin
          passed_over_q[c] <= '0;
        end else if (dut.arb_valid && !dut.arb_short && dut.eligible[c] &&
                     passed_over_q[c] != '1) begin
          passed_over_q[c] <= passed_over_q[c] + 1'b1;
        end
      end
    end
  end

  if (CheckFairness) begin : g_fairness
    for (genvar c = 0; c < Contexts; c++) begin : g_fair
      a_round_robin_bound :
      assert property (@(posedge clk) !rst_n || 32'(passed_over_q[c]) <= Contexts - 1);
    end
  end

  // Select spacing: a group leaves the select bus StSel cycles after its last issue cycle and
  // holds it for 2^out_log cycles, so the next group's last issue cycle must wait that long.
  logic            group_end;
  logic            seen_end_q;
  logic [AgeW-1:0] since_end_q;
  logic [     4:0] last_out_q;

  assign group_end = issue.valid && issue.step != StepFinal && issue.grp_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_end_q  <= 1'b0;
      since_end_q <= '0;
      last_out_q  <= '0;
    end else if (group_end) begin
      seen_end_q  <= 1'b1;
      since_end_q <= AgeW'(1);
      last_out_q  <= issue.geom.out_log;
    end else if (since_end_q != '1) begin
      since_end_q <= since_end_q + 1'b1;
    end
  end

  if (CheckSpacing) begin : g_select_spacing
    a_select_spacing :
    assert property (@(posedge clk)
        !(group_end && seen_end_q) || since_end_q >= (AgeW'(1) << last_out_q));
  end

  // Step spacing: a context issues again only after the last write of its previous step
  logic [Contexts-1:0][AgeW-1:0] since_step_q;
  logic [Contexts-1:0][AgeW-1:0] write_gap_q;
  logic [Contexts-1:0]           stepped_q;
  logic [  CtxIdW-1:0]           issue_ctx;

  assign issue_ctx = CtxIdW'(issue.ctx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_step_q <= '0;
      write_gap_q <= '0;
      stepped_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (issue.valid && issue.step_last && issue_ctx == CtxIdW'(c)) begin
          stepped_q[c] <= 1'b1;
          since_step_q[c] <= AgeW'(1);
          write_gap_q[c] <= AgeW'(StWrite) +
              (issue.step == StepFinal ? AgeW'(1) : AgeW'(1) << issue.geom.out_log);
        end else if (since_step_q[c] != '1) begin
          since_step_q[c] <= since_step_q[c] + 1'b1;
        end
      end
    end
  end

  if (CheckSpacing) begin : g_step_spacing
    a_step_spacing :
    assert property (@(posedge clk)
        !(issue.valid && issue.step_first && stepped_q[issue_ctx]) ||
        since_step_q[issue_ctx] >= write_gap_q[issue_ctx]);
  end

endmodule
