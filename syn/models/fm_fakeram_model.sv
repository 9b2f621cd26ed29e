// Simulation model of an ASAP7 fakeram7 macro
module fm_fakeram_model #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // The Liberty file promises data only after a read, so a write or an idle cycle returns X.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(ce_in) && (!ce_in || !$isunknown(we_in)));

  a_addr_range :
  assert property (@(posedge clk) ce_in |-> 32'(addr_in) < Depth);
`endif

endmodule
