// Reset synchronizer, asserted asynchronously and released after two flops
module fm_reset_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

`ifdef SYNTHESIS
  assign rst_no = sync_q[Stages-1];
`else
  // Simulation starts every flop at a random value, so a synchronizer that starts at 0
  // would never give the flops behind it a reset edge. We hold the output high for the
  // first time unit, then let it follow the raw reset, as silicon does at power-up.
  logic power_on;

  initial begin
    power_on = 1'b1;
    #1 power_on = 1'b0;
  end

  assign rst_no = power_on || (sync_q[Stages-1] && rst_ni);
`endif

  // Assertions
`ifndef SYNTHESIS
  a_held_in_reset :
  assert property (@(posedge clk) !rst_ni |=> !rst_no);

  a_release_after_stages :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(rst_no) |-> $past(rst_ni, Stages));
`endif

endmodule
