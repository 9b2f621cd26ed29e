// Residual ISI of every source column from its own taps and tail
module fm_est_isi
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Taps = int'(CFG.taps)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic     [GMaxAll-1:0]           valid,
    input  logic     [        2:0]           l,
    input  logic     [        2:0]           m_log,
    input  logic                             two_antennas,
    input  fm_tap_t  [GMaxAll-1:0][Taps-1:0] taps,
    input  fm_tail_t [GMaxAll-1:0]           tail,
    output fm_isi_t  [GMaxAll-1:0]           isi,
    output fm_tap_t  [GMaxAll-1:0]           f0,
    output fm_isi_t  [GMaxAll-1:0]           ant1_isi,
    output fm_tap_t  [GMaxAll-1:0]           ant1_f0
);

  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned Terms = TapsAll;  // padded to a power of two, term 0 stays zero
  localparam int unsigned ProdW = TapW + PointW;
  localparam int unsigned Half = Taps / 2;  // antenna 1's tap i is tap Half + i
  localparam bit SplitPairs = Half == 2;  // the antennas part at the pairs, else at the quads

  typedef logic signed [IsiW-1:0] isi_sum_t;

  // Column valid and antenna count per stage, stage 3 .. 5
  logic [GMaxAll-1:0] valid_q[3];
  logic [        2:0] two_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < 3; s++) begin
        valid_q[s] <= '0;
      end
      two_q <= '0;
    end else begin
      valid_q[0] <= valid;
      valid_q[1] <= valid_q[0];
      valid_q[2] <= valid_q[1];
      two_q <= {two_q[1:0], two_antennas};
    end
  end

  for (genvar c = 0; c < GMaxAll; c++) begin : g_column
    if (c < Columns) begin : g_used
      fm_point_t [Terms-1:0] point;
      isi_sum_t  [Terms-1:0] term_re;
      isi_sum_t  [Terms-1:0] term_im;
      isi_sum_t  [Terms-1:0] term_re_q;
      isi_sum_t  [Terms-1:0] term_im_q;
      isi_sum_t  [      3:0] pair_re_q;
      isi_sum_t  [      3:0] pair_im_q;
      isi_sum_t  [      1:0] quad_re_q;
      isi_sum_t  [      1:0] quad_im_q;
      fm_tap_t   [      3:0] f0_q;
      fm_tap_t   [      3:0] ant1_f0_q;

      // Regressor points, zero above L
      always_comb begin
        point = '0;
        for (int i = 1; i < Taps; i++) begin
          if (3'(i) <= l) begin
            point[i] = fm_point(m_log, tail[c][LabelW*(i-1)+:LabelW]);
          end
        end

        // Antenna 1's half takes the same points, and none for its f_0
        if (two_antennas) begin
          for (int i = Half; i < Taps; i++) begin
            point[i] = '0;
            if (i > Half && 3'(i - Half) <= l) begin
              point[i] = fm_point(m_log, tail[c][LabelW*(i-Half-1)+:LabelW]);
            end
          end
        end
      end

      // Complex products, stage 2
      logic signed [ProdW-1:0] prod_rr[Terms];
      logic signed [ProdW-1:0] prod_ii[Terms];
      logic signed [ProdW-1:0] prod_ri[Terms];
      logic signed [ProdW-1:0] prod_ir[Terms];

      always_comb begin
        term_re = '0;
        term_im = '0;
        for (int i = 0; i < Terms; i++) begin
          prod_rr[i] = '0;
          prod_ii[i] = '0;
          prod_ri[i] = '0;
          prod_ir[i] = '0;
        end
        for (int i = 1; i < Taps; i++) begin
          prod_rr[i] = ProdW'(taps[c][i].re) * ProdW'(point[i].re);
          prod_ii[i] = ProdW'(taps[c][i].im) * ProdW'(point[i].im);
          prod_ri[i] = ProdW'(taps[c][i].re) * ProdW'(point[i].im);
          prod_ir[i] = ProdW'(taps[c][i].im) * ProdW'(point[i].re);
          term_re[i] = IsiW'(prod_rr[i]) - IsiW'(prod_ii[i]);
          term_im[i] = IsiW'(prod_ri[i]) + IsiW'(prod_ir[i]);
        end
      end

      // Adder tree, stages 3 to 5. With two antennas, antenna 1's half of the terms ends in
      // the second quad (the small build moves its pair there) and goes out as ant1_isi.
      always_ff @(posedge clk) begin
        if (valid[c]) begin
          term_re_q <= term_re;
          term_im_q <= term_im;
          f0_q[0] <= taps[c][0];
          ant1_f0_q[0] <= two_antennas ? taps[c][Half] : '0;
        end
        if (valid_q[0][c]) begin
          for (int j = 0; j < 4; j++) begin
            pair_re_q[j] <= term_re_q[2*j] + term_re_q[2*j+1];
            pair_im_q[j] <= term_im_q[2*j] + term_im_q[2*j+1];
          end
          f0_q[1] <= f0_q[0];
          ant1_f0_q[1] <= ant1_f0_q[0];
        end
        if (valid_q[1][c]) begin
          if (SplitPairs) begin
            quad_re_q[0] <= pair_re_q[0] + (two_q[1] ? '0 : pair_re_q[1]);
            quad_im_q[0] <= pair_im_q[0] + (two_q[1] ? '0 : pair_im_q[1]);
            quad_re_q[1] <= two_q[1] ? pair_re_q[1] : pair_re_q[2] + pair_re_q[3];
            quad_im_q[1] <= two_q[1] ? pair_im_q[1] : pair_im_q[2] + pair_im_q[3];
          end else begin
            for (int j = 0; j < 2; j++) begin
              quad_re_q[j] <= pair_re_q[2*j] + pair_re_q[2*j+1];
              quad_im_q[j] <= pair_im_q[2*j] + pair_im_q[2*j+1];
            end
          end
          f0_q[2] <= f0_q[1];
          ant1_f0_q[2] <= ant1_f0_q[1];
        end
        if (valid_q[2][c]) begin
          isi[c].re <= quad_re_q[0] + (two_q[2] ? '0 : quad_re_q[1]);
          isi[c].im <= quad_im_q[0] + (two_q[2] ? '0 : quad_im_q[1]);
          ant1_isi[c].re <= two_q[2] ? quad_re_q[1] : '0;
          ant1_isi[c].im <= two_q[2] ? quad_im_q[1] : '0;
          f0_q[3] <= f0_q[2];
          ant1_f0_q[3] <= ant1_f0_q[2];
        end
      end

      assign f0[c] = f0_q[3];
      assign ant1_f0[c] = ant1_f0_q[3];
    end else begin : g_unused
      assign isi[c] = '0;
      assign f0[c] = '0;
      assign ant1_isi[c] = '0;
      assign ant1_f0[c] = '0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{valid, taps, tail, two_q[0]};

  // Assertions
`ifndef SYNTHESIS
  for (genvar c = 0; c < GMaxAll; c++) begin : g_check
    if (c < Columns) begin : g_used
      a_inputs_known :
      assert property (@(posedge clk) disable iff (!rst_n) valid[c] |-> !$isunknown(
          taps[c]
      ) && !$isunknown(
          tail[c]
      ) && !$isunknown(
          l
      ));

      a_output_known :
      assert property (@(posedge clk) disable iff (!rst_n) valid[c] |-> ##4 !$isunknown(
          isi[c]
      ) && !$isunknown(
          f0[c]
      ) && !$isunknown(
          ant1_isi[c]
      ) && !$isunknown(
          ant1_f0[c]
      ));

      a_one_antenna_ant1_zero :
      assert property (@(posedge clk) disable iff (!rst_n) valid[c] && !two_antennas |-> ##4
          ant1_isi[c] == '0 && ant1_f0[c] == '0);
    end else begin : g_unused
      a_column_unused :
      assert property (@(posedge clk) disable iff (!rst_n) !valid[c]);
    end
  end

  a_memory_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) valid != '0 |-> 32'(l) < Taps);

  a_antenna_half_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) valid != '0 && two_antennas |->
      32'(l) < Half);
`endif

endmodule
