// Cubic interpolator of the timing epoch, one component of every column.
// The four coefficient sets of a step, one per integer part -2 .. 1 of the epoch, are formed
// once from the seven samples around the next pair with additions only. Every column then
// picks the set of its own integer part and runs Horner's rule in the epoch fraction, three
// multiply and add steps for the sample and two for the derivative.
module fm_timing_interp
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Cols = int'(CFG.g_max),
    localparam int unsigned Window = 7
) (
    input  logic                                  clk,
    input  logic signed [Window-1:0][SampleW-1:0] window,  // s(2j - 1) .. s(2j + 5) at stage 2
    input  logic signed [  Cols-1:0][ EpochW-1:0] epoch,   // predicted epoch at stage 4
    output logic signed [  Cols-1:0][SampleW-1:0] sample,  // at stage 11
    output logic signed [  Cols-1:0][ DerivW-1:0] deriv    // at stage 11
);

  localparam int unsigned Sets = 4;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned CoefW = 16;
  localparam int unsigned TripleW = CoefW + 1;
  localparam int unsigned MuW = EpochMuW + 1;
  localparam int unsigned HornerFrac = 12;
  localparam int unsigned SampleH2W = 17;
  localparam int unsigned SampleH1W = 17;
  localparam int unsigned DerivG1W = 18;
  localparam int unsigned WideW = 20;
  localparam int unsigned MuLow = EpochFrac - EpochMuW;
  localparam logic [HornerFrac-1:0] Half = HornerFrac'(1) << (HornerFrac - 1);

  typedef logic signed [SampleW-1:0] sample_t;

  // Differences of one set, x_(-1) .. x_2 being the samples around its integer part
  typedef struct packed {
    logic signed [SampleW:0]   step;    // x_0 - x_1
    logic signed [SampleW:0]   span;    // x_2 - x_(-1)
    logic signed [SampleW:0]   slope;   // x_1 - x_(-1), which is a_1
    logic signed [SampleW+1:0] bend;    // 2·x_(-1) - x_2 - x_0
    sample_t                   center;  // x_0, so a_0 = 2·x_0
  } partial_t;

  typedef struct packed {
    logic signed [CoefW-1:0]   a3;
    logic signed [TripleW-1:0] a3_triple;
    logic signed [CoefW-1:0]   a2;
    logic signed [SampleW:0]   a1;
    sample_t                   center;
  } coef_t;

  function automatic sample_t sat_sample(input logic signed [WideW-1:0] value);
    logic signed [WideW-1:0] high;
    logic signed [WideW-1:0] low;
    high = WideW'(2 ** (SampleW - 1) - 1);
    low  = -high - 1;
    if (value > high) return SampleW'(high);
    if (value < low) return SampleW'(low);
    return SampleW'(value);
  endfunction

  function automatic logic signed [DerivW-1:0] sat_deriv(input logic signed [WideW-1:0] value);
    logic signed [WideW-1:0] high;
    logic signed [WideW-1:0] low;
    high = WideW'(2 ** (DerivW - 1) - 1);
    low  = -high - 1;
    if (value > high) return DerivW'(high);
    if (value < low) return DerivW'(low);
    return DerivW'(value);
  endfunction

  // Coefficient sets, set i for the integer part i - 2. An element of a packed port is unsigned,
  // so the samples are taken into signed variables first.
  sample_t  [Window-1:0] x;
  partial_t [  Sets-1:0] partial_s3;
  coef_t    [  Sets-1:0] coef_s4;

  always_comb begin
    for (int i = 0; i < Window; i++) begin
      x[i] = window[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Sets; i++) begin
      partial_s3[i].step <= (SampleW + 1)'(x[i+1]) - (SampleW + 1)'(x[i+2]);
      partial_s3[i].span <= (SampleW + 1)'(x[i+3]) - (SampleW + 1)'(x[i]);
      partial_s3[i].slope <= (SampleW + 1)'(x[i+2]) - (SampleW + 1)'(x[i]);
      partial_s3[i].bend   <= ((SampleW + 2)'(x[i]) <<< 1) - (SampleW + 2)'(x[i+3]) -
          (SampleW + 2)'(x[i+1]);
      partial_s3[i].center <= x[i+1];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Sets; i++) begin
      coef_s4[i].a3 <= CoefW'(partial_s3[i].span) + CoefW'(partial_s3[i].step) +
          (CoefW'(partial_s3[i].step) <<< 1);
      coef_s4[i].a3_triple <= (TripleW'(partial_s3[i].span) + (TripleW'(partial_s3[i].span) <<< 1)) +
          (TripleW'(partial_s3[i].step) + (TripleW'(partial_s3[i].step) <<< 3));
      coef_s4[i].a2 <= CoefW'(partial_s3[i].bend) - (CoefW'(partial_s3[i].step) <<< 2);
      coef_s4[i].a1 <= partial_s3[i].slope;
      coef_s4[i].center <= partial_s3[i].center;
    end
  end

  // Horner's rule per column. Each rounding is folded into the add that follows it: a constant
  // half sits in the low bits below the shifted coefficient, which gives exactly
  // a + rnd(p, 12). The last step takes rnd(a_0 + rnd(p, 12), 1) as rnd(p + 2^13·x_0 + 2^11, 13),
  // which adds 3·2^11 before the shift.
  for (genvar c = 0; c < Cols; c++) begin : g_col
    logic        [         SetW-1:0] set_index;
    coef_t                           coef_s5;
    logic signed [          MuW-1:0] mu_s5;
    logic signed [    CoefW+MuW-1:0] p3_s6;
    logic signed [  TripleW+MuW-1:0] q3_s6;
    logic signed [        CoefW-1:0] a2_s6;
    logic signed [        SampleW:0] a1_s6;
    sample_t                         center_s6;
    logic signed [          MuW-1:0] mu_s6;
    logic signed [    CoefW+MuW+1:0] h2_sum;
    logic signed [  TripleW+MuW+1:0] g1_sum;
    logic signed [    SampleH2W-1:0] h2_s7;
    logic signed [     DerivG1W-1:0] g1_s7;
    logic signed [        SampleW:0] a1_s7;
    sample_t                         center_s7;
    logic signed [          MuW-1:0] mu_s7;
    logic signed [SampleH2W+MuW-1:0] p2_s8;
    logic signed [ DerivG1W+MuW-1:0] q2_s8;
    logic signed [        SampleW:0] a1_s8;
    sample_t                         center_s8;
    logic signed [          MuW-1:0] mu_s8;
    logic signed [  SampleH2W+MuW:0] h1_sum;
    logic signed [   DerivG1W+MuW:0] g0_sum;
    logic signed [    SampleH1W-1:0] h1_s9;
    logic signed [       DerivW-1:0] deriv_s9;
    sample_t                         center_s9;
    logic signed [          MuW-1:0] mu_s9;
    logic signed [SampleH1W+MuW-1:0] p1_s10;
    logic signed [       DerivW-1:0] deriv_s10;
    sample_t                         center_s10;
    logic signed [  SampleH1W+MuW:0] h0_sum;

    // Set of the integer part
    assign set_index = {~epoch[c][EpochW-1], epoch[c][EpochW-2]};

    always_ff @(posedge clk) begin
      coef_s5 <= coef_s4[set_index];
      mu_s5   <= {1'b0, epoch[c][MuLow+:EpochMuW]};
    end

    // a_3·μ and 3·a_3·μ
    always_ff @(posedge clk) begin
      p3_s6     <= coef_s5.a3 * mu_s5;
      q3_s6     <= coef_s5.a3_triple * mu_s5;
      a2_s6     <= coef_s5.a2;
      a1_s6     <= coef_s5.a1;
      center_s6 <= coef_s5.center;
      mu_s6     <= mu_s5;
    end

    // h_2 and g_1
    assign h2_sum = (CoefW + MuW + 2)'(p3_s6) + (CoefW + MuW + 2)'($signed({a2_s6, Half}));
    assign g1_sum = (TripleW + MuW + 2)'(q3_s6) + (TripleW + MuW + 2)'($signed(
        {a2_s6, 1'b0, Half}
    ));

    always_ff @(posedge clk) begin
      h2_s7     <= SampleH2W'(h2_sum >>> HornerFrac);
      g1_s7     <= DerivG1W'(g1_sum >>> HornerFrac);
      a1_s7     <= a1_s6;
      center_s7 <= center_s6;
      mu_s7     <= mu_s6;
    end

    always_ff @(posedge clk) begin
      p2_s8     <= h2_s7 * mu_s7;
      q2_s8     <= g1_s7 * mu_s7;
      a1_s8     <= a1_s7;
      center_s8 <= center_s7;
      mu_s8     <= mu_s7;
    end

    // h_1 and the derivative
    assign h1_sum = (SampleH2W + MuW + 1)'(p2_s8) + (SampleH2W + MuW + 1)'($signed({a1_s8, Half}));
    assign g0_sum = (DerivG1W + MuW + 1)'(q2_s8) + (DerivG1W + MuW + 1)'($signed({a1_s8, Half}));

    always_ff @(posedge clk) begin
      h1_s9     <= SampleH1W'(h1_sum >>> HornerFrac);
      deriv_s9  <= sat_deriv(WideW'(g0_sum >>> HornerFrac));
      center_s9 <= center_s8;
      mu_s9     <= mu_s8;
    end

    always_ff @(posedge clk) begin
      p1_s10     <= h1_s9 * mu_s9;
      deriv_s10  <= deriv_s9;
      center_s10 <= center_s9;
    end

    // Sample
    assign h0_sum = (SampleH1W + MuW + 1)'(p1_s10) + (SampleH1W + MuW + 1)'($signed(
        {center_s10, 2'b11, Half[HornerFrac-2:0]}
    ));

    always_ff @(posedge clk) begin
      sample[c] <= sat_sample(WideW'(h0_sum >>> (HornerFrac + 1)));
      deriv[c]  <= deriv_s10;
    end
  end

endmodule
