// Random legal traffic through one formal harness, so its concurrent assertions run in Verilator
module fm_formal_twin_tb;
  import fm_pkg::*;

  localparam int unsigned Contexts = 2;
  localparam int unsigned ChoiceW = 4096;
  localparam int unsigned Epochs = 60;
  localparam int unsigned EpochCycles = 4000;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned RlsSlots = 64;
  localparam int unsigned RlsRows = RlsSlots / RlsLanes;

`ifdef FM_TWIN_ACS_SPREAD
  localparam int unsigned NMax = 3;
`else
  localparam int unsigned NMax = 4;
`endif

  logic clk;
  logic rst_n;
  fm_ctx_cfg_t cfg_in[Contexts];
  logic [Contexts-1:0] enable_in;
  logic config_legal;
  logic [ChoiceW-1:0] choice;

  // Harness under test
`ifdef FM_TWIN_ACS_SPREAD
  fm_acs_formal #(
      .Contexts  (Contexts),
      .NMax      (NMax),
      .TrainEqual(1'b1),
      .ChoiceW   (ChoiceW)
  ) harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_in      (cfg_in),
      .enable_in   (enable_in),
      .config_legal(config_legal),
      .choice      (choice)
  );
`elsif FM_TWIN_ACS_OWNER
  fm_acs_formal #(
      .Contexts   (Contexts),
      .GMax       (2),
      .NMax       (NMax),
      .CheckSpread(1'b0),
      .ChoiceW    (ChoiceW)
  ) harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_in      (cfg_in),
      .enable_in   (enable_in),
      .config_legal(config_legal),
      .choice      (choice)
  );
`elsif FM_TWIN_EST
  fm_est_formal #(
      .Contexts(Contexts),
      .NMax    (NMax),
      .ChoiceW (ChoiceW)
  ) harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_in      (cfg_in),
      .enable_in   (enable_in),
      .config_legal(config_legal),
      .choice      (choice)
  );
`elsif FM_TWIN_RLS
  fm_est_rls_formal #(
      .Contexts(Contexts),
      .GMax    (4),
      .RlsSlots(RlsSlots),
      .NMax    (NMax),
      .ChoiceW (ChoiceW)
  ) harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_in      (cfg_in),
      .enable_in   (enable_in),
      .config_legal(config_legal),
      .choice      (choice)
  );
`elsif FM_TWIN_FFE
  fm_ffe_formal #(
      .Contexts(Contexts),
      .GMax    (2),
      .NMax    (NMax),
      .ChoiceW (ChoiceW)
  ) harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_in      (cfg_in),
      .enable_in   (enable_in),
      .config_legal(config_legal),
      .choice      (choice)
  );
`elsif FM_TWIN_PHASE
  fm_phase_formal #(
      .Contexts(Contexts),
      .NMax    (NMax),
      .ChoiceW (ChoiceW)
  ) harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_in      (cfg_in),
      .enable_in   (enable_in),
      .config_legal(config_legal),
      .choice      (choice)
  );
`elsif FM_TWIN_TIMING
  fm_timing_formal #(
      .Contexts(Contexts),
      .NMax    (NMax),
      .ChoiceW (ChoiceW)
  ) harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_in      (cfg_in),
      .enable_in   (enable_in),
      .config_legal(config_legal),
      .choice      (choice)
  );
`else
  fm_smu_formal #(
      .Contexts(Contexts),
      .NMax    (NMax),
      .ChoiceW (ChoiceW)
  ) harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_in      (cfg_in),
      .enable_in   (enable_in),
      .config_legal(config_legal),
      .choice      (choice)
  );
`endif

  // The clock stops while a configuration is drawn, so no edge sees a half-drawn one
  logic clock_on;

  initial clk = 1'b0;
  always #5 clk = clock_on && !clk;

  // Writes that the ownership checks saw, and metric pairs the spread check compared
  longint unsigned writes;
  longint unsigned steps;
  longint unsigned valid_writes;
  // Filter slot, history, record and best-error writes
  longint unsigned filter_writes[4];
  longint unsigned timing_steps;

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef FM_TWIN_ACS_SPREAD
      writes <= writes + longint'($countones(harness.metric_wr_en));
      valid_writes <= valid_writes + longint'($countones(
          harness.metric_wr_en & harness.metric_wr_sv
      ));
`elsif FM_TWIN_ACS_OWNER
      writes <= writes + longint'($countones(harness.metric_wr_en));
`elsif FM_TWIN_EST
      writes <= writes + longint'($countones(harness.taps_wr_en));
`elsif FM_TWIN_RLS
      writes <= writes + longint'($countones(harness.entry_wr_en));
`elsif FM_TWIN_FFE
      writes <= writes + longint'(harness.slot_wr_en) + longint'(harness.history_wr_en) +
          longint'(harness.record_wr_en) + longint'(harness.error_wr_en);
      filter_writes[0] <= filter_writes[0] + longint'(harness.slot_wr_en);
      filter_writes[1] <= filter_writes[1] + longint'(harness.history_wr_en);
      filter_writes[2] <= filter_writes[2] + longint'(harness.record_wr_en);
      filter_writes[3] <= filter_writes[3] + longint'(harness.error_wr_en);
