// Netlist of fm_acs under the RTL module's name, parameter and ports
module fm_acs
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  fm_issue_t                   issue,
    input  fm_bm_t       [LanesAll-1:0] bm,
    output fm_sel_t                     sel,
    output fm_done_t                    done,
    output logic                        final_valid,
    output logic         [    CtxW-1:0] final_ctx,
    output logic         [    MetW-1:0] final_metric,
    output fm_sova_sel_t                sova
);

  // The netlist has one build built in, so a testbench of the other build must not pass on it
  initial begin
    if (CFG != `FM_GATE_CFG) $display("FAIL: testbench configuration differs from the netlist's");
  end

  fm_acs_netlist u_netlist (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .bm          (bm),
      .sel         (sel),
      .done        (done),
      .final_valid (final_valid),
      .final_ctx   (final_ctx),
      .final_metric(final_metric),
      .sova        (sova)
  );

endmodule
