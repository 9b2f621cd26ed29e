// Unit test of fm_control with behavioural register, datapath and traceback stand-ins
module fm_control_tb;
  import fm_pkg::*;

`ifdef FM_SMALL
  localparam fm_cfg_t CFG = FM_CFG_SMALL;
`else
  localparam fm_cfg_t CFG = FM_CFG_LARGE;
`endif
  localparam int Contexts = int'(CFG.contexts);
  localparam int CtxIdW = $clog2(Contexts);
  localparam int LanesLog = $clog2(int'(CFG.lanes));
  localparam int GMaxLog = $clog2(int'(CFG.g_max));
  localparam int GMax = int'(CFG.g_max);
  localparam int Pairs = int'(CFG.queue_depth) / 2;
  // The end-of-step record leaves two cycles after the step's last select cycle
  localparam int DoneAfterSelect = StSel + 1;
  localparam int TakeLatency = 2;
  localparam int WatchdogCycles = 400000;
  localparam int ReportLimit = 40;
  localparam int PromptCycles = 24;
  localparam int DripCycles = 60;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Ports
  logic [InBeatW-1:0] s_axis_tdata;
  logic [CtxIdW-1:0] s_axis_tuser;
  logic s_axis_tlast;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [Contexts-1:0] s_axis_room;
  logic [Contexts-1:0] ctx_enable;
  logic [Contexts-1:0] ctx_reset;
  logic [Contexts-1:0] active_valid;
  logic [Contexts-1:0] frozen;
  fm_ctx_cfg_t active_cfg[Contexts];
  logic take_valid;
  logic [CtxIdW-1:0] take_ctx;
  logic take_done;
  logic [CtxIdW-1:0] take_done_ctx;
  logic known_rd_en;
  logic [CtxIdW-1:0] known_rd_ctx;
  logic [6:0] known_rd_index;
  logic [LabelW-1:0] known_rd_label;
  logic table_rd_en;
  logic [CtxIdW-1:0] table_rd_ctx;
  logic [TableAll-1:0][LabelW-1:0] table_rd_data;
  logic init_rd_en;
  logic [CtxIdW-1:0] init_rd_ctx;
  fm_init_t init_rd_data;
  logic saved_wr_en;
  logic [CtxIdW-1:0] saved_wr_ctx;
  fm_init_t saved_wr_data;
  logic burst_ev_valid;
  logic [CtxIdW-1:0] burst_ev_ctx;
  fm_status_t burst_ev_status;
  logic drop_ev_valid;
  logic [CtxIdW-1:0] drop_ev_ctx;
  logic drop_ev_disabled;
  logic [Contexts-1:0] busy;
  logic [Contexts-1:0] in_burst;
  logic sat_valid;
  logic [CtxW-1:0] sat_ctx;
  logic rls_sat_valid;
  logic [CtxW-1:0] rls_sat_ctx;
  logic tim_sat_valid;
  logic [CtxIdW-1:0] tim_sat_ctx;
  logic status_wr_en;
  logic [CtxIdW-1:0] status_wr_ctx;
  fm_status_t status_wr_data;
  fm_issue_t issue;
  fm_done_t done;
  fm_final_t final_bus;
  logic tb_valid;
  logic tb_ready;
  fm_tb_req_t tb_req;
  logic tb_done_valid;
  logic [CtxIdW-1:0] tb_done_ctx;

  fm_control #(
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
      .ctx_enable      (ctx_enable),
      .ctx_reset       (ctx_reset),
      .active_valid    (active_valid),
      .frozen          (frozen),
      .active_cfg      (active_cfg),
      .take_valid      (take_valid),
      .take_ctx        (take_ctx),
      .take_done       (take_done),
      .take_done_ctx   (take_done_ctx),
      .known_rd_en     (known_rd_en),
      .known_rd_ctx    (known_rd_ctx),
      .known_rd_index  (known_rd_index),
      .known_rd_label  (known_rd_label),
      .table_rd_en     (table_rd_en),
      .table_rd_ctx    (table_rd_ctx),
      .table_rd_data   (table_rd_data),
      .init_rd_en      (init_rd_en),
      .init_rd_ctx     (init_rd_ctx),
      .init_rd_data    (init_rd_data),
      .saved_wr_en     (saved_wr_en),
      .saved_wr_ctx    (saved_wr_ctx),
      .saved_wr_data   (saved_wr_data),
      .burst_ev_valid  (burst_ev_valid),
      .burst_ev_ctx    (burst_ev_ctx),
      .burst_ev_status (burst_ev_status),
      .drop_ev_valid   (drop_ev_valid),
      .drop_ev_ctx     (drop_ev_ctx),
      .drop_ev_disabled(drop_ev_disabled),
      .busy            (busy),
      .in_burst        (in_burst),
      .sat_valid       (sat_valid),
      .sat_ctx         (sat_ctx),
      .rls_sat_valid   (rls_sat_valid),
      .rls_sat_ctx     (rls_sat_ctx),
      .tim_sat_valid   (tim_sat_valid),
      .tim_sat_ctx     (tim_sat_ctx),
      .status_wr_en    (status_wr_en),
      .status_wr_ctx   (status_wr_ctx),
      .status_wr_data  (status_wr_data),
      .status_room     ({Contexts{1'b1}}),
      .issue           (issue),
      .done            (done),
      .final_bus       (final_bus),
      .tb_valid        (tb_valid),
      .tb_ready        (tb_ready),
      .tb_req          (tb_req),
      .tb_done_valid   (tb_done_valid),
      .tb_done_ctx     (tb_done_ctx)
  );

  // Bookkeeping
  int unsigned checks;
  int unsigned failures;
  longint unsigned cycle;
  string phase_name;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= ReportLimit) begin
        $display("FAIL [%s] cycle %0d: %s", phase_name, cycle, what);
      end
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL watchdog: %0d cycles without finishing (%s)", WatchdogCycles, phase_name);
    $finish;
  end

  // Register stand-in
  fm_ctx_cfg_t pending_cfg[Contexts];
  logic [LabelW-1:0] known_table[Contexts][80];
  logic [TableAll-1:0][LabelW-1:0] subset_table[Contexts];
  bit take_hold[Contexts];
  int take_wait;
  int take_slot;

  function automatic fm_init_t init_value(int c);
    fm_init_t value;
    for (int t = 0; t < TapsAll; t++) begin
      value.taps[t].re = 16'(1000 * c + t);
      value.taps[t].im = 16'(-t);
    end
    value.phase = 24'(16'h1234 + c);
    value.freq = 24'(c * 3);
    value.epoch = 24'(-1500000 + 40503 * c);
    value.drift = 24'(-17 * c - 3);
    value.tim_saved = c[0];
    value.taps_saved = c[1];
    return value;
  endfunction

  always @(posedge clk) begin
    known_rd_label <= known_rd_en ? known_table[known_rd_ctx][known_rd_index] : 'x;
    table_rd_data  <= table_rd_en ? subset_table[table_rd_ctx] : 'x;
    init_rd_data   <= init_rd_en ? init_value(int'(init_rd_ctx)) : 'x;
  end

  initial begin
    take_wait = -1;
    take_done = 1'b0;
    take_done_ctx = '0;
    forever begin
      @(posedge clk);
      take_done <= 1'b0;
      if (rst_n && take_valid) begin
        check(take_wait < 0, "take request while another take runs");
        check(frozen[take_ctx], "take of a context with nothing frozen");
        take_slot = int'(take_ctx);
        take_wait = TakeLatency;
      end else if (take_wait > 0 && !take_hold[take_slot]) begin
        take_wait--;
      end else if (take_wait == 0 && !take_hold[take_slot]) begin
        active_cfg[take_slot] <= pending_cfg[take_slot];
        active_valid[take_slot] <= 1'b1;
        frozen[take_slot] <= 1'b0;
        take_done <= 1'b1;
        take_done_ctx <= CtxIdW'(take_slot);
        take_wait = -1;
      end
    end
  end

  // Datapath stand-in: end-of-step records and FINAL read-out
  typedef struct {
    longint unsigned due;
    fm_done_t record;
  } done_event_t;
  typedef struct {
    longint unsigned due;
    fm_final_t record;
  } final_event_t;

  done_event_t done_pipe[$];
  final_event_t final_pipe[$];
  fm_final_t final_sent[Contexts][$];

  // Steps from dead_step on of burst dead_burst leave every destination invalid, so their
  // records carry best state 0
  int dead_burst[Contexts];
  int dead_step[Contexts];

  function automatic bit step_dead(int c, int burst, int j);
    return burst == dead_burst[c] && j >= dead_step[c];
  endfunction

  function automatic logic [StateW-1:0] best_state_of(int c, int burst, int j, int n_log);
    if (step_dead(c, burst, j)) return '0;
    return StateW'(((c * 37 + burst * 5 + j * 11) % (1 << n_log)));
  endfunction

  function automatic logic [MetW-1:0] best_metric_of(int c, int j);
    return MetW'(100 * c + 10 * j);
  endfunction

  // Scoreboard state per context
  typedef struct {
    int samples[$];
    int n;
    bit odd;
    bit short_burst;
    bit dropped;  // whole burst expected to be dropped
  } burst_t;

  burst_t expected[Contexts][$];
  burst_t current[Contexts];
  bit running[Contexts];
  bit aborted_now[Contexts];
  bit abort_expected[Contexts];
  int next_index[Contexts];
  int burst_number[Contexts];
  bit bank_of[Contexts];
  bit bank_known[Contexts];
  logic [StateW-1:0] last_best[Contexts];
  logic [MetW-1:0] snapshot_metric[Contexts];
  logic [MetW-1:0] last_metric[Contexts];
  int step_count[Contexts];
  longint unsigned free_at[Contexts];
  int accepted_beats[Contexts];
  int beats_consumed[Contexts];
  int burst_beats_at_start[Contexts];
  logic [StateW-1:0] best_at[Contexts][int];
  int bursts_done[Contexts];
  int shorts_seen[Contexts];
  int aborts_seen[Contexts];
  int symbol_steps[Contexts];
  longint unsigned step_issue_cycle[Contexts][$];
  bit status_pending[Contexts];
  fm_status_t status_expected[Contexts];
  bit status_seen[Contexts];
  int jobs_expected[Contexts][$];
  fm_tb_req_t job_model[Contexts][$];
  bit saved_expected[Contexts];

  // Independent step geometry, from the architecture rules
  typedef struct {
    int g;
    int r;
    int xc;
    int grp;
    int outl;
    int cyc;
  } geo_t;

  function automatic geo_t geometry_of(fm_ctx_cfg_t cfg);
    geo_t geo;
    int   p;
    int   up;
    p  = int'(cfg.m_log) - int'(cfg.z);
    up = int'(cfg.k) + p;
    if (up > LanesLog) begin
      geo.g = 0;
      geo.r = up - LanesLog;
    end else begin
      geo.r = 0;
      geo.g = LanesLog - up;
      if (geo.g > GMaxLog) geo.g = GMaxLog;
      if (cfg.ff_mode == FfSurvivor) geo.g = 0;
      if (geo.g > int'(cfg.n)) geo.g = int'(cfg.n);
      if (geo.g > int'(cfg.k) && geo.g < int'(cfg.n) &&
          int'(cfg.n) < 2 * int'(cfg.k) + (geo.g - int'(cfg.k))) begin
        geo.g = int'(cfg.k);
      end
    end
    geo.xc   = int'(cfg.k) - geo.r;
    geo.grp  = geo.g >= int'(cfg.k) ? geo.r : int'(cfg.k) - geo.g + geo.r;
    geo.outl = geo.g >= int'(cfg.k) ? 0 : int'(cfg.k) - geo.g;
    geo.cyc  = int'(cfg.n) - geo.g + geo.r;
    return geo;
  endfunction

  // Step type of symbol j in a burst of n symbols
  function automatic fm_step_e type_of(fm_ctx_cfg_t cfg, int n, int j);
    if (j >= n - int'(cfg.tail_len)) return StepTail;
    if (j < int'(cfg.pre_len)) return StepTrain;
    return StepData;
  endfunction

  // Pair p of a burst as the timing epoch reads it, zero at or beyond the symbol count
  function automatic fm_pair_t pair_of(burst_t b, int p);
    if (p >= b.n) return '0;
    return {24'(b.samples[2*p+1]), 24'(b.samples[2*p])};
  endfunction

  // Pairs after its own that a symbol step waits for
  function automatic int lookahead_of(fm_ctx_cfg_t cfg);
    if (cfg.tim_on) return (int'(cfg.tail_len) < 2) ? 2 : int'(cfg.tail_len);
    if (cfg.ff_mode != FfBypass && cfg.tail_len == '0) return 1;
    return int'(cfg.tail_len);
  endfunction

  // Antenna 1 of a beat, an odd multiple of antenna 0, so zero only where antenna 0 is zero
  function automatic fm_sample_t ant1_of(fm_sample_t ant0);
    return fm_sample_t'(24'(ant0) * 24'h00A3C5);
  endfunction

  function automatic fm_pair_t ant1_pair(fm_pair_t ant0);
    return {ant1_of(ant0.odd), ant1_of(ant0.even)};
  endfunction

  // Issue bus checker
  int ant1_carried;
  int ant1_blocked;
  longint unsigned accept_cycle[Contexts][$];
  burst_t started_log[Contexts][$];
  bit prompt_check[Contexts];
  int prompt_checks;
  int prompt_waits;
  int step_cycle[Contexts];
  fm_step_e step_type[Contexts];
  int state_seen[Contexts][int];
  int idle_cycles;
  bit count_idle;
  int finals_without_step;
  int order_log[$];
  int timing_inits;
  int timing_steps;
  int timing_zero_pairs;
  int timing_saved_checks;
  int filter_zero_inits;

  always @(posedge clk) begin
    if (rst_n && issue.valid) begin
      int c;
      fm_ctx_cfg_t cfg;
      geo_t geo;
      int q;
      int valid_count;
      int j;
      c   = int'(issue.ctx);
      cfg = active_cfg[c];
      geo = geometry_of(cfg);
      if (issue.step_first) begin
        step_cycle[c] = 0;
        step_type[c]  = issue.step;
        state_seen[c].delete();
        check(cycle >= free_at[c], $sformatf(
              "ctx %0d step issued %0d cycles early", c, free_at[c] - cycle));
        order_log.push_back(c);
        step_issue_cycle[c].push_back(cycle);
      end
      q = step_cycle[c];
      check(issue.step == step_type[c], "step type changed inside a step");
      check(int'(issue.cycle) == (q % 256), $sformatf(
            "cycle field %0d, expected %0d", issue.cycle, q));
      check(issue.cfg == cfg, "issue carries a record other than the active one");
      if (!cfg.tim_on) check(issue.ahead2 == '0, "second look-ahead pair without timing");

      // Antenna 1 beside antenna 0 in a two-antenna context, and zero otherwise although the
      // stream carries it
      if (cfg.two_antennas) begin
        check(issue.ant1_sample == ant1_of(issue.sample) && issue.ant1_ahead == ant1_pair(
              issue.ahead) && issue.ant1_ahead2 == ant1_pair(issue.ahead2), $sformatf(
              "ctx %0d antenna 1 %06h %012h %012h beside antenna 0 %06h %012h %012h",
              c,
              issue.ant1_sample,
              issue.ant1_ahead,
              issue.ant1_ahead2,
              issue.sample,
              issue.ahead,
              issue.ahead2
              ));
        if ({issue.sample, issue.ahead, issue.ahead2} != '0) ant1_carried++;
      end else begin
        check(issue.ant1_sample == '0 && issue.ant1_ahead == '0 && issue.ant1_ahead2 == '0,
              $sformatf(
              "ctx %0d of one antenna: antenna 1 %06h %012h %012h on the issue bus",
              c,
              issue.ant1_sample,
              issue.ant1_ahead,
              issue.ant1_ahead2
              ));
        if ({issue.sample, issue.ahead, issue.ahead2} != '0) ant1_blocked++;
      end
      if (issue.step_first) begin
        check(issue.bank == bank_of[c] || !bank_known[c], $sformatf(
              "ctx %0d bank %0d", c, issue.bank));
      end
      valid_count = 0;
      for (int col = 0; col < GMaxAll; col++) begin
        if (issue.src[col].valid) begin
          valid_count++;
          check(col < GMax, "source placed beyond the build's columns");
          check(int'(fm_column(issue.src[col].state, cfg.n, cfg.k, 3'(geo.g))) == col, $sformatf(
                "state %0d in column %0d", issue.src[col].state, col));
          check(
              int'(issue.src[col].row) == int'(cfg.slot_base) +
                (int'(issue.src[col].state) >> geo.g),
              "source row");
          check(issue.code_row[col] == expected_code_row(c, cfg, int'(issue.src[col].state)),
                $sformatf("code row of state %0d", issue.src[col].state));
          if (issue.step != StepFinal) begin
            state_seen[c][int'(issue.src[col].state)]++;
          end else begin
            check(issue.src[col].state == last_best[c], $sformatf(
                  "FINAL source %0d, expected best state %0d", issue.src[col].state, last_best[c]));
          end
        end
      end
      if (issue.step == StepFinal) begin
        check(valid_count == 1, "FINAL carries one source");
        check(issue.step_first && issue.step_last && issue.grp_first && issue.grp_last,
              "FINAL is a single cycle");
      end else begin
        check(valid_count == (geo.r > 0 ? 1 : (1 << geo.g)), $sformatf(
              "%0d sources in a cycle, expected %0d", valid_count, geo.r > 0 ? 1 : 1 << geo.g));
        check(issue.step_first == (q == 0), "step_first");
        check(issue.step_last == (q == (1 << geo.cyc) - 1), $sformatf(
              "step_last at cycle %0d of %0d", q, 1 << geo.cyc));
        check(issue.grp_first == (q % (1 << geo.grp) == 0), "grp_first");
        check(issue.grp_last == (q % (1 << geo.grp) == (1 << geo.grp) - 1), "grp_last");
        check(int'(issue.x_base) == ((q % (1 << geo.r)) << geo.xc), "x_base");
      end

      // Step contents against the burst model
      if (issue.step_first) begin
        if (issue.step == StepInit) begin
          check(!running[c], $sformatf("ctx %0d INIT while a burst runs", c));
          while (expected[c].size() != 0 && expected[c][0].dropped) begin
            beats_consumed[c] += expected[c][0].samples.size();
            void'(expected[c].pop_front());
          end
          check(expected[c].size() != 0, $sformatf("ctx %0d INIT with no burst sent", c));
          if (expected[c].size() != 0) current[c] = expected[c].pop_front();
          started_log[c].push_back(current[c]);
          if (started_log[c].size() > 2) void'(started_log[c].pop_front());
          running[c] = 1'b1;
          next_index[c] = 0;
          burst_beats_at_start[c] = beats_consumed[c];
          beats_consumed[c] += current[c].samples.size();
          burst_number[c]++;
          check(issue.init == init_value(c), "INIT values");
          // Filter modes read pair 0, which is zero for a burst of one sample and after an abort
          if (cfg.ff_mode != FfBypass) begin
            fm_pair_t pair;
            pair = aborted_now[c] ? '0 : pair_of(current[c], 0);
            check(issue.ahead == pair, $sformatf(
                  "ctx %0d INIT look-ahead %012h, expected %012h", c, issue.ahead, pair));
            if (aborted_now[c] || current[c].n == 0) filter_zero_inits++;
          end
          if (cfg.tim_on && aborted_now[c]) begin
            check(
                issue.ahead == '0 && issue.ahead2 == '0, $sformatf(
                "ctx %0d timing INIT after an abort read %012h %012h", c, issue.ahead, issue.ahead2
                ));
          end
          // Timing: pairs 0 and 1, or the TLAST, had arrived, and both ride on the issue bus
          if (cfg.tim_on && !aborted_now[c]) begin
            check(
                accepted_beats[c] - burst_beats_at_start[c] >= 4 ||
                  accepted_beats[c] - burst_beats_at_start[c] >= current[c].samples.size(),
                $sformatf("ctx %0d timing INIT issued before pair 1 arrived", c));
            check(issue.ahead == pair_of(current[c], 0) && issue.ahead2 == pair_of(current[c], 1),
                  $sformatf(
                  "ctx %0d timing INIT pairs %012h %012h, expected %012h %012h",
                  c,
                  issue.ahead,
                  issue.ahead2,
                  pair_of(
                      current[c], 0
                  ),
                  pair_of(
                      current[c], 1
                  )
                  ));
            if (prompt_check[c]) begin
              int needed;
              needed = (current[c].samples.size() < 4) ? current[c].samples.size() : 4;
              prompt_checks++;
              check(cycle <= accept_cycle[c][burst_beats_at_start[c]+needed-1] + PromptCycles,
                    $sformatf("ctx %0d timing INIT issued late", c));
            end
            timing_inits++;
            if (current[c].n < 2) timing_zero_pairs++;
          end
          last_best[c] = cfg.blind ? '0 : cfg.init_state;
          snapshot_metric[c] = '0;
          best_at[c].delete();
        end else if (issue.step == StepFinal) begin
          check(running[c], "FINAL outside a burst");
          // The terminal window that FINAL writes may still be read by the previous burst's
          // blocks, so a FINAL that follows no symbol step waits for them.
          if (cfg.sova_win != '0 && next_index[c] == 0) begin
            check(open_jobs[c] == 0 && (last_job_done[c] < cycle || last_job_done[c] == 0),
                  $sformatf(
                  "ctx %0d FINAL without a symbol step while %0d jobs are open", c, open_jobs[c]));
            finals_without_step++;
          end
          if (!aborted_now[c]) begin
            check(next_index[c] == current[c].n && !current[c].short_burst, $sformatf(
                  "ctx %0d FINAL after %0d of %0d symbols", c, next_index[c], current[c].n));
          end
        end else begin
          j = next_index[c];
          check(running[c], "symbol step outside a burst");
          check(!current[c].short_burst || j < int'(cfg.pre_len), $sformatf(
                "ctx %0d symbol %0d in a short burst", c, j));
          check(issue.step == type_of(cfg, current[c].n, j), $sformatf(
                "ctx %0d symbol %0d of %0d: step %s", c, j, current[c].n, issue.step.name()));
          check(int'(issue.ring_row) == j % 128, "ring row");
          // Filter modes take the rotator input from the filter, so only bypass uses sample
          if (cfg.ff_mode == FfBypass && !cfg.tim_on && j < current[c].samples.size()) begin
            check(int'(issue.sample) == current[c].samples[2*j], $sformatf(
                  "ctx %0d symbol %0d sample %06h, expected %06h",
                  c,
                  j,
                  issue.sample,
                  current[c].samples[2*j]
                  ));
          end
          if (issue.step == StepTrain) begin
            check(issue.known == known_table[c][j], "TRAIN known symbol");
          end else if (issue.step == StepTail) begin
            check(issue.known == known_table[c][64+j-(current[c].n-int'(cfg.tail_len))],
                  "TAIL known label");
          end
          // Lookahead: symbol and the next tail_len symbols, or TLAST, had arrived
          check(
              accepted_beats[c] - burst_beats_at_start[c] >=
                2 * (j + 1 + int'(cfg.tail_len)) ||
                accepted_beats[c] - burst_beats_at_start[c] >= current[c].samples.size(),
              $sformatf("ctx %0d symbol %0d issued before its lookahead arrived", c, j));

          // Filter modes: the pair of symbol j + 1 (or TLAST) had arrived and rides on ahead,
          // and the last symbol carries zeros
          if (cfg.ff_mode != FfBypass) begin
            fm_pair_t pair;
            check(
                accepted_beats[c] - burst_beats_at_start[c] >= 2 * (j + 2) ||
                  accepted_beats[c] - burst_beats_at_start[c] >= current[c].samples.size(),
                $sformatf("ctx %0d symbol %0d issued before the next pair arrived", c, j));
            pair = '0;
            if (j + 1 < current[c].n) begin
              pair = {24'(current[c].samples[2*j+3]), 24'(current[c].samples[2*j+2])};
            end
            check(issue.ahead == pair, $sformatf(
                  "ctx %0d symbol %0d look-ahead %012h, expected %012h", c, j, issue.ahead, pair));
          end

          // Timing: the pairs of the next max(2, tail_len) symbols, or TLAST, had arrived,
          // and pairs j + 1 and j + 2 ride on the issue bus
          if (cfg.tim_on) begin
            check(accepted_beats[c] - burst_beats_at_start[c] >= 2 * (j + 1 + lookahead_of(cfg
                  )) || accepted_beats[c] - burst_beats_at_start[c] >= current[c].samples.size(),
                  $sformatf("ctx %0d symbol %0d issued before its timing look-ahead arrived", c, j
                  ));
            check(issue.ahead == pair_of(current[c], j + 1), $sformatf(
                  "ctx %0d symbol %0d first timing pair %012h, expected %012h",
                  c,
                  j,
                  issue.ahead,
                  pair_of(
                      current[c], j + 1
                  )
                  ));
            check(issue.ahead2 == pair_of(current[c], j + 2), $sformatf(
                  "ctx %0d symbol %0d second timing pair %012h, expected %012h",
                  c,
                  j,
                  issue.ahead2,
                  pair_of(
                      current[c], j + 2
                  )
                  ));
            timing_steps++;
            if (j + 2 >= current[c].n) timing_zero_pairs++;
          end

          // Spaced beats: the step issues soon after the last sample it needs
          if (prompt_check[c]) begin
            int needed;
            longint unsigned ready_at;
            needed = 2 * (j + 1 + lookahead_of(cfg));
            if (needed > current[c].samples.size()) needed = current[c].samples.size();
            ready_at = free_at[c];
            if (accept_cycle[c][burst_beats_at_start[c]+needed-1] > ready_at) begin
              ready_at = accept_cycle[c][burst_beats_at_start[c]+needed-1];
              prompt_waits++;
            end
            prompt_checks++;
            check(cycle <= ready_at + PromptCycles, $sformatf(
                  "ctx %0d symbol %0d issued %0d cycles after its last needed sample",
                  c,
                  j,
                  cycle - ready_at
                  ));
          end
          next_index[c] = j + 1;
          symbol_steps[c]++;
        end
        if (issue.step != StepFinal) begin
          bank_of[c] = !issue.bank;
          bank_known[c] = 1'b1;
        end
      end

      // Step end: schedule the stand-in records
      if (issue.step_last) begin
        if (issue.step == StepFinal) begin
          final_event_t ev;
          free_at[c] = cycle + longint'(StWrite) + 1;
          ev.due = cycle + longint'(StFinal);
          ev.record.valid = 1'b1;
          ev.record.ctx = CtxW'(c);
          for (int t = 0; t < TapsAll; t++) begin
            ev.record.taps[t].re = 16'(c * 50 + t + burst_number[c]);
            ev.record.taps[t].im = 16'(t * 3);
          end
          ev.record.phase  = 24'(c * 1000 + burst_number[c]);
          ev.record.freq   = 24'(-c - 1);
          ev.record.metric = last_metric[c];
          // fm_timing drives these for every FINAL, and only a timing context may use them
          ev.record.epoch  = 24'(2000000 - 4099 * c - 3 * burst_number[c]);
          ev.record.drift  = 24'(-11 * (c + burst_number[c]) - 1);
          final_pipe.push_back(ev);
          final_sent[c].push_back(ev.record);
          check(int'(issue.src[fm_column(last_best[c], cfg.n, cfg.k, 3'(geo.g)
                )].row) == int'(cfg.slot_base) + (int'(last_best[c]) >> geo.g), "FINAL row");
        end else begin
          done_event_t ev;
          free_at[c] = cycle + longint'(StWrite) + longint'(1 << geo.outl) +
              longint'(cfg.ff_mode == FfSurvivor);
          if (geo.r == 0) begin
            check(
                state_seen[c].size() == (1 << int'(cfg.n)), $sformatf(
                "ctx %0d step covered %0d of %0d states", c, state_seen[c].size(), 1 << int'(cfg.n)
                ));
          end
          foreach (state_seen[c][s]) begin
            check(state_seen[c][s] == (1 << geo.r), "every source issued once per label group");
          end
          ev.due = cycle + longint'(DoneAfterSelect) + longint'(1 << geo.outl);
          ev.record.valid = 1'b1;
          ev.record.ctx = CtxW'(c);
          ev.record.step = issue.step;
          ev.record.ring_row = issue.ring_row;
          ev.record.best_valid = 1'b1;
          if (issue.step == StepInit) begin
            ev.record.best_state  = cfg.blind ? '0 : cfg.init_state;
            ev.record.best_metric = '0;
          end else begin
            j = next_index[c] - 1;
            ev.record.best_valid = !step_dead(c, burst_number[c], j);
            ev.record.best_state = best_state_of(c, burst_number[c], j, int'(cfg.n));
            ev.record.best_metric = best_metric_of(c, j);
          end
          done_pipe.push_back(ev);
        end
      end
      step_cycle[c] = q + 1;
    end
  end

  // Drive the stand-in records
  always @(posedge clk) begin
    done <= '0;
    final_bus <= '0;
    if (done_pipe.size() != 0 && done_pipe[0].due <= cycle + 1) begin
      done_event_t ev;
      ev = done_pipe.pop_front();
      done <= ev.record;
      if (ev.record.step != StepInit) begin
        int c;
        c = int'(ev.record.ctx);
        last_best[c] = ev.record.best_state;
        last_metric[c] = ev.record.best_metric;
        if (ev.record.step != StepTail) snapshot_metric[c] = ev.record.best_metric;
        best_at[c][int'(ev.record.ring_row)] = ev.record.best_state;
      end
    end
    if (final_pipe.size() != 0 && final_pipe[0].due <= cycle + 1) begin
      final_event_t ev;
      ev = final_pipe.pop_front();
      final_bus <= ev.record;
    end
  end

  // Traceback stand-in
  int unsigned ready_percent;
  typedef struct {
    longint unsigned due;
    int ctx;
  } job_done_t;
  job_done_t job_done_pipe[$];
  fm_tb_req_t jobs_seen[Contexts][$];
  bit last_job_seen[Contexts];
  int open_jobs[Contexts];
  bit job_hold[Contexts];
  longint unsigned last_job_done[Contexts];

  always @(posedge clk) begin
    tb_ready <= ($urandom_range(99) < ready_percent);
    tb_done_valid <= 1'b0;
    if (rst_n && tb_valid && tb_ready) begin
      job_done_t ev;
      int c;
      c = int'(tb_req.ctx);
      ev.ctx = c;
      ev.due = cycle + longint'($urandom_range(40, 5));
      if (job_done_pipe.size() != 0 && job_done_pipe[$].due > ev.due) begin
        ev.due = job_done_pipe[$].due;
      end
      job_done_pipe.push_back(ev);
      jobs_seen[c].push_back(tb_req);
      open_jobs[c]++;
      if (tb_req.last) begin
        check(status_seen[c], $sformatf("ctx %0d last job before its status record", c));
        status_seen[c]   = 1'b0;
        last_job_seen[c] = 1'b1;
      end
    end
    if (job_done_pipe.size() != 0 && job_done_pipe[0].due <= cycle &&
        !job_hold[job_done_pipe[0].ctx]) begin
      job_done_t ev;
      ev = job_done_pipe.pop_front();
      tb_done_valid <= 1'b1;
      tb_done_ctx   <= CtxIdW'(ev.ctx);
      open_jobs[ev.ctx]--;
      last_job_done[ev.ctx] = cycle + 1;
    end
  end

  // Status, saved state and event monitors
  fm_status_t status_log[Contexts][$];
  fm_init_t saved_log[Contexts][$];
  int drops_disabled[Contexts];
  int drops_discard[Contexts];

  always @(posedge clk) begin
    if (rst_n) begin
      if (status_wr_en) begin
        int c;
        c = int'(status_wr_ctx);
        status_log[c].push_back(status_wr_data);
        status_seen[c] = 1'b1;
        check(burst_ev_valid && burst_ev_ctx == status_wr_ctx && burst_ev_status == status_wr_data,
              "burst event matches the status record");
        running[c] = 1'b0;
        aborted_now[c] = 1'b0;
      end
      if (saved_wr_en) begin
        saved_log[int'(saved_wr_ctx)].push_back(saved_wr_data);
      end
      if (drop_ev_valid) begin
        if (drop_ev_disabled) drops_disabled[int'(drop_ev_ctx)]++;
        else drops_discard[int'(drop_ev_ctx)]++;
      end
      if (s_axis_tvalid && s_axis_tready) begin
        accepted_beats[int'(s_axis_tuser)]++;
        accept_cycle[int'(s_axis_tuser)].push_back(cycle);
      end
    end
  end

  // Stream driver
  typedef struct {
    int data;
    bit last;
  } beat_t;

  beat_t lane[Contexts][$];
  bit respect_room;
  bit tready_must_hold;
  int driver_rr;
  bit driver_busy;
  int driver_ctx;
  int tready_low;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
      driver_busy = 1'b0;
    end else begin
      if (s_axis_tvalid && !s_axis_tready) begin
        tready_low++;
        if (tready_must_hold) check(1'b0, "s_axis_tready low for a sender that respects room");
      end
      if (s_axis_tvalid && s_axis_tready) begin
        void'(lane[driver_ctx].pop_front());
        driver_busy = 1'b0;
      end
      if (!driver_busy) begin
        s_axis_tvalid <= 1'b0;
        for (int i = 1; i <= Contexts; i++) begin
          int c;
          c = (driver_rr + i) % Contexts;
          if (!driver_busy && lane[c].size() != 0 && (!respect_room || s_axis_room[c])) begin
            driver_busy = 1'b1;
            driver_ctx  = c;
            driver_rr   = c;
            s_axis_tvalid <= 1'b1;
            s_axis_tuser  <= CtxIdW'(c);
            s_axis_tdata  <= {ant1_of(fm_sample_t'(lane[c][0].data)), 24'(lane[c][0].data)};
            s_axis_tlast  <= lane[c][0].last;
          end
        end
      end
    end
  end

  // Helpers
  int configs_made;

  function automatic fm_ctx_cfg_t make_cfg(int m_log, int n, int k, int z, int nu, int pre,
                                           int tail, int tb, int slot_base);
    fm_ctx_cfg_t cfg;
    cfg = '0;
    cfg.m_log = 3'(m_log);
    cfg.n = 4'(n);
    cfg.k = 3'(k);
    cfg.z = 3'(z);
    cfg.nu = 4'(nu);
    cfg.l = 3'd2;
    cfg.est = EstLms;
    cfg.mu = 16'd583;
    cfg.bm_shift = 4'd2;
    cfg.init_state = StateW'(1 % (1 << n));
    cfg.pre_len = 7'(pre);
    cfg.tail_len = 5'(tail);
    cfg.tb_depth = 7'(tb);
    cfg.slot_base = RowW'(slot_base);
    cfg.lock_thr = 12'd10;
    cfg.two_antennas = 1'(configs_made);
    configs_made++;
    return cfg;
  endfunction

  task automatic configure(int c, fm_ctx_cfg_t cfg);
    pending_cfg[c] = cfg;
    frozen[c] = 1'b1;
    for (int i = 0; i < 80; i++) known_table[c][i] = LabelW'((c + 3 * i) % (1 << cfg.m_log));
    for (int i = 0; i < TableAll; i++)
      subset_table[c][i] = LabelW'((5 * i + 3 * (i >> 4) + c) % 16);
  endtask

  // The 16 table entries from (c*U) & ~15, where c is the code state of the source
  function automatic fm_code_row_t expected_code_row(int c, fm_ctx_cfg_t cfg, int state);
    fm_code_row_t row;
    int first;
    first = (state % (1 << cfg.nu)) * (1 << cfg.k);
    first = first - first % CodeRowLen;
    for (int i = 0; i < CodeRowLen; i++) row[i] = subset_table[c][first+i];
    return row;
  endfunction

  // Queue a burst of the given sample count; returns nothing, model kept in expected[]
  task automatic send_burst(int c, int samples, bit dropped = 1'b0);
    burst_t b;
    fm_ctx_cfg_t cfg;
    cfg = frozen[c] ? pending_cfg[c] : active_cfg[c];
    b.n = samples / 2;
    b.odd = samples[0];
    b.short_burst = b.n < int'(cfg.pre_len) + int'(cfg.tail_len) + 1;
    b.dropped = dropped;
    for (int i = 0; i < samples; i++) begin
      beat_t beat;
      int value;
      value = ((c << 18) ^ (i * 7919) ^ (burst_number[c] << 12)) & 'hFFFFFF;
      b.samples.push_back(value);
      beat.data = value;
      beat.last = i == samples - 1;
      lane[c].push_back(beat);
    end
    expected[c].push_back(b);
  endtask

  // A burst of which only the first beats reach the driver, the rest wait for send_rest
  beat_t withheld[Contexts][$];

  task automatic send_burst_head(int c, int samples, int head);
    send_burst(c, samples);
    repeat (samples - head) withheld[c].push_front(lane[c].pop_back());
  endtask

  task automatic send_rest(int c);
    while (withheld[c].size() != 0) lane[c].push_back(withheld[c].pop_front());
  endtask

  // A burst whose beats reach the driver DripCycles apart
  int drips_running = 0;

  task automatic send_burst_spaced(int c, int samples, int offset);
    burst_t b;
    fm_ctx_cfg_t cfg;
    cfg = frozen[c] ? pending_cfg[c] : active_cfg[c];
    b.n = samples / 2;
    b.odd = samples[0];
    b.short_burst = b.n < int'(cfg.pre_len) + int'(cfg.tail_len) + 1;
    b.dropped = 1'b0;
    for (int i = 0; i < samples; i++) begin
      b.samples.push_back(((c << 18) ^ (i * 7919) ^ (burst_number[c] << 12) ^ 'h5A5) & 'hFFFFFF);
    end
    expected[c].push_back(b);
    drips_running++;
    fork
      begin
        repeat (offset) @(posedge clk);
        for (int i = 0; i < samples; i++) begin
          beat_t beat;
          beat.data = b.samples[i];
          beat.last = i == samples - 1;
          lane[c].push_back(beat);
          repeat (DripCycles) @(posedge clk);
        end
        drips_running--;
      end
    join_none
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_lanes_empty();
    int guard;
    guard = 0;
    while (guard < 100000) begin
      bit empty;
      empty = 1'b1;
      for (int c = 0; c < Contexts; c++) if (lane[c].size() != 0) empty = 1'b0;
      if (empty) break;
      @(posedge clk);
      guard++;
    end
  endtask

  task automatic wait_idle(int limit);
    int guard;
    guard = 0;
    repeat (10) @(posedge clk);
    while (guard < limit) begin
      bit idle;
      idle = 1'b1;
      for (int c = 0; c < Contexts; c++) begin
        if (lane[c].size() != 0 || busy[c]) idle = 1'b0;
      end
      if (idle && !s_axis_tvalid && job_done_pipe.size() == 0) break;
      @(posedge clk);
      guard++;
    end
    check(guard < limit, "contexts did not go idle");
  endtask

  // Model of the traceback jobs of a completed burst
  function automatic void expected_jobs(int c, fm_ctx_cfg_t cfg, burst_t b, geo_t geo, int burst_id,
                                        ref fm_tb_req_t jobs[$]);
    int first;
    int last_data;
    int depth;
    jobs.delete();
    depth = int'(cfg.tb_depth);
    if (int'(cfg.sova_win) - 1 > depth) depth = int'(cfg.sova_win) - 1;
    first = int'(cfg.pre_len);
    last_data = b.n - int'(cfg.tail_len) - 1;
    if (b.short_burst || last_data < first) begin
      fm_tb_req_t job;
      job = '0;
      job.count = '0;
      job.last = 1'b1;
      jobs.push_back(job);
      return;
    end
    for (int start = first; start <= last_data; start += BlockLen) begin
      fm_tb_req_t job;
      int j_last;
      int e;
      j_last = start + BlockLen - 1;
      if (j_last > last_data) j_last = last_data;
      e = j_last + depth;
      if (e > b.n - 1) e = b.n - 1;
      job = '0;
      job.ctx = CtxW'(c);
      job.n = cfg.n;
      job.k = cfg.k;
      job.g_log = 3'(geo.g);
      job.m_log = cfg.m_log;
      job.slot_base = cfg.slot_base;
      job.start_row = RingRowW'(e % 128);
      job.start_state = best_state_of(c, burst_id, e, int'(cfg.n));
      job.skip = 7'(e - j_last);
      job.count = 6'(j_last - start + 1);
      job.last = j_last == last_data;
      job.sova_win = cfg.sova_win;
      jobs.push_back(job);
    end
  endfunction

  // Steps issued and TLAST arrival when an abort takes effect
  int abort_steps[Contexts];
  bit abort_tlast[Contexts];

  // Jobs of an aborted burst. A block is due once step e has issued and, when its start is
  // clamped (j_last + d > N - 1), the burst's TLAST is queued. Unless the last block was due,
  // an empty last job ends the burst.
  function automatic void expected_abort_jobs(int c, fm_ctx_cfg_t cfg, burst_t b, geo_t geo,
                                              int burst_id, ref fm_tb_req_t jobs[$]);
    fm_tb_req_t all[$];
    expected_jobs(c, cfg, b, geo, burst_id, all);
    jobs.delete();
    foreach (all[i]) begin
      int j_last;
      int e;
      int depth;
      if (all[i].count == '0) break;
      depth = (int'(cfg.sova_win) - 1 > int'(cfg.tb_depth)) ? int'(cfg.sova_win) - 1 :
          int'(cfg.tb_depth);
      j_last = int'(cfg.pre_len) + BlockLen * i + int'(all[i].count) - 1;
      e = j_last + int'(all[i].skip);
      if (e >= abort_steps[c] || (j_last + depth > b.n - 1 && !abort_tlast[c])) break;
      jobs.push_back(all[i]);
    end
    if (jobs.size() == 0 || !jobs[$].last) begin
      fm_tb_req_t job;
      job = '0;
      job.last = 1'b1;
      jobs.push_back(job);
    end
  endfunction

  // Abort the running burst of a context by CTRL.reset or by a disable
  task automatic abort_burst(int c, bit by_reset);
    abort_steps[c] = next_index[c];
    abort_tlast[c] = accepted_beats[c] - burst_beats_at_start[c] >= current[c].samples.size();
    aborted_now[c] = 1'b1;
    if (by_reset) begin
      ctx_reset[c] = 1'b1;
      @(posedge clk);
      ctx_reset[c] = 1'b0;
    end else begin
      ctx_enable[c] = 1'b0;
    end
  endtask

  // Check the results of one finished burst
  task automatic check_burst_results(int c, burst_t b, int burst_id, bit aborted, bit check_jobs);
    fm_ctx_cfg_t cfg;
    fm_status_t status;
    fm_tb_req_t model[$];
    geo_t geo;
    cfg = active_cfg[c];
    geo = geometry_of(cfg);
    check(status_log[c].size() != 0, $sformatf("ctx %0d no status record", c));
    if (status_log[c].size() == 0) return;
    status = status_log[c].pop_front();
    check(status.aborted == aborted, $sformatf("ctx %0d aborted flag %0d", c, status.aborted));
    check(status.short_burst == (b.short_burst && !aborted), $sformatf(
          "ctx %0d short flag %0d", c, status.short_burst));
    if (!aborted) check(status.odd == b.odd, $sformatf("ctx %0d odd flag %0d", c, status.odd));
    if (b.short_burst && !aborted) begin
      fm_init_t init;
      init = init_value(c);
      check(status.metric == '0 && !status.lock, "short burst reports metric 0 and no lock");
      check(status.phase == init.phase && status.freq == init.freq && status.taps == init.taps,
            "short burst reports the INIT values");
      check(status.tim_on == cfg.tim_on, $sformatf(
            "ctx %0d short record timing flag %0d", c, status.tim_on));
      if (cfg.tim_on) begin
        check(status.epoch == init.epoch && status.drift == init.drift,
              "short timing burst reports the INIT epoch and drift");
      end
    end else begin
      fm_final_t fin;
      check(final_sent[c].size() != 0, "FINAL read-out sent");
      if (final_sent[c].size() != 0) begin
        logic signed [MetW-1:0] diff;
        bit lock;
        fin = final_sent[c].pop_front();
        diff = MetW'(fin.metric - best_metric_of(c, b.n - int'(cfg.tail_len) - 1));
        lock = cfg.tail_len != 0 && !aborted &&
            int'(diff) <= int'(cfg.lock_thr) * int'(cfg.tail_len);
        check(status.metric == fin.metric, "status metric is the final best metric");
        check(status.phase == fin.phase && status.freq == fin.freq && status.taps == fin.taps,
              "status carries the FINAL read-out");
        check(status.tim_on == cfg.tim_on, $sformatf(
              "ctx %0d record timing flag %0d", c, status.tim_on));
        if (cfg.tim_on) begin
          check(status.epoch == fin.epoch && status.drift == fin.drift, $sformatf(
                "ctx %0d record epoch %06h drift %06h, expected %06h %06h",
                c,
                status.epoch,
                status.drift,
                fin.epoch,
                fin.drift
                ));
        end
        if (!aborted) begin
          check(status.lock == lock, $sformatf(
                "ctx %0d lock %0d, expected %0d", c, status.lock, lock));
          check(saved_log[c].size() != 0, "saved state written");
          if (saved_log[c].size() != 0) begin
            fm_init_t saved;
            saved = saved_log[c].pop_front();
            check(saved.taps == fin.taps && saved.phase == fin.phase && saved.freq == fin.freq,
                  "saved state is the FINAL read-out");
            check(saved.two_antennas == cfg.two_antennas && !saved.taps_saved, $sformatf(
                  "ctx %0d saved antenna flag %0d, expected %0d",
                  c,
                  saved.two_antennas,
                  cfg.two_antennas
                  ));
            if (cfg.tim_on) begin
              check(saved.tim_saved && saved.epoch == fin.epoch && saved.drift == fin.drift,
                    $sformatf("ctx %0d saved timing state", c));
            end else begin
              check(!saved.tim_saved && saved.epoch == '0 && saved.drift == '0, $sformatf(
                    "ctx %0d saved state without timing holds flag %0d epoch %06h drift %06h",
                    c,
                    saved.tim_saved,
                    saved.epoch,
                    saved.drift
                    ));
            end
            timing_saved_checks++;
          end
        end else begin
          check(!status.lock, "aborted burst reports no lock");
        end
      end
    end
    // Jobs of this burst, up to its last one
    begin
      fm_tb_req_t got_jobs[$];
      while (jobs_seen[c].size() != 0) begin
        got_jobs.push_back(jobs_seen[c].pop_front());
        if (got_jobs[$].last) break;
      end
      check(got_jobs.size() != 0 && got_jobs[$].last, $sformatf(
            "ctx %0d burst ends with a last job", c));
      if (got_jobs.size() == 0) return;
      if ((aborted && !check_jobs) || (b.short_burst && !aborted)) begin
        check(got_jobs[$].count == '0, "aborted or short burst ends with an empty job");
      end
      if (check_jobs) begin
        if (aborted) expected_abort_jobs(c, cfg, b, geo, burst_id, model);
        else expected_jobs(c, cfg, b, geo, burst_id, model);
        check(got_jobs.size() == model.size(), $sformatf(
              "ctx %0d %0d jobs, expected %0d", c, got_jobs.size(), model.size()));
        for (int i = 0; i < model.size() && i < got_jobs.size(); i++) begin
          fm_tb_req_t got;
          got = got_jobs[i];
          if (model[i].count != '0) begin
            check(got == model[i], $sformatf(
                  "ctx %0d job %0d: row %0d state %0d skip %0d count %0d last %0d, expected row %0d state %0d skip %0d count %0d last %0d",
                  c,
                  i,
                  got.start_row,
                  got.start_state,
                  got.skip,
                  got.count,
                  got.last,
                  model[i].start_row,
                  model[i].start_state,
                  model[i].skip,
                  model[i].count,
                  model[i].last
                  ));
          end else begin
            check(got.count == '0 && got.last, "empty last job");
          end
        end
      end
    end
  endtask

  // Step spacing of one context over many traceback blocks
  //
  // The scheduling rule of the interface specification puts a step's first issue cycle
  // 19 + 2^out cycles after the previous step's last one, a cycle later in filter mode 1 and
  // 23 cycles later with RLS. We hold every gap between symbol steps of the watched context
  // to that exactly, so a pick that issues nothing shows up as a late step.
  localparam int SpecWriteGap = 19;
  localparam int SpecRlsGap = 23;

  int spacing_ctx = -1;
  bit spacing_after_symbol;
  longint unsigned spacing_last_end;
  longint unsigned spacing_first_start;
  longint unsigned spacing_last_start;
  int spacing_symbols;
  int spacing_gaps;
  int spacing_late;
  int spacing_init_gap;
  int spacing_final_gap;

  function automatic int spec_gap(fm_ctx_cfg_t cfg);
    geo_t geo;
    geo = geometry_of(cfg);
    return SpecWriteGap + (1 << geo.outl) + int'(cfg.ff_mode == FfSurvivor) +
        (cfg.est == EstRls ? SpecRlsGap : 0);
  endfunction

  task automatic spacing_reset(int c);
    spacing_ctx = c;
    spacing_after_symbol = 1'b0;
    spacing_symbols = 0;
    spacing_gaps = 0;
    spacing_late = 0;
    spacing_init_gap = -1;
    spacing_final_gap = -1;
  endtask

  always @(posedge clk) begin
    if (rst_n && issue.valid && int'(issue.ctx) == spacing_ctx) begin
      bit symbol;
      int gap;
      symbol = issue.step == StepTrain || issue.step == StepData || issue.step == StepTail;
      gap = int'(cycle - spacing_last_end);
      if (issue.step_first && symbol) begin
        if (spacing_after_symbol) begin
          spacing_gaps++;
          if (gap != spec_gap(active_cfg[spacing_ctx])) spacing_late++;
          check(gap == spec_gap(active_cfg[spacing_ctx]), $sformatf(
                "ctx %0d symbol %0d issued %0d cycles after the last issue cycle of symbol %0d, expected %0d",
                spacing_ctx,
                spacing_symbols,
                gap,
                spacing_symbols - 1,
                spec_gap(
                    active_cfg[spacing_ctx]
                )
                ));
        end else begin
          spacing_init_gap = gap;
          spacing_first_start = cycle;
        end
        spacing_last_start = cycle;
        spacing_symbols++;
      end
      if (issue.step_first && issue.step == StepFinal) spacing_final_gap = gap;
      if (issue.step_last) begin
        spacing_after_symbol = symbol;
        spacing_last_end = cycle;
      end
    end
  end

  // Beats that wait in the input register across a disable, reset or enable. A beat arrives at
  // its handshake, so these cases take the drop rules of the interface specification with the
  // waiting beat already arrived. The sender ignores room so that the input register holds a
  // beat that completes a place of a full queue, and held jobs stop the steps after a full
  // ring.
  localparam int WaitGuard = 40000;

  int dropped_mark;
  int drop_count_mark;

  // Every dropped sample counts in DROPPED, and those dropped for a context that did not
  // accept samples also in DROP_COUNT
  task automatic check_drops(int c, int dropped, int counted, string what);
    int dropped_now;
    int counted_now;
    dropped_now = drops_discard[c] + drops_disabled[c] - dropped_mark;
    counted_now = drops_disabled[c] - drop_count_mark;
    check(dropped_now == dropped && counted_now == counted, $sformatf(
          "%s: DROPPED +%0d and DROP_COUNT +%0d, expected +%0d and +%0d",
          what,
          dropped_now,
          counted_now,
          dropped,
          counted
          ));
  endtask

  // CTRL changes land between clock edges, away from the edge at which the waiting beat is
  // judged, so that the unit's assertions and its flops see the same cycle
  task automatic set_enable(int c, bit value);
    @(negedge clk);
    ctx_enable[c] = value;
  endtask

  task automatic pulse_reset(int c);
    @(negedge clk);
    ctx_reset[c] = 1'b1;
    @(negedge clk);
    ctx_reset[c] = 1'b0;
  endtask

  // Fresh scoreboard of c, so that a failed case leaves nothing to the next one
  task automatic start_waiting_case(int c, string what);
    phase_name = what;
    dropped_mark = drops_discard[c] + drops_disabled[c];
    drop_count_mark = drops_disabled[c];
    last_job_seen[c] = 1'b0;
    expected[c].delete();
    status_log[c].delete();
    saved_log[c].delete();
    final_sent[c].delete();
    jobs_seen[c].delete();
    started_log[c].delete();
  endtask

  // Until the burst running on c has stopped after a full ring, the sender is out of beats and
  // the input register holds a beat that waits for a place of c
  task automatic wait_for_waiting_beat(int c, string what);
    int guard;
    guard = 0;
    while (!(running[c] && next_index[c] == int'(CFG.ring_rows) && lane[c].size() == 0 &&
             !s_axis_tready) && guard < WaitGuard) begin
      @(posedge clk);
      guard++;
    end
    wait_cycles(100);
    check(running[c] && next_index[c] == int'(CFG.ring_rows) && !s_axis_tready, $sformatf(
          "%s: ctx %0d stopped after %0d of %0d steps with tready %0b, expected a waiting beat",
          what,
          c,
          next_index[c],
          CFG.ring_rows,
          s_axis_tready
          ));
  endtask

  // Until the aborted burst has sent its status and its last job
  task automatic wait_for_abort_end(int c, string what);
    int guard;
    guard = 0;
    while ((running[c] || !last_job_seen[c]) && guard < WaitGuard) begin
      @(posedge clk);
      guard++;
    end
    check(guard < WaitGuard, $sformatf("%s: the aborted burst ended", what));
    last_job_seen[c] = 1'b0;
  endtask

  // Burst A stalled with its last 13 places queued, burst B of 40 samples behind it with its
  // TLAST beat waiting. A disable (and enable) or a reset aborts A and drops its 26 queued
  // samples in DROPPED only. B's TLAST was handshaked before the write, so B is complete, the
  // input is not in mid-burst, and B is kept and decoded. Burst C follows.
  task automatic waiting_tlast_case(int c, bit by_reset);
    string what;
    burst_t aborted_burst;
    int aborted_id;
    what = by_reset ? "waiting TLAST, reset" : "waiting TLAST, disable";
    start_waiting_case(c, what);
    job_hold[c] = 1'b1;
    send_burst(c, 2 * (int'(CFG.ring_rows) + 13));
    send_burst(c, 40);
    wait_for_waiting_beat(c, what);
    aborted_burst = current[c];
    aborted_id = burst_number[c];
    aborted_now[c] = 1'b1;
    if (by_reset) pulse_reset(c);
    else set_enable(c, 1'b0);
    wait_for_abort_end(c, what);
    check_burst_results(c, aborted_burst, aborted_id, 1'b1, 1'b0);
    wait_cycles(100);
    check_drops(c, 26, 0, {what, ", after the abort"});
    check(s_axis_tready, $sformatf("%s: the TLAST beat of B left the input register", what));
    set_enable(c, 1'b1);
    job_hold[c] = 1'b0;
    send_burst(c, 60);
    wait_lanes_empty();
    wait_idle(30000);
    check(
        started_log[c].size() == 2 && started_log[c][0].samples.size() == 40 &&
              started_log[c][1].samples.size() == 60,
        $sformatf("%s: B and C ran after A", what));
    check_burst_results(c, started_log[c][0], burst_number[c] - 1, 1'b0, 1'b1);
    check_burst_results(c, started_log[c][1], burst_number[c], 1'b0, 1'b1);
    check_drops(c, 26, 0, {what, ", after B and C"});
  endtask

  // The waiting beat belongs to the running burst, whose TLAST has not been sent. The disable
  // drops it with the burst's 64 queued samples and the first sample beside the queue, all in
  // DROPPED only. Only the 14 beats sent after the disable count in DROP_COUNT.
  task automatic waiting_current_case(int c);
    string what;
    int head;
    int rest;
    burst_t aborted_burst;
    int aborted_id;
    what = "waiting beat of the running burst, disable";
    start_waiting_case(c, what);
    job_hold[c] = 1'b1;
    head = 2 * int'(CFG.ring_rows) + 2 * Pairs + 2;
    send_burst_head(c, 2 * (int'(CFG.ring_rows) + 40), head);
    wait_for_waiting_beat(c, what);
    aborted_burst = current[c];
    aborted_id = burst_number[c];
    aborted_now[c] = 1'b1;
    set_enable(c, 1'b0);
    wait_for_abort_end(c, what);
    check_burst_results(c, aborted_burst, aborted_id, 1'b1, 1'b0);
    wait_cycles(100);
    check_drops(c, 2 * Pairs + 2, 0, {what, ", no beat after the disable"});
    send_rest(c);
    wait_lanes_empty();
    wait_cycles(50);
    rest = 2 * (int'(CFG.ring_rows) + 40) - head;
    check_drops(c, 2 * Pairs + 2 + rest, rest, {what, ", after the rest"});
    set_enable(c, 1'b1);
    job_hold[c] = 1'b0;
    send_burst(c, 2 * 20);
    wait_lanes_empty();
    wait_idle(30000);
    check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
    check(current[c].samples.size() == 40, $sformatf("%s: the burst after the enable ran", what));
  endtask

  // No current burst: A has ended but its jobs are not taken, so B of 33 places cannot start
  // and its TLAST beat waits behind 32 queued places. The disable and the enable that follow
  // find the input not in mid-burst and drop nothing, and B runs whole once A's jobs go.
  task automatic waiting_next_case(int c);
    string what;
    int guard;
    burst_t first_burst;
    int first_id;
    what = "waiting TLAST without a current burst";
    start_waiting_case(c, what);
    ready_percent = 0;
    send_burst(c, 2 * 40);
    guard = 0;
    while (status_log[c].size() == 0 && guard < WaitGuard) begin
      @(posedge clk);
      guard++;
    end
    first_burst = current[c];
    first_id = burst_number[c];
    send_burst(c, 2 * (Pairs + 1));
    wait_lanes_empty();
    wait_cycles(100);
    check(!running[c] && !s_axis_tready, $sformatf(
          "%s: running %0b tready %0b, expected a waiting beat and no current burst",
          what,
          running[c],
          s_axis_tready
          ));
    set_enable(c, 1'b0);
    wait_cycles(100);
    set_enable(c, 1'b1);
    wait_cycles(100);
    check_drops(c, 0, 0, {what, ", after the disable and the enable"});
    check(!s_axis_tready, {what, ": the TLAST beat of B still waits"});
    ready_percent = 70;
    wait_idle(30000);
    check_burst_results(c, first_burst, first_id, 1'b0, 1'b1);
    check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
    check(current[c].samples.size() == 2 * (Pairs + 1) && burst_number[c] == first_id + 1,
          $sformatf("%s: B ran whole after A", what));
    check_drops(c, 0, 0, {what, ", after B"});
  endtask

  task automatic waiting_beat_cases();
    int c;
    c = 7;
    configure(c, make_cfg(2, 2, 2, 2, 0, 0, 0, 8, 250));
    ctx_enable[c] = 1'b1;
    respect_room = 1'b0;
    tready_must_hold = 1'b0;
    waiting_tlast_case(c, 1'b0);
    waiting_tlast_case(c, 1'b1);
    waiting_current_case(c);
    waiting_next_case(c);
    respect_room = 1'b1;
    tready_must_hold = 1'b1;
  endtask

  // Scenarios
  fm_ctx_cfg_t cfg_main;
  int base_count;

  task automatic reset_models();
    for (int c = 0; c < Contexts; c++) begin
      running[c] = 1'b0;
      aborted_now[c] = 1'b0;
      bank_known[c] = 1'b0;
      free_at[c] = 0;
      status_seen[c] = 1'b0;
      last_job_seen[c] = 1'b0;
      beats_consumed[c] = accepted_beats[c];
      lane[c].delete();
      expected[c].delete();
      jobs_seen[c].delete();
      status_log[c].delete();
      saved_log[c].delete();
      final_sent[c].delete();
      step_issue_cycle[c].delete();
      withheld[c].delete();
      open_jobs[c] = 0;
      job_hold[c] = 1'b0;
      last_job_done[c] = 0;
    end
    done_pipe.delete();
    final_pipe.delete();
    job_done_pipe.delete();
  endtask

  initial begin
    int result_bursts;
    cycle = 0;
    checks = 0;
    failures = 0;
    configs_made = 0;
    ant1_carried = 0;
    ant1_blocked = 0;
    ready_percent = 70;
    respect_room = 1'b1;
    tready_must_hold = 1'b1;
    ctx_enable = '0;
    ctx_reset = '0;
    active_valid = '0;
    frozen = '0;
    sat_valid = 1'b0;
    sat_ctx = '0;
    rls_sat_valid = 1'b0;
    rls_sat_ctx = '0;
    tim_sat_valid = 1'b0;
    tim_sat_ctx = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    finals_without_step = 0;
    filter_zero_inits = 0;
    for (int c = 0; c < Contexts; c++) begin
      active_cfg[c] = '0;
      take_hold[c] = 1'b0;
      dead_burst[c] = -1;
      dead_step[c] = 0;
      burst_number[c] = 0;
      accepted_beats[c] = 0;
      drops_disabled[c] = 0;
      drops_discard[c] = 0;
    end
    reset_models();
    phase_name = "reset";
    repeat (5) @(posedge clk);
    check(!s_axis_tready && s_axis_room == '0, "no ready and no room in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    // Several geometries, one context each, with every burst shape
    phase_name = "geometry";
    begin
      fm_ctx_cfg_t cfgs[6];
      int lengths[6];
      cfgs[0] = make_cfg(2, 6, 2, 2, 0, 6, 4, 20, 0);  // 64-state QPSK, 8 cycles
      cfgs[1] = make_cfg(2, 4, 2, 2, 0, 3, 2, 5, 16);  // 16-state QPSK
      cfgs[2] = make_cfg(3, 2, 1, 2, 2, 2, 2, 64, 24);  // 4-state TCM 8-PSK
      cfgs[3] = make_cfg(4, 8, 4, 4, 0, 4, 3, 40, 32);  // 256-state 16-QAM
      cfgs[4] = make_cfg(4, 4, 4, 2, 2, 2, 1, 3, 200);  // one survivor over two cycles
      cfgs[5] = make_cfg(1, 3, 1, 1, 0, 0, 0, 1, 220);  // BPSK, no preamble or tail
      cfgs[5].blind = 1'b1;
      cfgs[1].lock_thr = 12'd9;
      lengths[0] = 2 * 150;
      lengths[1] = 2 * 70 + 1;
      lengths[2] = 2 * 99;
      lengths[3] = 2 * 12;
      lengths[4] = 2 * 40;
      lengths[5] = 2 * 64;
      if (CFG.g_max == 1) begin
        cfgs[3] = make_cfg(2, 4, 2, 2, 0, 4, 3, 40, 32);
        cfgs[0] = make_cfg(2, 4, 1, 1, 0, 6, 4, 20, 0);
      end
      // Code tables of the build's full size
      cfgs[0].nu = cfgs[0].n;
      cfgs[3].nu = 4'd4;
      for (int c = 0; c < 6; c++) begin
        configure(c, cfgs[c]);
        ctx_enable[c] = 1'b1;
        send_burst(c, lengths[c]);
      end
      wait_lanes_empty();
      wait_idle(60000);
      for (int c = 0; c < 6; c++) begin
        check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      end
    end

    // Bursts that are short, odd, exactly one block and empty of DATA, on one context
    phase_name = "shapes";
    begin
      int shapes[6];
      for (int c = 0; c < Contexts; c++) last_job_seen[c] = 1'b0;
      shapes[0] = 2 * 10;  // pre 6 + tail 4: short
      shapes[1] = 2 * 11;  // one DATA symbol
      shapes[2] = 2 * 11 + 1;  // odd
      shapes[3] = 1;  // one sample
      shapes[4] = 2 * (6 + 32 + 4);  // exactly one full block
      shapes[5] = 2 * (6 + 64 + 4) + 1;  // two full blocks, odd
      for (int i = 0; i < 6; i++) begin
        send_burst(0, shapes[i]);
      end
      for (int i = 0; i < 6; i++) begin
        int guard;
        burst_t b;
        guard = 0;
        while (status_log[0].size() == 0 && guard < 20000) begin
          @(posedge clk);
          guard++;
        end
        b = current[0];
        while (!last_job_seen[0] && guard < 40000) begin
          @(posedge clk);
          guard++;
        end
        last_job_seen[0] = 1'b0;
        check(guard < 40000, $sformatf("shape %0d did not finish", i));
        check(b.samples.size() == shapes[i], $sformatf("shape %0d ran on the wrong burst", i));
        check_burst_results(0, b, burst_number[0], 1'b0, 1'b1);
      end
      wait_idle(20000);
    end

    // One context whose queue fills while the others keep flowing
    phase_name = "room";
    begin
      int earlier[Contexts];
      bit room_fell;
      int room_low;
      burst_t stalled[$];
      configure(6, make_cfg(2, 4, 2, 2, 0, 2, 2, 8, 40));
      take_hold[6]  = 1'b1;
      ctx_enable[6] = 1'b1;
      // One-sample bursts take a queue entry per beat, the tightest case for room
      for (int i = 0; i < 40; i++) send_burst(6, 1);
      send_burst(6, 2 * 100);
      stalled = expected[6];
      wait_cycles(200);
      for (int c = 1; c < 3; c++) begin
        earlier[c] = symbol_steps[c];
        send_burst(c, 2 * 60);
      end
      room_fell = 1'b0;
      room_low  = 0;
      repeat (3000) begin
        @(posedge clk);
        if (!s_axis_room[6]) room_fell = 1'b1;
        room_low = s_axis_room[6] ? 0 : room_low + 1;
      end
      check(room_fell, "room of the stalled context fell");
`ifndef FM_GATE_CFG
      check(int'(dut.u_ingress.count_q[6]) >= Pairs - 1, "stalled context's queue filled");
`else
      // After three cycles without room the sender has no beat of ctx 6 left in the input
      // register, so room stays low only with Pairs - 1 places or more in use.
      check(room_low >= 3, "stalled context's queue filled");
`endif
      for (int c = 1; c < 3; c++) begin
        check(
            symbol_steps[c] >= earlier[c] + 60, $sformatf(
            "ctx %0d kept flowing past the full queue (%0d steps)", c, symbol_steps[c] - earlier[c]
            ));
      end
      take_hold[6] = 1'b0;
      wait_lanes_empty();
      wait_idle(60000);
      for (int c = 1; c < 3; c++) check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      foreach (stalled[i]) begin
        check_burst_results(6, stalled[i], burst_number[6] - stalled.size() + 1 + i, 1'b0, 1'b1);
      end
    end

    // Disable in mid-burst with the next burst queued behind TLAST
    phase_name = "disable";
    begin
      int popped;
      int dropped_before;
      burst_t aborted_burst;
      int aborted_id;
      dropped_before   = drops_discard[1];
      last_job_seen[1] = 1'b0;
      send_burst(1, 2 * 60);
      send_burst(1, 2 * 12);
      while (!running[1] || current[1].samples.size() != 120 || next_index[1] < 40 ||
             lane[1].size() != 0) begin
        @(posedge clk);
      end
      // Let the TLAST beat of the second burst reach its queue
      wait_cycles(4);
      check(next_index[1] < 58, "disable lands in mid-burst");
      ctx_enable[1] = 1'b0;
      aborted_now[1] = 1'b1;
      aborted_burst = current[1];
      aborted_id = burst_number[1];
      while (running[1]) @(posedge clk);
      popped = next_index[1];
      while (!last_job_seen[1]) @(posedge clk);
      last_job_seen[1] = 1'b0;
      check_burst_results(1, aborted_burst, aborted_id, 1'b1, 1'b0);
      wait_cycles(50);
      check(drops_discard[1] - dropped_before == 120 - 2 * popped, $sformatf(
            "dropped %0d samples, expected %0d", drops_discard[1] - dropped_before, 120 - 2 * popped
            ));
      check(!running[1], "disabled context starts nothing");
      ctx_enable[1] = 1'b1;
      wait_idle(20000);
      check_burst_results(1, current[1], burst_number[1], 1'b0, 1'b1);
      check(current[1].samples.size() == 24, "the burst behind TLAST was kept and decoded");
    end

    // Reset of a context earlier its TLAST arrives: the rest of the burst is dropped
    phase_name = "context reset";
    begin
      int dropped_before;
      burst_t aborted_burst;
      int aborted_id;
      int popped;
      dropped_before   = drops_discard[2];
      last_job_seen[2] = 1'b0;
      send_burst(2, 2 * 60);
      while (next_index[2] < 8 || !running[2]) @(posedge clk);
      ctx_reset[2] = 1'b1;
      aborted_now[2] = 1'b1;
      aborted_burst = current[2];
      aborted_id = burst_number[2];
      @(posedge clk);
      ctx_reset[2] = 1'b0;
      send_burst(2, 2 * 14);
      while (running[2]) @(posedge clk);
      popped = next_index[2];
      while (!last_job_seen[2]) @(posedge clk);
      last_job_seen[2] = 1'b0;
      check_burst_results(2, aborted_burst, aborted_id, 1'b1, 1'b0);
      wait_idle(30000);
      check(drops_discard[2] - dropped_before == 120 - 2 * popped, $sformatf(
            "dropped %0d samples, expected %0d", drops_discard[2] - dropped_before, 120 - 2 * popped
            ));
      check_burst_results(2, current[2], burst_number[2], 1'b0, 1'b1);
      check(current[2].samples.size() == 28, "the next burst after the reset decoded");
    end

    // Beats for disabled contexts and contexts without a configuration
    phase_name = "drops";
    begin
      int earlier;
      earlier = drops_disabled[7];
      ctx_enable[7] = 1'b1;
      send_burst(7, 9, 1'b1);
      wait_lanes_empty();
      wait_cycles(20);
      check(drops_disabled[7] - earlier == 9, "beats without a configuration dropped and counted");
      check(!in_burst[7], "no burst for a context without a configuration");
      ctx_enable[7] = 1'b0;
    end

    // Disable while the queue holds the end of the running burst and the start of the next
    // one: the running burst is aborted, the open one is dropped whole, and the burst sent
    // after the enable decodes on its own
    phase_name = "disable with an open burst";
    begin
      int c;
      int guard;
      int steps;
      int earlier_discard;
      int earlier_disabled;
      burst_t aborted_burst;
      int aborted_id;
      c = 5;
      steps = int'(CFG.ring_rows);
      configure(c, make_cfg(1, 3, 1, 1, 0, 0, 0, 8, 220));
      ctx_enable[c] = 1'b1;
      last_job_seen[c] = 1'b0;
      status_log[c].delete();
      saved_log[c].delete();
      final_sent[c].delete();
      jobs_seen[c].delete();
      earlier_discard = drops_discard[c];
      earlier_disabled = drops_disabled[c];
      // Jobs that never finish return no ring rows, so the steps stop after a full ring
      job_hold[c] = 1'b1;
      send_burst(c, 2 * (steps + 10));
      send_burst_head(c, 70, 40);
      guard = 0;
`ifndef FM_GATE_CFG
      while (!(running[c] && next_index[c] == steps && lane[c].size() == 0 &&
               int'(dut.u_ingress.count_q[c]) == 30) && guard < 40000) begin
        @(posedge clk);
        guard++;
      end
`else
      while (!(running[c] && next_index[c] == steps && lane[c].size() == 0) && guard < 40000) begin
        @(posedge clk);
        guard++;
      end
`endif
      wait_cycles(100);
`ifndef FM_GATE_CFG
      check(next_index[c] == steps && int'(dut.u_ingress.count_q[c]) == 30, $sformatf(
            "ctx %0d stopped after %0d of %0d steps with %0d places queued, expected 30",
            c,
            next_index[c],
            steps,
            dut.u_ingress.count_q[c]
            ));
`else
      // Room shows at most 30 places in use, and the 60 samples dropped below show 30.
      check(next_index[c] == steps && s_axis_room[c], $sformatf(
            "ctx %0d stopped after %0d of %0d steps with room %0b, expected 1",
            c,
            next_index[c],
            steps,
            s_axis_room[c]
            ));
`endif
      aborted_burst = current[c];
      aborted_id = burst_number[c];
      expected[c][0].dropped = 1'b1;
      aborted_now[c] = 1'b1;
      ctx_enable[c] = 1'b0;
      guard = 0;
      while ((running[c] || !last_job_seen[c]) && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 20000, "the disabled burst ended");
      last_job_seen[c] = 1'b0;
      check_burst_results(c, aborted_burst, aborted_id, 1'b1, 1'b0);
      send_rest(c);
      wait_lanes_empty();
      wait_cycles(100);
      check(drops_discard[c] - earlier_discard == 60, $sformatf(
            "%0d queued samples of the two bursts dropped, expected 60",
            drops_discard[c] - earlier_discard
            ));
      check(drops_disabled[c] - earlier_disabled == 30, $sformatf(
            "%0d beats dropped while disabled, expected 30", drops_disabled[c] - earlier_disabled));
`ifndef FM_GATE_CFG
      check(int'(dut.u_ingress.count_q[c]) == 0 && !in_burst[c], "nothing left of either burst");
`else
      check(s_axis_room[c] && !in_burst[c], "nothing left of either burst");
`endif
      ctx_enable[c] = 1'b1;
      send_burst(c, 2 * 20);
      wait_cycles(100);
      job_hold[c] = 1'b0;
      wait_lanes_empty();
      wait_idle(30000);
      check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      check(current[c].samples.size() == 40, "the burst after the enable decoded on its own");
      check(drops_discard[c] - earlier_discard == 60 && drops_disabled[c] - earlier_disabled == 30,
            "the burst after the enable dropped nothing");
    end

    // A reset once the running burst has used its last sample aborts it and keeps the burst
    // that is arriving behind it
    phase_name = "reset after the last symbol step";
    begin
      int c;
      int guard;
      int earlier_drops;
      burst_t aborted_burst;
      int aborted_id;
      c = 5;
      earlier_drops = drops_discard[c] + drops_disabled[c];
      last_job_seen[c] = 1'b0;
      send_burst(c, 2 * 30);
      send_burst_head(c, 2 * 20, 5);
      guard = 0;
      while (!(running[c] && current[c].samples.size() == 60 && next_index[c] == 30) &&
             guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 20000, "the last symbol step issued");
      aborted_burst = current[c];
      aborted_id = burst_number[c];
      abort_burst(c, 1'b1);
      guard = 0;
      while ((running[c] || !last_job_seen[c]) && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 20000, "the reset burst ended");
      last_job_seen[c] = 1'b0;
      // Its only block starts at step N - 1, which had issued with the TLAST queued
      check_burst_results(c, aborted_burst, aborted_id, 1'b1, 1'b1);
      send_rest(c);
      wait_lanes_empty();
      wait_idle(30000);
      check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      check(current[c].samples.size() == 40, "the burst behind the reset decoded whole");
      check(drops_discard[c] + drops_disabled[c] == earlier_drops, $sformatf(
            "%0d samples dropped by a reset with nothing left to drop",
            drops_discard[c] + drops_disabled[c] - earlier_drops
            ));
    end

    // A reset while a burst's first sample waits for its partner finds no current burst
    phase_name = "reset before a burst starts";
    begin
      int c;
      int earlier_drops;
      c = 5;
      earlier_drops = drops_discard[c] + drops_disabled[c];
      send_burst_head(c, 2 * 20, 1);
      wait_lanes_empty();
      wait_cycles(50);
      check(!in_burst[c], "one sample starts no burst");
      ctx_reset[c] = 1'b1;
      @(posedge clk);
      ctx_reset[c] = 1'b0;
      send_rest(c);
      wait_lanes_empty();
      wait_idle(30000);
      check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      check(current[c].samples.size() == 40, "the burst around the reset decoded whole");
      check(drops_discard[c] + drops_disabled[c] == earlier_drops, $sformatf(
            "%0d samples dropped by a reset without a current burst",
            drops_discard[c] + drops_disabled[c] - earlier_drops
            ));
    end

    // A filter-mode INIT after an abort and the INIT of a one-sample burst read zero pairs,
    // while the next burst's first pair already sits at the head of the queue
    phase_name = "filter INIT after an abort";
    begin
      int c;
      int guard;
      int earlier_drops;
      int earlier_zero;
      fm_ctx_cfg_t cfg;
      burst_t aborted_burst;
      int aborted_id;
      c = 5;
      cfg = make_cfg(1, 2, 1, 1, 0, 2, 0, 6, 230);
      cfg.ff_mode = FfShared;
      cfg.ff_len = 5'd4;
      cfg.ff_mu = 16'd300;
      configure(c, cfg);
      take_hold[c] = 1'b1;
      last_job_seen[c] = 1'b0;
      earlier_drops = drops_discard[c] + drops_disabled[c];
      earlier_zero = filter_zero_inits;
      send_burst(c, 2 * 20);
      wait_lanes_empty();
      wait_cycles(50);
      check(in_burst[c] && !running[c], "the burst waits for its take");
      aborted_burst = expected[c][0];
      aborted_id = burst_number[c] + 1;
      aborted_now[c] = 1'b1;
      ctx_reset[c] = 1'b1;
      @(posedge clk);
      ctx_reset[c] = 1'b0;
      send_burst(c, 2 * 12);
      send_burst(c, 1);
      wait_lanes_empty();
      wait_cycles(50);
      take_hold[c] = 1'b0;
      guard = 0;
      while (!last_job_seen[c] && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 20000, "the aborted filter burst ended");
      last_job_seen[c] = 1'b0;
      check_burst_results(c, aborted_burst, aborted_id, 1'b1, 1'b0);
      wait_idle(30000);
      check_burst_results(c, started_log[c][$-1], burst_number[c] - 1, 1'b0, 1'b1);
      check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      check(started_log[c][$-1].samples.size() == 24 && current[c].samples.size() == 1,
            "the two bursts after the abort ran");
      check(filter_zero_inits - earlier_zero == 2, $sformatf(
            "%0d filter INITs with a zero pair, expected 2", filter_zero_inits - earlier_zero));
      check(drops_discard[c] + drops_disabled[c] - earlier_drops == 40, $sformatf(
            "dropped %0d samples of the aborted filter burst, expected 40",
            drops_discard[c] + drops_disabled[c] - earlier_drops
            ));
    end

    // Throughput: eight contexts of 64-state QPSK, then one alone
    if (CFG.g_max == 8) begin
      phase_name = "throughput";
      ready_percent = 100;
      for (int c = 8; c < 16; c++) begin
        configure(c, make_cfg(2, 6, 2, 2, 0, 4, 4, 32, 240 + 8 * (c - 8)));
        ctx_enable[c] = 1'b1;
        send_burst(c, 2 * 400);
      end
      begin
        int issued;
        int window;
        int start_log;
        bit in_order;
        // Wait until every context is past its preamble
        for (int c = 8; c < 16; c++) while (next_index[c] < 20) @(posedge clk);
        issued = 0;
        window = 0;
        start_log = order_log.size();
        repeat (1600) begin
          @(posedge clk);
          window++;
          if (issue.valid) issued++;
        end
        check(issued == window, $sformatf(
              "%0d idle issue cycles with eight contexts ready", window - issued));
        $display("throughput: %0d of %0d issue cycles busy, %.1f Msym/s at 320 MHz", issued,
                 window, 320.0 * issued / window / 8.0);
        // Round robin: between two steps of a context every other one appears at most once
        in_order = 1'b1;
        for (int i = start_log + 8; i < order_log.size(); i++) begin
          if (order_log[i] != order_log[i-8]) in_order = 1'b0;
        end
        check(in_order, "eight ready contexts are served in a fixed rotation");
      end
      wait_idle(80000);
      for (int c = 8; c < 16; c++) check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      send_burst(8, 2 * 200);
      while (next_index[8] < 50) @(posedge clk);
      begin
        longint unsigned first;
        int steps;
        steps = step_issue_cycle[8].size();
        first = step_issue_cycle[8][steps-1];
        while (step_issue_cycle[8].size() < steps + 100) @(posedge clk);
        $display("one context: %0d cycles per step, %.1f Msym/s at 320 MHz",
                 (step_issue_cycle[8][$] - first) / 100,
                 320.0 * 100 / (step_issue_cycle[8][$] - first));
        check((step_issue_cycle[8][$] - first) <= 100 * 32, "one context reaches 10 Msym/s");
      end
      wait_idle(40000);
      check_burst_results(8, current[8], burst_number[8], 1'b0, 1'b1);
      ready_percent = 70;
    end

    // One context alone over many traceback blocks: the issue spacing of every symbol step.
    // The first round is 16-state 16-QAM (16-state QPSK in the small build) in filter mode 1,
    // whose block start steps end in the cycle of the next pick. The others vary the antenna
    // count, the soft-output window, the filter mode, the timing epoch and RLS.
    phase_name = "step spacing";
    begin
      fm_ctx_cfg_t cfg;
      int symbols;
      int c;
      int made_before;
      longint unsigned span;
      geo_t geo;
      c = 3;
      // The antenna parity of later phases' configurations stays as it was
      made_before = configs_made;
      ready_percent = 100;
      for (int round = 0; round < 7; round++) begin
        if (round == 6 && !CFG.rls) continue;
        if (CFG.g_max == 8) cfg = make_cfg(4, 4, 4, 4, 0, 0, 0, 32, 0);
        else cfg = make_cfg(2, 4, 2, 2, 0, 0, 0, 32, 0);
        cfg.l = 3'd1;
        cfg.two_antennas = 1'b0;
        cfg.ff_mode = FfSurvivor;
        cfg.ff_len = 5'd4;
        cfg.ff_base = 6'd0;
        cfg.ff_mu = 16'd300;
        symbols = 200;
        case (round)
          0: symbols = 500;
          1: cfg.two_antennas = 1'b1;
          2: begin
            cfg.pre_len  = 7'd5;
            cfg.tail_len = 5'd3;
            cfg.tb_depth = 7'd8;
            cfg.sova_win = 7'd40;
          end
          3: cfg.ff_mode = FfShared;
          4: cfg.ff_mode = FfBypass;
          5: begin
            cfg.ff_mode = FfBypass;
            cfg.tim_on  = 1'b1;
            cfg.tim_g1  = 16'd362;
            cfg.tim_g2  = 16'd1851;
          end
          default: begin
            cfg.ff_mode = FfBypass;
            cfg.est = EstRls;
          end
        endcase
        configure(c, cfg);
        ctx_enable[c] = 1'b1;
        last_job_seen[c] = 1'b0;
        status_log[c].delete();
        saved_log[c].delete();
        final_sent[c].delete();
        jobs_seen[c].delete();
        spacing_reset(c);
        send_burst(c, 2 * symbols);
        wait_lanes_empty();
        wait_idle(80000);
        spacing_ctx = -1;
        geo = geometry_of(cfg);
        $display(
            "step spacing, round %0d (mode %0d, %0d antennas, RLS %0d, timing %0d): %0d symbols, %.2f cycles per step, %0d of %0d gaps late; INIT to symbol 0 %0d, last symbol to FINAL %0d, rule %0d",
            round, cfg.ff_mode, 1 + int'(cfg.two_antennas), cfg.est == EstRls, cfg.tim_on,
            spacing_symbols,
            real'(spacing_last_start - spacing_first_start) / real'(spacing_symbols - 1),
            spacing_late, spacing_gaps, spacing_init_gap, spacing_final_gap, spec_gap(cfg));
        check(spacing_init_gap == spec_gap(cfg), $sformatf(
              "round %0d: symbol 0 issued %0d cycles after INIT's last issue cycle, expected %0d",
              round,
              spacing_init_gap,
              spec_gap(
                  cfg
              )
              ));
        check(spacing_symbols == symbols && spacing_gaps == symbols - 1, $sformatf(
              "round %0d: %0d symbol steps and %0d gaps seen", round, spacing_symbols, spacing_gaps
              ));
        span = longint'(symbols - 1) * longint'((1 << geo.cyc) - 1 + spec_gap(cfg));
        check(spacing_last_start - spacing_first_start == span, $sformatf(
              "round %0d: symbols 0 to %0d took %0d cycles, expected %0d",
              round,
              symbols - 1,
              spacing_last_start - spacing_first_start,
              span
              ));
        check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      end
      configs_made  = made_before;
      ready_percent = 70;
    end

    // Front filter: per-survivor and shared, at full rate and with spaced beats
    phase_name = "front filter";
    begin
      fm_ctx_cfg_t cfgs[5];
      int big_n;
      big_n   = (CFG.g_max == 8) ? 6 : 4;
      cfgs[0] = make_cfg(2, 4, 2, 2, 0, 3, 2, 12, 300);  // mode 1, 16-state QPSK
      cfgs[1] = make_cfg(2, big_n, 2, 2, 0, 4, 0, 20, 340);  // mode 2, no tail
      cfgs[2] = make_cfg(1, 2, 1, 1, 0, 2, 0, 6, 400);  // mode 1, spaced beats
      cfgs[3] = make_cfg(2, 4, 2, 2, 0, 1, 0, 8, 420);  // mode 2, spaced beats
      cfgs[4] = make_cfg(1, 2, 1, 1, 0, 2, 0, 6, 440);  // bypass, spaced beats
      for (int c = 0; c < 4; c++) begin
        cfgs[c].ff_mode = (c % 2 == 0) ? FfSurvivor : FfShared;
        cfgs[c].ff_len  = 5'(4 + c);
        cfgs[c].ff_base = 6'(c);
        cfgs[c].ff_mu   = 16'd300;
      end
      for (int c = 0; c < 5; c++) begin
        configure(c, cfgs[c]);
        ctx_enable[c] = 1'b1;
        last_job_seen[c] = 1'b0;
        status_log[c].delete();
        saved_log[c].delete();
        final_sent[c].delete();
        jobs_seen[c].delete();
      end
      prompt_checks = 0;
      prompt_waits  = 0;
      send_burst(0, 2 * 60 + 1);
      send_burst(1, 2 * 50);
      send_burst(0, 2 * 9);
      send_burst(1, 2 * 30 + 1);
      wait_lanes_empty();
      wait_idle(60000);
      for (int c = 0; c < 2; c++) begin
        check_burst_results(c, started_log[c][$-1], burst_number[c] - 1, 1'b0, 1'b1);
        check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      end

      // Spaced beats, the three contexts a third of the spacing apart so that their steps
      // never wait for each other
      for (int c = 2; c < 5; c++) begin
        prompt_check[c] = 1'b1;
        send_burst_spaced(c, 2 * 12 + int'(c == 3), (c - 2) * DripCycles / 3);
      end
      while (drips_running != 0) @(posedge clk);
      wait_lanes_empty();
      wait_idle(60000);
      for (int c = 2; c < 5; c++) begin
        check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
        prompt_check[c] = 1'b0;
      end
      check(prompt_checks >= 3 * 10 && prompt_waits >= 3 * 8, $sformatf(
            "%0d spaced steps checked, %0d of them waited for a sample", prompt_checks, prompt_waits
            ));
    end

    // Soft-output windows: traceback depth max(tb_depth, sova_win - 1)
    phase_name = "soft output depth";
    begin
      fm_ctx_cfg_t cfgs[4];
      int lengths[4];
      cfgs[0] = make_cfg(2, 4, 2, 2, 0, 3, 2, 12, 40);  // W 40 over tb 12, d 39
      cfgs[1] = make_cfg(2, 4, 2, 2, 0, 2, 1, 50, 48);  // W 33 under tb 50, d 50
      cfgs[2] = make_cfg(1, 3, 1, 1, 0, 0, 0, 16, 56);  // W 64, every block from N - 1
      cfgs[3] = make_cfg(2, 4, 2, 2, 0, 2, 2, 20, 64);  // W 1, d 20
      cfgs[0].sova_win = 7'd40;
      cfgs[1].sova_win = 7'd33;
      cfgs[2].sova_win = 7'd64;
      cfgs[3].sova_win = 7'd1;
      lengths[0] = 2 * 150;
      lengths[1] = 2 * 121 + 1;
      lengths[2] = 2 * 80;
      lengths[3] = 2 * 90;
      for (int i = 0; i < 4; i++) begin
        configure(4 + i, cfgs[i]);
        ctx_enable[4+i] = 1'b1;
        last_job_seen[4+i] = 1'b0;
        status_log[4+i].delete();
        saved_log[4+i].delete();
        final_sent[4+i].delete();
        jobs_seen[4+i].delete();
        send_burst(4 + i, lengths[i]);
      end
      wait_lanes_empty();
      wait_idle(60000);
      for (int c = 4; c < 8; c++) check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
    end

    // A burst aborted after INIT and before its first symbol step, while the blocks of the
    // burst before it are still open, by CTRL.reset and then by disable
    phase_name = "soft output final hold";
    for (int round = 0; round < 2; round++) begin
      int c;
      int earlier_drops;
      int earlier_finals;
      int aborted_id;
      burst_t first_burst;
      burst_t aborted_burst;
      int guard;
      c = 4;
      earlier_finals = finals_without_step;
      job_hold[c] = 1'b1;
      last_job_seen[c] = 1'b0;
      send_burst(c, 2 * 100);
      guard = 0;
      while (!last_job_seen[c] && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 20000, "every job of the first burst handed over");
      last_job_seen[c] = 1'b0;
      first_burst = current[c];
      check_burst_results(c, first_burst, burst_number[c], 1'b0, 1'b1);
      check(open_jobs[c] != 0, "jobs of the first burst still open");

      // One pair of a burst with tail 2: INIT may run, no symbol step can
      earlier_drops = drops_discard[c] + drops_disabled[c];
      send_burst_head(c, 2 * 40, 2);
      guard = 0;
      while (!(running[c] && current[c].samples.size() == 80) && guard < 2000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 2000, $sformatf("round %0d: INIT of the next burst issued", round));
      aborted_burst = current[c];
      aborted_id = burst_number[c];
      aborted_now[c] = 1'b1;
      if (round == 0) begin
        ctx_reset[c] = 1'b1;
        @(posedge clk);
        ctx_reset[c] = 1'b0;
      end else begin
        ctx_enable[c] = 1'b0;
        wait_cycles(4);
        ctx_enable[c] = 1'b1;
      end
      wait_cycles(400);
      check(running[c] && status_log[c].size() == 0 && next_index[c] == 0, $sformatf(
            "round %0d: FINAL of the aborted burst waits for the open jobs", round));
      send_rest(c);
      job_hold[c] = 1'b0;
      guard = 0;
      while ((running[c] || !last_job_seen[c]) && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 20000, $sformatf("round %0d: aborted burst finished", round));
      last_job_seen[c] = 1'b0;
      check(finals_without_step == earlier_finals + 1, $sformatf(
            "round %0d: %0d FINALs without a symbol step, expected one",
            round,
            finals_without_step - earlier_finals
            ));
      check_burst_results(c, aborted_burst, aborted_id, 1'b1, 1'b0);
      wait_lanes_empty();
      wait_cycles(50);
      check(drops_discard[c] + drops_disabled[c] - earlier_drops == 80, $sformatf(
            "round %0d: dropped %0d samples of the aborted burst, expected 80",
            round,
            drops_discard[c] + drops_disabled[c] - earlier_drops
            ));

      // The next burst decodes
      send_burst(c, 2 * 50);
      wait_lanes_empty();
      wait_idle(30000);
      check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      check(current[c].samples.size() == 100, "the burst after the abort decoded");
    end
    $display("soft output: %0d FINALs without a symbol step, none while a job was open",
             finals_without_step);
    check(timing_saved_checks > 20, "saved states checked");


    // Timing epoch: two pairs per queue read, zero pairs past the burst, the look-ahead waits
    // of INIT and of symbol steps, status records, saved state and saturation
    phase_name = "timing epoch";
    begin
      fm_ctx_cfg_t cfgs[6];
      int big_tail;
      int steps_before;
      int earlier_drops;
      int max_count;
      bit room_fell;
      bit queue_full;
      int guard;
      bit sat_seen[2];
      burst_t held_burst;
      int held_id;
      burst_t sent[2][$];
      int first_id[2];
      big_tail = 16;
      cfgs[0]  = make_cfg(2, 4, 2, 2, 0, 3, 0, 12, 460);  // tail 0, waits for two pairs
      cfgs[1]  = make_cfg(1, 3, 1, 1, 0, 1, 1, 8, 30);  // tail 1, waits for two pairs
      cfgs[2]  = make_cfg(2, 4, 2, 2, 0, 2, big_tail, 20, 60);  // the tail fills the queue
      cfgs[3]  = make_cfg(1, 2, 1, 1, 0, 2, 2, 6, 90);  // INIT waits for pair 1
      cfgs[4]  = make_cfg(1, 2, 1, 1, 0, 2, 2, 6, 100);  // aborted while INIT waits
      cfgs[5]  = make_cfg(1, 2, 1, 1, 0, 1, 1, 6, 110);  // spaced beats
      for (int c = 0; c < 6; c++) begin
        cfgs[c].tim_on = 1'b1;
        cfgs[c].tim_g1 = 16'(362 + c);
        cfgs[c].tim_g2 = 16'(1851 - c);
        configure(c, cfgs[c]);
        ctx_enable[c] = 1'b1;
        last_job_seen[c] = 1'b0;
        status_log[c].delete();
        saved_log[c].delete();
        final_sent[c].delete();
        jobs_seen[c].delete();
      end
      timing_inits = 0;
      timing_steps = 0;
      timing_zero_pairs = 0;

      // Bursts back to back, so that the pairs of the next burst sit behind each TLAST. The odd
      // burst's dropped sample and the short bursts' missing pairs must read as zero.
      send_burst(0, 2 * 40);
      send_burst(0, 2 * 30 + 1);
      send_burst(0, 3);
      send_burst(0, 2 * 5);
      sent[0] = expected[0];
      first_id[0] = burst_number[0] + 1;
      send_burst_head(1, 2 * 50, 40);
      sent[1] = expected[1];
      first_id[1] = burst_number[1] + 1;
      check(sent[0].size() == 4 && sent[1].size() == 1, "timing bursts queued in the model");

      // Saturation of the timing loop, reported on its own port
      phase_name = "timing epoch, saturation";
      guard = 0;
      while (!(running[1] && next_index[1] >= 10) && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 20000 && current[1].samples.size() == 100, "ctx 1 runs its first burst");
      tim_sat_valid = 1'b1;
      tim_sat_ctx   = CtxIdW'(1);
      @(posedge clk);
      tim_sat_valid = 1'b0;
      send_rest(1);
      send_burst(1, 2 * 2 + 1);
      sent[1].push_back(expected[1][$]);
      send_burst(1, 2 * 3);
      sent[1].push_back(expected[1][$]);
      wait_idle(60000);
      check(status_log[1].size() == 3, $sformatf("ctx 1 %0d records", status_log[1].size()));
      if (status_log[1].size() == 3) begin
        check(status_log[1][0].saturated, "a timing saturation event marks the burst");
        check(!status_log[1][1].saturated && !status_log[1][2].saturated,
              "later bursts start without saturation");
      end
      check(status_log[0].size() == 4 && !status_log[0][0].saturated,
            "a timing saturation event of another context leaves this one clear");
      for (int c = 0; c < 2; c++) begin
        foreach (sent[c][i]) check_burst_results(c, sent[c][i], first_id[c] + i, 1'b0, 1'b1);
        check(status_log[c].size() == 0, $sformatf("every record of ctx %0d checked", c));
      end

      // The largest tail with a sender that waits for room, which stops one pair short of a
      // full queue
      phase_name   = "timing epoch, largest tail with room";
      steps_before = symbol_steps[2];
      send_burst(2, 2 * 80);
      max_count = 0;
      room_fell = 1'b0;
      guard = 0;
      while ((lane[2].size() != 0 || running[2] || !last_job_seen[2]) && guard < 40000) begin
        @(posedge clk);
`ifndef FM_GATE_CFG
        if (int'(dut.u_ingress.count_q[2]) > max_count) max_count = int'(dut.u_ingress.count_q[2]);
`else
        if (!s_axis_room[2]) room_fell = 1'b1;
`endif
        guard++;
      end
      check(guard < 40000, $sformatf("ctx 2 with tail %0d and room finished its burst", big_tail));
`ifndef FM_GATE_CFG
      check(max_count >= big_tail + 1 && max_count <= Pairs - 1, $sformatf(
            "ctx 2 queue held %0d pairs with room, expected %0d to %0d",
            max_count,
            big_tail + 1,
            Pairs - 1
            ));
`else
      // Room falls only with Pairs - 2 places or more in use, more than the look-ahead needs.
      // The upper bound shows only as tready, which must stay high.
      check(room_fell, $sformatf(
            "ctx 2 queue never reached %0d pairs with room, the look-ahead needs %0d",
            Pairs - 2,
            big_tail + 1
            ));
`endif
      check(symbol_steps[2] - steps_before == 80, $sformatf(
            "ctx 2 ran %0d of 80 symbol steps with room", symbol_steps[2] - steps_before));
      check_burst_results(2, current[2], burst_number[2], 1'b0, 1'b1);
`ifndef FM_GATE_CFG
      $display("timing: tail %0d with room ran with up to %0d of %0d pairs queued", big_tail,
               max_count, Pairs);
`endif
      last_job_seen[2] = 1'b0;

      // A full queue with the largest tail: the sender ignores room, so tready may fall
      phase_name = "timing epoch, full queue";
      respect_room = 1'b0;
      tready_must_hold = 1'b0;
      steps_before = symbol_steps[2];
      send_burst(2, 2 * 80);
      max_count = 0;
      queue_full = 1'b0;
      guard = 0;
      while ((lane[2].size() != 0 || running[2] || !last_job_seen[2]) && guard < 40000) begin
        @(posedge clk);
`ifndef FM_GATE_CFG
        if (int'(dut.u_ingress.count_q[2]) > max_count) max_count = int'(dut.u_ingress.count_q[2]);
`else
        // Only ctx 2 sends here, and tready falls only while all of its places are in use.
        if (s_axis_tvalid && !s_axis_tready) queue_full = 1'b1;
`endif
        guard++;
      end
      check(guard < 40000, $sformatf("ctx 2 with tail %0d finished its burst", big_tail));
`ifndef FM_GATE_CFG
      check(max_count >= big_tail + 1, $sformatf(
            "ctx 2 queue held %0d pairs, the look-ahead needs %0d", max_count, big_tail + 1));
      check(max_count == Pairs, $sformatf("ctx 2 queue filled (%0d of %0d)", max_count, Pairs));
`else
      check(queue_full, $sformatf("ctx 2 queue filled (tready low in %0d cycles)", tready_low));
`endif
      check(symbol_steps[2] - steps_before == 80, $sformatf(
            "ctx 2 ran %0d of 80 symbol steps", symbol_steps[2] - steps_before));
      check_burst_results(2, current[2], burst_number[2], 1'b0, 1'b1);
      respect_room = 1'b1;
      tready_must_hold = 1'b1;
`ifndef FM_GATE_CFG
      $display("timing: tail %0d ran with up to %0d of %0d pairs queued", big_tail, max_count,
               Pairs);
`endif

      // INIT of a timing burst waits for pair 1
      phase_name = "timing epoch, INIT wait";
      send_burst_head(3, 2 * 20, 3);
      wait_cycles(300);
      check(in_burst[3] && !running[3], "timing INIT waits while pair 1 is incomplete");
      send_rest(3);
      wait_lanes_empty();
      wait_idle(30000);
      check(running[3] == 1'b0 && current[3].samples.size() == 40, "ctx 3 burst ran");
      check_burst_results(3, current[3], burst_number[3], 1'b0, 1'b1);

      // A reset while INIT waits: INIT and FINAL run at once, and the burst is dropped
      phase_name = "timing epoch, reset in INIT wait";
      earlier_drops = drops_discard[4] + drops_disabled[4];
      send_burst_head(4, 2 * 20, 2);
      wait_cycles(300);
      check(in_burst[4] && !running[4], "timing INIT waits with pair 0 alone");
      held_burst = expected[4][0];
      held_id = burst_number[4] + 1;
      aborted_now[4] = 1'b1;
      ctx_reset[4] = 1'b1;
      @(posedge clk);
      ctx_reset[4] = 1'b0;
      guard = 0;
      while (!last_job_seen[4] && guard < 5000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 5000, "a timing burst reset while INIT waits ends");
      last_job_seen[4] = 1'b0;
      check_burst_results(4, held_burst, held_id, 1'b1, 1'b0);
      send_rest(4);
      wait_lanes_empty();
      wait_cycles(50);
      check(drops_discard[4] + drops_disabled[4] - earlier_drops == 40, $sformatf(
            "dropped %0d samples of the reset timing burst, expected 40",
            drops_discard[4] + drops_disabled[4] - earlier_drops
            ));
      send_burst(4, 2 * 12);
      wait_lanes_empty();
      wait_idle(30000);
      check_burst_results(4, current[4], burst_number[4], 1'b0, 1'b1);
      check(current[4].samples.size() == 24, "the timing burst after the reset decoded");

      // Spaced beats: INIT and every step issue soon after the pairs they wait for
      phase_name = "timing epoch, spaced beats";
      prompt_checks = 0;
      prompt_waits = 0;
      prompt_check[5] = 1'b1;
      send_burst_spaced(5, 2 * 14 + 1, 0);
      while (drips_running != 0) @(posedge clk);
      wait_lanes_empty();
      wait_idle(30000);
      prompt_check[5] = 1'b0;
      check_burst_results(5, current[5], burst_number[5], 1'b0, 1'b1);
      check(prompt_checks >= 12 && prompt_waits >= 10, $sformatf(
            "%0d spaced timing steps checked, %0d of them waited", prompt_checks, prompt_waits));

      $display("timing: %0d INIT and %0d symbol steps checked, %0d with a zero pair", timing_inits,
               timing_steps, timing_zero_pairs);
      check(timing_inits >= 10 && timing_zero_pairs >= 15, "timing cases exercised");
    end

    // Beats waiting in the input register across a disable, reset or enable
    waiting_beat_cases();

    // Reset in mid-traffic, then a beat in the first cycle after reset
    phase_name = "block reset";
    send_burst(3, 2 * 80);
    send_burst(0, 2 * 80);
    while (next_index[3] < 30) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    reset_models();
    // The register block leaves reset with no context enabled or configured
    ctx_enable = '0;
    active_valid = '0;
    frozen = '0;
    repeat (3) begin
      @(posedge clk);
      check(!s_axis_tready && s_axis_room == '0, "no ready and no room in reset");
    end
    respect_room = 1'b0;
    send_burst(3, 5, 1'b1);
    begin
      int earlier;
      earlier = drops_disabled[3];
      rst_n <= 1'b1;
      @(posedge clk);
      #1;
      check(s_axis_tvalid, "a beat is offered in the first cycle after reset");
      respect_room = 1'b1;
      wait_lanes_empty();
      wait_cycles(20);
      check(drops_disabled[3] - earlier == 5, $sformatf(
            "%0d beats of an unconfigured context dropped after reset, expected 5",
            drops_disabled[3] - earlier
            ));
    end
    configure(3, make_cfg(2, 6, 2, 2, 0, 5, 3, 16, 100));
    ctx_enable[3] = 1'b1;
    send_burst(3, 2 * 70 + 1);
    wait_idle(30000);
    check(status_log[3].size() != 0, "burst after reset ran");
    check_burst_results(3, current[3], burst_number[3], 1'b0, 1'b1);

    // Aborts once blocks are due: each case by CTRL.reset and by a disable, after a chosen
    // number of issued steps, and the jobs compared with the due rule
    phase_name = "abort with due blocks";
    begin
      typedef struct {
        string name;
        fm_ctx_cfg_t cfg;
        int symbols;
        int steps;
      } abort_case_t;
      abort_case_t cases[6];
      int c;
      c = 6;
      // QPSK, tail 0, depth 8, N 40: blocks 0 to 31 and 32 to 39 both start at step 39
      cases[0].name = "both blocks start at N - 1";
      cases[0].cfg = make_cfg(2, 2, 2, 2, 0, 0, 0, 8, 150);
      cases[0].symbols = 40;
      cases[0].steps = 40;
      // Tail 8, depth 2: the only block starts at step 33, inside the tail
      cases[1].name = "block due inside the tail";
      cases[1].cfg = make_cfg(2, 2, 2, 2, 0, 0, 8, 2, 150);
      cases[1].symbols = 40;
      cases[1].steps = 35;
      // The same aborted one step before its start step: nothing is due
      cases[2].name = "block not yet due";
      cases[2].cfg = cases[1].cfg;
      cases[2].symbols = 40;
      cases[2].steps = 33;
      // N 80, depth 20: block 0 starts at step 51, blocks 1 and 2 are clamped to step 79
      cases[3].name = "clamped blocks";
      cases[3].cfg = make_cfg(2, 2, 2, 2, 0, 0, 0, 20, 150);
      cases[3].symbols = 80;
      cases[3].steps = 80;
      // Soft output W 40, so d 39: block 0 starts at step 72, the other two at step 79
      cases[4].name = "soft-output windows";
      cases[4].cfg = make_cfg(2, 2, 2, 2, 0, 2, 3, 8, 150);
      cases[4].cfg.sova_win = 7'd40;
      cases[4].symbols = 80;
      cases[4].steps = 80;
      // Timing epoch, tail 0: both blocks start at step 39
      cases[5].name = "timing epoch";
      cases[5].cfg = make_cfg(2, 2, 2, 2, 0, 1, 0, 8, 150);
      cases[5].cfg.tim_on = 1'b1;
      cases[5].cfg.tim_g1 = 16'd362;
      cases[5].cfg.tim_g2 = 16'd1851;
      cases[5].symbols = 40;
      cases[5].steps = 40;
      foreach (cases[i]) begin
        for (int by_reset = 0; by_reset < 2; by_reset++) begin
          int guard;
          int id;
          int expected_symbols;
          int sent_symbols;
          string how;
          burst_t aborted_burst;
          fm_tb_req_t model[$];
          if (by_reset != 0) how = "reset";
          else how = "disable";
          phase_name = $sformatf("abort with due blocks, %s, %s", cases[i].name, how);
          configure(c, cases[i].cfg);
          ctx_enable[c] = 1'b1;
          last_job_seen[c] = 1'b0;
          status_log[c].delete();
          saved_log[c].delete();
          final_sent[c].delete();
          jobs_seen[c].delete();
          id = burst_number[c] + 1;
          send_burst(c, 2 * cases[i].symbols);
          guard = 0;
          while (!(running[c] && burst_number[c] == id && next_index[c] >= cases[i].steps) &&
                 guard < 40000) begin
            @(posedge clk);
            guard++;
          end
          check(guard < 40000 && next_index[c] == cases[i].steps, $sformatf(
                "ctx %0d reached %0d of %0d steps", c, next_index[c], cases[i].steps));
          aborted_burst = current[c];
          abort_burst(c, 1'(by_reset));
          guard = 0;
          while ((running[c] || !last_job_seen[c]) && guard < 20000) begin
            @(posedge clk);
            guard++;
          end
          check(guard < 20000, "the aborted burst ended");
          check(next_index[c] == cases[i].steps, $sformatf(
                "%0d steps issued before FINAL, expected %0d", next_index[c], cases[i].steps));
          last_job_seen[c] = 1'b0;

          // Symbols handed to the walkers against the due rule
          expected_abort_jobs(c, active_cfg[c], aborted_burst, geometry_of(active_cfg[c]), id,
                              model);
          expected_symbols = 0;
          foreach (model[k]) expected_symbols += int'(model[k].count);
          sent_symbols = 0;
          foreach (jobs_seen[c][k]) sent_symbols += int'(jobs_seen[c][k].count);
          check(sent_symbols == expected_symbols, $sformatf(
                "%0d symbols handed to the walkers, expected %0d", sent_symbols, expected_symbols));
          check_burst_results(c, aborted_burst, id, 1'b1, 1'b1);
          ctx_enable[c] = 1'b1;
          wait_idle(30000);
        end
      end
    end

    // Every destination invalid from the second TRAIN step on, as in 4-state TCM 8-PSK whose
    // second known symbol no subset holds. The records carry best state 0, so the traceback
    // jobs and the FINAL start from state 0, and no assertion fires.
    phase_name = "no valid destination";
    begin
      int c;
      fm_ctx_cfg_t cfg;
      c   = 6;
      cfg = make_cfg(3, 2, 1, 2, 2, 3, 0, 8, 160);
      configure(c, cfg);
      ctx_enable[c] = 1'b1;
      last_job_seen[c] = 1'b0;
      status_log[c].delete();
      saved_log[c].delete();
      final_sent[c].delete();
      jobs_seen[c].delete();
      dead_burst[c] = burst_number[c] + 1;
      dead_step[c]  = 1;
      send_burst(c, 2 * 40);
      wait_lanes_empty();
      wait_idle(30000);
      check(last_best[c] == '0, $sformatf("FINAL read state %0d, expected 0", last_best[c]));
      foreach (jobs_seen[c][k]) begin
        check(jobs_seen[c][k].start_state == '0, $sformatf(
              "job %0d starts from state %0d, expected 0", k, jobs_seen[c][k].start_state));
      end
      check(jobs_seen[c].size() == 2, $sformatf("%0d jobs, expected 2", jobs_seen[c].size()));
      check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
      dead_burst[c] = -1;

      // The next burst of the context runs with valid records again
      send_burst(c, 2 * 40);
      wait_lanes_empty();
      wait_idle(30000);
      check_burst_results(c, current[c], burst_number[c], 1'b0, 1'b1);
    end

    wait_cycles(20);
    $display("antenna 1: %0d issue cycles carried it, %0d of one-antenna contexts held it back",
             ant1_carried, ant1_blocked);
    check(ant1_carried >= 100 && ant1_blocked >= 100, "antenna 1 cases exercised");
    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("FAIL: %0d of %0d checks failed", failures, checks);
    end
    $finish;
  end

endmodule
