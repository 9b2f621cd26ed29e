// Queue room testbench, small build unless FM_TB_LARGE is defined
`ifdef FM_TB_LARGE
`define FM_ROOM_DUT fm_mlse_large
`else
`define FM_ROOM_DUT fm_mlse_small
`endif

module fm_room_tb;

  import fm_tb_pkg::*;
  import fm_room_pkg::*;

`ifdef FM_TB_LARGE
  localparam string Build = "large";
  localparam int unsigned Contexts = 64;
  localparam int unsigned CtxW = 6;
`else
  localparam string Build = "small";
  localparam int unsigned Contexts = 8;
  localparam int unsigned CtxW = 3;
`endif

  logic clk;
  logic [Contexts-1:0] room;
  logic [CtxW-1:0] out_dest;

  fm_tb_if bus (.clk(clk));

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  `FM_ROOM_DUT dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .s_axil_awaddr(bus.s_axil_awaddr),
      .s_axil_awvalid(bus.s_axil_awvalid),
      .s_axil_awready(bus.s_axil_awready),
      .s_axil_wdata(bus.s_axil_wdata),
      .s_axil_wstrb(bus.s_axil_wstrb),
      .s_axil_wvalid(bus.s_axil_wvalid),
      .s_axil_wready(bus.s_axil_wready),
      .s_axil_bresp(bus.s_axil_bresp),
      .s_axil_bvalid(bus.s_axil_bvalid),
      .s_axil_bready(bus.s_axil_bready),
      .s_axil_araddr(bus.s_axil_araddr),
      .s_axil_arvalid(bus.s_axil_arvalid),
      .s_axil_arready(bus.s_axil_arready),
      .s_axil_rdata(bus.s_axil_rdata),
      .s_axil_rresp(bus.s_axil_rresp),
      .s_axil_rvalid(bus.s_axil_rvalid),
      .s_axil_rready(bus.s_axil_rready),
      // An engine built before two-antenna combining has a 24-bit port, which takes antenna 0
      .s_axis_tdata(bus.s_axis_tdata),
      .s_axis_tuser(bus.s_axis_tuser[CtxW-1:0]),
      .s_axis_tlast(bus.s_axis_tlast),
      .s_axis_tvalid(bus.s_axis_tvalid),
      .s_axis_tready(bus.s_axis_tready),
      .s_axis_room(room),
      .m_axis_tdata(bus.m_axis_tdata),
      .m_axis_tdest(out_dest),
      .m_axis_tuser(bus.m_axis_tuser),
      .m_axis_tlast(bus.m_axis_tlast),
      .m_axis_tvalid(bus.m_axis_tvalid),
      .m_axis_tready(bus.m_axis_tready),
      .irq(bus.irq)
  );

  assign bus.s_axis_room  = 64'(room);
  assign bus.m_axis_tdest = 6'(out_dest);

  // Protocol checkers
  fm_axil_checker u_axil_checker (
      .clk(clk),
      .rst_n(bus.rst_n),
      .awaddr(bus.s_axil_awaddr),
      .awvalid(bus.s_axil_awvalid),
      .awready(bus.s_axil_awready),
      .wdata(bus.s_axil_wdata),
      .wstrb(bus.s_axil_wstrb),
      .wvalid(bus.s_axil_wvalid),
      .wready(bus.s_axil_wready),
      .bresp(bus.s_axil_bresp),
      .bvalid(bus.s_axil_bvalid),
      .bready(bus.s_axil_bready),
      .araddr(bus.s_axil_araddr),
      .arvalid(bus.s_axil_arvalid),
      .arready(bus.s_axil_arready),
      .rdata(bus.s_axil_rdata),
      .rresp(bus.s_axil_rresp),
      .rvalid(bus.s_axil_rvalid),
      .rready(bus.s_axil_rready)
  );

  fm_axis_checker #(
      .PayloadW(fm_pkg::InBeatW + CtxW + 1),
      .DutIsSource(1'b0)
  ) u_input_checker (
      .clk(clk),
      .rst_n(bus.rst_n),
      .valid(bus.s_axis_tvalid),
      .ready(bus.s_axis_tready),
      .payload({bus.s_axis_tlast, bus.s_axis_tuser[CtxW-1:0], bus.s_axis_tdata})
  );

  fm_axis_checker #(
      .PayloadW(32 + CtxW + 2),
      .DutIsSource(1'b1)
  ) u_output_checker (
      .clk(clk),
      .rst_n(bus.rst_n),
      .valid(bus.m_axis_tvalid),
      .ready(bus.m_axis_tready),
      .payload({bus.m_axis_tlast, bus.m_axis_tuser, out_dest, bus.m_axis_tdata})
  );

  // Case run
  initial begin
    fm_room_env env;
    env = new(bus, Build, Contexts);
    env.run();
  end

endmodule
