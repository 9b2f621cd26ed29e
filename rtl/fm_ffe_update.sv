// Per-survivor front-filter update on the select side
//
// Each destination of a mode-1 step takes its winner's taps and look-ahead sum from the
// survivor buffer. One product α·ε serves both the LMS step on conj(x_j) and the correction
// of the look-ahead output by the step's lag product, and the new taps and next output are
// written to the other bank one cycle after the other units' writes. With two antennas the
// upper half of the taps is antenna 1's filter, stepped with its own error, and the second
// look-ahead sum and lag product give its own next output.
module fm_ffe_update
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Taps = int'(CFG.ff_taps),
    localparam int unsigned HalfTaps = Taps / 2,
    localparam int unsigned LookW = TapW + SampleW + 1 + $clog2(Taps),
    localparam int unsigned LagW = 2 * SampleW + 1 + $clog2(Taps),
    localparam int unsigned SlotAddrW = $clog2(2 * int'(CFG.ff_slots))
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  fm_sel_t                               sel,
    input  fm_tap_t    [     Taps-1:0]            win_taps,
    input  logic       [          1:0][LookW-1:0] win_look,
    input  logic       [          1:0][ LagW-1:0] win_lag,
    input  logic       [          1:0][LookW-1:0] win_look1,
    input  logic       [          1:0][ LagW-1:0] win_lag1,
    input  fm_sample_t [     Taps-1:0]            x_now,
    input  fm_cy_t                                eps,
    input  fm_cy_t                                eps1,
    output logic                                  wr_en,
    output logic       [SlotAddrW-1:0]            wr_addr,
    output fm_tap_t    [     Taps-1:0]            wr_taps,
    output fm_sample_t                            wr_z,
    output fm_sample_t                            wr_z1,
    output logic                                  sat_valid,
    output logic       [     CtxW-1:0]            sat_ctx,
    output logic       [          1:0]            sat_count
);

  localparam int unsigned BlockW = $clog2(int'(CFG.ff_slots) / FfBlock);
  localparam int unsigned LenW = 5;
  localparam int unsigned StepW = GainW + 1 + YW;  // width of α·ε
  localparam int unsigned CW = LagW - 7;  // rounded lag product
  localparam int unsigned TapProdW = StepW + SampleW;
  localparam int unsigned TapSumW = TapProdW + 1;
  localparam int unsigned ShiftW = TapSumW - 16;
  localparam int unsigned CorrW = StepW + CW;
  localparam int unsigned OutW = CorrW + 3;
  localparam int unsigned OutShift = 22;
  localparam int unsigned TapShift = 16;

  typedef logic signed [GainW+SampleW:0] scaled_t;
  typedef logic signed [GainW+CW:0] scaled_lag_t;
  typedef logic signed [TapProdW-1:0] tap_prod_t;
  typedef logic signed [TapSumW-1:0] tap_sum_t;
  typedef logic signed [ShiftW-1:0] shift_t;
  typedef logic signed [CorrW-1:0] corr_t;
  typedef logic signed [OutW-1:0] out_t;

  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [SlotAddrW-1:0] addr;
  } ctl_t;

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

  function automatic logic signed [SampleW-1:0] sat_out(input out_t value, output logic hit);
    out_t high;
    out_t low;
    out_t shifted;
    shifted = value >>> OutShift;
    high = out_t'(2 ** (SampleW - 1) - 1);
    low = -high - 1;
    hit = 1'b1;
    if (shifted > high) return SampleW'(high);
    if (shifted < low) return SampleW'(low);
    hit = 1'b0;
    return SampleW'(shifted);
  endfunction

  // Select stage
  logic writes;

  assign writes = sel.valid && sel.step != StepFinal && sel.lane[0].valid &&
      sel.cfg.ff_mode == FfSurvivor;

  logic             valid1_q;
  ctl_t             ctl1_q;
  logic             two1_q;
  logic [GainW-1:0] alpha1_q;
  logic [ LenW-1:0] len1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= writes;
    end
  end

  always_ff @(posedge clk) begin
    if (writes) begin
      ctl1_q.ctx <= sel.ctx;
      ctl1_q.addr <= {sel.bank, sel.cfg.ff_base[BlockW-1:0], sel.lane[0].state[FfBlockW-1:0]};
      two1_q <= sel.cfg.two_antennas;
      alpha1_q <= (sel.step == StepInit) ? '0 : sel.cfg.ff_mu;
      len1_q <= sel.cfg.ff_len;
    end
  end

  // Winner's state, the regressor of this step and the rounded lag product
  logic                               valid2_q;
  ctl_t                               ctl2_q;
  logic                               two2_q;
  logic        [GainW-1:0]            alpha2_q;
  fm_tap_t     [ Taps-1:0]            taps2_q;
  logic        [      1:0][LookW-1:0] look2_q;
  logic signed [   CW-1:0]            lag_re2_q;
  logic signed [   CW-1:0]            lag_im2_q;
  logic        [      1:0][LookW-1:0] look1_2_q;
  logic signed [   CW-1:0]            lag1_re2_q;
  logic signed [   CW-1:0]            lag1_im2_q;
  fm_sample_t  [ Taps-1:0]            x2_q;
  logic signed [   LagW:0]            lag_re_half;
  logic signed [   LagW:0]            lag_im_half;
  logic signed [   LagW:0]            lag1_re_half;
  logic signed [   LagW:0]            lag1_im_half;

  assign lag_re_half  = (LagW + 1)'($signed(win_lag[0])) + (LagW + 1)'(128);
  assign lag_im_half  = (LagW + 1)'($signed(win_lag[1])) + (LagW + 1)'(128);
  assign lag1_re_half = (LagW + 1)'($signed(win_lag1[0])) + (LagW + 1)'(128);
  assign lag1_im_half = (LagW + 1)'($signed(win_lag1[1])) + (LagW + 1)'(128);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid1_q) begin
      ctl2_q.ctx  <= ctl1_q.ctx;
      ctl2_q.addr <= ctl1_q.addr;
      two2_q      <= two1_q;
      alpha2_q    <= alpha1_q;
      taps2_q     <= win_taps;
      look2_q     <= win_look;
      lag_re2_q   <= CW'(lag_re_half >>> 8);
      lag_im2_q   <= CW'(lag_im_half >>> 8);
      look1_2_q   <= win_look1;
      lag1_re2_q  <= CW'(lag1_re_half >>> 8);
      lag1_im2_q  <= CW'(lag1_im_half >>> 8);
      for (int i = 0; i < Taps; i++) begin
        logic used;
        if (two1_q && i >= HalfTaps) used = LenW'(i - HalfTaps) < len1_q;
        else used = LenW'(i) < len1_q;
        x2_q[i] <= used ? x_now[i] : '0;
      end
    end
  end

  // The step size goes on the regressor and the lag product first, because ε comes last
  logic                   valid3_q;
  ctl_t                   ctl3_q;
  logic                   two3_q;
  scaled_t     [Taps-1:0] ax_re3_q;
  scaled_t     [Taps-1:0] ax_im3_q;
  scaled_lag_t            ac_re3_q;
  scaled_lag_t            ac_im3_q;
  out_t                   base_re3_q;
  out_t                   base_im3_q;
  scaled_lag_t            ac1_re3_q;
  scaled_lag_t            ac1_im3_q;
  out_t                   base1_re3_q;
  out_t                   base1_im3_q;
  fm_tap_t     [Taps-1:0] taps3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2_q) begin
      ctl3_q.ctx <= ctl2_q.ctx;
      ctl3_q.addr <= ctl2_q.addr;
      two3_q <= two2_q;
      for (int i = 0; i < Taps; i++) begin
        ax_re3_q[i] <= scaled_t'($signed({1'b0, alpha2_q})) * scaled_t'(x2_q[i].re);
        ax_im3_q[i] <= scaled_t'($signed({1'b0, alpha2_q})) * scaled_t'(x2_q[i].im);
      end
      ac_re3_q <= scaled_lag_t'($signed({1'b0, alpha2_q})) * scaled_lag_t'(lag_re2_q);
      ac_im3_q <= scaled_lag_t'($signed({1'b0, alpha2_q})) * scaled_lag_t'(lag_im2_q);
      // P·2^8 plus the half LSB of the output rounding
      base_re3_q <= (out_t'($signed(look2_q[0])) <<< 8) + (out_t'(1) <<< (OutShift - 1));
      base_im3_q <= (out_t'($signed(look2_q[1])) <<< 8) + (out_t'(1) <<< (OutShift - 1));
      ac1_re3_q <= scaled_lag_t'($signed({1'b0, alpha2_q})) * scaled_lag_t'(lag1_re2_q);
      ac1_im3_q <= scaled_lag_t'($signed({1'b0, alpha2_q})) * scaled_lag_t'(lag1_im2_q);
      base1_re3_q <= (out_t'($signed(look1_2_q[0])) <<< 8) + (out_t'(1) <<< (OutShift - 1));
      base1_im3_q <= (out_t'($signed(look1_2_q[1])) <<< 8) + (out_t'(1) <<< (OutShift - 1));
      taps3_q <= taps2_q;
    end
  end

  // Products with ε
  logic                 valid4_q;
  ctl_t                 ctl4_q;
  tap_prod_t [Taps-1:0] rr4_q;
  tap_prod_t [Taps-1:0] ii4_q;
  tap_prod_t [Taps-1:0] ir4_q;
  tap_prod_t [Taps-1:0] ri4_q;
  corr_t                crr4_q;
  corr_t                cii4_q;
  corr_t                cri4_q;
  corr_t                cir4_q;
  out_t                 base_re4_q;
  out_t                 base_im4_q;
  corr_t                crr1_4_q;
  corr_t                cii1_4_q;
  corr_t                cri1_4_q;
  corr_t                cir1_4_q;
  out_t                 base1_re4_q;
  out_t                 base1_im4_q;
  fm_tap_t   [Taps-1:0] taps4_q;
  fm_cy_t    [Taps-1:0] tap_eps;

  // Antenna 1's half of the taps takes its own error
  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      tap_eps[i] = (two3_q && i >= HalfTaps) ? eps1 : eps;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid3_q) begin
      ctl4_q.ctx  <= ctl3_q.ctx;
      ctl4_q.addr <= ctl3_q.addr;
      for (int i = 0; i < Taps; i++) begin
        rr4_q[i] <= tap_prod_t'(tap_eps[i].re) * tap_prod_t'(ax_re3_q[i]);
        ii4_q[i] <= tap_prod_t'(tap_eps[i].im) * tap_prod_t'(ax_im3_q[i]);
        ir4_q[i] <= tap_prod_t'(tap_eps[i].im) * tap_prod_t'(ax_re3_q[i]);
        ri4_q[i] <= tap_prod_t'(tap_eps[i].re) * tap_prod_t'(ax_im3_q[i]);
      end
      crr4_q <= corr_t'(eps.re) * corr_t'(ac_re3_q);
      cii4_q <= corr_t'(eps.im) * corr_t'(ac_im3_q);
      cri4_q <= corr_t'(eps.re) * corr_t'(ac_im3_q);
      cir4_q <= corr_t'(eps.im) * corr_t'(ac_re3_q);
      base_re4_q <= base_re3_q;
      base_im4_q <= base_im3_q;
      crr1_4_q <= corr_t'(eps1.re) * corr_t'(ac1_re3_q);
      cii1_4_q <= corr_t'(eps1.im) * corr_t'(ac1_im3_q);
      cri1_4_q <= corr_t'(eps1.re) * corr_t'(ac1_im3_q);
      cir1_4_q <= corr_t'(eps1.im) * corr_t'(ac1_re3_q);
      base1_re4_q <= base1_re3_q;
      base1_im4_q <= base1_im3_q;
      taps4_q <= taps3_q;
    end
  end

  // Rounded tap steps and the output sum
  logic               valid5_q;
  ctl_t               ctl5_q;
  shift_t  [Taps-1:0] step_re5_q;
  shift_t  [Taps-1:0] step_im5_q;
  out_t               out_re5_q;
  out_t               out_im5_q;
  out_t               out1_re5_q;
  out_t               out1_im5_q;
  fm_tap_t [Taps-1:0] taps5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid4_q) begin
      ctl5_q.ctx  <= ctl4_q.ctx;
      ctl5_q.addr <= ctl4_q.addr;
      for (int i = 0; i < Taps; i++) begin
        tap_sum_t sum_re;
        tap_sum_t sum_im;
        sum_re = tap_sum_t'(rr4_q[i]) + tap_sum_t'(ii4_q[i]) + (tap_sum_t'(1) <<< (TapShift - 1));
        sum_im = tap_sum_t'(ir4_q[i]) - tap_sum_t'(ri4_q[i]) + (tap_sum_t'(1) <<< (TapShift - 1));
        step_re5_q[i] <= shift_t'(sum_re >>> TapShift);
        step_im5_q[i] <= shift_t'(sum_im >>> TapShift);
      end
      out_re5_q <= base_re4_q - out_t'(crr4_q) + out_t'(cii4_q);
      out_im5_q <= base_im4_q - out_t'(cri4_q) - out_t'(cir4_q);
      out1_re5_q <= base1_re4_q - out_t'(crr1_4_q) + out_t'(cii1_4_q);
      out1_im5_q <= base1_im4_q - out_t'(cri1_4_q) - out_t'(cir1_4_q);
      taps5_q <= taps4_q;
    end
  end

  // Saturation and write
  fm_tap_t    [Taps-1:0] taps_next;
  logic       [Taps-1:0] tap_hit;
  fm_sample_t            z_next;
  logic                  z_hit_re;
  logic                  z_hit_im;
  fm_sample_t            z1_next;
  logic                  z1_hit_re;
  logic                  z1_hit_im;
  logic                  z_hit;

  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      logic hit_re;
      logic hit_im;
      taps_next[i].re =
          sat_tap((ShiftW + 1)'(taps5_q[i].re) - (ShiftW + 1)'(step_re5_q[i]), hit_re);
      taps_next[i].im =
          sat_tap((ShiftW + 1)'(taps5_q[i].im) - (ShiftW + 1)'(step_im5_q[i]), hit_im);
      tap_hit[i] = hit_re || hit_im;
    end
    z_next.re = sat_out(out_re5_q, z_hit_re);
    z_next.im = sat_out(out_im5_q, z_hit_im);
    z1_next.re = sat_out(out1_re5_q, z1_hit_re);
    z1_next.im = sat_out(out1_im5_q, z1_hit_im);
    z_hit = z_hit_re || z_hit_im || z1_hit_re || z1_hit_im;
  end

  logic            tap_sat6_q;
  logic            z_sat6_q;
  logic [CtxW-1:0] ctx6_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en <= 1'b0;
      tap_sat6_q <= 1'b0;
      z_sat6_q <= 1'b0;
    end else begin
      wr_en <= valid5_q;
      tap_sat6_q <= valid5_q && tap_hit != '0;
      z_sat6_q <= valid5_q && z_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (valid5_q) begin
      wr_addr <= ctl5_q.addr;
      wr_taps <= taps_next;
      wr_z    <= z_next;
      wr_z1   <= z1_next;
      ctx6_q  <= ctl5_q.ctx;
    end
  end

  // Saturation events, one cycle after the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_valid <= 1'b0;
      sat_count <= '0;
    end else begin
      sat_valid <= tap_sat6_q || z_sat6_q;
      sat_count <= 2'(tap_sat6_q) + 2'(z_sat6_q);
    end
  end

  always_ff @(posedge clk) begin
    sat_ctx <= ctx6_q;
  end

  logic unused_sel;
  assign unused_sel = ^sel;

  // Assertions
`ifndef SYNTHESIS
  a_write_follows_select :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> $past(writes, StWriteFf - StSel));

  for (genvar c = 1; c < GMaxAll; c++) begin : g_one_lane
    a_one_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel.valid && sel.cfg.ff_mode == FfSurvivor |-> !sel.lane[c].valid);
  end

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(
      wr_addr
  ) && !$isunknown(
      wr_taps
  ) && !$isunknown(
      wr_z
  ) && !$isunknown(
      wr_z1
  ));

  a_eps_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid3_q |-> !$isunknown(eps));

  a_eps1_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid3_q && two3_q |-> !$isunknown(eps1));
`endif

endmodule
