// Simulation model of an ASAP7 fakeregfile macro
module fm_fakeregfile_model #(
    parameter  int unsigned Depth = 32,
    parameter  int unsigned Width = 46,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [Width-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [Width-1:0] wmask_in
);

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The Liberty file promises data only after a read, so anything else returns X. A read that
  // meets a write to the same word returns X as well.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && raddr_in == waddr_in)) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_ren_known :
  assert property (@(posedge rclk) !$isunknown(ren_in));

  a_wen_known :
  assert property (@(posedge wclk) !$isunknown(wen_in));

  a_raddr_range :
  assert property (@(posedge rclk) ren_in |-> 32'(raddr_in) < Depth);

  a_waddr_range :
  assert property (@(posedge wclk) wen_in |-> 32'(waddr_in) < Depth);
`endif

endmodule
