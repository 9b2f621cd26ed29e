// Random traffic test of fm_egress against a beat-order model
module fm_egress_tb;
  import fm_pkg::*;

`ifdef FM_TB_SMALL
  localparam fm_cfg_t CFG = FM_CFG_SMALL;
`else
  localparam fm_cfg_t CFG = FM_CFG_LARGE;
`endif
  localparam int unsigned CW = $clog2(CFG.contexts);
  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned Taps = int'(CFG.taps);
  localparam int unsigned FilterTaps = int'(CFG.ff_taps);
  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned ReportLimit = 20;

  typedef struct {
    logic [31:0] data;
    int dest;
    bit user;
    bit last;
  } beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic sym_valid = 1'b0;
  logic sym_ready;
  fm_sym_t sym = '0;
  logic status_wr_en = 1'b0;
  logic [CW-1:0] status_wr_ctx = '0;
  fm_status_t status_wr_data = '0;
  logic [31:0] m_axis_tdata;
  logic [CW-1:0] m_axis_tdest;
  logic m_axis_tuser;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  logic sym_ev_valid;
  logic [CW-1:0] sym_ev_ctx;

  fm_egress #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sym_valid     (sym_valid),
      .sym_ready     (sym_ready),
      .sym           (sym),
      .status_wr_en  (status_wr_en),
      .status_wr_ctx (status_wr_ctx),
      .status_wr_data(status_wr_data),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tdest  (m_axis_tdest),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .sym_ev_valid  (sym_ev_valid),
      .sym_ev_ctx    (sym_ev_ctx)
  );

  always #5 clk = !clk;

  int unsigned checks;
  int unsigned failures;
  int unsigned cycle;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= ReportLimit) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // Model state
  beat_t expected[$];
  fm_status_t records[Contexts][$];
  int unsigned outstanding[Contexts];
  int unsigned data_left[Contexts];
  bit record_due[Contexts];
  int unsigned data_beats[Contexts];
  int unsigned sym_events[Contexts];
  int unsigned markers_done;
  int unsigned data_done;

  // Stimulus controls
  bit generate_on;
  int unsigned ready_percent;
  bit saw_full;
  int unsigned kind_done[3];

  function automatic fm_status_t random_status();
    fm_status_t status;
    status.metric = MetW'($urandom);
    status.lock = 1'($urandom);
    status.short_burst = 1'($urandom);
    status.odd = 1'($urandom);
    status.aborted = 1'($urandom);
    status.saturated = 1'($urandom);
    status.phase = PhaseW'($urandom);
    status.freq = FreqW'($urandom);
    for (int i = 0; i < TapsAll; i++) begin
      status.taps[i] = 32'($urandom);
    end
    // Plain, filter taps or epoch and drift, never both extras
    status.ff_on  = 1'b0;
    status.tim_on = 1'b0;
    case ($urandom_range(
        0, 2
    ))
      1: status.ff_on = 1'b1;
      2: status.tim_on = 1'b1;
      default: ;
    endcase
    for (int i = 0; i < FfTapsAll; i++) begin
      status.ff_taps[i] = 32'($urandom);
    end
    status.epoch = EpochW'($urandom);
    status.drift = EpochW'($urandom);
    return status;
  endfunction

  // Expected beats of one accepted symbol, built from the specification's beat layout
  function automatic void expect_symbol(fm_sym_t s);
    beat_t beat;
    int c;
    int beats;
    c = int'(s.ctx);
    if (!s.marker) begin
      beat.data = {4'd0, s.llr[3], s.llr[2], s.llr[1], s.llr[0], s.label};
      beat.dest = c;
      beat.user = 1'b0;
      beat.last = 1'b0;
      expected.push_back(beat);
      data_beats[c]++;
    end else begin
      fm_status_t r;
      if (records[c].size() == 0) begin
        check(1'b0, $sformatf("testbench sent a marker of context %0d without a record", c));
        return;
      end
      r = records[c].pop_front();
      // 3 + T beats, then F filter taps in a filter mode or two timing beats
      beats = 3 + int'(Taps);
      if (r.ff_on) beats += int'(FilterTaps);
      if (r.tim_on) beats += 2;
      for (int b = 0; b < beats; b++) begin
        beat.dest = c;
        beat.user = 1'b1;
        beat.last = b == beats - 1;
        if (b == 0) begin
          beat.data = {3'd0, r.saturated, r.aborted, r.odd, r.short_burst, r.lock, 6'd0, r.metric};
        end else if (b == 1) begin
          beat.data = {8'd0, r.phase};
        end else if (b == 2) begin
          beat.data = {{8{r.freq[FreqW-1]}}, r.freq};
        end else if (b < 3 + int'(Taps)) begin
          beat.data = {r.taps[b-3].im, r.taps[b-3].re};
        end else if (r.ff_on) begin
          beat.data = {r.ff_taps[b-3-Taps].im, r.ff_taps[b-3-Taps].re};
        end else if (b == 3 + int'(Taps)) begin
          beat.data = {{8{r.epoch[EpochW-1]}}, r.epoch};
        end else begin
          beat.data = {{8{r.drift[EpochW-1]}}, r.drift};
        end
        expected.push_back(beat);
      end
      kind_done[r.tim_on?2 : r.ff_on?1 : 0]++;
    end
  endfunction

  task automatic model_reset();
    expected.delete();
    for (int c = 0; c < Contexts; c++) begin
      records[c].delete();
      outstanding[c] = 0;
      data_left[c]   = $urandom_range(0, 40);
      record_due[c]  = 1'b1;
      data_beats[c]  = 0;
      sym_events[c]  = 0;
    end
  endtask

  // Symbol source with random gaps, holding each symbol until accepted
  always @(posedge clk) begin
    if (!rst_n) begin
      sym_valid <= 1'b0;
    end else begin
      if (sym_valid && sym_ready) begin
        expect_symbol(sym);
        if (sym.marker) begin
          data_left[int'(sym.ctx)]  = $urandom_range(0, 40);
          record_due[int'(sym.ctx)] = 1'b1;
        end else begin
          data_left[int'(sym.ctx)]--;
        end
      end
      if (!sym_valid || sym_ready) begin
        sym_valid <= 1'b0;
        if (generate_on && $urandom_range(0, 99) < 80) begin
          int c;
          c = $urandom_range(0, Contexts - 1);
          if (data_left[c] > 0) begin
            fm_sym_t s;
            s.marker = 1'b0;
            s.ctx = CtxW'(c);
            s.label = LabelW'($urandom);
            for (int i = 0; i < 4; i++) begin
              s.llr[i] = LlrW'($urandom);
            end
            sym <= s;
            sym_valid <= 1'b1;
          end else if (!record_due[c]) begin
            fm_sym_t s;
            s = '0;
            s.marker = 1'b1;
            s.ctx = CtxW'(c);
            sym <= s;
            sym_valid <= 1'b1;
            record_due[c] = 1'b1;
            data_left[c]  = 1 << 30;
          end
        end
      end
    end
  end

  // Status writer, at most two records waiting per context
  always @(posedge clk) begin
    status_wr_en <= 1'b0;
    if (rst_n && generate_on && $urandom_range(0, 99) < 30) begin
      int c;
      c = $urandom_range(0, Contexts - 1);
      if (record_due[c] && data_left[c] == 0 && outstanding[c] < 2) begin
        fm_status_t r;
        r = random_status();
        records[c].push_back(r);
        outstanding[c]++;
        record_due[c] = 1'b0;
        status_wr_en   <= 1'b1;
        status_wr_ctx  <= CW'(c);
        status_wr_data <= r;
      end
    end
  end

  // Sink with random backpressure
  always @(posedge clk) begin
    m_axis_tready <= $urandom_range(0, 99) < ready_percent;
  end

  // Monitor
  logic [31:0] held_data;
  logic held_valid;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("FAIL watchdog expired after %0d cycles", Watchdog);
      $finish;
    end
    if (!rst_n) begin
      check(!m_axis_tvalid && !sym_ready, "tvalid or sym_ready high in reset");
      held_valid <= 1'b0;
    end else begin
      if (!sym_ready && sym_valid) begin
        saw_full = 1'b1;
      end
      if (held_valid) begin
        check(m_axis_tvalid && m_axis_tdata == held_data, "payload changed under backpressure");
      end
      held_valid <= m_axis_tvalid && !m_axis_tready;
      held_data  <= m_axis_tdata;
      if (m_axis_tvalid && m_axis_tready) begin
        if (expected.size() == 0) begin
          check(1'b0, "beat without an expected beat");
        end else begin
          beat_t e;
          e = expected.pop_front();
          check(
              m_axis_tdata == e.data && int'(m_axis_tdest) == e.dest
                && m_axis_tuser == e.user && m_axis_tlast == e.last,
              $sformatf(
              "beat got %h dest %0d user %0d last %0d, expected %h dest %0d user %0d last %0d",
              m_axis_tdata,
              m_axis_tdest,
              m_axis_tuser,
              m_axis_tlast,
              e.data,
              e.dest,
              e.user,
              e.last
              ));
          if (e.user && e.last) begin
            outstanding[e.dest]--;
            markers_done++;
          end else if (!e.user) begin
            data_done++;
          end
        end
      end
      if (sym_ev_valid) begin
        sym_events[sym_ev_ctx]++;
      end
    end
  end

  task automatic run_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    generate_on   = 1'b0;
    ready_percent = 100;
    wait (!sym_valid);
    for (int i = 0; i < 5000 && expected.size() != 0; i++) begin
      @(posedge clk);
    end
    run_cycles(4);
    check(expected.size() == 0, $sformatf("%0d beats never arrived", expected.size()));
  endtask

  task automatic check_events();
    for (int c = 0; c < Contexts; c++) begin
      check(sym_events[c] == data_beats[c], $sformatf(
            "context %0d: %0d symbol events for %0d data beats", c, sym_events[c], data_beats[c]));
    end
  endtask

  initial begin
    #1 rst_n = 1'b0;
    model_reset();
    generate_on   = 1'b0;
    ready_percent = 70;
    run_cycles(3);
    rst_n = 1'b1;

    // Random traffic with stalls long enough to fill the FIFO
    generate_on = 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      ready_percent = (phase % 3 == 0) ? 0 : 20 + 25 * (phase % 4);
      run_cycles(phase % 3 == 0 ? 300 : 1500);
    end
    drain();
    check_events();
    check(saw_full, "FIFO never filled, backpressure not exercised");

    // Reset in mid-traffic, with a symbol offered in the first cycle after reset
    generate_on   = 1'b1;
    ready_percent = 50;
    run_cycles(700);
    @(negedge clk);
    rst_n = 1'b0;
    generate_on = 1'b0;
    run_cycles(3);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    begin
      fm_sym_t s;
      s = '0;
      s.ctx = CtxW'(Contexts - 1);
      s.label = 4'hA;
      s.llr[0] = 6'h15;
      sym = s;
      sym_valid = 1'b1;
      data_left[Contexts-1] = 1;
    end
    @(posedge clk);
    check(!sym_ready, "sym_ready high in the first cycle after reset");
    generate_on   = 1'b1;
    ready_percent = 60;
    run_cycles(6000);
    drain();
    check_events();
    check(markers_done > 20 && data_done > 500, $sformatf(
          "too little traffic: %0d markers, %0d data beats", markers_done, data_done));
    check(kind_done[0] > 5 && kind_done[1] > 5 && kind_done[2] > 5, $sformatf(
          "status records: %0d plain, %0d filter, %0d timing",
          kind_done[0],
          kind_done[1],
          kind_done[2]
          ));

    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks, %0d data beats, %0d status records)", checks, data_done,
               markers_done);
    end else begin
      $display("FAIL %0d of %0d checks failed", failures, checks);
    end
    $finish;
  end

endmodule
