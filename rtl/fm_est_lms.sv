// LMS tap update of every destination on the select bus
//
// We scale each lane's error by the step size in the select cycle, multiply it by the
// conjugate regressor once the winner's tail arrives from the butterfly buffer, and add
// the winner's taps, the rounding constant and the gradient in one three-input sum.
// Copies (fixed estimator, taps above L) and INIT values run through the same path with
// a zero gradient, so every destination is written in the same cycle. In a two-antenna
// context the upper half of the taps is antenna 1's, which takes antenna 1's error over
// the same regressor.
module fm_est_lms
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Taps = int'(CFG.taps),
    localparam int unsigned RowsW = $clog2(int'(CFG.slots) / int'(CFG.g_max)),
    localparam int unsigned CountW = $clog2(GMaxAll + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  fm_sel_t                           sel,
    input  fm_tail_t [GMaxAll-1:0]            win_tail,
    input  fm_tap_t  [GMaxAll-1:0][ Taps-1:0] win_taps,
    output logic     [GMaxAll-1:0]            wr_en,
    output logic                              wr_bank,
    output logic     [GMaxAll-1:0][RowsW-1:0] wr_row,
    output fm_tap_t  [GMaxAll-1:0][ Taps-1:0] wr_taps,
    output logic                              sat_valid,
    output logic     [   CtxW-1:0]            sat_ctx,
    output logic     [ CountW-1:0]            sat_count
);

  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned ScaledW = GainW + YW + 1;
  localparam int unsigned ProdW = ScaledW + PointW;
  localparam int unsigned SumW = ProdW + 2;
  localparam int unsigned GradFrac = 14;
  localparam int unsigned ShiftW = SumW - GradFrac;
  localparam int unsigned Half = Taps / 2;  // antenna 1's tap i is tap Half + i

  typedef logic signed [ScaledW-1:0] scaled_t;
  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [ShiftW-1:0] shift_t;
  typedef fm_tap_t [Taps-1:0] taps_t;

  localparam logic signed [TapW-1:0] TapMax = {1'b0, {(TapW - 1) {1'b1}}};
  localparam logic signed [TapW-1:0] TapMin = {1'b1, {(TapW - 1) {1'b0}}};

  // Select stage
  logic             writes;
  logic             adapt;
  logic [GainW-1:0] step_size;
  logic [GainW-1:0] ant1_step_size;

  assign writes = sel.valid && sel.step != StepFinal;
  assign adapt = sel.step != StepInit && sel.cfg.est == EstLms;
  assign step_size = adapt ? sel.cfg.mu : '0;
  assign ant1_step_size = (adapt && sel.cfg.two_antennas) ? sel.cfg.mu : '0;

  logic  [GMaxAll-1:0] valid1_q;
  logic                bank1_q;
  logic  [   CtxW-1:0] ctx1_q;
  logic                init1_q;
  logic  [        2:0] l1_q;
  logic  [        2:0] m_log1_q;
  logic                hold_f0_1_q;
  logic                two1_q;
  taps_t               init_taps1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1_q <= '0;
    end else begin
      for (int c = 0; c < GMaxAll; c++) begin
        valid1_q[c] <= writes && sel.lane[c].valid && c < Columns;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (writes) begin
      bank1_q <= sel.bank;
      ctx1_q <= sel.ctx;
      init1_q <= sel.step == StepInit;
      l1_q <= sel.cfg.l;
      m_log1_q <= sel.cfg.m_log;
      // f_0 stays put while a front filter adapts, or both would shrink together
      hold_f0_1_q <= sel.cfg.ff_mode != FfBypass && sel.cfg.ff_mu != '0;
      two1_q <= sel.cfg.two_antennas;
    end
    if (writes && sel.step == StepInit) begin
      for (int i = 0; i < Taps; i++) begin
        init_taps1_q[i] <= sel.init.taps[i];
      end
    end
  end

  // Regressor and gradient stage
  logic [GMaxAll-1:0] valid2_q;
  logic               bank2_q;
  logic [   CtxW-1:0] ctx2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2_q <= '0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid1_q != '0) begin
      bank2_q <= bank1_q;
      ctx2_q  <= ctx1_q;
    end
  end

  // Sum stage
  logic [GMaxAll-1:0] valid3_q;
  logic [GMaxAll-1:0] sat3_q;
  logic               bank3_q;
  logic [   CtxW-1:0] ctx3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid3_q <= '0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid2_q != '0) begin
      bank3_q <= bank2_q;
      ctx3_q  <= ctx2_q;
    end
  end

  for (genvar c = 0; c < GMaxAll; c++) begin : g_lane
    if (c < Columns) begin : g_used
      scaled_t               scaled_re;
      scaled_t               scaled_im;
      scaled_t               scaled_re1_q;
      scaled_t               scaled_im1_q;
      scaled_t               ant1_scaled_re;
      scaled_t               ant1_scaled_im;
      scaled_t               ant1_scaled_re1_q;
      scaled_t               ant1_scaled_im1_q;
      scaled_t   [ Taps-1:0] tap_scaled_re;
      scaled_t   [ Taps-1:0] tap_scaled_im;
      fm_point_t             point0_1_q;
      logic      [RowsW-1:0] row1_q;
      logic      [RowsW-1:0] row2_q;
      logic      [RowsW-1:0] row3_q;
      fm_point_t [ Taps-1:0] regressor;
      prod_t                 prod_rr           [Taps];
      prod_t                 prod_ii           [Taps];
      prod_t                 prod_ir           [Taps];
      prod_t                 prod_ri           [Taps];
      prod_t                 prod_rr2_q        [Taps];
      prod_t                 prod_ii2_q        [Taps];
      prod_t                 prod_ir2_q        [Taps];
      prod_t                 prod_ri2_q        [Taps];
      taps_t                 taps2_q;
      sum_t                  sum_re            [Taps];
      sum_t                  sum_im            [Taps];
      shift_t                shift_re          [Taps];
      shift_t                shift_im          [Taps];
      taps_t                 updated;
      logic      [ Taps-1:0] tap_sat;
      taps_t                 taps3_q;

      // Step size times error
      assign scaled_re = scaled_t'($signed({1'b0, step_size})) * scaled_t'(sel.lane[c].e.re);
      assign scaled_im = scaled_t'($signed({1'b0, step_size})) * scaled_t'(sel.lane[c].e.im);
      assign ant1_scaled_re = scaled_t'($signed(
          {1'b0, ant1_step_size}
      )) * scaled_t'(sel.lane[c].ant1_e.re);
      assign ant1_scaled_im = scaled_t'($signed(
          {1'b0, ant1_step_size}
      )) * scaled_t'(sel.lane[c].ant1_e.im);

      always_ff @(posedge clk) begin
        if (writes && sel.lane[c].valid) begin
          scaled_re1_q      <= scaled_re;
          scaled_im1_q      <= scaled_im;
          ant1_scaled_re1_q <= ant1_scaled_re;
          ant1_scaled_im1_q <= ant1_scaled_im;
          point0_1_q        <= fm_point(sel.cfg.m_log, sel.lane[c].label);
          row1_q            <= RowsW'(sel.lane[c].row);
        end
      end

      // Regressor a_0 = symbol, a_i = winner tail label i, zero above L
      always_comb begin
        regressor = '0;
        regressor[0] = hold_f0_1_q ? '0 : point0_1_q;
        for (int i = 1; i < Taps; i++) begin
          if (3'(i) <= l1_q) begin
            regressor[i] = fm_point(m_log1_q, win_tail[c][LabelW*(i-1)+:LabelW]);
          end
        end

        // Antenna 1's half repeats it
        if (two1_q) begin
          regressor[Half] = hold_f0_1_q ? '0 : point0_1_q;
          for (int i = Half + 1; i < Taps; i++) begin
            regressor[i] = '0;
            if (3'(i - Half) <= l1_q) begin
              regressor[i] = fm_point(m_log1_q, win_tail[c][LabelW*(i-Half-1)+:LabelW]);
            end
          end
        end
      end

      // Error of each tap's antenna
      always_comb begin
        for (int i = 0; i < Taps; i++) begin
          tap_scaled_re[i] = (two1_q && i >= Half) ? ant1_scaled_re1_q : scaled_re1_q;
          tap_scaled_im[i] = (two1_q && i >= Half) ? ant1_scaled_im1_q : scaled_im1_q;
        end
      end

      // e times conj(a), real and imaginary parts in two products each
      always_comb begin
        for (int i = 0; i < Taps; i++) begin
          prod_rr[i] = prod_t'(tap_scaled_re[i]) * prod_t'(regressor[i].re);
          prod_ii[i] = prod_t'(tap_scaled_im[i]) * prod_t'(regressor[i].im);
          prod_ir[i] = prod_t'(tap_scaled_im[i]) * prod_t'(regressor[i].re);
          prod_ri[i] = prod_t'(tap_scaled_re[i]) * prod_t'(regressor[i].im);
        end
      end

      // An INIT write has a zero gradient, but its regressor comes from a tail that may never
      // have been written, so the products are cleared to keep unknown values out of a
      // four-state simulation.
      always_ff @(posedge clk) begin
        if (valid1_q[c]) begin
          for (int i = 0; i < Taps; i++) begin
            prod_rr2_q[i] <= init1_q ? '0 : prod_rr[i];
            prod_ii2_q[i] <= init1_q ? '0 : prod_ii[i];
            prod_ir2_q[i] <= init1_q ? '0 : prod_ir[i];
            prod_ri2_q[i] <= init1_q ? '0 : prod_ri[i];
          end
          taps2_q <= init1_q ? init_taps1_q : win_taps[c];
          row2_q  <= row1_q;
        end
      end

      // Tap plus rounded gradient: the tap sits above the rounding half LSB.
      always_comb begin
        for (int i = 0; i < Taps; i++) begin
          sum_re[i] = sum_t'(prod_rr2_q[i]) + sum_t'(prod_ii2_q[i]) +
              sum_t'($signed({taps2_q[i].re, 1'b1, (GradFrac - 1)'(0)}));
          sum_im[i] = sum_t'(prod_ir2_q[i]) - sum_t'(prod_ri2_q[i]) +
              sum_t'($signed({taps2_q[i].im, 1'b1, (GradFrac - 1)'(0)}));
          shift_re[i] = shift_t'(sum_re[i] >>> GradFrac);
          shift_im[i] = shift_t'(sum_im[i] >>> GradFrac);
          tap_sat[i] = 1'b0;
          if (shift_re[i] > shift_t'(TapMax)) begin
            updated[i].re = TapMax;
            tap_sat[i] = 1'b1;
          end else if (shift_re[i] < shift_t'(TapMin)) begin
            updated[i].re = TapMin;
            tap_sat[i] = 1'b1;
          end else begin
            updated[i].re = TapW'(shift_re[i]);
          end
          if (shift_im[i] > shift_t'(TapMax)) begin
            updated[i].im = TapMax;
            tap_sat[i] = 1'b1;
          end else if (shift_im[i] < shift_t'(TapMin)) begin
            updated[i].im = TapMin;
            tap_sat[i] = 1'b1;
          end else begin
            updated[i].im = TapW'(shift_im[i]);
          end
        end
      end

      always_ff @(posedge clk) begin
        if (valid2_q[c]) begin
          taps3_q <= updated;
          row3_q  <= row2_q;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sat3_q[c] <= 1'b0;
        end else begin
          sat3_q[c] <= valid2_q[c] && tap_sat != '0;
        end
      end

      assign wr_row[c]  = row3_q;
      assign wr_taps[c] = taps3_q;
    end else begin : g_unused
      assign sat3_q[c]  = 1'b0;
      assign wr_row[c]  = '0;
      assign wr_taps[c] = '0;
    end
  end

  // Write port
  assign wr_en   = valid3_q;
  assign wr_bank = bank3_q;

  // Saturation events
  logic [CountW-1:0] sat_sum;

  always_comb begin
    sat_sum = '0;
    for (int c = 0; c < GMaxAll; c++) begin
      sat_sum = sat_sum + CountW'(sat3_q[c]);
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
    sat_ctx <= ctx3_q;
  end

  logic unused_inputs;
  assign unused_inputs = ^{sel, win_tail, win_taps};

  // Assertions
`ifndef SYNTHESIS
  a_write_follows_select :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en != '0 |-> $past(writes, 3));

  a_saturation_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) sat_valid |-> $past(
      wr_en != '0
  ) && 32'(sat_count) <= 32'($past(
      $countones(wr_en)
  )));

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en != '0 |-> !$isunknown(
      wr_taps
  ) && !$isunknown(
      wr_row
  ) && !$isunknown(
      wr_bank
  ));

  a_init_taps_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      writes && sel.step == StepInit |-> !$isunknown(
      sel.init.taps
  ));

  for (genvar c = 0; c < GMaxAll; c++) begin : g_check
    if (c < Columns) begin : g_used
      a_lane_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          writes && sel.lane[c].valid |->
          !$isunknown(
          sel.lane[c].e
      ) && !$isunknown(
          sel.lane[c].label
      ) && !$isunknown(
          sel.lane[c].row
      ) && (!sel.cfg.two_antennas || !$isunknown(
          sel.lane[c].ant1_e
      )));

      // A one-antenna destination steps every tap, the upper half included, with antenna 0's
      // error, whatever ant1_e holds.
      a_one_antenna_error :
      assert property (@(posedge clk) disable iff (!rst_n) valid1_q[c] && !two1_q |->
          g_lane[c].g_used.ant1_scaled_re1_q == '0 && g_lane[c].g_used.ant1_scaled_im1_q == '0 &&
          g_lane[c].g_used.tap_scaled_re[Taps-1] == g_lane[c].g_used.scaled_re1_q &&
          g_lane[c].g_used.tap_scaled_im[Taps-1] == g_lane[c].g_used.scaled_im1_q);

      a_copy_is_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid1_q[c] && (init1_q || g_lane[c].g_used.scaled_re1_q == '0 &&
          g_lane[c].g_used.scaled_im1_q == '0 && g_lane[c].g_used.ant1_scaled_re1_q == '0 &&
          g_lane[c].g_used.ant1_scaled_im1_q == '0) |=>
          g_lane[c].g_used.updated == g_lane[c].g_used.taps2_q &&
          g_lane[c].g_used.tap_sat == '0);
    end else begin : g_unused
      a_lane_unused :
      assert property (@(posedge clk) disable iff (!rst_n) sel.valid |-> !sel.lane[c].valid);
    end
  end
`endif

endmodule
