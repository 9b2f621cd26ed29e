// Netlist of fm_phase under the RTL module's name, parameter and ports
module fm_phase
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  fm_issue_t                 issue,
    input  fm_sample_t  [GMaxAll-1:0] rot_in,
    input  fm_sample_t  [GMaxAll-1:0] rot_in1,
    input  logic        [GMaxAll-1:0] tim_rot_valid,
    input  fm_sample_t  [GMaxAll-1:0] tim_rot,
    input  fm_sample_t  [GMaxAll-1:0] tim_rot1,
    input  fm_sel_t                   sel,
    output fm_cy_t      [GMaxAll-1:0] fwd_y,
    output fm_cy_t      [GMaxAll-1:0] fwd_y1,
    output fm_cy_t      [GMaxAll-1:0] sel_eps,
    output fm_cy_t      [GMaxAll-1:0] sel_eps1,
    output logic        [ PhaseW-1:0] final_phase,
    output logic signed [  FreqW-1:0] final_freq
);

  // The netlist has one build built in, so a testbench of the other build must not pass on it
  initial begin
    if (CFG != `FM_GATE_CFG) $display("FAIL: testbench configuration differs from the netlist's");
  end

  fm_phase_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .rot_in       (rot_in),
      .rot_in1      (rot_in1),
      .tim_rot_valid(tim_rot_valid),
      .tim_rot      (tim_rot),
      .tim_rot1     (tim_rot1),
      .sel          (sel),
      .fwd_y        (fwd_y),
      .fwd_y1       (fwd_y1),
      .sel_eps      (sel_eps),
      .sel_eps1     (sel_eps1),
      .final_phase  (final_phase),
      .final_freq   (final_freq)
  );

endmodule
