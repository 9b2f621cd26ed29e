// Pin-level view of the engine for the testbench classes, sized for the large build
interface fm_tb_if
  import fm_pkg::InBeatW;
(
    input logic clk
);
  logic               rst_n;

  // Registers
  logic [       19:0] s_axil_awaddr;
  logic               s_axil_awvalid;
  logic               s_axil_awready;
  logic [       31:0] s_axil_wdata;
  logic [        3:0] s_axil_wstrb;
  logic               s_axil_wvalid;
  logic               s_axil_wready;
  logic [        1:0] s_axil_bresp;
  logic               s_axil_bvalid;
  logic               s_axil_bready;
  logic [       19:0] s_axil_araddr;
  logic               s_axil_arvalid;
  logic               s_axil_arready;
  logic [       31:0] s_axil_rdata;
  logic [        1:0] s_axil_rresp;
  logic               s_axil_rvalid;
  logic               s_axil_rready;

  // Samples in
  logic [InBeatW-1:0] s_axis_tdata;
  logic [        5:0] s_axis_tuser;
  logic               s_axis_tlast;
  logic               s_axis_tvalid;
  logic               s_axis_tready;
  logic [       63:0] s_axis_room;

  // Symbols and status out
  logic [       31:0] m_axis_tdata;
  logic [        5:0] m_axis_tdest;
  logic               m_axis_tuser;
  logic               m_axis_tlast;
  logic               m_axis_tvalid;
  logic               m_axis_tready;

  logic               irq;

  clocking cb @(posedge clk);
    default input #1step output #0;
    input rst_n;
    output s_axil_awaddr, s_axil_awvalid, s_axil_wdata, s_axil_wstrb, s_axil_wvalid;
    output s_axil_bready, s_axil_araddr, s_axil_arvalid, s_axil_rready;
    input s_axil_awready, s_axil_wready, s_axil_bresp, s_axil_bvalid;
    input s_axil_arready, s_axil_rdata, s_axil_rresp, s_axil_rvalid;
    output s_axis_tdata, s_axis_tuser, s_axis_tlast, s_axis_tvalid;
    input s_axis_tready, s_axis_room;
    input m_axis_tdata, m_axis_tdest, m_axis_tuser, m_axis_tlast, m_axis_tvalid;
    output m_axis_tready;
    input irq;
  endclocking

endinterface
