// Complex dot product of two tap vectors, exact, four cycles from input to output
module fm_ffe_dot #(
    parameter int unsigned Taps = 16,
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 12,
    parameter bit Conj = 1'b0,
    localparam int unsigned SumW = AW + BW + 1 + $clog2(Taps)
) (
    input  logic                              clk,
    input  logic [Taps-1:0][     1:0][AW-1:0] a,
    input  logic [Taps-1:0][     1:0][BW-1:0] b,
    output logic [     1:0][SumW-1:0]         sum
);

  localparam int unsigned ProdW = AW + BW;
  localparam int unsigned Pairs = Taps / 2;
  localparam int unsigned Quads = Taps / 8;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic signed [SumW-1:0] sum_t;

  // Products, index 0 is re and 1 is im
  prod_t [Taps-1:0] rr_q;
  prod_t [Taps-1:0] ii_q;
  prod_t [Taps-1:0] ri_q;
  prod_t [Taps-1:0] ir_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < Taps; i++) begin
      rr_q[i] <= prod_t'($signed(a[i][0])) * prod_t'($signed(b[i][0]));
      ii_q[i] <= prod_t'($signed(a[i][1])) * prod_t'($signed(b[i][1]));
      ri_q[i] <= prod_t'($signed(a[i][0])) * prod_t'($signed(b[i][1]));
      ir_q[i] <= prod_t'($signed(a[i][1])) * prod_t'($signed(b[i][0]));
    end
  end

  // Complex terms, added in pairs
  sum_t [Pairs-1:0] pair_re_q;
  sum_t [Pairs-1:0] pair_im_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < Pairs; p++) begin
      if (Conj) begin
        pair_re_q[p] <= sum_t'(rr_q[2*p]) + sum_t'(ii_q[2*p]) + sum_t'(rr_q[2*p+1]) +
            sum_t'(ii_q[2*p+1]);
        pair_im_q[p] <= sum_t'(ir_q[2*p]) - sum_t'(ri_q[2*p]) + sum_t'(ir_q[2*p+1]) -
            sum_t'(ri_q[2*p+1]);
      end else begin
        pair_re_q[p] <= sum_t'(rr_q[2*p]) - sum_t'(ii_q[2*p]) + sum_t'(rr_q[2*p+1]) -
            sum_t'(ii_q[2*p+1]);
        pair_im_q[p] <= sum_t'(ri_q[2*p]) + sum_t'(ir_q[2*p]) + sum_t'(ri_q[2*p+1]) +
            sum_t'(ir_q[2*p+1]);
      end
    end
  end

  // Groups of four pairs
  sum_t [Quads-1:0] quad_re_q;
  sum_t [Quads-1:0] quad_im_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < Quads; q++) begin
      quad_re_q[q] <= pair_re_q[4*q] + pair_re_q[4*q+1] + pair_re_q[4*q+2] + pair_re_q[4*q+3];
      quad_im_q[q] <= pair_im_q[4*q] + pair_im_q[4*q+1] + pair_im_q[4*q+2] + pair_im_q[4*q+3];
    end
  end

  // Final sum
  always_ff @(posedge clk) begin
    sum_t total_re;
    sum_t total_im;
    total_re = '0;
    total_im = '0;
    for (int q = 0; q < Quads; q++) begin
      total_re = total_re + quad_re_q[q];
      total_im = total_im + quad_im_q[q];
    end
    sum[0] <= total_re;
    sum[1] <= total_im;
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Taps % 8 == 0 && Taps <= 16)
    else $fatal(1, "fm_ffe_dot: Taps must be 8 or 16");
  end
`endif

endmodule
