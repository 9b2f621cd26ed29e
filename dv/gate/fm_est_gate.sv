// Netlist of fm_est under the RTL module's name, parameter and ports
module fm_est
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  fm_issue_t                            issue,
    input  fm_tail_t  [             GMaxAll-1:0] tail,
    input  fm_sel_t                              sel,
    input  logic                                 saved_wr_en,
    input  logic      [$clog2(CFG.contexts)-1:0] saved_wr_ctx,
    output fm_isi_t   [             GMaxAll-1:0] fwd_isi,
    output fm_tap_t   [             GMaxAll-1:0] fwd_f0,
    output fm_isi_t   [             GMaxAll-1:0] fwd_ant1_isi,
    output fm_tap_t   [             GMaxAll-1:0] fwd_ant1_f0,
    output fm_taps_t                             final_taps,
    output logic                                 sat_valid,
    output logic      [                CtxW-1:0] sat_ctx,
    output logic      [   $clog2(GMaxAll+1)-1:0] sat_count,
    output logic                                 rls_sat_valid,
    output logic      [                CtxW-1:0] rls_sat_ctx,
    output logic      [   $clog2(GMaxAll+1)-1:0] rls_sat_count
);

  // The netlist has one build built in, so a testbench of the other build must not pass on it
  initial begin
    if (CFG != `FM_GATE_CFG) $display("FAIL: testbench configuration differs from the netlist's");
  end

  fm_est_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .tail         (tail),
      .sel          (sel),
      .saved_wr_en  (saved_wr_en),
      .saved_wr_ctx (saved_wr_ctx),
      .fwd_isi      (fwd_isi),
      .fwd_f0       (fwd_f0),
      .fwd_ant1_isi (fwd_ant1_isi),
      .fwd_ant1_f0  (fwd_ant1_f0),
      .final_taps   (final_taps),
      .sat_valid    (sat_valid),
      .sat_ctx      (sat_ctx),
      .sat_count    (sat_count),
      .rls_sat_valid(rls_sat_valid),
      .rls_sat_ctx  (rls_sat_ctx),
      .rls_sat_count(rls_sat_count)
  );

endmodule
