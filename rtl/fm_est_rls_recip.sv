// Reciprocal of the RLS denominator
//
// We normalize d to a 24-bit mantissa x in [1, 2) and its exponent t, look up a 64-entry
// seed of 1/x and refine it with two Newton steps y = y·(2 - x·y). Every stage holds one
// multiply or one rounding, so the result leaves ten cycles after d arrives, and 1/d is
// y·2^(12-t) in units of 2^-36.
module fm_est_rls_recip
  import fm_pkg::*;
#(
    parameter int unsigned DW = 48,
    localparam int unsigned RecipW = 26,
    localparam int unsigned ExpW = $clog2(DW)
) (
    input  logic              clk,
    input  logic [    DW-1:0] d,
    output logic [RecipW-1:0] y,
    output logic [  ExpW-1:0] t
);

  localparam int unsigned XW = 24;
  localparam int unsigned XFrac = XW - 1;
  localparam int unsigned RecipFrac = 24;
  localparam int unsigned IndexW = 6;
  localparam int unsigned SeedW = 16;
  localparam int unsigned HW = XW + RecipW;
  localparam int unsigned NewtonSteps = 2;
  localparam int unsigned Latency = 2 + 4 * NewtonSteps;

  typedef logic [SeedW-1:0] seed_t;
  typedef seed_t [(1<<IndexW)-1:0] seed_table_t;

  // Seed T[i] = floor(2^23 / (129 + 2i) + 1/2), 2^16 over the middle of the interval
  function automatic seed_table_t seed_table();
    seed_table_t table_out;
    for (int i = 0; i < (1 << IndexW); i++) begin
      table_out[i] = seed_t'(((1 << 24) + (129 + 2 * i)) / (2 * (129 + 2 * i)));
    end
    return table_out;
  endfunction

  localparam seed_table_t SeedTable = seed_table();
  localparam logic [RecipW-1:0] Two = RecipW'(1) << (RecipFrac + 1);

  // Leading one and mantissa
  logic [ExpW-1:0] lead;
  logic [  XW-1:0] mantissa;

  always_comb begin
    lead = '0;
    for (int b = 0; b < DW; b++) begin
      if (d[b]) lead = ExpW'(b);
    end
    if (lead >= ExpW'(XFrac)) begin
      mantissa = XW'(d >> (lead - ExpW'(XFrac)));
    end else begin
      mantissa = XW'(d << (ExpW'(XFrac) - lead));
    end
  end

  // x_q[s] and t_q[s] hold the values of the input s + 1 cycles ago.
  logic [  XW-1:0] x_q   [Latency];
  logic [ExpW-1:0] t_q   [Latency];
  logic [  RecipW-1:0] seed_q;

  always_ff @(posedge clk) begin
    x_q[0] <= mantissa;
    t_q[0] <= lead;
    for (int s = 1; s < Latency; s++) begin
      x_q[s] <= x_q[s-1];
      t_q[s] <= t_q[s-1];
    end
  end

  // Table seed
  always_ff @(posedge clk) begin
    seed_q <= RecipW'(SeedTable[x_q[0][XFrac-1-:IndexW]]) << (RecipFrac - SeedW);
  end

  // Newton steps, four stages each
  logic [RecipW-1:0] y_in[NewtonSteps+1];

  assign y_in[0] = seed_q;

  for (genvar n = 0; n < NewtonSteps; n++) begin : g_newton
    logic [HW-1:0] xy_q;
    logic [RecipW-1:0] y1_q;
    logic [RecipW-1:0] y2_q;
    logic [RecipW-1:0] y3_q;
    logic [RecipW-1:0] c_q;
    logic [2*RecipW-1:0] yc_q;
    logic [RecipW-1:0] y_round;
    logic [XW-1:0] x_now;

    assign x_now = x_q[1+4*n];

    always_ff @(posedge clk) begin
      xy_q <= HW'(x_now) * HW'(y_in[n]);
      y1_q <= y_in[n];
      c_q  <= Two - RecipW'((xy_q + HW'(1 << (XFrac - 1))) >> XFrac);
      y2_q <= y1_q;
      yc_q <= (2 * RecipW)'(y2_q) * (2 * RecipW)'(c_q);
      y3_q <= y_round;
    end

    assign y_round   = RecipW'((yc_q + (2 * RecipW)'(1 << (RecipFrac - 1))) >> RecipFrac);
    assign y_in[n+1] = y3_q;
  end

  assign y = y_in[NewtonSteps];
  assign t = t_q[Latency-1];

endmodule
