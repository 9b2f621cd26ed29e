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

  assign rst_no = sync_q[Stages-1];

  // Assertions
`ifndef SYNTHESIS
  a_held_in_reset :
  assert property (@(posedge clk) !rst_ni |=> !rst_no);

  a_release_after_stages :
  assert property (@(posedge clk) disable iff (!rst_ni) $rose(rst_no) |-> $past(rst_ni, Stages));
`endif

endmodule
