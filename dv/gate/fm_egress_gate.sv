// Netlist of fm_egress under the RTL module's name, parameter and ports
module fm_egress
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned CW = $clog2(CFG.contexts)
) (
    input logic clk,
    input logic rst_n,

    input  logic    sym_valid,
    output logic    sym_ready,
    input  fm_sym_t sym,

    input  logic                          status_wr_en,
    input  logic       [          CW-1:0] status_wr_ctx,
    input  fm_status_t                    status_wr_data,
    output logic       [CFG.contexts-1:0] status_room,

    output logic [31:0] m_axis_tdata,
    output logic [CW-1:0] m_axis_tdest,
    output logic m_axis_tuser,
    output logic m_axis_tlast,
    output logic m_axis_tvalid,
    input logic m_axis_tready,

    output logic          sym_ev_valid,
    output logic [CW-1:0] sym_ev_ctx
);

  // The netlist has one build built in, so a testbench of the other build must not pass on it
  initial begin
    if (CFG != `FM_GATE_CFG) $display("FAIL: testbench configuration differs from the netlist's");
  end

  fm_egress_netlist u_netlist (
      .clk           (clk),
      .rst_n         (rst_n),
      .sym_valid     (sym_valid),
      .sym_ready     (sym_ready),
      .sym           (sym),
      .status_wr_en  (status_wr_en),
      .status_wr_ctx (status_wr_ctx),
      .status_wr_data(status_wr_data),
      .status_room   (status_room),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tdest  (m_axis_tdest),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .sym_ev_valid  (sym_ev_valid),
      .sym_ev_ctx    (sym_ev_ctx)
  );

endmodule
