// Complex dot product of two tap vectors, exact, four cycles from input to output. With split
// set, sum is the lower half of the taps and sum1 the upper half, as two antennas need.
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
    input  logic                              split,
    output logic [     1:0][SumW-1:0]         sum,
    output logic [     1:0][SumW-1:0]         sum1
);

  localparam int unsigned ProdW = AW + BW;
  localparam int unsigned Pairs = Taps / 2;
  localparam int unsigned HalfPairs = Pairs / 2;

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

  // Halves of the taps
  sum_t [1:0] half_re_q;
  sum_t [1:0] half_im_q;

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      sum_t total_re;
      sum_t total_im;
      total_re = '0;
      total_im = '0;
      for (int p = 0; p < HalfPairs; p++) begin
        total_re = total_re + pair_re_q[h*HalfPairs+p];
        total_im = total_im + pair_im_q[h*HalfPairs+p];
      end
      half_re_q[h] <= total_re;
      half_im_q[h] <= total_im;
    end
  end

  logic [2:0] split_q;

  always_ff @(posedge clk) begin
    split_q <= {split_q[1:0], split};
  end

  // Final sum, or the two halves apart
  always_ff @(posedge clk) begin
    if (split_q[2]) begin
      sum[0]  <= half_re_q[0];
      sum[1]  <= half_im_q[0];
      sum1[0] <= half_re_q[1];
      sum1[1] <= half_im_q[1];
    end else begin
      sum[0] <= half_re_q[0] + half_re_q[1];
      sum[1] <= half_im_q[0] + half_im_q[1];
      sum1   <= '0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Taps % 8 == 0 && Taps <= 16)
    else $fatal(1, "fm_ffe_dot: Taps must be 8 or 16");
  end
`endif

endmodule
