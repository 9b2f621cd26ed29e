// Handshake rules of one valid/ready channel, seen from the engine's side
module fm_axis_checker #(
    parameter int unsigned PayloadW = 8,
    parameter bit DutIsSource = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input logic [PayloadW-1:0] payload
);

  // Rising edges seen with rst_n high, saturating
  logic [1:0] high_edges;
  logic quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) high_edges <= '0;
    else if (high_edges != 2'd3) high_edges <= high_edges + 2'd1;
  end

  // Reset plus the two cycles after rst_n is first sampled high
  assign quiet = high_edges < 2'd3;

  // Skip the first edge of power-up. When the engine's reset synchronizer starts at 0, the
  // flops behind it see no reset edge and keep their random initial values until that edge.
  bit armed = 1'b0;

  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // Assertions
  if (DutIsSource) begin : g_source
    a_valid_low_in_reset :
    assert property (@(posedge clk) armed && quiet |-> !valid)
    else fm_tb_pkg::fm_log::fail($sformatf("%m: valid asserted in reset"));
  end else begin : g_sink
    a_ready_low_in_reset :
    assert property (@(posedge clk) armed && quiet |-> !ready)
    else fm_tb_pkg::fm_log::fail($sformatf("%m: ready asserted in reset"));
  end

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else fm_tb_pkg::fm_log::fail($sformatf("%m: valid dropped before ready"));

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload))
  else fm_tb_pkg::fm_log::fail($sformatf("%m: payload changed while valid waited for ready"));

  a_known :
  assert property (@(posedge clk) !quiet |-> !$isunknown({valid, ready}))
  else fm_tb_pkg::fm_log::fail($sformatf("%m: valid or ready unknown"));

  a_payload_known :
  assert property (@(posedge clk) !quiet && valid |-> !$isunknown(payload))
  else fm_tb_pkg::fm_log::fail($sformatf("%m: payload unknown while valid"));

  // Cover points
  c_held :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !ready);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) valid && ready ##1 valid && ready);

endmodule
