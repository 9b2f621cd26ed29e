// Netlist of fm_branch under the RTL module's name, parameter and ports
module fm_branch
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  fm_issue_t                issue,
    input  fm_fwd_t   [ GMaxAll-1:0] fwd,
    output fm_bm_t    [LanesAll-1:0] bm
);

  // The netlist has one build built in, so a testbench of the other build must not pass on it
  initial begin
    if (CFG != `FM_GATE_CFG) $display("FAIL: testbench configuration differs from the netlist's");
  end

  fm_branch_netlist u_netlist (
      .clk  (clk),
      .rst_n(rst_n),
      .issue(issue),
      .fwd  (fwd),
      .bm   (bm)
  );

endmodule
