// Netlist of fm_timing under the RTL module's name, parameter and ports
module fm_timing
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  fm_issue_t                           issue,
    input  fm_sample_t  [          BehindW-1:0] behind,
    input  fm_sample_t  [          BehindW-1:0] behind1,
    input  fm_sel_t                             sel,
    input  fm_cy_t      [          GMaxAll-1:0] sel_eps,
    input  fm_cy_t      [          GMaxAll-1:0] sel_eps1,
    output logic        [          GMaxAll-1:0] rot_valid,
    output fm_sample_t  [          GMaxAll-1:0] rot_sample,
    output fm_sample_t  [          GMaxAll-1:0] rot_sample1,
    output logic signed [           EpochW-1:0] final_epoch,
    output logic signed [           EpochW-1:0] final_drift,
    output logic                                sat_valid,
    output logic        [             CtxW-1:0] sat_ctx,
    output logic        [$clog2(GMaxAll+1)-1:0] sat_count
);

  // The netlist has one build built in, so a testbench of the other build must not pass on it
  initial begin
    if (CFG != `FM_GATE_CFG) $display("FAIL: testbench configuration differs from the netlist's");
  end

  fm_timing_netlist u_netlist (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (issue),
      .behind     (behind),
      .behind1    (behind1),
      .sel        (sel),
      .sel_eps    (sel_eps),
      .sel_eps1   (sel_eps1),
      .rot_valid  (rot_valid),
      .rot_sample (rot_sample),
      .rot_sample1(rot_sample1),
      .final_epoch(final_epoch),
      .final_drift(final_drift),
      .sat_valid  (sat_valid),
      .sat_ctx    (sat_ctx),
      .sat_count  (sat_count)
  );

endmodule
