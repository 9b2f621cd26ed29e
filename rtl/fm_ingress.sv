// Stream ingress: skid register, per-context sample-pair queues, drops and room.
// Beats land in a skid register and are paired per context before a pair is written to the queue,
// which is split by the parity of the pair index into two RAM banks, so one read returns two
// consecutive pairs. A place holds both antennas of each of its two beats. Pointers, counts and
// the length of the burst at the head of each queue are flops, and disable, reset and enable in
// mid-burst drop whole bursts by moving a pointer.
module fm_ingress
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxIdW = $clog2(Contexts),
    localparam int unsigned Pairs = int'(CFG.queue_depth) / 2,
    localparam int unsigned PtrW = $clog2(Pairs),
    localparam int unsigned CountW = $clog2(Pairs + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic [ InBeatW-1:0] s_axis_tdata,
    input  logic [  CtxIdW-1:0] s_axis_tuser,
    input  logic                s_axis_tlast,
    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    output logic [Contexts-1:0] s_axis_room,

    input logic [Contexts-1:0] ctx_accept,
    input logic [Contexts-1:0] ctx_reset,
    input logic [Contexts-1:0] head_active,

    input  logic                    pop_valid,
    input  logic                    pop_ahead,
    input  logic                    peek_valid,
    input  logic                    pair2_valid,
    input  logic       [CtxIdW-1:0] pop_ctx,
    output fm_sample_t              pop_sample,
    output fm_pair_t                pop_pair,
    output fm_pair_t                pop_pair2,
    output fm_sample_t              pop_ant1_sample,
    output fm_pair_t                pop_ant1_pair,
    output fm_pair_t                pop_ant1_pair2,
    input  logic                    skip_valid,
    input  logic       [CtxIdW-1:0] skip_ctx,

    output logic [Contexts-1:0][CountW-1:0] q_count,
    output logic [Contexts-1:0]             q_end_known,
    output logic [Contexts-1:0][CountW-1:0] q_head_len,
    output logic [Contexts-1:0]             q_head_odd,
    output logic [Contexts-1:0]             q_stable,

    output logic              drop_ev_valid,
    output logic [CtxIdW-1:0] drop_ev_ctx,
    output logic              drop_ev_disabled
);

  localparam int unsigned AddrW = CtxIdW + PtrW;
  localparam int unsigned BankAddrW = AddrW - 1;
  localparam int unsigned SampleCountW = CountW + 2;
  localparam int unsigned OwedBound = Contexts * (int'(CFG.queue_depth) + 1);
  localparam int unsigned OwedW = $clog2(OwedBound + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Pairs);

  // One beat, antenna 0 in the low half as on s_axis_tdata
  typedef struct packed {
    fm_sample_t ant1;
    fm_sample_t ant0;
  } beat_t;

  typedef struct packed {
    beat_t sample1;
    beat_t sample0;
    logic  last;
    logic  odd;
  } pair_t;

  // Burst length, stored at the first pair of each burst once its TLAST is queued
  typedef struct packed {
    logic              odd;
    logic [CountW-1:0] len;
  } burst_len_t;

  // Reset release
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Skid register
  logic               skid_valid_q;
  beat_t              skid_sample_q;
  logic  [CtxIdW-1:0] skid_ctx_q;
  logic               skid_last_q;
  logic               skid_accept_q;
  logic               beat_take;
  logic               skid_blocked;
  logic               skid_full;
  logic               skid_done;
  logic               beat_dropped;
  logic               beat_disabled;

  // Ready looks only at the skid beat's queue, not at the drop rules behind it, because those
  // reach back into burst control and the scheduler. A beat that is dropped from a full queue
  // therefore holds ready low for its one cycle.
  assign s_axis_tready = alive_q && !skid_full;
  assign skid_done = skid_valid_q && !skid_blocked;
  assign beat_take = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (beat_take) begin
      skid_valid_q <= 1'b1;
    end else if (skid_done) begin
      skid_valid_q <= 1'b0;
    end
  end

  // A beat may wait here across a disable, reset or enable, but it arrived at its handshake.
  // So we keep whether its context accepted samples then, and the stream position moves at the
  // handshake too (mid_q below), not when the beat leaves.
  always_ff @(posedge clk) begin
    if (beat_take) begin
      skid_sample_q <= beat_t'(s_axis_tdata);
      skid_ctx_q <= s_axis_tuser;
      skid_last_q <= s_axis_tlast;
      skid_accept_q <= ctx_accept[s_axis_tuser];
    end
  end

  // Per-context control state
  logic [Contexts-1:0][PtrW-1:0] rd_ptr_q, rd_ptr_d;
  logic [Contexts-1:0][PtrW-1:0] wr_ptr_q, wr_ptr_d;
  logic [Contexts-1:0][CountW-1:0] count_q, count_d;
  logic [Contexts-1:0][CountW-1:0] tlasts_q, tlasts_d;
  logic [Contexts-1:0][CountW-1:0] open_len_q, open_len_d;
  logic [Contexts-1:0][CountW-1:0] head_len_q, head_len_d;
  logic [Contexts-1:0] head_odd_q, head_odd_d;
  logic [Contexts-1:0] reload_q, reload_d;
  logic [Contexts-1:0] half_valid_q, half_valid_d;
  logic [Contexts-1:0] mid_q, mid_d;
  logic [Contexts-1:0] discard_q, discard_d;
  logic [Contexts-1:0] accept_q;
  logic [Contexts-1:0][OwedW-1:0] owed_q, owed_d;
  beat_t                   half_sample_q [Contexts];

  // Queue RAM write and burst-length RAM write, at most one context per cycle
  logic                    q_wr_en;
  logic       [ AddrW-1:0] q_wr_addr;
  pair_t                   q_wr_data;
  logic                    len_wr_en;
  logic       [ AddrW-1:0] len_wr_addr;
  burst_len_t              len_wr_data;

  // Length reload engine
  logic                    reload_busy_q;
  logic       [CtxIdW-1:0] reload_ctx_q;
  logic                    reload_start;
  logic       [CtxIdW-1:0] reload_pick;
  burst_len_t              len_rd_data;

  // Owed drop reporter
  logic                    owed_any;
  logic       [CtxIdW-1:0] owed_pick;
  logic                    owed_report;

  // Which bursts a disable, reset or enable throws away
  logic [Contexts-1:0] flush_head, flush_all, flush_open, discard_now;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      logic fall;
      logic rise;
      logic skip_here;
      logic stop;
      fall = accept_q[c] && !ctx_accept[c];
      rise = !accept_q[c] && ctx_accept[c];
      skip_here = skip_valid && skip_ctx == CtxIdW'(c);
      stop = (fall || ctx_reset[c]) && head_active[c] && !skip_here;
      flush_head[c] = stop && tlasts_q[c] != '0;
      flush_all[c] = stop && tlasts_q[c] == '0;
      flush_open[c] = mid_q[c] && !flush_all[c] && (rise || fall);
      discard_now[c] = discard_q[c] || flush_all[c] || flush_open[c];
    end
  end

  // Beat in the skid register
  logic beat_write;

  assign skid_full = skid_valid_q && (half_valid_q[skid_ctx_q] || skid_last_q) &&
      count_q[skid_ctx_q] == FullCount;

  always_comb begin
    skid_blocked = 1'b0;
    beat_dropped = 1'b0;
    beat_disabled = 1'b0;
    beat_write = 1'b0;
    if (skid_valid_q) begin
      if (!skid_accept_q) begin
        beat_dropped  = 1'b1;
        beat_disabled = 1'b1;
      end else if (discard_now[skid_ctx_q]) begin
        beat_dropped = 1'b1;
      end else if (half_valid_q[skid_ctx_q] || skid_last_q) begin
        skid_blocked = count_q[skid_ctx_q] == FullCount;
        beat_write   = !skid_blocked;
      end
    end
  end

  // Samples that a disable, reset or enable takes from each queue
  logic [Contexts-1:0][SampleCountW-1:0] queue_drop;

  // Queue and burst-length RAM writes
  always_comb begin
    q_wr_en = beat_write;
    q_wr_addr = {skid_ctx_q, wr_ptr_q[skid_ctx_q]};
    q_wr_data.last = skid_last_q;
    if (half_valid_q[skid_ctx_q]) begin
      q_wr_data.sample0 = half_sample_q[skid_ctx_q];
      q_wr_data.sample1 = skid_sample_q;
      q_wr_data.odd = 1'b0;
    end else begin
      q_wr_data.sample0 = skid_sample_q;
      q_wr_data.sample1 = '0;
      q_wr_data.odd = 1'b1;
    end
    len_wr_en = beat_write && skid_last_q;
    len_wr_addr = {skid_ctx_q, PtrW'(wr_ptr_q[skid_ctx_q] - PtrW'(open_len_q[skid_ctx_q]))};
    len_wr_data.odd = q_wr_data.odd;
    len_wr_data.len = open_len_q[skid_ctx_q] + CountW'(1);
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      logic beat_here;
      logic pop_here;
      logic skip_here;
      logic write_here;
      logic write_last;
      logic consumed;
      logic [CountW-1:0] removed;
      logic [CountW-1:0] flushed_pairs;
      logic [SampleCountW-1:0] dropped;

      flushed_pairs = '0;
      rd_ptr_d[c] = rd_ptr_q[c];
      wr_ptr_d[c] = wr_ptr_q[c];
      count_d[c] = count_q[c];
      tlasts_d[c] = tlasts_q[c];
      open_len_d[c] = open_len_q[c];
      head_len_d[c] = head_len_q[c];
      head_odd_d[c] = head_odd_q[c];
      reload_d[c] = reload_q[c];
      half_valid_d[c] = half_valid_q[c];
      mid_d[c] = mid_q[c];
      discard_d[c] = discard_now[c];
      owed_d[c] = owed_q[c];

      beat_here = skid_done && skid_ctx_q == CtxIdW'(c);
      pop_here = pop_valid && pop_ctx == CtxIdW'(c);
      skip_here = skip_valid && skip_ctx == CtxIdW'(c);
      write_here = beat_write && skid_ctx_q == CtxIdW'(c);
      write_last = write_here && skid_last_q;

      // Stream position at the handshake
      if (beat_take && s_axis_tuser == CtxIdW'(c)) begin
        mid_d[c] = !s_axis_tlast;
      end

      // Pairing, and the end of a discarded burst
      if (beat_here) begin
        if (skid_last_q) begin
          discard_d[c] = 1'b0;
        end
        if (!beat_dropped) begin
          half_valid_d[c] = !write_here;
        end
      end

      // Pairs leaving at the head
      removed = '0;
      if (skip_here || flush_head[c]) begin
        removed = head_len_q[c];
      end else if (pop_here) begin
        removed = CountW'(1);
      end
      consumed = skip_here || flush_head[c] ||
          (pop_here && tlasts_q[c] != '0 && head_len_q[c] == CountW'(1));

      // Samples owed to the drop counters
      dropped = '0;
      if (flush_head[c]) begin
        flushed_pairs = head_len_q[c] - CountW'(pop_here);
        dropped = SampleCountW'({flushed_pairs, 1'b0}) - SampleCountW'(head_odd_q[c]);
      end
      if (flush_all[c]) begin
        flushed_pairs = count_q[c] - CountW'(pop_here);
        dropped = SampleCountW'({flushed_pairs, 1'b0}) + SampleCountW'(half_valid_q[c]);
      end else if (flush_open[c]) begin
        dropped = dropped + SampleCountW'({open_len_q[c], 1'b0}) + SampleCountW'(half_valid_q[c]);
      end

      // Pointers and counts
      if (flush_all[c]) begin
        rd_ptr_d[c] = wr_ptr_q[c];
        count_d[c] = '0;
        open_len_d[c] = '0;
        half_valid_d[c] = 1'b0;
      end else begin
        rd_ptr_d[c] = rd_ptr_q[c] + PtrW'(removed);
        count_d[c]  = count_q[c] - removed;
        if (flush_open[c]) begin
          wr_ptr_d[c] = wr_ptr_q[c] - PtrW'(open_len_q[c]);
          count_d[c] = count_d[c] - open_len_q[c];
          open_len_d[c] = '0;
          half_valid_d[c] = 1'b0;
        end
        if (write_here) begin
          wr_ptr_d[c] = wr_ptr_q[c] + PtrW'(1);
          count_d[c] = count_d[c] + CountW'(1);
          open_len_d[c] = write_last ? '0 : open_len_q[c] + CountW'(1);
        end
      end
      tlasts_d[c] = tlasts_q[c] - CountW'(consumed) + CountW'(write_last);

      // Length of the burst at the head, known once its TLAST is queued
      if (consumed) begin
        if (tlasts_q[c] > CountW'(1)) begin
          reload_d[c] = 1'b1;
        end else if (write_last) begin
          head_len_d[c] = count_d[c];
          head_odd_d[c] = q_wr_data.odd;
        end
      end else if (tlasts_q[c] == '0 && write_last) begin
        head_len_d[c] = count_d[c];
        head_odd_d[c] = q_wr_data.odd;
      end else if (pop_here && tlasts_q[c] != '0) begin
        head_len_d[c] = head_len_q[c] - CountW'(1);
      end
      if (reload_busy_q && reload_ctx_q == CtxIdW'(c)) begin
        reload_d[c]   = 1'b0;
        head_len_d[c] = len_rd_data.len;
        head_odd_d[c] = len_rd_data.odd;
      end

      // Drop bookkeeping
      queue_drop[c] = dropped;
      owed_d[c] = owed_q[c] + OwedW'(dropped);
      if (owed_report && owed_pick == CtxIdW'(c)) begin
        owed_d[c] = owed_d[c] - OwedW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q <= '0;
      tlasts_q <= '0;
      open_len_q <= '0;
      head_len_q <= '0;
      head_odd_q <= '0;
      reload_q <= '0;
      half_valid_q <= '0;
      mid_q <= '0;
      discard_q <= '0;
      accept_q <= '0;
      owed_q <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q <= count_d;
      tlasts_q <= tlasts_d;
      open_len_q <= open_len_d;
      head_len_q <= head_len_d;
      head_odd_q <= head_odd_d;
      reload_q <= reload_d;
      half_valid_q <= half_valid_d;
      mid_q <= mid_d;
      discard_q <= discard_d;
      accept_q <= ctx_accept;
      owed_q <= owed_d;
    end
  end

  // First half of a pair
  always_ff @(posedge clk) begin
    for (int c = 0; c < Contexts; c++) begin
      if (skid_done && skid_ctx_q == CtxIdW'(c) && !half_valid_q[c]) begin
        half_sample_q[c] <= skid_sample_q;
      end
    end
  end

  // Queue banks, even and odd pair indices. In filter modes a symbol step reads the pair after
  // the one it pops, and INIT reads the first pair without popping it. With the timing epoch
  // the pair after that comes from the other bank in the same cycle.
  logic [PtrW-1:0] head_ptr;
  logic [PtrW-1:0] next_ptr;
  logic [PtrW-2:0] after_row;
  logic [PtrW-1:0] first_ptr;
  logic [PtrW-2:0] second_row;
  logic first_rd;
  logic [1:0] bank_rd_en;
  logic [1:0][BankAddrW-1:0] bank_rd_addr;
  logic [1:0] bank_wr_en;
  logic first_odd_q;
  /* verilator lint_off UNUSEDSIGNAL */
  pair_t [1:0] bank_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  fm_pair_t [1:0] bank_pair;
  fm_pair_t [1:0] bank_ant1_pair;

  // The three places are formed before pop_ahead picks from them, because it comes late
  // from the pick.
  assign head_ptr   = rd_ptr_q[pop_ctx];
  assign next_ptr   = head_ptr + PtrW'(1);
  assign after_row  = head_ptr[PtrW-1:1] + (PtrW - 1)'(1);
  assign first_ptr  = pop_ahead ? next_ptr : head_ptr;
  assign second_row = pop_ahead ? after_row : next_ptr[PtrW-1:1];
  assign first_rd   = pop_valid || peek_valid;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic first_here;
      first_here = first_ptr[0] == 1'(b);
      bank_rd_en[b] = first_here ? first_rd : pair2_valid;
      bank_rd_addr[b] = {pop_ctx, first_here ? first_ptr[PtrW-1:1] : second_row};
      bank_wr_en[b] = q_wr_en && q_wr_addr[0] == 1'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (first_rd) begin
      first_odd_q <= first_ptr[0];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    fm_ram_1r1w #(
        .Depth (Contexts * Pairs / 2),
        .data_t(pair_t)
    ) u_queue (
        .clk    (clk),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_addr[b]),
        .rd_data(bank_rd_data[b]),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(q_wr_addr[AddrW-1:1]),
        .wr_data(q_wr_data)
    );

    assign bank_pair[b].even = bank_rd_data[b].sample0.ant0;
    assign bank_pair[b].odd = bank_rd_data[b].sample1.ant0;
    assign bank_ant1_pair[b].even = bank_rd_data[b].sample0.ant1;
    assign bank_ant1_pair[b].odd = bank_rd_data[b].sample1.ant1;
  end

  assign pop_pair = bank_pair[first_odd_q];
  assign pop_pair2 = bank_pair[!first_odd_q];
  assign pop_sample = pop_pair.even;
  assign pop_ant1_pair = bank_ant1_pair[first_odd_q];
  assign pop_ant1_pair2 = bank_ant1_pair[!first_odd_q];
  assign pop_ant1_sample = pop_ant1_pair.even;

  // Burst lengths
  fm_ram_1r1w #(
      .Depth (Contexts * Pairs),
      .data_t(burst_len_t)
  ) u_burst_len (
      .clk    (clk),
      .rd_en  (reload_start),
      .rd_addr({reload_pick, rd_ptr_q[reload_pick]}),
      .rd_data(len_rd_data),
      .wr_en  (len_wr_en),
      .wr_addr(len_wr_addr),
      .wr_data(len_wr_data)
  );

  // Length reload, one context every other cycle
  always_comb begin
    reload_start = 1'b0;
    reload_pick  = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (reload_q[c]) begin
        reload_start = !reload_busy_q;
        reload_pick  = CtxIdW'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_busy_q <= 1'b0;
      reload_ctx_q  <= '0;
    end else begin
      reload_busy_q <= reload_start;
      if (reload_start) begin
        reload_ctx_q <= reload_pick;
      end
    end
  end

  // Drop events, arriving beats first
  always_comb begin
    owed_any  = 1'b0;
    owed_pick = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (owed_q[c] != '0) begin
        owed_any  = 1'b1;
        owed_pick = CtxIdW'(c);
      end
    end
  end

  assign owed_report = owed_any && !(skid_done && beat_dropped);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_ev_valid <= 1'b0;
      drop_ev_ctx <= '0;
      drop_ev_disabled <= 1'b0;
    end else begin
      drop_ev_valid <= (skid_done && beat_dropped) || owed_report;
      drop_ev_ctx <= (skid_done && beat_dropped) ? skid_ctx_q : owed_pick;
      drop_ev_disabled <= skid_done && beat_dropped && beat_disabled;
    end
  end

  // Status towards burst control
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      logic skid_here;
      skid_here = skid_valid_q && skid_ctx_q == CtxIdW'(c);
      q_count[c] = count_q[c];
      q_end_known[c] = tlasts_q[c] != '0 && !reload_q[c] &&
          !(reload_busy_q && reload_ctx_q == CtxIdW'(c));
      q_head_len[c] = head_len_q[c];
      q_head_odd[c] = head_odd_q[c];
      q_stable[c] = !reload_q[c] && !(reload_busy_q && reload_ctx_q == CtxIdW'(c)) && accept_q[c];
      s_axis_room[c] = alive_q &&
          ((CountW + 1)'(count_q[c]) + (CountW + 1)'(skid_here) + (CountW + 1)'(2) <=
           (CountW + 1)'(Pairs));
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_tready_reset :
  assert property (@(posedge clk) !alive_q |-> !s_axis_tready && s_axis_room == '0);

  a_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
      skid_valid_q && !skid_done |=> skid_valid_q && $stable(
      skid_ctx_q
  ) && $stable(
      skid_sample_q
  ));

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
      pop_valid |-> count_q[pop_ctx] != '0);

  a_skip_known :
  assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
      skip_valid |-> q_end_known[skip_ctx]);

  a_pop_skip_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
      pop_valid && skip_valid |-> pop_ctx != skip_ctx);

  a_write_not_full :
  assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
      q_wr_en |-> count_q[skid_ctx_q] != FullCount);

  a_queue_ram_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
      q_wr_en && pop_valid |-> q_wr_addr != {pop_ctx, rd_ptr_q[pop_ctx]});

  // Reads past the popped pair stay inside the queued pairs
  a_ahead_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
      pop_valid && pop_ahead |-> count_q[pop_ctx] >= CountW'(2));

  a_second_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
      pair2_valid |-> first_rd && (CountW + 1)'(count_q[pop_ctx]) >=
      (CountW + 1)'(pop_ahead) + (CountW + 1)'(2));

  for (genvar c = 0; c < Contexts; c++) begin : g_assert
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n || !alive_q) count_q[c] <= FullCount);

    a_tlasts_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !alive_q) tlasts_q[c] <= count_q[c]);

    a_head_len_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
        q_end_known[c] |-> q_head_len[c] != '0 && q_head_len[c] <= count_q[c]);

    a_open_len_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
        open_len_q[c] + tlasts_q[c] <= count_q[c] || tlasts_q[c] == '0);

    a_no_pop_into_open_flush :
    assert property (@(posedge clk) disable iff (!rst_n || !alive_q)
        !(flush_open[c] && pop_valid && pop_ctx == CtxIdW'(c) && tlasts_q[c] == '0));
  end

  // The waiting beat set the stream position of its context at its handshake
  a_skid_sets_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_valid_q |-> mid_q[skid_ctx_q] == !skid_last_q);

  a_blocked_beat_holds_ready :
  assert property (@(posedge clk) disable iff (!rst_n) skid_blocked |-> skid_full);

  a_ready_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      alive_q && !s_axis_tready |-> skid_valid_q && count_q[skid_ctx_q] == FullCount);

  // Beat accounting: every accepted beat is in the skid, waits as a first half, was written
  // in a pair or was dropped, and only one of these
  logic [Contexts-1:0][3:0] balance_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        logic write_here;
        write_here = beat_write && skid_ctx_q == CtxIdW'(c);
        balance_q[c] <= balance_q[c] +
            4'(s_axis_tvalid && s_axis_tready && s_axis_tuser == CtxIdW'(c)) -
            (write_here ? (half_valid_q[c] ? 4'd2 : 4'd1) : 4'd0) -
            4'(skid_done && beat_dropped && skid_ctx_q == CtxIdW'(c)) -
            4'(half_valid_q[c] && !half_valid_d[c] && !write_here);
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_accounting
    a_beat_accounting :
    assert property (@(posedge clk) disable iff (!rst_n)
        balance_q[c] == 4'(skid_valid_q && skid_ctx_q == CtxIdW'(c)) + 4'(half_valid_q[c]));
  end

  // Queue order: one written pair at a time is followed, and it must come back at the pop
  // that its place gives it, unless a skip or a flush takes its burst first
  logic               order_tracking_q;
  logic  [CtxIdW-1:0] order_ctx_q;
  logic  [  CountW:0] order_ahead_q;
  beat_t              order_sample_q;
  logic               order_expect_q;
  logic               order_pop;
  logic               order_removed;

  // A filter step reads the pair after the one it pops, and INIT reads without popping. The
  // second pair of a timing read sits one place further.
  logic               order_read;
  logic               order_read2;
  logic               order_second_q;

  assign order_pop = pop_valid && pop_ctx == order_ctx_q;
  assign order_read = (order_pop || (peek_valid && pop_ctx == order_ctx_q)) &&
      order_ahead_q == (CountW + 1)'(pop_valid && pop_ahead);
  assign order_read2 = pair2_valid && pop_ctx == order_ctx_q &&
      order_ahead_q == (CountW + 1)'(pop_ahead) + (CountW + 1)'(1);
  assign order_removed = (skip_valid && skip_ctx == order_ctx_q) || flush_head[order_ctx_q] ||
      flush_all[order_ctx_q] || flush_open[order_ctx_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_tracking_q <= 1'b0;
      order_ctx_q <= '0;
      order_ahead_q <= '0;
      order_expect_q <= 1'b0;
      order_second_q <= 1'b0;
    end else begin
      order_expect_q <= 1'b0;
      if (!order_tracking_q) begin
        if (beat_write && !(skip_valid && skip_ctx == skid_ctx_q) && !flush_head[skid_ctx_q] &&
            !flush_all[skid_ctx_q] && !flush_open[skid_ctx_q]) begin
          order_tracking_q <= 1'b1;
          order_ctx_q <= skid_ctx_q;
          order_ahead_q <= (CountW + 1)'(count_q[skid_ctx_q]) -
              (CountW + 1)'(pop_valid && pop_ctx == skid_ctx_q);
          order_sample_q <= q_wr_data.sample0;
        end
      end else if (order_removed) begin
        order_tracking_q <= 1'b0;
      end else if (order_read || order_read2) begin
        order_tracking_q <= 1'b0;
        order_expect_q   <= 1'b1;
        order_second_q   <= order_read2;
      end else if (order_pop) begin
        if (order_ahead_q == '0) begin
          order_tracking_q <= 1'b0;
        end else begin
          order_ahead_q <= order_ahead_q - 1'b1;
        end
      end
    end
  end

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_expect_q |-> (order_second_q ? {pop_ant1_pair2.even, pop_pair2.even} :
      {pop_ant1_sample, pop_sample}) == order_sample_q);

  // Owed bound. A cycle that keeps a beat also reports an owed sample, and a drop only moves
  // samples from a queue to its owed count, so owed and held samples together never exceed
  // what the queues and first halves can hold. That bound sizes OwedW.
  localparam int unsigned HeldW = SampleCountW + CtxIdW + 2;
  localparam int unsigned OwedTotalW = OwedW + CtxIdW + 1;
  logic [Contexts-1:0][SampleCountW-1:0] held_q;
  logic [HeldW-1:0] held_total;
  logic [OwedTotalW-1:0] owed_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        logic [SampleCountW-1:0] used;
        used = '0;
        if (skip_valid && skip_ctx == CtxIdW'(c)) begin
          used = SampleCountW'({head_len_q[c], 1'b0}) - SampleCountW'(head_odd_q[c]);
        end else if (pop_valid && pop_ctx == CtxIdW'(c)) begin
          used = SampleCountW'(2);
        end
        held_q[c] <= held_q[c] + SampleCountW'(skid_done && !beat_dropped &&
            skid_ctx_q == CtxIdW'(c)) - used - queue_drop[c];
      end
    end
  end

  always_comb begin
    held_total = '0;
    owed_total = '0;
    for (int c = 0; c < Contexts; c++) begin
      held_total += HeldW'(held_q[c]);
      owed_total += OwedTotalW'(owed_q[c]);
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_owed
    a_held_matches_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        (SampleCountW + 1)'(held_q[c]) <=
        (SampleCountW + 1)'({count_q[c], 1'b0}) + (SampleCountW + 1)'(half_valid_q[c]) &&
        (SampleCountW + 1)'(held_q[c]) + (SampleCountW + 1)'(tlasts_q[c]) >=
        (SampleCountW + 1)'({count_q[c], 1'b0}) + (SampleCountW + 1)'(half_valid_q[c]));

    a_owed_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (OwedW + 1)'(owed_q[c]) + (OwedW + 1)'(queue_drop[c]) <= (OwedW + 1)'(OwedBound));
  end

  a_owed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (OwedTotalW + 1)'(owed_total) + (OwedTotalW + 1)'(held_total) <=
      (OwedTotalW + 1)'(OwedBound));
`endif

endmodule
