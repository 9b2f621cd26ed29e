// Beat accounting, queue bounds, ready and queue order of fm_ingress
module fm_ingress_formal
  import fm_pkg::*;
#(
    parameter int unsigned ContextCount = 2,
    parameter int unsigned QueueDepth = 8,
    parameter bit CheckAccounting = 1'b1,
    parameter bit CheckOrder = 1'b1,
    // Small build with fewer contexts and a shorter queue
    localparam fm_cfg_t CFG = '{
        states: FM_CFG_SMALL.states,
        m_max: FM_CFG_SMALL.m_max,
        taps: FM_CFG_SMALL.taps,
        ff_taps: FM_CFG_SMALL.ff_taps,
        contexts: 7'(ContextCount),
        lanes: FM_CFG_SMALL.lanes,
        g_max: FM_CFG_SMALL.g_max,
        rls: FM_CFG_SMALL.rls,
        slots: FM_CFG_SMALL.slots,
        rls_slots: FM_CFG_SMALL.rls_slots,
        ff_slots: FM_CFG_SMALL.ff_slots,
        ring_rows: FM_CFG_SMALL.ring_rows,
        queue_depth: 7'(QueueDepth)
    },
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxIdW = $clog2(Contexts),
    localparam int unsigned Pairs = int'(CFG.queue_depth) / 2,
    localparam int unsigned CountW = $clog2(Pairs + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [ InBeatW-1:0] s_axis_tdata,
    input logic [  CtxIdW-1:0] s_axis_tuser,
    input logic                s_axis_tlast,
    input logic                s_axis_tvalid,
    input logic [Contexts-1:0] ctx_accept,
    input logic [Contexts-1:0] ctx_reset,
    input logic [Contexts-1:0] head_active,
    input logic                pop_valid,
    input logic [  CtxIdW-1:0] pop_ctx,
    input logic                skip_valid,
    input logic [  CtxIdW-1:0] skip_ctx,
    input logic [  CtxIdW-1:0] track_ctx_in,
    input logic                track_now
);

  localparam int unsigned BalanceW = 4;
  localparam int unsigned AheadW = CountW + 1;

  // Reset in the first cycle, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  logic                                  s_axis_tready;
  logic       [Contexts-1:0]             s_axis_room;
  fm_sample_t                            pop_sample;
  fm_sample_t                            pop_ant1_sample;
  logic       [Contexts-1:0][CountW-1:0] q_count;
  logic       [Contexts-1:0]             q_end_known;
  logic       [Contexts-1:0][CountW-1:0] q_head_len;
  logic       [Contexts-1:0]             q_head_odd;
  logic       [Contexts-1:0]             q_stable;
  logic                                  drop_ev_valid;
  logic       [  CtxIdW-1:0]             drop_ev_ctx;
  logic                                  drop_ev_disabled;

  logic       [Contexts-1:0]             head_active_q;
  logic       [Contexts-1:0]             open_popped_q;
  logic       [Contexts-1:0]             ended_q;
  logic       [Contexts-1:0]             stable_q;

  // Burst control pops only a non-empty queue of the burst it runs, skips only a burst whose
  // end is queued, and never pops and skips one context in the same cycle.
  always_comb begin
    if (pop_valid) assume (q_count[pop_ctx] != '0);
    if (skip_valid) assume (q_end_known[skip_ctx]);
    if (pop_valid && skip_valid) assume (pop_ctx != skip_ctx);
    if (pop_valid) assume (head_active[pop_ctx]);
    // The odd last pair of a burst is skipped at FINAL, never popped
    if (pop_valid && dut.tlasts_q[pop_ctx] != '0 && q_head_len[pop_ctx] == CountW'(1)) begin
      assume (!q_head_odd[pop_ctx]);
    end
    // A length reload follows only the end of the running burst or an abort, so the next pop of
    // that context waits until the reload is done.
    if (pop_valid) begin
      assume (!dut.reload_q[pop_ctx] && !(dut.reload_busy_q && dut.reload_ctx_q == pop_ctx));
    end
    // The burst burst control works on stays active until its TLAST pair has left
    for (int c = 0; c < Contexts; c++) begin
      if (head_active_q[c] && !head_active[c]) assume (!open_popped_q[c]);
      // The running burst is marked consumed in the cycle after its TLAST pair left, by a
      // pop, a skip, a disable or a reset
      if (ended_q[c]) assume (!head_active[c]);
      // A new burst starts only from a stable queue
      if (!head_active_q[c] && head_active[c]) assume (stable_q[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_active_q <= '0;
      open_popped_q <= '0;
      ended_q <= '0;
      stable_q <= '0;
    end else begin
      head_active_q <= head_active;
      for (int c = 0; c < Contexts; c++) begin
        ended_q[c] <= dut.flush_head[c] || dut.flush_all[c] ||
            (skip_valid && skip_ctx == CtxIdW'(c)) ||
            (pop_valid && pop_ctx == CtxIdW'(c) && dut.tlasts_q[c] != '0 &&
             q_head_len[c] == CountW'(1));
      end
      stable_q <= q_stable;
      for (int c = 0; c < Contexts; c++) begin
        if (dut.tlasts_q[c] != '0 || dut.flush_all[c]) begin
          open_popped_q[c] <= 1'b0;
        end else if (pop_valid && pop_ctx == CtxIdW'(c)) begin
          open_popped_q[c] <= 1'b1;
        end
      end
    end
  end

  // A stream source holds its beat until ready
  logic               held_q;
  logic [InBeatW-1:0] held_data_q;
  logic [ CtxIdW-1:0] held_user_q;
  logic               held_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= s_axis_tvalid && !s_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    held_data_q <= s_axis_tdata;
    held_user_q <= s_axis_tuser;
    held_last_q <= s_axis_tlast;
  end

  always_comb begin
    if (held_q && rst_n) begin
      assume (s_axis_tvalid && s_axis_tdata == held_data_q && s_axis_tuser == held_user_q &&
              s_axis_tlast == held_last_q);
    end
  end

  fm_ingress #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_room     (s_axis_room),
      .ctx_accept      (ctx_accept),
      .ctx_reset       (ctx_reset),
      .head_active     (head_active),
      .pop_valid       (pop_valid),
      .pop_ctx         (pop_ctx),
      .pop_sample      (pop_sample),
      // Bypass reads only: the filter and timing look-ahead reads are checked by a_queue_order
      // in simulation
      .pop_ahead       (1'b0),
      .peek_valid      (1'b0),
      .pair2_valid     (1'b0),
      .pop_pair2       (),
      .pop_ant1_sample (pop_ant1_sample),
      .pop_ant1_pair   (),
      .pop_ant1_pair2  (),
      .skip_valid      (skip_valid),
      .skip_ctx        (skip_ctx),
      .q_count         (q_count),
      .q_end_known     (q_end_known),
      .q_head_len      (q_head_len),
      .q_head_odd      (q_head_odd),
      .q_stable        (q_stable),
      .drop_ev_valid   (drop_ev_valid),
      .drop_ev_ctx     (drop_ev_ctx),
      .drop_ev_disabled(drop_ev_disabled)
  );

  // Queue occupancy stays within the depth
  if (CheckAccounting) begin : g_bounds
    for (genvar c = 0; c < Contexts; c++) begin : g_count
      a_occupancy :
      assert property (@(posedge clk) !rst_n || 32'(q_count[c]) <= Pairs);
    end

    // Ready is low only in reset or while the skid holds a beat whose queue is full
    a_ready :
    assert property (@(posedge clk)
        !rst_n || s_axis_tready || !dut.alive_q ||
        (dut.skid_valid_q && 32'(q_count[dut.skid_ctx_q]) == Pairs));
  end

  // Beat accounting of one context: every accepted beat is in the skid, waits as the first
  // half of a pair, was written in a pair, or was dropped, and only one of these.
  logic [CtxIdW-1:0] track_ctx_q;

  always_ff @(posedge clk) begin
    track_ctx_q <= first_q ? track_ctx_in : track_ctx_q;
  end

  logic [BalanceW-1:0] balance_q;
  logic                accepted;
  logic                written;
  logic [         1:0] written_samples;
  logic                skid_dropped;
  logic                half_dropped;
  logic [         1:0] held_now;

  assign accepted = s_axis_tvalid && s_axis_tready && s_axis_tuser == track_ctx_q;
  assign written = dut.beat_write && dut.skid_ctx_q == track_ctx_q;
  assign written_samples = !written ? 2'd0 : dut.half_valid_q[track_ctx_q] ? 2'd2 : 2'd1;
  assign skid_dropped = dut.skid_done && dut.beat_dropped && dut.skid_ctx_q == track_ctx_q;
  assign half_dropped = dut.half_valid_q[track_ctx_q] && !dut.half_valid_d[track_ctx_q] && !written;
  assign held_now = 2'(dut.skid_valid_q && dut.skid_ctx_q == track_ctx_q) +
      2'(dut.half_valid_q[track_ctx_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else begin
      balance_q <= balance_q + BalanceW'(accepted) - BalanceW'(written_samples) -
          BalanceW'(skid_dropped) - BalanceW'(half_dropped);
    end
  end

  if (CheckAccounting) begin : g_accounting
    a_beat_accounting :
    assert property (@(posedge clk) !rst_n || balance_q == BalanceW'(held_now));
  end

  // A beat is judged by its handshake: it counts as dropped for a context that does not accept
  // samples exactly when its context refused samples in that cycle, however long it waits.
  logic skid_refused_q;

  always_ff @(posedge clk) begin
    if (s_axis_tvalid && s_axis_tready) begin
      skid_refused_q <= !ctx_accept[s_axis_tuser];
    end
  end

  // The input is in mid-burst from the handshake of a beat without TLAST to the handshake of
  // the next beat with TLAST, and only then does a disable or enable drop the open burst.
  logic [Contexts-1:0] mid_burst_q;
  logic [Contexts-1:0] accept_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_burst_q <= '0;
      accept_before_q <= '0;
    end else begin
      accept_before_q <= ctx_accept;
      if (s_axis_tvalid && s_axis_tready) begin
        mid_burst_q[s_axis_tuser] <= !s_axis_tlast;
      end
    end
  end

  if (CheckAccounting) begin : g_handshake
    a_refused_at_handshake :
    assert property (@(posedge clk)
        !rst_n || !dut.skid_valid_q ||
        skid_refused_q == (dut.skid_done && dut.beat_dropped && dut.beat_disabled));

    for (genvar c = 0; c < Contexts; c++) begin : g_open
      a_open_burst_by_handshake :
      assert property (@(posedge clk)
          !rst_n || dut.flush_open[c] == (mid_burst_q[c] && !dut.flush_all[c] &&
          accept_before_q[c] != ctx_accept[c]));
    end
  end

  // Queue order of one context: a written pair comes back at the pop that its place in the
  // queue gives it, unless a skip or a flush takes its burst first.
  logic               track_write;
  logic               tracking_q;
  logic [ AheadW-1:0] ahead_q;
  logic [ AheadW-1:0] ahead_now;
  logic [InBeatW-1:0] track_sample_q;
  logic               pop_here;
  logic               removed_here;
  logic               expect_q;

  assign pop_here = pop_valid && pop_ctx == track_ctx_q;
  assign removed_here = (skip_valid && skip_ctx == track_ctx_q) || dut.flush_head[track_ctx_q] ||
      dut.flush_all[track_ctx_q] || dut.flush_open[track_ctx_q];
  assign track_write = !tracking_q && track_now && written;
  assign ahead_now = AheadW'(q_count[track_ctx_q]) - AheadW'(pop_here);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      track_sample_q <= '0;
      expect_q <= 1'b0;
    end else begin
      expect_q <= 1'b0;
      if (track_write && !removed_here) begin
        tracking_q <= 1'b1;
        ahead_q <= ahead_now;
        track_sample_q <= dut.q_wr_data.sample0;
      end else if (tracking_q) begin
        if (removed_here) begin
          tracking_q <= 1'b0;
        end else if (pop_here) begin
          if (ahead_q == '0) begin
            tracking_q <= 1'b0;
            expect_q   <= 1'b1;
          end else begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end
    end
  end

  if (CheckOrder) begin : g_order
    a_queue_order :
    assert property (@(posedge clk) !expect_q || {pop_ant1_sample, pop_sample} == track_sample_q);
  end

endmodule
