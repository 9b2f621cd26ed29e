// Netlist of fm_sova under the RTL module's name, parameter and ports
module fm_sova
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic           clk,
    input  logic           rst_n,
    input  fm_issue_t      issue,
    input  fm_sel_t        sel,
    input  fm_sova_sel_t   sova,
    output fm_rel_t        rel,
    output fm_sova_final_t sova_final
);

  // The netlist has one build built in, so a testbench of the other build must not pass on it
  initial begin
    if (CFG != `FM_GATE_CFG) $display("FAIL: testbench configuration differs from the netlist's");
  end

  fm_sova_netlist u_netlist (
      .clk       (clk),
      .rst_n     (rst_n),
      .issue     (issue),
      .sel       (sel),
      .sova      (sova),
      .rel       (rel),
      .sova_final(sova_final)
  );

endmodule
