// AXI4-Lite slave front end of the register block
//
// Each of AW, W and AR lands in a two-entry skid buffer, so a master can hold valid high and
// see a transfer every cycle while the buffer drains. The oldest write (AW and W paired) or
// read is handed to the register core one access at a time, the next one starting in the
// cycle the core finishes, and reads and writes alternate when both wait. Responses wait in
// two-entry queues, and an access starts only when its queue has a place reserved for it.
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
  localparam logic [1:0] Depth = 2'd2;

  typedef logic [AddrW-1:2] addr_t;
  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  strb;
  } wbeat_t;
  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  resp;
  } rbeat_t;

  // Request buffers, entry 0 the oldest
  logic aw_ready_q;
  logic w_ready_q;
  logic ar_ready_q;
  logic [1:0] aw_full_q;
  logic [1:0] w_full_q;
  logic [1:0] ar_full_q;
  addr_t aw_addr_q[2];
  wbeat_t w_beat_q[2];
  addr_t ar_addr_q[2];

  logic aw_push;
  logic w_push;
  logic ar_push;
  logic [1:0] aw_full_next;
  logic [1:0] w_full_next;
  logic [1:0] ar_full_next;

  // Access towards the core
  logic acc_valid_q;
  logic acc_write_q;
  logic acc_global_q;
  logic acc_bad_q;
  logic [CW-1:0] acc_ctx_q;
  logic [9:0] acc_word_q;
  logic [31:0] acc_wdata_q;
  logic [3:0] acc_wstrb_q;
  logic prefer_read_q;

  logic core_free;
  logic write_ready;
  logic read_ready;
  logic pick_write;
  logic start;
  logic start_write;
  logic start_read;
  addr_t pick_addr;
  logic [BlockW-1:0] pick_block;
  logic [BlockW-1:0] pick_ctx;

  // Response queues, entry 0 at the port
  logic [1:0] b_full_q;
  logic [1:0] b_resp_q[2];
  logic [1:0] r_full_q;
  rbeat_t r_beat_q[2];
  logic [1:0] b_credit_q;
  logic [1:0] r_credit_q;

  logic b_push;
  logic b_pop;
  logic r_push;
  logic r_pop;
  logic [1:0] b_resp_new;
  rbeat_t r_beat_new;

  // Request buffers
  function automatic logic [1:0] buffer_next(logic [1:0] full, logic push, logic pop);
    logic [1:0] kept;
    kept = pop ? {1'b0, full[1]} : full;
    if (push) begin
      kept = kept[0] ? 2'b11 : 2'b01;
    end
    return kept;
  endfunction

  assign aw_push = s_axil_awvalid && s_axil_awready;
  assign w_push = s_axil_wvalid && s_axil_wready;
  assign ar_push = s_axil_arvalid && s_axil_arready;
  assign aw_full_next = buffer_next(aw_full_q, aw_push, start_write);
  assign w_full_next = buffer_next(w_full_q, w_push, start_write);
  assign ar_full_next = buffer_next(ar_full_q, ar_push, start_read);

  // Ready stays low until the first edge after reset, so nothing is taken in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q  <= '0;
      w_full_q   <= '0;
      ar_full_q  <= '0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      ar_ready_q <= 1'b0;
    end else begin
      aw_full_q  <= aw_full_next;
      w_full_q   <= w_full_next;
      ar_full_q  <= ar_full_next;
      aw_ready_q <= !aw_full_next[1];
      w_ready_q  <= !w_full_next[1];
      ar_ready_q <= !ar_full_next[1];
    end
  end

  always_ff @(posedge clk) begin
    if (start_write) begin
      aw_addr_q[0] <= aw_addr_q[1];
      w_beat_q[0]  <= w_beat_q[1];
    end
    if (aw_push) begin
      aw_addr_q[aw_full_q[0]&&!(start_write&&!aw_full_q[1])] <= s_axil_awaddr[AddrW-1:2];
    end
    if (w_push) begin
      w_beat_q[w_full_q[0]&&!(start_write&&!w_full_q[1])] <= '{
          data: s_axil_wdata,
          strb: s_axil_wstrb
      };
    end

    if (start_read) begin
      ar_addr_q[0] <= ar_addr_q[1];
    end
    if (ar_push) begin
      ar_addr_q[ar_full_q[0]&&!(start_read&&!ar_full_q[1])] <= s_axil_araddr[AddrW-1:2];
    end
  end

  assign s_axil_awready = aw_ready_q;
  assign s_axil_wready = w_ready_q;
  assign s_axil_arready = ar_ready_q;

  // Access selection
  assign core_free = !acc_valid_q || acc_done;
  assign write_ready = aw_full_q[0] && w_full_q[0] && b_credit_q != Depth;
  assign read_ready = ar_full_q[0] && r_credit_q != Depth;
  assign pick_write = write_ready && (!read_ready || !prefer_read_q);
  assign start = core_free && (write_ready || read_ready);
  assign start_write = start && pick_write;
  assign start_read = start && !pick_write;

  // Address decode
  assign pick_addr = pick_write ? aw_addr_q[0] : ar_addr_q[0];
  assign pick_block = pick_addr[AddrW-1:CtxShift];
  assign pick_ctx = pick_block - FirstBlock;

  // The access fields are reset too, because the register core decodes them into its
  // next state while no access is valid, and gates would carry their X into it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q   <= 1'b0;
      prefer_read_q <= 1'b0;
      acc_write_q   <= 1'b0;
      acc_global_q  <= 1'b0;
      acc_bad_q     <= 1'b0;
      acc_ctx_q     <= '0;
      acc_word_q    <= '0;
    end else begin
      if (start) begin
        acc_valid_q <= 1'b1;
        prefer_read_q <= pick_write;
        acc_write_q <= pick_write;
        acc_global_q <= pick_block < FirstBlock;
        acc_bad_q <= pick_block >= FirstBlock && pick_ctx >= Contexts;
        acc_ctx_q <= CW'(pick_ctx);
        acc_word_q    <= (pick_block < FirstBlock) ? pick_addr[CtxShift+1:2]
            : {2'b00, pick_addr[CtxShift-1:2]};
      end else if (acc_done) begin
        acc_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      acc_wdata_q <= w_beat_q[0].data;
      acc_wstrb_q <= pick_write ? w_beat_q[0].strb : 4'h0;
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

  // Response queues
  assign b_push = acc_done && acc_write_q;
  assign r_push = acc_done && !acc_write_q;
  assign b_pop = s_axil_bvalid && s_axil_bready;
  assign r_pop = s_axil_rvalid && s_axil_rready;
  assign b_resp_new = acc_slverr ? RespSlverr : RespOkay;
  assign r_beat_new = '{data: acc_rdata, resp: acc_slverr ? RespSlverr : RespOkay};

  // A credit is taken when an access starts and returned when its response leaves, so a
  // finished access always finds a free entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_full_q   <= '0;
      r_full_q   <= '0;
      b_credit_q <= '0;
      r_credit_q <= '0;
    end else begin
      b_full_q   <= buffer_next(b_full_q, b_push, b_pop);
      r_full_q   <= buffer_next(r_full_q, r_push, r_pop);
      b_credit_q <= b_credit_q + 2'(start_write) - 2'(b_pop);
      r_credit_q <= r_credit_q + 2'(start_read) - 2'(r_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (b_pop) begin
      b_resp_q[0] <= b_resp_q[1];
    end
    if (b_push) begin
      b_resp_q[b_full_q[0]&&!(b_pop&&!b_full_q[1])] <= b_resp_new;
    end

    if (r_pop) begin
      r_beat_q[0] <= r_beat_q[1];
    end
    if (r_push) begin
      r_beat_q[r_full_q[0]&&!(r_pop&&!r_full_q[1])] <= r_beat_new;
    end
  end

  assign s_axil_bvalid = b_full_q[0];
  assign s_axil_bresp  = b_resp_q[0];
  assign s_axil_rvalid = r_full_q[0];
  assign s_axil_rresp  = r_beat_q[0].resp;
  assign s_axil_rdata  = r_beat_q[0].data;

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
      acc_done && acc_write
  ));

  a_no_read_response_without_request :
  assert property (@(posedge clk) disable iff (!checks_on) $rose(
      s_axil_rvalid
  ) |-> $past(
      acc_done && !acc_write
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
  ) && $stable(
      acc_wdata
  ) && $stable(
      acc_wstrb
  ));

  a_response_has_room :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(b_push && b_full_q[1] && !b_pop) && !(r_push && r_full_q[1] && !r_pop));

  a_credits_cover_queues :
  assert property (@(posedge clk) disable iff (!checks_on)
    b_credit_q <= Depth && r_credit_q <= Depth
        && 2'(b_full_q[0]) + 2'(b_full_q[1]) + 2'(acc_valid && acc_write) <= b_credit_q
        && 2'(r_full_q[0]) + 2'(r_full_q[1]) + 2'(acc_valid && !acc_write) <= r_credit_q);

  a_buffers_packed :
  assert property (@(posedge clk) disable iff (!checks_on)
    (aw_full_q != 2'b10) && (w_full_q != 2'b10) && (ar_full_q != 2'b10) && (b_full_q != 2'b10)
        && (r_full_q != 2'b10));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!checks_on)
    !(aw_push && aw_full_q[1]) && !(w_push && w_full_q[1]) && !(ar_push && ar_full_q[1]));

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
