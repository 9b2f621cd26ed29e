// One-read one-write RAM wrapper
module fm_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter type data_t = logic [31:0],
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic  [AddrW-1:0] rd_addr,
    output data_t             rd_data,
    input  logic              wr_en,
    input  logic  [AddrW-1:0] wr_addr,
    input  data_t             wr_data
);

`ifdef FM_SYNTH_MACROS

  // Macro hook, tiled onto PDK macros by syn/fm_ram_macros.sv
  localparam int unsigned Width = $bits(data_t);

  logic [Width-1:0] macro_rd_data;

  fm_ram_1r1w_macro #(
      .Depth(Depth),
      .Width(Width)
  ) u_macro (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(macro_rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  assign rd_data = data_t'(macro_rd_data);

`else

  // Behavioural array
  data_t mem_q[Depth];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem_q[wr_addr] <= wr_data;
    end
  end

  // A read that meets a write to the same address returns X in simulation, as a macro would.
  always_ff @(posedge clk) begin
    if (rd_en) begin
`ifndef SYNTHESIS
      if (wr_en && rd_addr == wr_addr) begin
        rd_data <= 'x;
      end else begin
        rd_data <= mem_q[rd_addr];
      end
`else
      rd_data <= mem_q[rd_addr];
`endif
    end
  end

`endif

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "fm_ram_1r1w: Depth must be at least 2");
  end

  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr));

  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr));

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> 32'(rd_addr) < Depth);

  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> 32'(wr_addr) < Depth);

  a_no_collision :
  assert property (@(posedge clk) rd_en && wr_en |-> rd_addr != wr_addr);
`endif

endmodule
