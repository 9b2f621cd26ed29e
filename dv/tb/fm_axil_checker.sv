// AXI4-Lite slave rules: handshakes, reset behaviour and no response without a request
module fm_axil_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [19:0] awaddr,
    input logic        awvalid,
    input logic        awready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        wvalid,
    input logic        wready,
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    input logic [19:0] araddr,
    input logic        arvalid,
    input logic        arready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rvalid,
    input logic        rready
);

  // Channels
  fm_axis_checker #(
      .PayloadW(20),
      .DutIsSource(1'b0)
  ) u_write_address (
      .clk(clk),
      .rst_n(rst_n),
      .valid(awvalid),
      .ready(awready),
      .payload(awaddr)
  );

  fm_axis_checker #(
      .PayloadW(36),
      .DutIsSource(1'b0)
  ) u_write_data (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wvalid),
      .ready(wready),
      .payload({wstrb, wdata})
  );

  fm_axis_checker #(
      .PayloadW(2),
      .DutIsSource(1'b1)
  ) u_write_response (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bvalid),
      .ready(bready),
      .payload(bresp)
  );

  fm_axis_checker #(
      .PayloadW(20),
      .DutIsSource(1'b0)
  ) u_read_address (
      .clk(clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .payload(araddr)
  );

  fm_axis_checker #(
      .PayloadW(34),
      .DutIsSource(1'b1)
  ) u_read_data (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rvalid),
      .ready(rready),
      .payload({rresp, rdata})
  );

  // Requests not yet answered
  int unsigned addresses_open;
  int unsigned data_open;
  int unsigned reads_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses_open <= 0;
      data_open <= 0;
      reads_open <= 0;
    end else begin
      addresses_open <= addresses_open + int'(awvalid && awready) - int'(bvalid && bready);
      data_open <= data_open + int'(wvalid && wready) - int'(bvalid && bready);
      reads_open <= reads_open + int'(arvalid && arready) - int'(rvalid && rready);
    end
  end

  // Assertions
  a_write_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> addresses_open != 0 && data_open != 0)
  else fm_tb_pkg::fm_log::fail($sformatf("%m: write response without a write address and data"));

  a_read_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_open != 0)
  else fm_tb_pkg::fm_log::fail($sformatf("%m: read response without a read address"));

  // Cover points
  c_address_before_data :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && awready && !wvalid);

  c_data_before_address :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && wready && !awvalid);

  c_address_with_data :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && awready && wvalid && wready);

  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bresp == 2'd2);

  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rresp == 2'd2);

endmodule
