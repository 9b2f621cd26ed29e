// Single-port RAM wrapper
module fm_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter type data_t = logic [31:0],
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic  [AddrW-1:0] addr,
    input  data_t             wdata,
    output data_t             rdata
);

`ifdef FM_SYNTH_MACROS

  // Macro hook, tiled onto PDK macros by syn/fm_ram_macros.sv
  localparam int unsigned Width = $bits(data_t);

  logic [Width-1:0] macro_rdata;

  fm_ram_1p_macro #(
      .Depth(Depth),
      .Width(Width)
  ) u_macro (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(macro_rdata)
  );

  assign rdata = data_t'(macro_rdata);

`else

  // Behavioural array
  data_t mem_q[Depth];

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem_q[addr] <= wdata;
    end
  end

  // A write cycle leaves rdata undefined (X in simulation), so callers never use it.
  always_ff @(posedge clk) begin
    if (en) begin
`ifndef SYNTHESIS
      if (we) begin
        rdata <= 'x;
      end else begin
        rdata <= mem_q[addr];
      end
`else
      if (!we) begin
        rdata <= mem_q[addr];
      end
`endif
    end
  end

`endif

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "fm_ram_1p: Depth must be at least 2");
  end

  a_addr_known :
  assert property (@(posedge clk) en |-> !$isunknown(addr) && !$isunknown(we));

  a_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < Depth);
`endif

endmodule
