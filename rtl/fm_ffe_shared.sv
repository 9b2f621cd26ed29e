// Shared decision-directed front filter, one per context (mode 2)
//
// Every issue cycle of a mode-2 step reads the context's record, whose output z_j goes to
// every column. The step's last issue cycle starts the update: the taps take one LMS step
// with the best survivor's filter-frame error of two steps back, and the new taps give the
// output of the next symbol. The best survivor is found by the same order as the ACS, from
// the select lanes and the errors that fm_phase returns two cycles after them. A two-antenna
// context keeps antenna 1's filter in the upper half of the taps with its own output, and
// steps it with antenna 1's error of the same best survivor.
module fm_ffe_shared
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Taps = int'(CFG.ff_taps),
    localparam int unsigned HalfTaps = Taps / 2,
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxIdW = $clog2(Contexts)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  fm_issue_t                issue,
    output fm_tap_t    [   Taps-1:0] rec_taps,
    output fm_sample_t               rec_z,
    output fm_sample_t               rec_z1,
    input  logic                     run,
    input  logic                     run_init,
    input  logic                     run_two,
    input  logic       [ CtxIdW-1:0] run_ctx,
    input  logic       [  GainW-1:0] run_alpha,
    input  fm_tap_t    [   Taps-1:0] run_start,
    input  fm_sample_t [   Taps-1:0] x_prev,
    input  fm_sample_t [   Taps-1:0] x_next,
    input  fm_sel_t                  sel,
    input  fm_cy_t     [GMaxAll-1:0] sel_eps,
    input  fm_cy_t     [GMaxAll-1:0] sel_eps1,
    output logic                     sat_valid,
    output logic       [   CtxW-1:0] sat_ctx,
    output logic       [        1:0] sat_count
);

  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned StepW = GainW + 1 + YW;
  localparam int unsigned TapProdW = StepW + SampleW;
  localparam int unsigned TapSumW = TapProdW + 1;
  localparam int unsigned ShiftW = TapSumW - 16;
  localparam int unsigned TapShift = 16;
  localparam int unsigned LookW = TapW + SampleW + 1 + $clog2(Taps);
  localparam int unsigned OutShift = FfTapFrac;
  localparam int unsigned DotDelay = 4;
  localparam int unsigned SatDelay = StWriteFf - StSel;  // the event register adds one

  typedef logic signed [StepW-1:0] step_t;
  typedef logic signed [TapProdW-1:0] tap_prod_t;
  typedef logic signed [TapSumW-1:0] tap_sum_t;
  typedef logic signed [ShiftW-1:0] shift_t;

  typedef struct packed {
    fm_tap_t [Taps-1:0] taps;
    fm_sample_t         z;
    fm_sample_t         z1;
  } record_t;

  typedef struct packed {
    logic              present;
    logic              valid;
    logic [MetW-1:0]   metric;
    logic [StateW-1:0] state;
  } key_t;

  typedef struct packed {
    fm_cy_t eps;
    fm_cy_t eps1;
  } errors_t;

  typedef struct packed {
    key_t    key;
    errors_t eps;
  } best_t;

  function automatic logic best_before(input key_t first, input key_t second);
    logic [MetW-1:0] difference;
    difference = first.metric - second.metric;
    if (!first.present) return 1'b0;
    if (!second.present) return 1'b1;
    if (first.valid != second.valid) return first.valid;
    if (first.valid && first.metric != second.metric) return difference[MetW-1];
    return first.state < second.state;
  endfunction

  function automatic best_t best_merge(input best_t first, input best_t second);
    return best_before(second.key, first.key) ? second : first;
  endfunction

  function automatic logic signed [TapW-1:0] sat_tap(input logic signed [ShiftW:0] value,
                                                     output logic hit);
    logic signed [ShiftW:0] high;
    logic signed [ShiftW:0] low;
    high = (ShiftW + 1)'(2 ** (TapW - 1) - 1);
    low  = -high - 1;
    hit  = 1'b1;
    if (value > high) return TapW'(high);
    if (value < low) return TapW'(low);
    hit = 1'b0;
    return TapW'(value);
  endfunction

  function automatic logic signed [SampleW-1:0] sat_out(input logic signed [LookW:0] value,
                                                        output logic hit);
    logic signed [LookW:0] high;
    logic signed [LookW:0] low;
    logic signed [LookW:0] shifted;
    shifted = value >>> OutShift;
    high = (LookW + 1)'(2 ** (SampleW - 1) - 1);
    low = -high - 1;
    hit = 1'b1;
    if (shifted > high) return SampleW'(high);
    if (shifted < low) return SampleW'(low);
    hit = 1'b0;
    return SampleW'(shifted);
  endfunction

  // Record and best-error memories
  logic                   mode2_issue;
  logic                   rec_rd_en;
  record_t                rec_rd_data;
  logic                   rec_wr_en;
  logic    [  CtxIdW-1:0] rec_wr_ctx;
  record_t                rec_wr_data;
  logic                   eps_rd_en;
  errors_t                eps_rd_data;
  logic                   eps_wr_en;
  logic    [  CtxIdW-1:0] eps_wr_ctx;
  errors_t                eps_wr_data;
  logic    [Contexts-1:0] eps_valid_q;

  assign mode2_issue = issue.valid && issue.cfg.ff_mode == FfShared;
  assign rec_rd_en = mode2_issue && issue.step != StepInit;
  assign eps_rd_en = mode2_issue && issue.step_last && issue.step != StepInit &&
      issue.step != StepFinal;

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(record_t)
  ) u_record (
      .clk    (clk),
      .rd_en  (rec_rd_en),
      .rd_addr(issue.ctx[CtxIdW-1:0]),
      .rd_data(rec_rd_data),
      .wr_en  (rec_wr_en),
      .wr_addr(rec_wr_ctx),
      .wr_data(rec_wr_data)
  );

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(errors_t)
  ) u_best_error (
      .clk    (clk),
      .rd_en  (eps_rd_en),
      .rd_addr(issue.ctx[CtxIdW-1:0]),
      .rd_data(eps_rd_data),
      .wr_en  (eps_wr_en),
      .wr_addr(eps_wr_ctx),
      .wr_data(eps_wr_data)
  );

  assign rec_taps = rec_rd_data.taps;
  assign rec_z = rec_rd_data.z;
  assign rec_z1 = rec_rd_data.z1;

  // Update: taps, error and regressors of the step
  logic                    valid2_q;
  logic       [CtxIdW-1:0] ctx2_q;
  logic       [ GainW-1:0] alpha2_q;
  logic                    two2_q;
  fm_cy_t                  eps2_q;
  fm_cy_t                  eps_high2_q;
  fm_tap_t    [  Taps-1:0] taps2_q;
  fm_sample_t [  Taps-1:0] prev2_q;
  fm_sample_t [  Taps-1:0] next2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= run;
    end
  end

  always_ff @(posedge clk) begin
    if (run) begin
      ctx2_q <= run_ctx;
      alpha2_q <= run_init ? '0 : run_alpha;
      two2_q <= run_two;
      eps2_q <= (run_init || !eps_valid_q[run_ctx]) ? '0 : eps_rd_data.eps;
      // the upper half of the taps is antenna 1's filter in a two-antenna context
      eps_high2_q <= (run_init || !eps_valid_q[run_ctx]) ? '0 :
          run_two ? eps_rd_data.eps1 : eps_rd_data.eps;
      taps2_q <= run_init ? run_start : rec_rd_data.taps;
      prev2_q <= x_prev;
      next2_q <= x_next;
    end
  end

  // α·ε
  logic                    valid3_q;
  logic       [CtxIdW-1:0] ctx3_q;
  step_t                   step_re3_q;
  step_t                   step_im3_q;
  step_t                   step_high_re3_q;
  step_t                   step_high_im3_q;
  logic                    two3_q;
  fm_tap_t    [  Taps-1:0] taps3_q;
  fm_sample_t [  Taps-1:0] prev3_q;
  fm_sample_t [  Taps-1:0] next3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2_q) begin
      ctx3_q <= ctx2_q;
      step_re3_q <= step_t'($signed({1'b0, alpha2_q})) * step_t'(eps2_q.re);
      step_im3_q <= step_t'($signed({1'b0, alpha2_q})) * step_t'(eps2_q.im);
      step_high_re3_q <= step_t'($signed({1'b0, alpha2_q})) * step_t'(eps_high2_q.re);
      step_high_im3_q <= step_t'($signed({1'b0, alpha2_q})) * step_t'(eps_high2_q.im);
      two3_q <= two2_q;
      taps3_q <= taps2_q;
      prev3_q <= prev2_q;
      next3_q <= next2_q;
    end
  end

  // Products with conj(x_(j-1)[i])
  logic                    valid4_q;
  logic       [CtxIdW-1:0] ctx4_q;
  tap_prod_t  [  Taps-1:0] rr4_q;
  tap_prod_t  [  Taps-1:0] ii4_q;
  tap_prod_t  [  Taps-1:0] ir4_q;
  tap_prod_t  [  Taps-1:0] ri4_q;
  logic                    two4_q;
  fm_tap_t    [  Taps-1:0] taps4_q;
  fm_sample_t [  Taps-1:0] next4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid3_q) begin
      ctx4_q <= ctx3_q;
      for (int i = 0; i < Taps; i++) begin
        step_t re;
        step_t im;
        re = (i >= HalfTaps) ? step_high_re3_q : step_re3_q;
        im = (i >= HalfTaps) ? step_high_im3_q : step_im3_q;
        rr4_q[i] <= tap_prod_t'(re) * tap_prod_t'(prev3_q[i].re);
        ii4_q[i] <= tap_prod_t'(im) * tap_prod_t'(prev3_q[i].im);
        ir4_q[i] <= tap_prod_t'(im) * tap_prod_t'(prev3_q[i].re);
        ri4_q[i] <= tap_prod_t'(re) * tap_prod_t'(prev3_q[i].im);
      end
      two4_q  <= two3_q;
      taps4_q <= taps3_q;
      next4_q <= next3_q;
    end
  end

  // Rounded steps
  logic                    valid5_q;
  logic       [CtxIdW-1:0] ctx5_q;
  shift_t     [  Taps-1:0] step_re5_q;
  shift_t     [  Taps-1:0] step_im5_q;
  logic                    two5_q;
  fm_tap_t    [  Taps-1:0] taps5_q;
  fm_sample_t [  Taps-1:0] next5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid4_q) begin
      ctx5_q <= ctx4_q;
      for (int i = 0; i < Taps; i++) begin
        tap_sum_t sum_re;
        tap_sum_t sum_im;
        sum_re = tap_sum_t'(rr4_q[i]) + tap_sum_t'(ii4_q[i]) + (tap_sum_t'(1) <<< (TapShift - 1));
        sum_im = tap_sum_t'(ir4_q[i]) - tap_sum_t'(ri4_q[i]) + (tap_sum_t'(1) <<< (TapShift - 1));
        step_re5_q[i] <= shift_t'(sum_re >>> TapShift);
        step_im5_q[i] <= shift_t'(sum_im >>> TapShift);
      end
      two5_q  <= two4_q;
      taps5_q <= taps4_q;
      next5_q <= next4_q;
    end
  end

  // New taps
  logic                    valid6_q;
  logic       [CtxIdW-1:0] ctx6_q;
  fm_tap_t    [  Taps-1:0] taps6_q;
  fm_sample_t [  Taps-1:0] next6_q;
  logic                    two6_q;
  logic                    tap_sat6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid6_q   <= 1'b0;
      tap_sat6_q <= 1'b0;
    end else begin
      valid6_q <= valid5_q;
      if (valid5_q) begin
        logic any_hit;
        any_hit = 1'b0;
        for (int i = 0; i < Taps; i++) begin
          logic hit_re;
          logic hit_im;
          taps6_q[i].re <= sat_tap(
              (ShiftW + 1)'(taps5_q[i].re) - (ShiftW + 1)'(step_re5_q[i]), hit_re
          );
          taps6_q[i].im <= sat_tap(
              (ShiftW + 1)'(taps5_q[i].im) - (ShiftW + 1)'(step_im5_q[i]), hit_im
          );
          any_hit = any_hit || hit_re || hit_im;
        end
        tap_sat6_q <= any_hit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid5_q) begin
      ctx6_q  <= ctx5_q;
      next6_q <= next5_q;
      two6_q  <= two5_q;
    end
  end

  // Output of the next symbol from the new taps
  logic [1:0][LookW-1:0] look;
  logic [1:0][LookW-1:0] look1;

  fm_ffe_dot #(
      .Taps(Taps),
      .AW  (TapW),
      .BW  (SampleW),
      .Conj(1'b0)
  ) u_dot (
      .clk  (clk),
      .a    (taps6_q),
      .b    (next6_q),
      .split(two6_q),
      .sum  (look),
      .sum1 (look1)
  );

  logic    [DotDelay-1:0]             dot_valid_q;
  logic    [DotDelay-1:0][CtxIdW-1:0] dot_ctx_q;
  logic    [DotDelay-1:0]             dot_sat_q;
  fm_tap_t [DotDelay-1:0][  Taps-1:0] dot_taps_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_valid_q <= '0;
    end else begin
      dot_valid_q <= {dot_valid_q[DotDelay-2:0], valid6_q};
    end
  end

  always_ff @(posedge clk) begin
    dot_ctx_q  <= {dot_ctx_q[DotDelay-2:0], ctx6_q};
    dot_sat_q  <= {dot_sat_q[DotDelay-2:0], tap_sat6_q};
    dot_taps_q <= {dot_taps_q[DotDelay-2:0], taps6_q};
  end

  // Rounded output and the record write
  fm_sample_t            z_next;
  logic                  z_hit_re;
  logic                  z_hit_im;
  fm_sample_t            z1_next;
  logic                  z1_hit_re;
  logic                  z1_hit_im;
  logic signed [LookW:0] look_re_half;
  logic signed [LookW:0] look_im_half;
  logic signed [LookW:0] look1_re_half;
  logic signed [LookW:0] look1_im_half;

  assign look_re_half  = (LookW + 1)'($signed(look[0])) + (LookW + 1)'(2 ** (OutShift - 1));
  assign look_im_half  = (LookW + 1)'($signed(look[1])) + (LookW + 1)'(2 ** (OutShift - 1));
  assign look1_re_half = (LookW + 1)'($signed(look1[0])) + (LookW + 1)'(2 ** (OutShift - 1));
  assign look1_im_half = (LookW + 1)'($signed(look1[1])) + (LookW + 1)'(2 ** (OutShift - 1));

  always_comb begin
    z_next.re  = sat_out(look_re_half, z_hit_re);
    z_next.im  = sat_out(look_im_half, z_hit_im);
    z1_next.re = sat_out(look1_re_half, z1_hit_re);
    z1_next.im = sat_out(look1_im_half, z1_hit_im);
  end

  logic [1:0] step_sat;

  assign step_sat = 2'(dot_sat_q[DotDelay-1]) + 2'(z_hit_re || z_hit_im || z1_hit_re || z1_hit_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_wr_en <= 1'b0;
    end else begin
      rec_wr_en <= dot_valid_q[DotDelay-1];
    end
  end

  always_ff @(posedge clk) begin
    if (dot_valid_q[DotDelay-1]) begin
      rec_wr_ctx <= dot_ctx_q[DotDelay-1];
      rec_wr_data.taps <= dot_taps_q[DotDelay-1];
      rec_wr_data.z <= z_next;
      rec_wr_data.z1 <= z1_next;
    end
  end

  // Best survivor of each mode-2 step, from the select lanes and their errors
  typedef struct packed {
    logic              valid;
    logic              sv;
    logic [MetW-1:0]   metric;
    logic [StateW-1:0] state;
  } lane_t;

  typedef struct packed {
    logic            valid;
    logic            last;
    logic            symbol;
    logic [CtxW-1:0] ctx;
  } select_ctl_t;

  select_ctl_t select_ctl;
  localparam int unsigned EpsDelay = StEps - StSel;

  select_ctl_t [EpsDelay-1:0]              select_ctl_q;
  lane_t       [EpsDelay-1:0][Columns-1:0] lane_q;

  always_comb begin
    select_ctl.valid = sel.valid && sel.step != StepFinal && sel.cfg.ff_mode == FfShared;
    select_ctl.last = sel.step_last;
    select_ctl.symbol = sel.step != StepInit;
    select_ctl.ctx = sel.ctx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_ctl_q <= '0;
    end else begin
      select_ctl_q <= {select_ctl_q[EpsDelay-2:0], select_ctl};
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Columns; c++) begin
      lane_q[0][c].valid <= sel.lane[c].valid;
      lane_q[0][c].sv <= sel.lane[c].sv;
      lane_q[0][c].metric <= sel.lane[c].metric;
      lane_q[0][c].state <= sel.lane[c].state;
    end
    for (int s = 1; s < EpsDelay; s++) begin
      lane_q[s] <= lane_q[s-1];
    end
  end

  // Two halves of the lanes, then the merge with the running best
  localparam int unsigned Half = (Columns > 1) ? Columns / 2 : 1;

  best_t       low_best;
  best_t       high_best;
  best_t       low_q;
  best_t       high_q;
  select_ctl_t merge_ctl_q;

  always_comb begin
    low_best  = '0;
    high_best = '0;
    for (int c = 0; c < Columns; c++) begin
      best_t lane;
      lane.key.present = select_ctl_q[EpsDelay-1].valid && lane_q[EpsDelay-1][c].valid;
      lane.key.valid = lane_q[EpsDelay-1][c].sv;
      lane.key.metric = lane_q[EpsDelay-1][c].metric;
      lane.key.state = lane_q[EpsDelay-1][c].state;
      lane.eps.eps = sel_eps[c];
      lane.eps.eps1 = sel_eps1[c];
      if (c < Half || Columns == 1) begin
        low_best = best_merge(low_best, lane);
      end else begin
        high_best = best_merge(high_best, lane);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_ctl_q <= '0;
    end else begin
      merge_ctl_q <= select_ctl_q[EpsDelay-1];
    end
  end

  always_ff @(posedge clk) begin
    low_q  <= low_best;
    high_q <= high_best;
  end

  best_t running_q;
  best_t running_next;

  assign running_next = best_merge(running_q, best_merge(low_q, high_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
    end else if (merge_ctl_q.valid) begin
      running_q <= merge_ctl_q.last ? '0 : running_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eps_wr_en <= 1'b0;
    end else begin
      eps_wr_en <= merge_ctl_q.valid && merge_ctl_q.last && merge_ctl_q.symbol;
    end
  end

  always_ff @(posedge clk) begin
    eps_wr_ctx  <= merge_ctl_q.ctx[CtxIdW-1:0];
    eps_wr_data <= running_next.eps;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eps_valid_q <= '0;
    end else begin
      if (eps_wr_en) begin
        eps_valid_q[eps_wr_ctx] <= 1'b1;
      end
      if (run && run_init) begin
        eps_valid_q[run_ctx] <= 1'b0;
      end
    end
  end

  // Saturation of a step's update, reported with the step's last select cycle
  logic        [Contexts-1:0][1:0] pending_q;
  select_ctl_t [SatDelay-1:0]      report_q;
  logic                            report_now;
  logic        [  CtxIdW-1:0]      report_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
    end else begin
      report_q <= {report_q[SatDelay-2:0], select_ctl};
    end
  end

  assign report_now = report_q[SatDelay-1].valid && report_q[SatDelay-1].last;
  assign report_ctx = report_q[SatDelay-1].ctx[CtxIdW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      sat_valid <= 1'b0;
      sat_count <= '0;
      sat_ctx   <= '0;
    end else begin
      if (report_now) begin
        pending_q[report_ctx] <= '0;
      end
      if (dot_valid_q[DotDelay-1]) begin
        pending_q[dot_ctx_q[DotDelay-1]] <= step_sat;
      end
      sat_valid <= report_now && pending_q[report_ctx] != '0;
      sat_count <= report_now ? pending_q[report_ctx] : '0;
      sat_ctx   <= CtxW'(report_ctx);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{issue, sel};

  // Assertions
`ifndef SYNTHESIS
  a_record_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr_en |-> !$isunknown(rec_wr_data));

  // The update of a step finishes before its last select cycle reports it
  a_report_after_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(report_now && dot_valid_q[DotDelay-1] && dot_ctx_q[DotDelay-1] == report_ctx));

  a_best_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) eps_wr_en |-> !$isunknown(eps_wr_data));

  a_run_on_issue :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> $past(mode2_issue));
`endif

endmodule
