// Step scheduler: round-robin pick over the contexts burst control offers, and issue sequencing.
// A pick goes through four registered stages before the issue bus: arbitration, the one-cycle
// reads of queue and tables, the cycle sequencer, and the source placement. A window counter keeps
// the sequencer busy without gaps when contexts are waiting, and a per-context timer holds each
// context until the last survivor write of its previous step.
module fm_sched
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxIdW = $clog2(Contexts)
) (
    input logic clk,
    input logic rst_n,

    input fm_ctx_cfg_t              active_cfg   [Contexts],
    input logic                     take_done,
    input logic        [CtxIdW-1:0] take_done_ctx,

    input logic [Contexts-1:0] cand_init,
    input logic [Contexts-1:0] cand_sym,
    input logic [Contexts-1:0] cand_final,
    input logic [Contexts-1:0] cand_short,
    input logic                short_slot_free,

    output logic              pick_valid,
    output logic [CtxIdW-1:0] pick_ctx,
    output logic              pick_allow_issue,
    output logic              pick_allow_short,

    input logic                    act_issue,
    input logic                    act_short,
    input fm_step_e                act_step,
    input logic     [RingRowW-1:0] act_ring_row,
    input logic                    act_bank,
    input logic                    act_known_en,
    input logic     [         6:0] act_known_index,
    input logic     [  StateW-1:0] act_final_state,

    output logic                                known_rd_en,
    output logic     [  CtxIdW-1:0]             known_rd_ctx,
    output logic     [         6:0]             known_rd_index,
    input  logic     [  LabelW-1:0]             known_rd_label,
    output logic                                table_rd_en,
    output logic     [  CtxIdW-1:0]             table_rd_ctx,
    input  logic     [TableAll-1:0][LabelW-1:0] table_rd_data,
    output logic                                init_rd_en,
    output logic     [  CtxIdW-1:0]             init_rd_ctx,
    input  fm_init_t                            init_rd_data,

    input fm_sample_t pop_sample,
    input fm_pair_t   pop_pair,
    input fm_pair_t   pop_pair2,
    input fm_sample_t pop_ant1_sample,
    input fm_pair_t   pop_ant1_pair,
    input fm_pair_t   pop_ant1_pair2,
    input logic       ahead_zero,
    input logic       ahead2_zero,

    output logic                  short_init_valid,
    output logic     [CtxIdW-1:0] short_init_ctx,
    output fm_init_t              short_init_data,

    output logic [Contexts-1:0][2:0] ctx_g_log,
    output logic [Contexts-1:0]      inflight,

    output fm_issue_t issue
);

  localparam int unsigned LanesLog = $clog2(int'(CFG.lanes));
  localparam int unsigned GMaxLog = $clog2(int'(CFG.g_max));
  localparam int unsigned GMax = int'(CFG.g_max);
  localparam int unsigned LenW = 12;  // step length up to 2^11 cycles
  localparam int unsigned CycLogW = 4;
  localparam int unsigned OutLogW = 3;
  localparam logic [LenW-1:0] PipeLead = LenW'(3);  // arbitration to first sequencer cycle
  localparam logic [LenW-1:0] IssueLead = LenW'(4);  // arbitration to issue, less one
  localparam logic [LenW-1:0] WriteGap = LenW'(StWrite);
  localparam int unsigned TableRows = fm_table_entries(CFG) / CodeRowLen;
  localparam int unsigned TableRowW = (TableRows > 1) ? $clog2(TableRows) : 1;
  localparam logic [LenW-1:0] RlsGap = LenW'(StWriteRls - StWrite);

  typedef struct packed {
    logic [CtxIdW-1:0]   ctx;
    fm_step_e            step;
    logic                bank;
    logic [RingRowW-1:0] ring_row;
    fm_ctx_cfg_t         cfg;
    fm_geom_t            geom;
    fm_sample_t sample;
    fm_pair_t            ahead;
    fm_pair_t            ahead2;
    fm_sample_t          ant1_sample;
    fm_pair_t            ant1_ahead;
    fm_pair_t            ant1_ahead2;
    logic [LabelW-1:0]   known;
    fm_init_t            init;
  } step_t;

  // Geometry of each context, refreshed after every take
  logic [Contexts-1:0][CycLogW-1:0] cyc_log_q;
  logic [Contexts-1:0][OutLogW-1:0] out_log_q;
  logic [Contexts-1:0][CycLogW-1:0] grp_log_q;
  logic [Contexts-1:0][2:0] g_log_q;
  logic [Contexts-1:0] rls_q;
  logic geo_load_q;
  logic [CtxIdW-1:0] geo_ctx_q;
  logic [Contexts-1:0] geo_valid_q;
  // Only the step length, select length and column count are kept per context.
  /* verilator lint_off UNUSEDSIGNAL */
  fm_geom_t geo_new;
  /* verilator lint_on UNUSEDSIGNAL */

  assign geo_new = fm_geometry(active_cfg[geo_ctx_q], LanesLog, GMaxLog);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_load_q <= 1'b0;
      geo_ctx_q <= '0;
      geo_valid_q <= '0;
      cyc_log_q <= '0;
      out_log_q <= '0;
      grp_log_q <= '0;
      g_log_q <= '0;
      rls_q <= '0;
    end else begin
      geo_load_q <= take_done;
      if (take_done) begin
        geo_ctx_q <= take_done_ctx;
      end
      if (geo_load_q) begin
        geo_valid_q[geo_ctx_q] <= 1'b1;
        cyc_log_q[geo_ctx_q] <= CycLogW'(geo_new.cyc_log);
        out_log_q[geo_ctx_q] <= OutLogW'(geo_new.out_log);
        grp_log_q[geo_ctx_q] <= CycLogW'(geo_new.grp_log);
        g_log_q[geo_ctx_q] <= geo_new.g_log;
        rls_q[geo_ctx_q] <= active_cfg[geo_ctx_q].est == EstRls;
      end
    end
  end

  assign ctx_g_log = g_log_q;

  // Arbitration
  logic [Contexts-1:0][LenW-1:0] timer_q;
  logic [LenW-1:0] window_q;
  logic [CtxIdW-1:0] rr_last_q;
  logic [Contexts-1:0] eligible;
  logic [Contexts-1:0] select_ok;
  logic [LenW-1:0] select_q;
  logic [LenW-1:0] select_next;
  logic [LenW-1:0] select_claim;
  logic window_ok;
  logic short_ok;
  logic pseudo_busy;
  logic arb_found;
  logic arb_valid;
  logic [CtxIdW-1:0] arb_ctx;
  logic arb_short;
  logic arb_final;
  logic [LenW-1:0] arb_len;
  logic [LenW-1:0] window_base;
  logic pick_short_q;
  logic pick_final_q;
  logic [LenW-1:0] pick_timer_q;
  logic [LenW-1:0] pick_final_timer_q;
  logic [LenW-1:0] write_extra;
  logic d_valid_q;
  logic d_pseudo_q;

  assign pseudo_busy = (pick_valid && pick_short_q) || d_pseudo_q;
  assign window_ok = window_q <= PipeLead;
  assign short_ok = short_slot_free && !pseudo_busy;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      inflight[c] = timer_q[c] != '0;
      select_ok[c] = select_q < PipeLead + (LenW'(1) << grp_log_q[c]);
      eligible[c] = !inflight[c] &&
          (((cand_init[c] || cand_sym[c] || cand_final[c]) && window_ok) ||
           (cand_short[c] && short_ok));
    end
  end

  // Round robin, starting after the last pick
  always_comb begin
    logic found_high;
    logic [CtxIdW-1:0] high_pick;
    logic [CtxIdW-1:0] low_pick;
    found_high = 1'b0;
    high_pick  = '0;
    low_pick   = '0;
    arb_found  = |eligible;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (eligible[c]) begin
        low_pick = CtxIdW'(c);
        if (CtxIdW'(c) > rr_last_q) begin
          found_high = 1'b1;
          high_pick  = CtxIdW'(c);
        end
      end
    end
    arb_ctx = found_high ? high_pick : low_pick;
  end

  // The first group of a step must end after every select cycle already claimed. The
  // round-robin winner waits for that instead of letting another context overtake it.
  assign arb_valid = arb_found &&
      (cand_short[arb_ctx] || cand_final[arb_ctx] || select_ok[arb_ctx]);

  assign arb_short = cand_short[arb_ctx];
  assign arb_final = cand_final[arb_ctx];
  assign arb_len = arb_final ? LenW'(1) : LenW'(1) << cyc_log_q[arb_ctx];
  assign window_base = window_ok ? PipeLead : window_q;

  // Select bus claim of the picked step, counted like the window
  assign select_next = (select_q != '0) ? select_q - 1'b1 : '0;
  assign select_claim = window_base + arb_len - 1'b1 +
      (arb_final ? '0 : (LenW'(1) << out_log_q[arb_ctx]) - 1'b1);

  // A per-survivor filter writes one cycle after the other units
  assign write_extra = LenW'(active_cfg[arb_ctx].ff_mode == FfSurvivor) +
      (rls_q[arb_ctx] ? RlsGap : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
      window_q <= '0;
      select_q <= '0;
      rr_last_q <= '0;
      pick_valid <= 1'b0;
      pick_ctx <= '0;
      pick_short_q <= 1'b0;
      pick_final_q <= 1'b0;
      pick_timer_q <= '0;
      pick_final_timer_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (timer_q[c] != '0) begin
          timer_q[c] <= timer_q[c] - 1'b1;
        end
      end
      select_q <= select_next;
      if (arb_valid && !arb_short && select_claim > select_next) begin
        select_q <= select_claim;
      end
      if (arb_valid) begin
        timer_q[arb_ctx] <= PipeLead;
      end

      // Timers of the picked step and of a FINAL, as they stand one cycle later
      if (arb_valid && !arb_short) begin
        window_q <= window_base + arb_len - 1'b1;
        pick_timer_q <= window_base + arb_len - 1'b1 + WriteGap + write_extra +
            (arb_final ? LenW'(1) : LenW'(1) << out_log_q[arb_ctx]) - IssueLead - 1'b1;
        pick_final_timer_q <= WriteGap + write_extra - 1'b1;
      end else if (window_q != '0) begin
        window_q <= window_q - 1'b1;
      end

      // Burst control decides the pick one cycle after arbitration, from fresh state. An abort
      // there turns a symbol step into FINAL or into no step, so we arm the timer only for
      // what issues, and a pick that issues nothing leaves the context free at once.
      if (pick_valid && !pick_short_q) begin
        if (act_issue) begin
          timer_q[pick_ctx] <= (act_step == StepFinal) ? pick_final_timer_q : pick_timer_q;
        end else if (!act_short) begin
          timer_q[pick_ctx] <= '0;
        end
      end

      // Short picks issue nothing, so they leave the round-robin pointer where it is.
      if (arb_valid && !arb_short) begin
        rr_last_q <= arb_ctx;
      end
      pick_valid <= arb_valid;
      pick_ctx <= arb_ctx;
      pick_short_q <= arb_short;
      pick_final_q <= arb_final;
    end
  end

  assign pick_allow_issue = !pick_short_q;
  assign pick_allow_short = short_slot_free && !d_pseudo_q;

  // Reads for the picked step
  assign known_rd_en = pick_valid && act_issue && act_known_en;
  assign known_rd_ctx = pick_ctx;
  assign known_rd_index = act_known_index;
  assign table_rd_en = pick_valid && act_issue;
  assign table_rd_ctx = pick_ctx;
  assign init_rd_en = pick_valid && ((act_issue && act_step == StepInit) || act_short);
  assign init_rd_ctx = pick_ctx;

  // Read data stage
  logic [CtxIdW-1:0] d_ctx_q;
  fm_step_e d_step_q;
  logic d_bank_q;
  logic [RingRowW-1:0] d_ring_row_q;
  logic d_known_en_q;
  logic [StateW-1:0] d_final_state_q;
  fm_ctx_cfg_t d_cfg_q;
  logic d_ahead_zero_q;
  logic d_ahead2_zero_q;
  step_t d_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q  <= 1'b0;
      d_pseudo_q <= 1'b0;
    end else begin
      d_valid_q  <= pick_valid && act_issue;
      d_pseudo_q <= pick_valid && act_short;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      d_ctx_q <= pick_ctx;
      d_step_q <= act_step;
      d_bank_q <= act_bank;
      d_ring_row_q <= act_ring_row;
      d_known_en_q <= act_known_en;
      d_final_state_q <= act_final_state;
      d_cfg_q <= active_cfg[pick_ctx];
      d_ahead_zero_q <= ahead_zero;
      d_ahead2_zero_q <= ahead2_zero;
    end
  end

  // With the timing epoch the rotator takes the interpolated sample, and the queue read
  // returns the two pairs after the popped one, so the bypass sample is zero. Antenna 1 is
  // zero in a one-antenna context, so nothing behind the issue bus sees the high half of its
  // beats.
  always_comb begin
    logic symbol_step;
    logic reads;
    logic sample_on;
    logic ahead_on;
    logic ahead2_on;
    symbol_step = d_step_q == StepTrain || d_step_q == StepData || d_step_q == StepTail;
    reads = symbol_step || d_step_q == StepInit;
    sample_on = symbol_step && !d_cfg_q.tim_on;
    ahead_on = reads && (d_cfg_q.ff_mode != FfBypass || d_cfg_q.tim_on) && !d_ahead_zero_q;
    ahead2_on = reads && d_cfg_q.tim_on && !d_ahead2_zero_q;
    d_step.ctx = d_ctx_q;
    d_step.step = d_step_q;
    d_step.bank = d_bank_q;
    d_step.ring_row = d_ring_row_q;
    d_step.cfg = d_cfg_q;
    d_step.geom = fm_geometry(d_cfg_q, LanesLog, GMaxLog);
    d_step.sample = sample_on ? pop_sample : '0;
    d_step.ahead = ahead_on ? pop_pair : '0;
    d_step.ahead2 = ahead2_on ? pop_pair2 : '0;
    d_step.ant1_sample = (sample_on && d_cfg_q.two_antennas) ? pop_ant1_sample : '0;
    d_step.ant1_ahead = (ahead_on && d_cfg_q.two_antennas) ? pop_ant1_pair : '0;
    d_step.ant1_ahead2 = (ahead2_on && d_cfg_q.two_antennas) ? pop_ant1_pair2 : '0;
    d_step.known = d_known_en_q ? known_rd_label : '0;
    d_step.init = d_step_q == StepInit ? init_rd_data : '0;
  end

  assign short_init_valid = d_pseudo_q;
  assign short_init_ctx   = d_ctx_q;
  assign short_init_data  = init_rd_data;

  // Cycle sequencer
  logic seq_valid_q;
  logic [LenW-1:0] seq_cycle_q;
  logic [LenW-1:0] seq_last_q;
  step_t seq_step_q;
  fm_code_row_t [TableRows-1:0] seq_table_q;
  logic [StateW-1:0] seq_final_state_q;
  logic seq_at_last;

  assign seq_at_last = seq_valid_q && seq_cycle_q == seq_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid_q <= 1'b0;
      seq_cycle_q <= '0;
      seq_last_q  <= '0;
    end else if (d_valid_q) begin
      seq_valid_q <= 1'b1;
      seq_cycle_q <= '0;
      seq_last_q  <= (d_step_q == StepFinal) ? '0 : (LenW'(1) << d_step.geom.cyc_log) - 1'b1;
    end else if (seq_at_last) begin
      seq_valid_q <= 1'b0;
    end else if (seq_valid_q) begin
      seq_cycle_q <= seq_cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      seq_step_q <= d_step;
      seq_table_q <= table_rd_data[TableRows*CodeRowLen-1:0];
      seq_final_state_q <= d_final_state_q;
    end
  end

  // Sources of the current cycle
  logic s1_valid_q;
  step_t s1_step_q;
  logic [CycleW-1:0] s1_cycle_q;
  logic s1_step_first_q;
  logic s1_step_last_q;
  logic s1_grp_first_q;
  logic s1_grp_last_q;
  logic [LabelW-1:0] s1_x_base_q;
  logic [GMaxAll-1:0] s1_pos_valid_q;
  logic [GMaxAll-1:0][StateW-1:0] s1_state_q;
  logic [GMaxAll-1:0][ColW-1:0] s1_col_q;
  logic [GMaxAll-1:0][RowW-1:0] s1_row_q;
  fm_code_row_t [GMaxAll-1:0] s1_code_row_q;

  logic [GMaxAll-1:0] pos_valid;
  logic [GMaxAll-1:0][StateW-1:0] pos_state;
  logic [GMaxAll-1:0][ColW-1:0] pos_col;
  logic [GMaxAll-1:0][RowW-1:0] pos_row;
  fm_code_row_t [GMaxAll-1:0] pos_code_row;
  logic [LenW-1:0] grp_mask;
  logic [LenW-1:0] rep_mask;

  always_comb begin
    fm_ctx_cfg_t cfg;
    fm_geom_t geom;
    cfg = seq_step_q.cfg;
    geom = seq_step_q.geom;
    grp_mask = (LenW'(1) << geom.grp_log) - 1'b1;
    rep_mask = (LenW'(1) << geom.r_log) - 1'b1;
    pos_valid = '0;
    pos_state = '0;
    pos_col = '0;
    pos_row = '0;
    pos_code_row = '0;
    for (int pos = 0; pos < GMax; pos++) begin
      if (seq_step_q.step == StepFinal) begin
        pos_valid[pos] = pos == 0;
        pos_state[pos] = seq_final_state_q;
      end else begin
        pos_valid[pos] = geom.r_log != '0 ? pos == 0 : pos < (1 << geom.g_log);
        pos_state[pos] = fm_source(cfg, geom, CycleW'(seq_cycle_q), 4'(pos));
      end
      pos_col[pos] = fm_column(pos_state[pos], cfg.n, cfg.k, geom.g_log);
      pos_row[pos] = fm_row(pos_state[pos], cfg.slot_base, geom.g_log);
      pos_code_row[pos] = seq_table_q[TableRowW'(fm_code_row_index(pos_state[pos], cfg.nu, cfg.k))];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= seq_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_step_q <= seq_step_q;
    s1_cycle_q <= CycleW'(seq_cycle_q);
    s1_step_first_q <= seq_cycle_q == '0;
    s1_step_last_q <= seq_cycle_q == seq_last_q;
    s1_grp_first_q <= seq_step_q.step == StepFinal || (seq_cycle_q & grp_mask) == '0;
    s1_grp_last_q <= seq_step_q.step == StepFinal || (seq_cycle_q & grp_mask) == grp_mask;
    s1_x_base_q <= seq_step_q.step == StepFinal ? '0 :
        LabelW'((seq_cycle_q & rep_mask) << seq_step_q.geom.xc_log);
    s1_pos_valid_q <= pos_valid;
    s1_state_q <= pos_state;
    s1_col_q <= pos_col;
    s1_row_q <= pos_row;
    s1_code_row_q <= pos_code_row;
  end

  if (TableRows * CodeRowLen < TableAll) begin : g_table_unused
    logic unused_rows;
    assign unused_rows = ^table_rd_data[TableAll-1:TableRows*CodeRowLen];
  end

  // Issue register, sources placed in their columns
  fm_issue_t issue_d;

  logic placement_clash;

  always_comb begin
    placement_clash = 1'b0;
    issue_d = '0;
    issue_d.valid = s1_valid_q;
    issue_d.ctx = CtxW'(s1_step_q.ctx);
    issue_d.step = s1_step_q.step;
    issue_d.step_first = s1_step_first_q;
    issue_d.step_last = s1_step_last_q;
    issue_d.grp_first = s1_grp_first_q;
    issue_d.grp_last = s1_grp_last_q;
    issue_d.cycle = s1_cycle_q;
    issue_d.bank = s1_step_q.bank;
    issue_d.ring_row = s1_step_q.ring_row;
    issue_d.cfg = s1_step_q.cfg;
    issue_d.geom = s1_step_q.geom;
    issue_d.sample = s1_step_q.sample;
    issue_d.ahead = s1_step_q.ahead;
    issue_d.ahead2 = s1_step_q.ahead2;
    issue_d.ant1_sample = s1_step_q.ant1_sample;
    issue_d.ant1_ahead = s1_step_q.ant1_ahead;
    issue_d.ant1_ahead2 = s1_step_q.ant1_ahead2;
    issue_d.known = s1_step_q.known;
    issue_d.x_base = s1_x_base_q;
    issue_d.init = s1_step_q.init;
    for (int col = 0; col < GMax; col++) begin
      for (int pos = 0; pos < GMax; pos++) begin
        if (s1_pos_valid_q[pos] && s1_col_q[pos] == ColW'(col)) begin
          placement_clash = placement_clash || issue_d.src[col].valid;
          issue_d.src[col].valid = 1'b1;
          issue_d.src[col].state = s1_state_q[pos];
          issue_d.src[col].row = s1_row_q[pos];
          issue_d.code_row[col] = s1_code_row_q[pos];
        end
      end
    end
  end

  logic issue_valid_q;
  fm_issue_t issue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue_d.valid;
    end
  end

  always_ff @(posedge clk) begin
    issue_q <= issue_d;
  end

  always_comb begin
    issue = issue_q;
    issue.valid = issue_valid_q;
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      d_valid_q |-> !seq_valid_q || seq_at_last);

  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !$isunknown(issue.valid));

  a_issue_ctx_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) issue.valid |-> !$isunknown(
      issue.ctx
  ));

  a_one_candidate_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) arb_valid |-> $onehot(
      {cand_init[arb_ctx], cand_sym[arb_ctx], cand_final[arb_ctx], cand_short[arb_ctx]}
  ));

  // Burst control offers steps only after a take has loaded the context's geometry.
  a_geometry_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      arb_valid |-> geo_valid_q[arb_ctx]);

  // The arbiter idles only while its winner waits for the select bus.
  a_no_idle_arbiter :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      |eligible |-> arb_valid || !select_ok[arb_ctx]);

  // Burst control never turns a pick into a longer step than the one arbitrated
  a_pick_not_longer :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      pick_valid && act_issue && act_step != StepFinal |-> !pick_final_q && !pick_short_q);

  a_pseudo_single :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(d_pseudo_q && d_valid_q));

  a_columns_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) s1_valid_q |-> !placement_clash);

  a_one_antenna_high_half_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      issue.valid && !issue.cfg.two_antennas |->
      issue.ant1_sample == '0 && issue.ant1_ahead == '0 && issue.ant1_ahead2 == '0);

  // A context issues only after its previous step's last write
  longint unsigned cycle_count;
  longint unsigned free_at[Contexts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      for (int c = 0; c < Contexts; c++) begin
        free_at[c] <= 0;
      end
    end else begin
      cycle_count <= cycle_count + 1;
      if (issue.valid && issue.step_last) begin
        free_at[issue.ctx[CtxIdW-1:0]] <= cycle_count +
            (issue.cfg.est == EstRls ? longint'(StWriteRls) : longint'(StWrite)) +
            (issue.step == StepFinal ? 1 : (longint'(1) << issue.geom.out_log));
      end
    end
  end

  a_step_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      issue.valid && issue.step_first |-> cycle_count >= free_at[issue.ctx[CtxIdW-1:0]]);

  // Every waiting context issues within contexts - 1 steps of others. Short picks issue nothing.
  int unsigned passed_over[Contexts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        passed_over[c] <= 0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (inflight[c] || !(cand_init[c] || cand_sym[c] || cand_final[c]) ||
            (arb_valid && arb_ctx == CtxIdW'(c))) begin
          passed_over[c] <= 0;
        end else if (arb_valid && !arb_short && eligible[c]) begin
          passed_over[c] <= passed_over[c] + 1;
        end
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_fair
    a_round_robin_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) passed_over[c] <= Contexts - 1);
  end

  // A group holds the select bus for 2^out_log cycles from StSel after its last issue cycle,
  // so the next group's last issue cycle must come that much later
  logic       spacing_seen_q;
  logic [6:0] spacing_since_q;
  logic [4:0] spacing_out_q;
  logic       spacing_end;

  assign spacing_end = issue.valid && issue.step != StepFinal && issue.grp_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing_seen_q  <= 1'b0;
      spacing_since_q <= '0;
      spacing_out_q   <= '0;
    end else if (spacing_end) begin
      spacing_seen_q  <= 1'b1;
      spacing_since_q <= 7'd1;
      spacing_out_q   <= issue.geom.out_log;
    end else if (spacing_since_q != '1) begin
      spacing_since_q <= spacing_since_q + 1'b1;
    end
  end

  a_select_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      spacing_end && spacing_seen_q |-> spacing_since_q >= (7'd1 << spacing_out_q));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || !checks_on)
      issue.valid && issue.step_last ##1 issue.valid && issue.step_first);
`endif

endmodule
