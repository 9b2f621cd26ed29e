// RLS update of one select lane
//
// The winner's P and taps arrive from the butterfly buffer one cycle after the select
// cycle. We form u = P·a and aᴴPa with shift-and-add products of the symbol regressor,
// take the reciprocal of w + aᴴPa, scale u into the gain k, and finish with the rank-one
// update (P - k·ûᴴ)/w and the tap update f + e·conj(k). Antenna 1's taps take the same
// gain with antenna 1's error, which is zero in a one-antenna context. The entry itself
// waits in a small delay RAM, and every entry outside the active set, or of an INIT step,
// is written back unchanged, so the written state is always the winner's own state.
module fm_est_rls_lane
  import fm_pkg::*;
#(
    parameter int unsigned RowsW = RlsRowW + 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Select cycle
    input  logic                       sel_valid,
    input  logic                       sel_init,
    input  logic          [       2:0] sel_m_log,
    input  logic          [       2:0] sel_l,
    input  logic                       sel_ff_adapt,
    input  logic          [LabelW-1:0] sel_label,
    input  fm_cy_t                     sel_e,
    input  fm_cy_t                     sel_ant1_e,
    input  logic          [ RowsW-1:0] sel_addr,
    // One cycle later
    input  fm_rls_entry_t              win_entry,
    input  fm_tail_t                   win_tail,
    input  fm_rls_entry_t              init_entry,
    input  logic          [      47:0] w_term,
    // 1/w, 22 cycles after the select cycle
    input  logic          [      25:0] w_inv,
    // Write, 26 cycles after the select cycle
    output logic                       wr_en,
    output logic          [ RowsW-1:0] wr_addr,
    output fm_rls_entry_t              wr_entry,
    output logic                       wr_sat
);

  localparam int unsigned Last = 26;  // cycle of the write, counted from the select cycle
  localparam int unsigned LineDelay = 20;  // delay line, write at 1 and data at 22
  localparam int unsigned LineDepth = 32;
  localparam int unsigned TermW = PW + PointW;  // p times a component
  localparam int unsigned UW = TermW + 2 + 1;  // u, four complex terms
  localparam int unsigned STermW = UW + PointW;
  localparam int unsigned SW = 48;  // aᴴPa and d
  localparam int unsigned RecipW = 26;
  localparam int unsigned HalfW = RecipW / 2;  // halves of y and of 1/w
  localparam int unsigned ExpW = 6;
  localparam int unsigned KProdW = PW + RecipW + 1;
  localparam int unsigned KPartW = PW + HalfW + 1;
  localparam int unsigned RankW = 2 * PW;
  localparam int unsigned UHalfW = PW / 2;  // halves of û
  localparam int unsigned RankPartW = PW + UHalfW + 1;
  localparam int unsigned TW = RankW + 1 - 20;
  localparam int unsigned MW = TW + 1;
  localparam int unsigned MvW = MW + RecipW + 1;
  localparam int unsigned MvPartW = MW + HalfW + 1;
  localparam int unsigned EkW = YW + PW;
  localparam int unsigned GradW = EkW + 1 - 17;
  localparam int unsigned FW = GradW + 1;
  localparam int unsigned RankShift = 2 * GainFrac - PFrac;  // 20
  localparam int unsigned GradShift = YFrac + GainFrac - TapFrac;  // 17
  localparam int unsigned ScaleShift = 23;

  typedef logic signed [TermW-1:0] term_t;
  typedef logic signed [UW-1:0] u_t;
  typedef logic signed [STermW-1:0] sterm_t;
  typedef logic signed [SW-1:0] s_t;
  typedef logic signed [KProdW-1:0] kprod_t;
  typedef logic signed [KPartW-1:0] kpart_t;
  typedef logic signed [RankW:0] rank_sum_t;
  typedef logic signed [RankPartW-1:0] rank_part_t;
  typedef logic signed [TW-1:0] t_t;
  typedef logic signed [MW-1:0] m_t;
  typedef logic signed [MvW-1:0] mv_t;
  typedef logic signed [MvPartW-1:0] mv_part_t;
  typedef logic signed [EkW-1:0] ek_t;
  typedef logic signed [GradW-1:0] grad_t;
  typedef logic signed [FW-1:0] f_t;
  typedef logic signed [PW-1:0] p_t;

  localparam p_t PMax = {1'b0, {(PW - 1) {1'b1}}};
  localparam p_t PMin = {1'b1, {(PW - 1) {1'b0}}};
  localparam logic signed [TapW-1:0] TapMax = {1'b0, {(TapW - 1) {1'b1}}};
  localparam logic signed [TapW-1:0] TapMin = {1'b1, {(TapW - 1) {1'b0}}};

  // Product with a point component (0, ±8, ±17 or ±24) by shifts and adds
  function automatic sterm_t times_point(input sterm_t value, input logic signed [PointW-1:0] c);
    logic   [PointW-1:0] magnitude;
    sterm_t              sum;
    magnitude = c[PointW-1] ? PointW'(-c) : PointW'(c);
    sum = '0;
    if (magnitude[4]) sum = sum + (value <<< 4);
    if (magnitude[3]) sum = sum + (value <<< 3);
    if (magnitude[0]) sum = sum + value;
    return c[PointW-1] ? -sum : sum;
  endfunction

  // Control along the pipeline
  logic [Last:1] valid_q;
  logic [Last:1] update_q;
  logic [RlsTaps-1:0] active_q[Last:1];
  logic [RowsW-1:0] addr_q[Last:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Last-1:1], sel_valid};
    end
  end

  always_ff @(posedge clk) begin
    update_q[1] <= !sel_init;
    addr_q[1]   <= sel_addr;
    for (int i = 0; i < RlsTaps; i++) begin
      active_q[1][i] <= (3'(i) <= sel_l) && !(i == 0 && sel_ff_adapt);
    end
    for (int s = 2; s <= Last; s++) begin
      update_q[s] <= update_q[s-1];
      active_q[s] <= active_q[s-1];
      addr_q[s]   <= addr_q[s-1];
    end
  end

  // Regressor: winning symbol, then the winner's tail
  fm_point_t                   point0_q;
  logic          [        2:0] m_log_q;
  fm_cy_t                      e_q        [20:1];
  fm_cy_t                      ant1_e_q   [20:1];
  fm_point_t     [RlsTaps-1:0] regressor;
  fm_point_t     [RlsTaps-1:0] regressor_q[ 4:2];
  fm_rls_entry_t               entry;

  always_ff @(posedge clk) begin
    point0_q <= fm_point(sel_m_log, sel_label);
    m_log_q <= sel_m_log;
    e_q[1] <= sel_e;
    ant1_e_q[1] <= sel_ant1_e;
    for (int s = 2; s <= 20; s++) begin
      e_q[s] <= e_q[s-1];
      ant1_e_q[s] <= ant1_e_q[s-1];
    end
  end

  always_comb begin
    regressor = '0;
    for (int i = 0; i < RlsTaps; i++) begin
      if (active_q[1][i]) begin
        regressor[i] = (i == 0) ? point0_q : fm_point(m_log_q, win_tail[LabelW*(i-1)+:LabelW]);
      end
    end
    entry = update_q[1] ? win_entry : init_entry;
  end

  // Full P from the upper triangle. The conjugate is formed one bit wider, because a
  // clamped entry of -2^31 has no 32-bit negation.
  sterm_t full_re[RlsTaps][RlsTaps];
  sterm_t full_im[RlsTaps][RlsTaps];

  always_comb begin
    for (int i = 0; i < RlsTaps; i++) begin
      for (int j = 0; j < RlsTaps; j++) begin
        if (i == j) begin
          full_re[i][j] = sterm_t'(entry.p.diag[i]);
          full_im[i][j] = '0;
        end else if (i < j) begin
          full_re[i][j] = sterm_t'(entry.p.off[fm_rls_off(i, j)].re);
          full_im[i][j] = sterm_t'(entry.p.off[fm_rls_off(i, j)].im);
        end else begin
          full_re[i][j] = sterm_t'(entry.p.off[fm_rls_off(j, i)].re);
          full_im[i][j] = -sterm_t'(entry.p.off[fm_rls_off(j, i)].im);
        end
      end
    end
  end

  // Stage 1: P·a component products
  term_t rr_q[RlsTaps][RlsTaps];
  term_t ii_q[RlsTaps][RlsTaps];
  term_t ri_q[RlsTaps][RlsTaps];
  term_t ir_q[RlsTaps][RlsTaps];

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      for (int j = 0; j < RlsTaps; j++) begin
        rr_q[i][j] <= term_t'(times_point(full_re[i][j], regressor[j].re));
        ii_q[i][j] <= term_t'(times_point(full_im[i][j], regressor[j].im));
        ri_q[i][j] <= term_t'(times_point(full_re[i][j], regressor[j].im));
        ir_q[i][j] <= term_t'(times_point(full_im[i][j], regressor[j].re));
      end
    end
    regressor_q[2] <= regressor;
    regressor_q[3] <= regressor_q[2];
    regressor_q[4] <= regressor_q[3];
  end

  // Stages 2 and 3: u = P·a
  u_t half_re_q[RlsTaps][2];
  u_t half_im_q[RlsTaps][2];
  u_t u_re_q[RlsTaps];
  u_t u_im_q[RlsTaps];

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      for (int h = 0; h < 2; h++) begin
        half_re_q[i][h] <= u_t'(rr_q[i][2*h]) - u_t'(ii_q[i][2*h]) + u_t'(rr_q[i][2*h+1]) -
            u_t'(ii_q[i][2*h+1]);
        half_im_q[i][h] <= u_t'(ri_q[i][2*h]) + u_t'(ir_q[i][2*h]) + u_t'(ri_q[i][2*h+1]) +
            u_t'(ir_q[i][2*h+1]);
      end
      u_re_q[i] <= half_re_q[i][0] + half_re_q[i][1];
      u_im_q[i] <= half_im_q[i][0] + half_im_q[i][1];
    end
  end

  // Stage 4: û = rnd(u, 8) and the terms of aᴴPa
  localparam int unsigned UShift = PFrac - GainFrac;

  fm_pcx_t [20:5][RlsTaps-1:0] u_round_q;
  sterm_t                      s_term_q  [2*RlsTaps];

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      u_round_q[5][i].re <= PW'((u_re_q[i] + u_t'(1 << (UShift - 1))) >>> UShift);
      u_round_q[5][i].im <= PW'((u_im_q[i] + u_t'(1 << (UShift - 1))) >>> UShift);
      s_term_q[2*i] <= times_point(sterm_t'(u_re_q[i]), regressor_q[4][i].re);
      s_term_q[2*i+1] <= times_point(sterm_t'(u_im_q[i]), regressor_q[4][i].im);
    end
    for (int s = 6; s <= 20; s++) begin
      u_round_q[s] <= u_round_q[s-1];
    end
  end

  // Stages 5 to 7: aᴴPa by pairs, then whole, then d = w + max(aᴴPa, 0). The sums wrap at
  // 48 bits in any order, so the grouping does not change s.
  s_t s_pair_q[RlsTaps];
  s_t s_q;
  logic [SW-1:0] d_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      s_pair_q[i] <= s_t'(s_term_q[2*i]) + s_t'(s_term_q[2*i+1]);
    end
    s_q <= (s_pair_q[0] + s_pair_q[1]) + (s_pair_q[2] + s_pair_q[3]);
  end

  // A negative aᴴPa comes only from a P that lost positive definiteness, and it counts as 0.
  always_ff @(posedge clk) begin
    d_q <= w_term + (s_q[SW-1] ? '0 : SW'(s_q));
  end

  // Stages 8 to 17: reciprocal
  logic [RecipW-1:0] recip_y;
  logic [  ExpW-1:0] recip_t;

  fm_est_rls_recip #(
      .DW(SW)
  ) u_recip (
      .clk(clk),
      .d  (d_q),
      .y  (recip_y),
      .t  (recip_t)
  );

  // Stages 18 and 19: gain k = rnd(û·y, t - 12). Stage 18 multiplies by the two halves of y,
  // and stage 19 adds them inside the rounding.
  kpart_t                kpart_q   [RlsTaps] [2] [2];
  logic    [   ExpW-1:0] kshift_q;
  fm_pcx_t [RlsTaps-1:0] gain_q;
  kprod_t                kround    [RlsTaps] [2];
  kpart_t                recip_half[      2];

  assign recip_half[0] = kpart_t'({1'b0, recip_y[HalfW-1:0]});
  assign recip_half[1] = kpart_t'({1'b0, recip_y[RecipW-1:HalfW]});

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      for (int h = 0; h < 2; h++) begin
        kpart_q[i][0][h] <= kpart_t'(u_round_q[18][i].re) * recip_half[h];
        kpart_q[i][1][h] <= kpart_t'(u_round_q[18][i].im) * recip_half[h];
      end
    end
    kshift_q <= recip_t - ExpW'(12);
  end

  always_comb begin
    for (int i = 0; i < RlsTaps; i++) begin
      for (int c = 0; c < 2; c++) begin
        kround[i][c] = (kprod_t'(kpart_q[i][c][0]) + (kprod_t'(kpart_q[i][c][1]) <<< HalfW) +
                        (kprod_t'(1) <<< (kshift_q - 1'b1))) >>> kshift_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      gain_q[i].re <= PW'(kround[i][0]);
      gain_q[i].im <= PW'(kround[i][1]);
    end
  end

  // Stage 20: rank-one products k·conj(û) by halves of û, and tap products e·conj(k)
  function automatic rank_part_t [1:0] times_halves(input logic signed [PW-1:0] k,
                                                    input logic signed [PW-1:0] u);
    rank_part_t [1:0] parts;
    parts[0] = rank_part_t'(k) * rank_part_t'($signed({1'b0, u[UHalfW-1:0]}));
    parts[1] = rank_part_t'(k) * rank_part_t'($signed(u[PW-1:UHalfW]));
    return parts;
  endfunction

  rank_part_t [1:0] diag_a_q    [RlsTaps];
  rank_part_t [1:0] diag_b_q    [RlsTaps];
  rank_part_t [1:0] off_rr_q    [ RlsOff];
  rank_part_t [1:0] off_ii_q    [ RlsOff];
  rank_part_t [1:0] off_ir_q    [ RlsOff];
  rank_part_t [1:0] off_ri_q    [ RlsOff];
  ek_t              ek_rr_q     [RlsTaps];
  ek_t              ek_ii_q     [RlsTaps];
  ek_t              ek_ir_q     [RlsTaps];
  ek_t              ek_ri_q     [RlsTaps];
  ek_t              ant1_ek_rr_q[RlsTaps];
  ek_t              ant1_ek_ii_q[RlsTaps];
  ek_t              ant1_ek_ir_q[RlsTaps];
  ek_t              ant1_ek_ri_q[RlsTaps];

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      diag_a_q[i] <= times_halves(gain_q[i].re, u_round_q[20][i].re);
      diag_b_q[i] <= times_halves(gain_q[i].im, u_round_q[20][i].im);
      ek_rr_q[i]  <= ek_t'(e_q[20].re) * ek_t'(gain_q[i].re);
      ek_ii_q[i]  <= ek_t'(e_q[20].im) * ek_t'(gain_q[i].im);
      ek_ir_q[i]  <= ek_t'(e_q[20].im) * ek_t'(gain_q[i].re);
      ek_ri_q[i]  <= ek_t'(e_q[20].re) * ek_t'(gain_q[i].im);
    end

    // Antenna 1's tap products with the same gain
    for (int i = 0; i < RlsTaps; i++) begin
      ant1_ek_rr_q[i] <= ek_t'(ant1_e_q[20].re) * ek_t'(gain_q[i].re);
      ant1_ek_ii_q[i] <= ek_t'(ant1_e_q[20].im) * ek_t'(gain_q[i].im);
      ant1_ek_ir_q[i] <= ek_t'(ant1_e_q[20].im) * ek_t'(gain_q[i].re);
      ant1_ek_ri_q[i] <= ek_t'(ant1_e_q[20].re) * ek_t'(gain_q[i].im);
    end
    for (int i = 0; i < RlsTaps; i++) begin
      for (int j = i + 1; j < RlsTaps; j++) begin
        off_rr_q[fm_rls_off(i, j)] <= times_halves(gain_q[i].re, u_round_q[20][j].re);
        off_ii_q[fm_rls_off(i, j)] <= times_halves(gain_q[i].im, u_round_q[20][j].im);
        off_ir_q[fm_rls_off(i, j)] <= times_halves(gain_q[i].im, u_round_q[20][j].re);
        off_ri_q[fm_rls_off(i, j)] <= times_halves(gain_q[i].re, u_round_q[20][j].im);
      end
    end
  end

  // Stage 21: rounded rank-one terms and gradients
  localparam rank_sum_t RankHalf = rank_sum_t'(1) <<< (RankShift - 1);
  localparam ek_t GradHalf = ek_t'(1) <<< (GradShift - 1);

  function automatic rank_sum_t join_halves(input rank_part_t [1:0] parts);
    return rank_sum_t'(parts[0]) + (rank_sum_t'(parts[1]) <<< UHalfW);
  endfunction

  rank_sum_t diag_sum   [RlsTaps];
  rank_sum_t off_sum    [ RlsOff] [2];
  t_t        diag_t_q   [RlsTaps];
  t_t        off_t_q    [ RlsOff] [2];
  grad_t     grad_q     [RlsTaps] [2];
  grad_t     ant1_grad_q[RlsTaps] [2];

  always_comb begin
    for (int i = 0; i < RlsTaps; i++) begin
      diag_sum[i] = join_halves(diag_a_q[i]) + join_halves(diag_b_q[i]) + RankHalf;
    end
    for (int o = 0; o < RlsOff; o++) begin
      off_sum[o][0] = join_halves(off_rr_q[o]) + join_halves(off_ii_q[o]) + RankHalf;
      off_sum[o][1] = join_halves(off_ir_q[o]) - join_halves(off_ri_q[o]) + RankHalf;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      diag_t_q[i] <= t_t'(diag_sum[i] >>> RankShift);
      grad_q[i][0] <= grad_t'(((EkW + 1)'(ek_rr_q[i]) + (EkW + 1)'(ek_ii_q[i]) +
                               (EkW + 1)'(GradHalf)) >>> GradShift);
      grad_q[i][1] <= grad_t'(((EkW + 1)'(ek_ir_q[i]) - (EkW + 1)'(ek_ri_q[i]) +
                               (EkW + 1)'(GradHalf)) >>> GradShift);
      ant1_grad_q[i][0] <= grad_t'(((EkW + 1)'(ant1_ek_rr_q[i]) + (EkW + 1)'(ant1_ek_ii_q[i]) +
                                    (EkW + 1)'(GradHalf)) >>> GradShift);
      ant1_grad_q[i][1] <= grad_t'(((EkW + 1)'(ant1_ek_ir_q[i]) - (EkW + 1)'(ant1_ek_ri_q[i]) +
                                    (EkW + 1)'(GradHalf)) >>> GradShift);
    end
    for (int o = 0; o < RlsOff; o++) begin
      off_t_q[o][0] <= t_t'(off_sum[o][0] >>> RankShift);
      off_t_q[o][1] <= t_t'(off_sum[o][1] >>> RankShift);
    end
  end

  // Entry delay line, written in stage 1 and read back for stage 22
  localparam int unsigned PtrW = $clog2(LineDepth);

  logic          [PtrW-1:0] line_ptr_q;
  fm_rls_entry_t            line_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ptr_q <= '0;
    end else begin
      line_ptr_q <= line_ptr_q + 1'b1;
    end
  end

  fm_ram_1r1w #(
      .Depth (LineDepth),
      .data_t(fm_rls_entry_t)
  ) u_line (
      .clk    (clk),
      .rd_en  (valid_q[21]),
      .rd_addr(line_ptr_q - PtrW'(LineDelay)),
      .rd_data(line_out),
      .wr_en  (valid_q[1]),
      .wr_addr(line_ptr_q),
      .wr_data(entry)
  );

  // Stage 22: P - rounded rank-one term, and the new taps
  m_t                          diag_m_q [RlsTaps];
  m_t                          off_m_q  [ RlsOff] [2];
  fm_tap_t       [RlsTaps-1:0] taps_q   [  25:23];
  logic          [RlsTaps-1:0] tap_sat_q[  25:23];
  fm_rls_entry_t               old_q    [  25:23];
  f_t                          tap_sum  [RlsTaps] [2];
  fm_tap_t       [RlsTaps-1:0] tap_new;
  logic          [RlsTaps-1:0] tap_sat;

  always_comb begin
    for (int i = 0; i < RlsTaps; i++) begin
      tap_sum[i][0] = f_t'(line_out.taps[i].re) + f_t'(grad_q[i][0]);
      tap_sum[i][1] = f_t'(line_out.taps[i].im) + f_t'(grad_q[i][1]);
      tap_sat[i] = 1'b0;
      if (tap_sum[i][0] > f_t'(TapMax)) begin
        tap_new[i].re = TapMax;
        tap_sat[i] = 1'b1;
      end else if (tap_sum[i][0] < f_t'(TapMin)) begin
        tap_new[i].re = TapMin;
        tap_sat[i] = 1'b1;
      end else begin
        tap_new[i].re = TapW'(tap_sum[i][0]);
      end
      if (tap_sum[i][1] > f_t'(TapMax)) begin
        tap_new[i].im = TapMax;
        tap_sat[i] = 1'b1;
      end else if (tap_sum[i][1] < f_t'(TapMin)) begin
        tap_new[i].im = TapMin;
        tap_sat[i] = 1'b1;
      end else begin
        tap_new[i].im = TapW'(tap_sum[i][1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      diag_m_q[i] <= m_t'(line_out.p.diag[i]) - m_t'(diag_t_q[i]);
    end
    for (int o = 0; o < RlsOff; o++) begin
      off_m_q[o][0] <= m_t'(line_out.p.off[o].re) - m_t'(off_t_q[o][0]);
      off_m_q[o][1] <= m_t'(line_out.p.off[o].im) - m_t'(off_t_q[o][1]);
    end
    taps_q[23] <= tap_new;
    tap_sat_q[23] <= tap_sat;
    old_q[23] <= line_out;
    for (int s = 24; s <= 25; s++) begin
      taps_q[s] <= taps_q[s-1];
      tap_sat_q[s] <= tap_sat_q[s-1];
      old_q[s] <= old_q[s-1];
    end
  end

  // Antenna 1's new taps
  function automatic logic signed [TapW-1:0] tap_add(input logic signed [TapW-1:0] tap,
                                                     input grad_t grad, output logic hit);
    f_t sum;
    sum = f_t'(tap) + f_t'(grad);
    hit = sum > f_t'(TapMax) || sum < f_t'(TapMin);
    if (sum > f_t'(TapMax)) return TapMax;
    if (sum < f_t'(TapMin)) return TapMin;
    return TapW'(sum);
  endfunction

  fm_tap_t [RlsTaps-1:0] ant1_tap_new;
  logic    [RlsTaps-1:0] ant1_hit_re;
  logic    [RlsTaps-1:0] ant1_hit_im;
  fm_tap_t [RlsTaps-1:0] ant1_taps_q   [25:23];
  logic    [RlsTaps-1:0] ant1_tap_sat_q[25:23];

  always_comb begin
    for (int i = 0; i < RlsTaps; i++) begin
      ant1_tap_new[i].re = tap_add(line_out.ant1_taps[i].re, ant1_grad_q[i][0], ant1_hit_re[i]);
      ant1_tap_new[i].im = tap_add(line_out.ant1_taps[i].im, ant1_grad_q[i][1], ant1_hit_im[i]);
    end
  end

  always_ff @(posedge clk) begin
    ant1_taps_q[23] <= ant1_tap_new;
    ant1_tap_sat_q[23] <= ant1_hit_re | ant1_hit_im;
    for (int s = 24; s <= 25; s++) begin
      ant1_taps_q[s] <= ant1_taps_q[s-1];
      ant1_tap_sat_q[s] <= ant1_tap_sat_q[s-1];
    end
  end

  // Stages 23 and 24: scale by 1/w, one product per half of 1/w, then their sum with the
  // rounding half
  localparam mv_t ScaleHalf = mv_t'(1) <<< (ScaleShift - 1);
  localparam int unsigned ScaleProducts = RlsTaps + 2 * RlsOff;

  mv_part_t w_inv_half [ScaleProducts] [2];
  mv_part_t diag_part_q[      RlsTaps] [2];
  mv_part_t off_part_q [       RlsOff] [2] [2];
  mv_t      diag_mv_q  [      RlsTaps];
  mv_t      off_mv_q   [       RlsOff] [2];

  // Each product takes 1/w from a register of its own, so that a bit of 1/w drives one
  // multiplier and not all 16 of the lane. The registers all load the same value, and keep
  // stops synthesis from merging them back into one.
  for (genvar p = 0; p < ScaleProducts; p++) begin : g_w_inv
    logic [RecipW-1:0] copy_q;

    (* keep *)
    always_ff @(posedge clk) begin
      copy_q <= w_inv;
    end

    assign w_inv_half[p][0] = mv_part_t'({1'b0, copy_q[HalfW-1:0]});
    assign w_inv_half[p][1] = mv_part_t'({1'b0, copy_q[RecipW-1:HalfW]});
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < RlsTaps; i++) begin
        diag_part_q[i][h] <= mv_part_t'(diag_m_q[i]) * w_inv_half[i][h];
      end
      for (int o = 0; o < RlsOff; o++) begin
        for (int c = 0; c < 2; c++) begin
          off_part_q[o][c][h] <= mv_part_t'(off_m_q[o][c]) * w_inv_half[RlsTaps+2*o+c][h];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RlsTaps; i++) begin
      diag_mv_q[i] <= mv_t'(diag_part_q[i][0]) + (mv_t'(diag_part_q[i][1]) <<< HalfW) + ScaleHalf;
    end
    for (int o = 0; o < RlsOff; o++) begin
      for (int c = 0; c < 2; c++) begin
        off_mv_q[o][c] <= mv_t'(off_part_q[o][c][0]) + (mv_t'(off_part_q[o][c][1]) <<< HalfW) +
            ScaleHalf;
      end
    end
  end

  // Stage 25: round, clamp and pick updated or copied entries
  mv_t                         diag_new    [RlsTaps];
  mv_t                         off_new     [ RlsOff] [2];
  logic signed   [     PW-1:0] diag_clamp  [RlsTaps];
  logic signed   [     PW-1:0] off_clamp   [ RlsOff] [2];
  logic          [RlsTaps-1:0] diag_hit;
  logic          [ RlsOff-1:0] off_hit;
  logic          [RlsTaps-1:0] diag_update;
  logic          [ RlsOff-1:0] off_update;
  fm_rls_entry_t               result;

  always_comb begin
    for (int i = 0; i < RlsTaps; i++) begin
      diag_new[i] = diag_mv_q[i] >>> ScaleShift;
      diag_hit[i] = 1'b1;
      if (diag_new[i] < 0) begin
        diag_clamp[i] = '0;
      end else if (diag_new[i] > mv_t'(PMax)) begin
        diag_clamp[i] = PMax;
      end else begin
        diag_clamp[i] = PW'(diag_new[i]);
        diag_hit[i]   = 1'b0;
      end
      diag_update[i] = update_q[25] && active_q[25][i];
    end
    for (int i = 0; i < RlsTaps; i++) begin
      for (int j = i + 1; j < RlsTaps; j++) begin
        off_hit[fm_rls_off(i, j)] = 1'b0;
        off_update[fm_rls_off(i, j)] = update_q[25] && active_q[25][i] && active_q[25][j];
        for (int c = 0; c < 2; c++) begin
          off_new[fm_rls_off(i, j)][c] = off_mv_q[fm_rls_off(i, j)][c] >>> ScaleShift;
          if (off_new[fm_rls_off(i, j)][c] > mv_t'(PMax)) begin
            off_clamp[fm_rls_off(i, j)][c] = PMax;
            off_hit[fm_rls_off(i, j)] = 1'b1;
          end else if (off_new[fm_rls_off(i, j)][c] < mv_t'(PMin)) begin
            off_clamp[fm_rls_off(i, j)][c] = PMin;
            off_hit[fm_rls_off(i, j)] = 1'b1;
          end else begin
            off_clamp[fm_rls_off(i, j)][c] = PW'(off_new[fm_rls_off(i, j)][c]);
          end
        end
      end
    end
  end

  always_comb begin
    result = old_q[25];
    for (int i = 0; i < RlsTaps; i++) begin
      if (diag_update[i]) begin
        result.taps[i] = taps_q[25][i];
        result.p.diag[i] = diag_clamp[i];
        result.ant1_taps[i] = ant1_taps_q[25][i];
      end
    end
    for (int o = 0; o < RlsOff; o++) begin
      if (off_update[o]) begin
        result.p.off[o].re = off_clamp[o][0];
        result.p.off[o].im = off_clamp[o][1];
      end
    end
  end

  always_ff @(posedge clk) begin
    wr_entry <= result;
    wr_sat   <= (diag_hit & diag_update) != '0 || (off_hit & off_update) != '0 ||
        (tap_sat_q[25] & diag_update) != '0 || (ant1_tap_sat_q[25] & diag_update) != '0;
  end

  assign wr_en   = valid_q[Last];
  assign wr_addr = addr_q[Last];

  logic unused_inputs;
  assign unused_inputs = ^{win_tail[TailW-1:LabelW*(RlsTaps-1)], u_round_q[19], e_q[1],
      ant1_e_q[1]};

  // Assertions
`ifndef SYNTHESIS
  function automatic logic shift_add_point(input logic signed [PointW-1:0] c);
    return c inside {6'sd0, 6'sd8, -6'sd8, 6'sd17, -6'sd17, 6'sd24, -6'sd24};
  endfunction

  for (genvar i = 0; i < RlsTaps; i++) begin : g_check
    a_point_for_shift_add :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[1] |-> shift_add_point(
        regressor[i].re
    ) && shift_add_point(
        regressor[i].im
    ));

    a_gain_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[19] |-> kround[i][0] == kprod_t'(PW'(kround[i][0])) &&
        kround[i][1] == kprod_t'(PW'(kround[i][1])));
  end

  // d is at least w, so the exponent is at least 35 and the gain shift at least 23.
  a_denominator_floor :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[8] |-> d_q >= (SW'(1) << 35));

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(
      wr_entry
  ) && !$isunknown(
      wr_addr
  ) && !$isunknown(
      wr_sat
  ));
`endif

endmodule
