// T/2 front filter ahead of the rotator
//
// In mode 1 every survivor slot of the filter pool holds the survivor's taps and its next
// output, so the rotator takes the stored output at issue while we form each source's
// look-ahead sum on the next symbol's pair. After selection the destination gets its
// winner's taps after one LMS step and its next output from the look-ahead sum (see
// fm_ffe_update). Mode 2 keeps one filter per context (fm_ffe_shared), and in bypass the
// step's sample passes through unchanged. A two-antenna context splits the taps into one
// filter per antenna, each half with its own regressor, output and error.
module fm_ffe
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  fm_issue_t                           issue,
    input  fm_sel_t                             sel,
    input  fm_cy_t      [          GMaxAll-1:0] sel_eps,
    input  fm_cy_t      [          GMaxAll-1:0] sel_eps1,
    output fm_sample_t  [          GMaxAll-1:0] rot_in,
    output fm_sample_t  [          GMaxAll-1:0] rot_in1,
    output fm_sample_t  [          BehindW-1:0] tim_behind,
    output fm_sample_t  [          BehindW-1:0] tim_behind1,
    output fm_ff_taps_t                         final_ff_taps,
    input  logic                                est_sat_valid,
    input  logic        [             CtxW-1:0] est_sat_ctx,
    input  logic        [$clog2(GMaxAll+1)-1:0] est_sat_count,
    output logic                                sat_valid,
    output logic        [             CtxW-1:0] sat_ctx,
    output logic        [$clog2(GMaxAll+1)-1:0] sat_count
);

  localparam int unsigned Taps = int'(CFG.ff_taps);
  localparam int unsigned HalfTaps = Taps / 2;
  localparam int unsigned Hist = Taps + 4;
  localparam int unsigned Hist1 = HalfTaps + 2;  // antenna 1's first history sample
  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned CtxIdW = $clog2(Contexts);
  localparam int unsigned Slots = int'(CFG.ff_slots);
  localparam int unsigned SlotAddrW = $clog2(2 * Slots);
  localparam int unsigned BlockW = $clog2(Slots / FfBlock);
  localparam int unsigned LookW = TapW + SampleW + 1 + $clog2(Taps);
  localparam int unsigned LagW = 2 * SampleW + 1 + $clog2(Taps);
  localparam int unsigned LenW = 5;
  localparam int unsigned SatW = $clog2(GMaxAll + 1);
  localparam int unsigned EstSatDelay = 3;
  localparam int unsigned BufStage = 6;

  typedef fm_tap_t [Taps-1:0] taps_t;
  typedef fm_sample_t [Taps-1:0] window_t;
  typedef fm_sample_t [Hist-1:0] history_t;

  typedef struct packed {
    taps_t      taps;
    fm_sample_t z;
    fm_sample_t z1;
  } slot_t;

  // Source state kept for the select stage
  typedef struct packed {
    taps_t                 taps;
    logic [1:0][LookW-1:0] look;
    logic [1:0][LagW-1:0]  lag;
    logic [1:0][LookW-1:0] look1;
    logic [1:0][LagW-1:0]  lag1;
  } source_t;

  function automatic fm_cfg_t one_column(input fm_cfg_t cfg);
    fm_cfg_t result;
    result = cfg;
    result.g_max = 4'd1;
    return result;
  endfunction

  localparam fm_cfg_t BufCfg = one_column(CFG);

  // Tap i within the context's length, counted in its antenna's half with two antennas
  function automatic logic in_filter(input int i, input logic [4:0] len, input logic two);
    if (two && i >= HalfTaps) return 5'(i - HalfTaps) < len;
    return 5'(i) < len;
  endfunction

  // Issue stage
  logic                     slot_wr_en;
  logic     [SlotAddrW-1:0] slot_wr_addr;
  slot_t                    slot_wr_data;
  logic                     filter_on;
  logic                     history_on;
  logic                     mode1;
  logic                     slot_rd_en;
  logic     [SlotAddrW-1:0] slot_rd_addr;
  slot_t                    slot_rd_data;
  logic                     hist_rd_en;
  history_t                 hist_rd_data;

  assign filter_on = issue.valid && issue.cfg.ff_mode != FfBypass;
  assign history_on = filter_on || (issue.valid && issue.cfg.tim_on);
  assign mode1 = issue.valid && issue.cfg.ff_mode == FfSurvivor;
  assign slot_rd_en = mode1 && issue.src[0].valid && issue.step != StepInit;
  assign slot_rd_addr = {
    issue.bank, issue.cfg.ff_base[BlockW-1:0], issue.src[0].state[FfBlockW-1:0]
  };
  assign hist_rd_en = history_on && issue.step_first && issue.step != StepInit &&
      issue.step != StepFinal;

  fm_ram_1r1w #(
      .Depth (2 * Slots),
      .data_t(slot_t)
  ) u_slots (
      .clk    (clk),
      .rd_en  (slot_rd_en),
      .rd_addr(slot_rd_addr),
      .rd_data(slot_rd_data),
      .wr_en  (slot_wr_en),
      .wr_addr(slot_wr_addr),
      .wr_data(slot_wr_data)
  );

  // Sample history, newest first. The select side reads its own copy. A two-antenna context
  // keeps antenna 0 in the first Hist1 samples and antenna 1 in the rest.
  logic                  hist_wr_en;
  logic     [CtxIdW-1:0] hist_wr_ctx;
  history_t              hist_wr_data;
  logic                  sel_hist_rd_en;
  history_t              sel_hist_rd_data;

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(history_t)
  ) u_history (
      .clk    (clk),
      .rd_en  (hist_rd_en),
      .rd_addr(issue.ctx[CtxIdW-1:0]),
      .rd_data(hist_rd_data),
      .wr_en  (hist_wr_en),
      .wr_addr(hist_wr_ctx),
      .wr_data(hist_wr_data)
  );

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(history_t)
  ) u_history_sel (
      .clk    (clk),
      .rd_en  (sel_hist_rd_en),
      .rd_addr(sel.ctx[CtxIdW-1:0]),
      .rd_data(sel_hist_rd_data),
      .wr_en  (hist_wr_en),
      .wr_addr(hist_wr_ctx),
      .wr_data(hist_wr_data)
  );

  // Read stage
  typedef struct packed {
    fm_ff_e            mode;
    logic              timing;
    fm_step_e          step;
    logic              two;
    logic              step_first;
    logic              step_last;
    logic              src0;
    logic [CtxIdW-1:0] ctx;
    logic [LenW-1:0]   len;
    logic [GainW-1:0]  alpha;
  } meta_t;

  logic       valid1_q;
  meta_t      meta1_q;
  fm_pair_t   ahead1_q;
  fm_sample_t sample1_q;
  fm_pair_t   ant1_ahead1_q;
  fm_sample_t ant1_sample1_q;
  taps_t      start1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= issue.valid;
    end
  end

  always_ff @(posedge clk) begin
    meta1_q.mode <= issue.cfg.ff_mode;
    meta1_q.timing <= issue.cfg.tim_on;
    meta1_q.step <= issue.step;
    meta1_q.two <= issue.cfg.two_antennas;
    meta1_q.step_first <= issue.step_first;
    meta1_q.step_last <= issue.step_last;
    meta1_q.src0 <= issue.src[0].valid;
    meta1_q.ctx <= issue.ctx[CtxIdW-1:0];
    meta1_q.len <= issue.cfg.ff_len;
    meta1_q.alpha <= issue.cfg.ff_mu;
    ahead1_q <= issue.ahead;
    sample1_q <= issue.sample;
    ant1_ahead1_q <= issue.cfg.two_antennas ? issue.ant1_ahead : '0;
    ant1_sample1_q <= issue.cfg.two_antennas ? issue.ant1_sample : '0;
    if (filter_on && issue.step == StepInit) begin
      for (int i = 0; i < Taps; i++) begin
        start1_q[i] <= in_filter(i, issue.cfg.ff_len, issue.cfg.two_antennas) ?
            issue.init.ff_taps[i] : '0;
      end
    end
  end

  logic    init1;
  logic    symbol1;
  history_t hist1;
  history_t hist_hold_q;
  logic    filter1;
  window_t x_next1;
  window_t x_now1;
  window_t x_prev1;

  assign init1 = meta1_q.step == StepInit;
  assign symbol1 = meta1_q.step == StepTrain || meta1_q.step == StepData ||
      meta1_q.step == StepTail;
  assign filter1 = valid1_q && meta1_q.mode != FfBypass;

  // The history is read at the first issue cycle and held for the rest of the step, because
  // the write of the step's new history lands before its last issue cycle.
  assign hist1 = meta1_q.step_first ? hist_rd_data : hist_hold_q;

  always_ff @(posedge clk) begin
    hist_hold_q <= hist1;
  end

  // Regressors of this symbol, the next and the one before, cut to the context's length.
  // Antenna 1's half reads its history two places further on.
  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      fm_sample_t next_sample;
      fm_sample_t now_sample;
      fm_sample_t prev_sample;
      logic       used;
      used = in_filter(i, meta1_q.len, meta1_q.two);
      if (i == 0) begin
        next_sample = ahead1_q.odd;
      end else if (i == 1) begin
        next_sample = ahead1_q.even;
      end else begin
        next_sample = init1 ? '0 : hist1[i-2];
      end
      now_sample  = hist1[i];
      prev_sample = hist1[i+2];
      if (meta1_q.two && i >= HalfTaps) begin
        if (i == HalfTaps) begin
          next_sample = ant1_ahead1_q.odd;
        end else if (i == HalfTaps + 1) begin
          next_sample = ant1_ahead1_q.even;
        end else begin
          next_sample = init1 ? '0 : hist1[i];
        end
        now_sample  = hist1[i+2];
        prev_sample = hist1[i+4];
      end
      x_next1[i] = used ? next_sample : '0;
      x_now1[i]  = (used && !init1) ? now_sample : '0;
      x_prev1[i] = (used && !init1) ? prev_sample : '0;
    end
  end

  // History write once per step, from the first issue cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_wr_en <= 1'b0;
    end else begin
      hist_wr_en <= (filter1 || (valid1_q && meta1_q.timing)) && meta1_q.step_first &&
          (init1 || symbol1);
    end
  end

  // Samples behind the next pair for the timing epoch, s(2j + 1) first
  always_ff @(posedge clk) begin
    for (int i = 0; i < BehindW; i++) begin
      tim_behind[i]  <= init1 ? '0 : hist1[i];
      tim_behind1[i] <= (init1 || !meta1_q.two) ? '0 : hist1[Hist1+i];
    end
  end

  always_ff @(posedge clk) begin
    hist_wr_ctx <= meta1_q.ctx;
    hist_wr_data[0] <= ahead1_q.odd;
    hist_wr_data[1] <= ahead1_q.even;
    for (int i = 2; i < Hist; i++) begin
      hist_wr_data[i] <= init1 ? '0 : hist1[i-2];
    end
    if (meta1_q.two) begin
      hist_wr_data[Hist1]   <= ant1_ahead1_q.odd;
      hist_wr_data[Hist1+1] <= ant1_ahead1_q.even;
    end
  end

  // Shared filter
  fm_tap_t    [Taps-1:0] rec_taps;
  fm_sample_t            rec_z;
  fm_sample_t            rec_z1;
  logic                  shared_sat_valid;
  logic       [CtxW-1:0] shared_sat_ctx;
  logic       [     1:0] shared_sat_count;

  fm_ffe_shared #(
      .CFG(CFG)
  ) u_shared (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .rec_taps (rec_taps),
      .rec_z    (rec_z),
      .rec_z1   (rec_z1),
      .run      (valid1_q && meta1_q.mode == FfShared && meta1_q.step_last && (init1 || symbol1)),
      .run_init (init1),
      .run_two  (meta1_q.two),
      .run_ctx  (meta1_q.ctx),
      .run_alpha(meta1_q.alpha),
      .run_start(start1_q),
      .x_prev   (x_prev1),
      .x_next   (x_next1),
      .sel      (sel),
      .sel_eps  (sel_eps),
      .sel_eps1 (sel_eps1),
      .sat_valid(shared_sat_valid),
      .sat_ctx  (shared_sat_ctx),
      .sat_count(shared_sat_count)
  );

  // Rotator input: the sample in bypass, the stored output otherwise
  fm_sample_t [GMaxAll-1:0] rot2_q;
  fm_sample_t [GMaxAll-1:0] rot3_q;
  fm_sample_t [GMaxAll-1:0] rot1_2_q;
  fm_sample_t [GMaxAll-1:0] rot1_3_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < GMaxAll; c++) begin
      if (!filter1) begin
        rot2_q[c]   <= sample1_q;
        rot1_2_q[c] <= ant1_sample1_q;
      end else if (meta1_q.mode == FfShared) begin
        rot2_q[c]   <= rec_z;
        rot1_2_q[c] <= meta1_q.two ? rec_z1 : '0;
      end else begin
        rot2_q[c]   <= (c == 0) ? slot_rd_data.z : '0;
        rot1_2_q[c] <= (c == 0 && meta1_q.two) ? slot_rd_data.z1 : '0;
      end
    end
    rot3_q   <= rot2_q;
    rot1_3_q <= rot1_2_q;
  end

  assign rot_in  = rot3_q;
  assign rot_in1 = rot1_3_q;

  // Filter of a FINAL cycle
  fm_ff_taps_t final_pick;
  fm_ff_taps_t [StFinal-2:0] final_q;

  always_comb begin
    final_pick = '0;
    for (int i = 0; i < Taps; i++) begin
      if (meta1_q.mode == FfSurvivor) begin
        final_pick[i] = slot_rd_data.taps[i];
      end else if (meta1_q.mode == FfShared) begin
        final_pick[i] = rec_taps[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    final_q[0] <= (valid1_q && meta1_q.step == StepFinal) ? final_pick : '0;
    for (int s = 1; s < StFinal - 1; s++) begin
      final_q[s] <= final_q[s-1];
    end
  end

  assign final_ff_taps = final_q[StFinal-2];

  // Look-ahead sum and lag product of every mode-1 source
  taps_t   src_taps2_q;
  window_t x_next2_q;
  window_t x_now2_q;
  logic    two2_q;

  always_ff @(posedge clk) begin
    src_taps2_q <= init1 ? start1_q : slot_rd_data.taps;
    x_next2_q   <= x_next1;
    x_now2_q    <= x_now1;
    two2_q      <= meta1_q.two;
  end

  logic [1:0][LookW-1:0] look6;
  logic [1:0][ LagW-1:0] lag6;
  logic [1:0][LookW-1:0] look1_6;
  logic [1:0][ LagW-1:0] lag1_6;

  fm_ffe_dot #(
      .Taps(Taps),
      .AW  (TapW),
      .BW  (SampleW),
      .Conj(1'b0)
  ) u_look (
      .clk  (clk),
      .a    (src_taps2_q),
      .b    (x_next2_q),
      .split(two2_q),
      .sum  (look6),
      .sum1 (look1_6)
  );

  fm_ffe_dot #(
      .Taps(Taps),
      .AW  (SampleW),
      .BW  (SampleW),
      .Conj(1'b1)
  ) u_lag (
      .clk  (clk),
      .a    (x_next2_q),
      .b    (x_now2_q),
      .split(two2_q),
      .sum  (lag6),
      .sum1 (lag1_6)
  );

  taps_t src_taps_q[BufStage-2];

  always_ff @(posedge clk) begin
    src_taps_q[0] <= src_taps2_q;
    for (int s = 1; s < BufStage - 2; s++) begin
      src_taps_q[s] <= src_taps_q[s-1];
    end
  end

  // Copy on select, mode-1 steps only
  fm_issue_t buf_issue;
  fm_sel_t buf_sel;
  source_t [GMaxAll-1:0] buf_src;
  source_t [GMaxAll-1:0] buf_win;

  always_comb begin
    buf_issue = issue;
    buf_issue.valid = mode1;
    buf_sel = sel;
    buf_sel.valid = sel.valid && sel.cfg.ff_mode == FfSurvivor;
    buf_src = '0;
    buf_src[0].taps = src_taps_q[BufStage-3];
    buf_src[0].look = look6;
    buf_src[0].lag = lag6;
    buf_src[0].look1 = look1_6;
    buf_src[0].lag1 = lag1_6;
  end

  fm_survivor_buf #(
      .CFG       (BufCfg),
      .state_t   (source_t),
      .InStage   (BufStage),
      .RamBuffers(1'b1)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (buf_issue),
      .src_state(buf_src),
      .sel      (buf_sel),
      .win_state(buf_win)
  );

  // Update and write back
  window_t            x_sel;
  logic               update_sat_valid;
  logic    [CtxW-1:0] update_sat_ctx;
  logic    [     1:0] update_sat_count;

  logic               sel_two1_q;

  assign sel_hist_rd_en = sel.valid && sel.step != StepFinal && sel.step != StepInit &&
      sel.cfg.ff_mode == FfSurvivor;

  always_ff @(posedge clk) begin
    sel_two1_q <= sel.cfg.two_antennas;
  end

  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      x_sel[i] = (sel_two1_q && i >= HalfTaps) ? sel_hist_rd_data[i+4] : sel_hist_rd_data[i+2];
    end
  end

  fm_ffe_update #(
      .CFG(CFG)
  ) u_update (
      .clk      (clk),
      .rst_n    (rst_n),
      .sel      (sel),
      .win_taps (buf_win[0].taps),
      .win_look (buf_win[0].look),
      .win_lag  (buf_win[0].lag),
      .win_look1(buf_win[0].look1),
      .win_lag1 (buf_win[0].lag1),
      .x_now    (x_sel),
      .eps      (sel_eps[0]),
      .eps1     (sel_eps1[0]),
      .wr_en    (slot_wr_en),
      .wr_addr  (slot_wr_addr),
      .wr_taps  (slot_wr_data.taps),
      .wr_z     (slot_wr_data.z),
      .wr_z1    (slot_wr_data.z1),
      .sat_valid(update_sat_valid),
      .sat_ctx  (update_sat_ctx),
      .sat_count(update_sat_count)
  );

  // Saturation events: the estimator's are delayed to meet ours from the same select cycle
  logic [EstSatDelay-1:0]           est_valid_q;
  logic [EstSatDelay-1:0][CtxW-1:0] est_ctx_q;
  logic [EstSatDelay-1:0][SatW-1:0] est_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_q <= '0;
      est_count_q <= '0;
    end else begin
      est_valid_q <= {est_valid_q[EstSatDelay-2:0], est_sat_valid};
      est_count_q <= {est_count_q[EstSatDelay-2:0], est_sat_valid ? est_sat_count : SatW'(0)};
    end
  end

  always_ff @(posedge clk) begin
    est_ctx_q <= {est_ctx_q[EstSatDelay-2:0], est_sat_ctx};
  end

  always_comb begin
    sat_valid = est_valid_q[EstSatDelay-1] || update_sat_valid || shared_sat_valid;
    sat_count = est_count_q[EstSatDelay-1] + (update_sat_valid ? SatW'(update_sat_count) : '0) +
        (shared_sat_valid ? SatW'(shared_sat_count) : '0);
    if (est_valid_q[EstSatDelay-1]) begin
      sat_ctx = est_ctx_q[EstSatDelay-1];
    end else if (update_sat_valid) begin
      sat_ctx = update_sat_ctx;
    end else begin
      sat_ctx = shared_sat_ctx;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{meta1_q.src0, buf_win[GMaxAll-1:1], sel_hist_rd_data[1:0]};

  // Assertions
`ifndef SYNTHESIS
  // Events that meet come from one select cycle, so they belong to one context.
  a_sat_update_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_valid_q[EstSatDelay-1] && update_sat_valid |-> est_ctx_q[EstSatDelay-1] == update_sat_ctx);

  a_sat_shared_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_valid_q[EstSatDelay-1] && shared_sat_valid |-> est_ctx_q[EstSatDelay-1] == shared_sat_ctx);

  a_sat_modes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(update_sat_valid && shared_sat_valid));

  for (genvar c = 1; c < GMaxAll; c++) begin : g_one_source
    a_mode1_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) mode1 |-> !issue.src[c].valid);
  end

  a_slot_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) slot_wr_en |-> !$isunknown(slot_wr_addr));

  a_no_bank_race :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_rd_en && slot_wr_en |-> slot_rd_addr != slot_wr_addr);

  // A one-antenna context gives antenna 1's ports nothing, whatever its inputs hold
  a_one_antenna_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid1_q && !meta1_q.two |=> rot1_2_q == '0 && tim_behind1 == '0);

  a_history_known :
  assert property (@(posedge clk) disable iff (!rst_n) hist_wr_en |-> !$isunknown(hist_wr_data));
`endif

endmodule