`elsif FM_TWIN_PHASE
      writes <= writes + longint'($countones(harness.phase_wr_en));
`elsif FM_TWIN_TIMING
      writes <= writes + longint'($countones(harness.epoch_wr_en));
      timing_steps <= timing_steps + longint'(harness.issue.valid && harness.issue.step_first &&
                                              harness.issue.cfg.tim_on);
`else
      writes <= writes + longint'($countones(harness.tail_wr_en)) +
          longint'($countones(harness.ring_wr_en));
`endif
      steps <= steps + longint'(harness.issue.valid && harness.issue.step_first);
    end
  end

  // Legal configurations, drawn field by field and redrawn until the harness accepts them
  function automatic int unsigned draw(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic draw_configuration();
    int unsigned tries;
    tries = 0;
    do begin
      for (int c = 0; c < Contexts; c++) begin
        fm_ctx_cfg_t record;
        record = '0;
        record.m_log = 3'(draw(1, 3));
        record.n = 4'(draw(1, NMax));
        record.k = 3'(draw(1, int'(record.n) < 3 ? int'(record.n) : 3));
        record.z = 3'(draw(int'(record.k), int'(record.m_log)));
        record.nu = ($urandom % 2 == 0) ? '0 : 4'(draw(0, int'(record.n)));
        if (record.nu == '0) record.z = record.k;
        record.l = 3'(draw(0, 3));
        record.est = ($urandom % 2 == 0) ? EstFixed : EstLms;
        record.mu = 16'($urandom);
        record.g1 = 16'($urandom);
        record.g2 = 16'($urandom);
        record.bm_shift = 4'($urandom);
        record.blind = 1'($urandom);
        record.init_state = 8'(draw(0, (1 << record.n) - 1));
        record.slot_base = 9'(draw(0, 15));
`ifdef FM_TWIN_RLS
        if ($urandom % 4 != 0) begin
          record.est = EstRls;
          record.l = 3'(draw(0, 3));
          record.forget = 16'(draw(int'(ForgetMin), int'(ForgetMax)));
          record.rls_base = 8'(draw(0, RlsRows - 1));
        end
`elsif FM_TWIN_FFE
        case ($urandom % 3)
          0: record.ff_mode = FfSurvivor;
          1: record.ff_mode = FfShared;
          default: record.ff_mode = FfBypass;
        endcase
        record.ff_len  = 5'(draw(2, 8));
        record.ff_mu   = 16'($urandom);
        record.ff_base = 6'(draw(0, 1));
`elsif FM_TWIN_TIMING
        record.tim_on = 1'($urandom);
        record.tim_g1 = GainW'($urandom);
        record.tim_g2 = GainW'($urandom);
`endif
        cfg_in[c] = record;
      end
      enable_in = 2'(draw(1, 3));
      #1;
      tries++;
    end while (!config_legal && tries < 100000);
    if (!config_legal) $fatal(1, "FAIL: no legal configuration drawn");
  endtask

  // Free choices of every cycle
  always @(posedge clk) begin
    for (int w = 0; w < ChoiceW / 32; w++) begin
      choice[w*32+:32] <= $urandom;
    end
  end

  initial begin
    writes = 0;
    steps = 0;
    valid_writes = 0;
    filter_writes = '{default: 0};
    timing_steps = 0;
    // A falling edge at the start, so every flop resets before the first clock edge
    rst_n = 1'b1;
    clock_on = 1'b0;
    #1 rst_n = 1'b0;
    for (int w = 0; w < ChoiceW / 32; w++) begin
      choice[w*32+:32] = $urandom;
    end
    for (int epoch = 0; epoch < Epochs; epoch++) begin
      rst_n = 1'b0;
      clock_on = 1'b0;
      #10;
      draw_configuration();
      clock_on = 1'b1;
      repeat (ResetCycles) @(posedge clk);
      #1 rst_n = 1'b1;
      repeat (EpochCycles) @(posedge clk);
      #1;
    end
    $display("steps %0d, checked writes %0d, valid metric writes %0d", steps, writes, valid_writes);
`ifdef FM_TWIN_FFE
    $display("filter writes: slots %0d, histories %0d, records %0d, best errors %0d",
             filter_writes[0], filter_writes[1], filter_writes[2], filter_writes[3]);
    if (filter_writes[0] == 0 || filter_writes[1] == 0 || filter_writes[2] == 0 ||
        filter_writes[3] == 0) begin
      $display("FAIL: a filter memory was never written");
    end
`elsif FM_TWIN_TIMING
    $display("steps of timing contexts %0d", timing_steps);
    if (timing_steps == 0) $display("FAIL: no context ran the timing epoch");
`endif
    if (steps < Epochs * 10 || writes < Epochs * 10) begin
      $display("FAIL: too little traffic");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
