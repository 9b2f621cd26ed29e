// Output stream: data beats and per-burst status beats
//
// Decoded symbols and end-of-burst markers from the traceback wait in a RAM FIFO, which
// feeds a three-entry prefetch buffer so that the head can leave every cycle. A data symbol
// becomes one beat. A marker reads the context's status record and becomes 3 + T status
// beats, followed by F filter taps in a filter mode or by the epoch and drift with the timing
// epoch. Each context has two status slots used in turn, so burst control can write the next
// burst's record while the previous marker still waits here.
module fm_egress
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned CW = $clog2(CFG.contexts)
) (
    input logic clk,
    input logic rst_n,

    // Symbols and markers from the traceback
    input  logic    sym_valid,
    output logic    sym_ready,
    input  fm_sym_t sym,

    // Status records from burst control
    input  logic                          status_wr_en,
    input  logic       [          CW-1:0] status_wr_ctx,
    input  fm_status_t                    status_wr_data,
    output logic       [CFG.contexts-1:0] status_room,

    // AXI4-Stream master
    output logic [31:0] m_axis_tdata,
    output logic [CW-1:0] m_axis_tdest,
    output logic m_axis_tuser,
    output logic m_axis_tlast,
    output logic m_axis_tvalid,
    input logic m_axis_tready,

    // One event per data beat sent
    output logic          sym_ev_valid,
    output logic [CW-1:0] sym_ev_ctx
);

  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned Taps = int'(CFG.taps);
  localparam int unsigned FifoDepth = 64;
  localparam int unsigned FifoW = $clog2(FifoDepth);
  localparam int unsigned SkidDepth = 3;
  localparam int unsigned SkidW = 2;
  localparam int unsigned FfTaps = int'(CFG.ff_taps);
  localparam int unsigned BeatW = 5;
  localparam logic [BeatW-1:0] LastBeat = BeatW'(StatusBeats + Taps - 1);
  localparam logic [BeatW-1:0] LastFfBeat = BeatW'(StatusBeats + Taps + FfTaps - 1);
  localparam logic [BeatW-1:0] EpochBeat = BeatW'(StatusBeats + Taps);
  localparam logic [BeatW-1:0] LastTimBeat = BeatW'(StatusBeats + Taps + TimingBeats - 1);

  // Status beat 0 layout
  localparam int unsigned FlagLock = 24;
  localparam int unsigned FlagShort = 25;
  localparam int unsigned FlagOdd = 26;
  localparam int unsigned FlagAborted = 27;
  localparam int unsigned FlagSaturated = 28;

  typedef enum logic [1:0] {
    EmitSymbol,
    EmitRead,
    EmitStatus
  } emit_state_e;

  logic live_q;

  // RAM FIFO
  logic [FifoW-1:0] wr_ptr_q;
  logic [FifoW-1:0] rd_ptr_q;
  logic [FifoW:0] fifo_count_q;
  logic push;
  logic fetch;
  logic fetch_q;
  fm_sym_t fetch_data;

  // Prefetch buffer
  fm_sym_t skid_q[SkidDepth];
  logic [SkidW-1:0] skid_wr_q;
  logic [SkidW-1:0] skid_rd_q;
  logic [SkidW-1:0] skid_count_q;
  fm_sym_t head;
  logic head_valid;
  logic pop;

  // Status slots
  logic [Contexts-1:0] status_wr_slot_q;
  logic [Contexts-1:0] status_rd_slot_q;
  logic [1:0] status_count_q[Contexts];
  logic status_rd_en;
  fm_status_t status;

  // Emitter
  emit_state_e state_q;
  logic [BeatW-1:0] beat_q;
  logic out_free;
  logic load;
  logic [31:0] beat_data;
  logic beat_status;
  logic beat_last;
  logic [BeatW-1:0] last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // FIFO write and fetch
  assign sym_ready = live_q && fifo_count_q != (FifoW + 1)'(FifoDepth);
  assign push = sym_valid && sym_ready;
  assign fetch = fifo_count_q != '0 && 32'(skid_count_q) + 32'(fetch_q) < SkidDepth;

  fm_ram_1r1w #(
      .Depth (FifoDepth),
      .data_t(fm_sym_t)
  ) u_fifo (
      .clk    (clk),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_q),
      .rd_data(fetch_data),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data(sym)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fifo_count_q <= '0;
      fetch_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + FifoW'(1);
      end
      if (fetch) begin
        rd_ptr_q <= rd_ptr_q + FifoW'(1);
      end
      fifo_count_q <= fifo_count_q + (FifoW + 1)'(push) - (FifoW + 1)'(fetch);
      fetch_q <= fetch;
    end
  end

  // Prefetch buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_wr_q <= '0;
      skid_rd_q <= '0;
      skid_count_q <= '0;
    end else begin
      if (fetch_q) begin
        skid_wr_q <= (skid_wr_q == SkidW'(SkidDepth - 1)) ? '0 : skid_wr_q + SkidW'(1);
      end
      if (pop) begin
        skid_rd_q <= (skid_rd_q == SkidW'(SkidDepth - 1)) ? '0 : skid_rd_q + SkidW'(1);
      end
      skid_count_q <= skid_count_q + SkidW'(fetch_q) - SkidW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_q) begin
      skid_q[skid_wr_q] <= fetch_data;
    end
  end

  assign head = skid_q[skid_rd_q];
  assign head_valid = skid_count_q != '0;

  // Status records
  fm_ram_1r1w #(
      .Depth (2 * Contexts),
      .data_t(fm_status_t)
  ) u_status (
      .clk    (clk),
      .rd_en  (status_rd_en),
      .rd_addr({head.ctx[CW-1:0], status_rd_slot_q[head.ctx[CW-1:0]]}),
      .rd_data(status),
      .wr_en  (status_wr_en),
      .wr_addr({status_wr_ctx, status_wr_slot_q[status_wr_ctx]}),
      .wr_data(status_wr_data)
  );

  // Beat selection
  assign out_free = !m_axis_tvalid || m_axis_tready;
  assign status_rd_en = state_q == EmitSymbol && head_valid && head.marker;
  assign load = out_free && head_valid
      && ((state_q == EmitSymbol && !head.marker) || state_q == EmitStatus);
  assign beat_status = state_q == EmitStatus;
  assign last_beat = status.ff_on ? LastFfBeat : status.tim_on ? LastTimBeat : LastBeat;
  assign beat_last = beat_status && beat_q == last_beat;
  assign pop = load && (!beat_status || beat_last);

  always_comb begin
    beat_data = '0;
    if (!beat_status) begin
      beat_data = 32'({head.llr, head.label});
    end else if (beat_q == BeatW'(0)) begin
      beat_data[MetW-1:0] = status.metric;
      beat_data[FlagLock] = status.lock;
      beat_data[FlagShort] = status.short_burst;
      beat_data[FlagOdd] = status.odd;
      beat_data[FlagAborted] = status.aborted;
      beat_data[FlagSaturated] = status.saturated;
    end else if (beat_q == BeatW'(1)) begin
      beat_data = 32'(status.phase);
    end else if (beat_q == BeatW'(2)) begin
      beat_data = {{(32 - FreqW) {status.freq[FreqW-1]}}, status.freq};
    end else if (beat_q < BeatW'(StatusBeats + Taps)) begin
      beat_data = status.taps[3'(beat_q-BeatW'(StatusBeats))];
    end else if (status.tim_on) begin
      if (beat_q == EpochBeat) begin
        beat_data = {{(32 - EpochW) {status.epoch[EpochW-1]}}, status.epoch};
      end else begin
        beat_data = {{(32 - EpochW) {status.drift[EpochW-1]}}, status.drift};
      end
    end else begin
      beat_data = status.ff_taps[4'(beat_q-BeatW'(StatusBeats+Taps))];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EmitSymbol;
      beat_q <= '0;
      m_axis_tvalid <= 1'b0;
      sym_ev_valid <= 1'b0;
    end else begin
      unique case (state_q)
        EmitSymbol: begin
          if (status_rd_en) begin
            state_q <= EmitRead;
          end
        end
        EmitRead: begin
          state_q <= EmitStatus;
          beat_q  <= '0;
        end
        EmitStatus: begin
          if (load) begin
            if (beat_last) begin
              state_q <= EmitSymbol;
            end else begin
              beat_q <= beat_q + BeatW'(1);
            end
          end
        end
        default: state_q <= EmitSymbol;
      endcase

      if (load) begin
        m_axis_tvalid <= 1'b1;
      end else if (m_axis_tready) begin
        m_axis_tvalid <= 1'b0;
      end

      sym_ev_valid <= m_axis_tvalid && m_axis_tready && !m_axis_tuser;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      m_axis_tdata <= beat_data;
      m_axis_tdest <= head.ctx[CW-1:0];
      m_axis_tuser <= beat_status;
      m_axis_tlast <= beat_last;
    end
    sym_ev_ctx <= m_axis_tdest;
  end

  // Status slot bookkeeping
  for (genvar c = 0; c < Contexts; c++) begin : g_ctx
    logic written;
    logic consumed;

    // Burst control issues FINAL only while a slot is free, so no record is overwritten.
    assign status_room[c] = status_count_q[c] != 2'd2;

    assign written = status_wr_en && status_wr_ctx == CW'(c);
    assign consumed = pop && beat_status && head.ctx[CW-1:0] == CW'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        status_wr_slot_q[c] <= 1'b0;
        status_rd_slot_q[c] <= 1'b0;
        status_count_q[c]   <= '0;
      end else begin
        if (written) begin
          status_wr_slot_q[c] <= !status_wr_slot_q[c];
        end
        if (consumed) begin
          status_rd_slot_q[c] <= !status_rd_slot_q[c];
        end
        status_count_q[c] <= status_count_q[c] + 2'(written) - 2'(consumed);
      end
    end
  end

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

  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !checks_on |-> !m_axis_tvalid && !sym_ready);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!checks_on)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tdest
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  a_sym_held :
  assert property (@(posedge clk) disable iff (!checks_on)
    sym_valid && !sym_ready |=> sym_valid && $stable(
      sym
  ));

  a_ready_falls_only_when_full :
  assert property (@(posedge clk) disable iff (!checks_on)
    !sym_ready |-> fifo_count_q == (FifoW + 1)'(FifoDepth));

  a_fifo_count_range :
  assert property (@(posedge clk) disable iff (!checks_on)
    32'(fifo_count_q) <= FifoDepth && 32'(skid_count_q) + 32'(fetch_q) <= SkidDepth);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!checks_on) pop |-> head_valid);

  a_sym_ctx_range :
  assert property (@(posedge clk) disable iff (!checks_on) sym_valid |-> 32'(sym.ctx) < Contexts);

  a_marker_has_record :
  assert property (@(posedge clk) disable iff (!checks_on)
    status_rd_en |-> status_count_q[head.ctx[CW-1:0]] != 2'd0);

  a_filter_or_timing :
  assert property (@(posedge clk) disable iff (!checks_on)
    status_wr_en |-> !(status_wr_data.ff_on && status_wr_data.tim_on));

  a_record_not_overwritten :
  assert property (@(posedge clk) disable iff (!checks_on)
    status_wr_en |-> status_count_q[status_wr_ctx] != 2'd2);
`endif

endmodule
