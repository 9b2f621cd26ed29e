// AXI4-Lite slave front end of the register block
//
// We buffer one write (AW and W in either order) and one read, hand them to the register
// core one access at a time, and hold each response until the master takes it. Reads and
// writes alternate when both wait. The address is decoded here into a global or context
// access, and accesses past the build's last context are marked for SLVERR.
module fm_regs_axil
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned CW = $clog2(CFG.contexts)
) (
    input logic clk,
    input logic rst_n,

    input  logic [19:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [19:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic          acc_valid,
    output logic          acc_write,
    output logic          acc_global,
    output logic          acc_bad,
    output logic [CW-1:0] acc_ctx,
    output logic [   9:0] acc_word,
    output logic [  31:0] acc_wdata,
    output logic [   3:0] acc_wstrb,
    input  logic          acc_done,
    input  logic [  31:0] acc_rdata,
    input  logic          acc_slverr
);

  localparam int unsigned AddrW = 20;
  localparam int unsigned BlockW = AddrW - CtxShift;
  localparam logic [BlockW-1:0] FirstBlock = BlockW'(CtxBase >> CtxShift);
  localparam logic [BlockW-1:0] Contexts = BlockW'(CFG.contexts);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  logic live_q;

  logic aw_full_q;
  logic [AddrW-1:2] aw_addr_q;
  logic w_full_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic ar_full_q;
  logic [AddrW-1:2] ar_addr_q;

  logic acc_valid_q;
  logic acc_write_q;
  logic acc_global_q;
  logic acc_bad_q;
  logic [CW-1:0] acc_ctx_q;
  logic [9:0] acc_word_q;
  logic [31:0] acc_wdata_q;
  logic [3:0] acc_wstrb_q;
  logic prefer_read_q;

  logic bvalid_q;
  logic [1:0] bresp_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [31:0] rdata_q;

  logic write_ready;
  logic read_ready;
  logic start_write;
  logic start_read;
  logic [AddrW-1:2] start_addr;
  logic [BlockW-1:0] start_block;
  logic [BlockW-1:0] start_ctx;

  // Ready only out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign s_axil_awready = live_q && !aw_full_q;
  assign s_axil_wready = live_q && !w_full_q;
  assign s_axil_arready = live_q && !ar_full_q;

  // Access selection
  assign write_ready = aw_full_q && w_full_q && !bvalid_q;
  assign read_ready = ar_full_q && !rvalid_q;
  assign start_write = !acc_valid_q && write_ready && (!read_ready || !prefer_read_q);
  assign start_read = !acc_valid_q && read_ready && !start_write;

  // Address decode
  assign start_addr = start_write ? aw_addr_q : ar_addr_q;
  assign start_block = start_addr[AddrW-1:CtxShift];
  assign start_ctx = start_block - FirstBlock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q <= 1'b0;
      ar_full_q <= 1'b0;
      acc_valid_q <= 1'b0;
      prefer_read_q <= 1'b0;
      bvalid_q <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_q <= 1'b1;
      end else if (start_write) begin
        aw_full_q <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_full_q <= 1'b1;
      end else if (start_write) begin
        w_full_q <= 1'b0;
      end

      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_q <= 1'b1;
      end else if (start_read) begin
        ar_full_q <= 1'b0;
      end

      if (start_write || start_read) begin
        acc_valid_q   <= 1'b1;
        prefer_read_q <= start_write;
      end else if (acc_done) begin
        acc_valid_q <= 1'b0;
      end

      if (acc_done && acc_write_q) begin
        bvalid_q <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end

      if (acc_done && !acc_write_q) begin
        rvalid_q <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // Payload registers
  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_q <= s_axil_awaddr[AddrW-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_q <= s_axil_araddr[AddrW-1:2];
    end

    if (start_write || start_read) begin
      acc_write_q <= start_write;
      acc_global_q <= start_block < FirstBlock;
      acc_bad_q <= start_block >= FirstBlock && start_ctx >= Contexts;
      acc_ctx_q <= CW'(start_ctx);
      acc_word_q <= (start_block < FirstBlock) ? start_addr[CtxShift+1:2]
          : {2'b00, start_addr[CtxShift-1:2]};
      acc_wdata_q <= w_data_q;
      acc_wstrb_q <= start_write ? w_strb_q : 4'h0;
    end

    if (acc_done && acc_write_q) begin
      bresp_q <= acc_slverr ? RespSlverr : RespOkay;
    end
    if (acc_done && !acc_write_q) begin
      rresp_q <= acc_slverr ? RespSlverr : RespOkay;
      rdata_q <= acc_rdata;
    end
  end

  assign acc_valid = acc_valid_q;
  assign acc_write = acc_write_q;
  assign acc_global = acc_global_q;
  assign acc_bad = acc_bad_q;
  assign acc_ctx = acc_ctx_q;
  assign acc_word = acc_word_q;
  assign acc_wdata = acc_wdata_q;
  assign acc_wstrb = acc_wstrb_q;

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

  // Assertions
`ifndef SYNTHESIS
  // Checks start one cycle after reset, so disable iff never samples rst_n itself.
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  a_done_needs_access :
  assert property (@(posedge clk) disable iff (!checks_on) acc_done |-> acc_valid);

  a_no_write_response_without_request :
  assert property (@(posedge clk) disable iff (!checks_on) $rose(
      s_axil_bvalid
  ) |-> $past(
      acc_valid && acc_write
  ));

  a_no_read_response_without_request :
  assert property (@(posedge clk) disable iff (!checks_on) $rose(
      s_axil_rvalid
  ) |-> $past(
      acc_valid && !acc_write
  ));

  a_access_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    acc_valid && !acc_done |=> acc_valid && $stable(
      acc_write
  ) && $stable(
      acc_word
  ) && $stable(
      acc_ctx
  ) && $stable(
      acc_global
  ) && $stable(
      acc_bad
  ));

  a_ready_low_in_reset :
  assert property (@(posedge clk)
    !checks_on |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid
        && !s_axil_rvalid);

  // Master side of the handshake, checked here so that every AXI channel carries both halves
  a_awvalid_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_wvalid_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_arvalid_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));
`endif

endmodule
