// ACS unit test against a reference model of the add-compare-select rules
module fm_acs_tb;
  import fm_pkg::*;

`ifdef FM_ACS_TB_SMALL
  localparam fm_cfg_t CFG = FM_CFG_SMALL;
`else
  localparam fm_cfg_t CFG = FM_CFG_LARGE;
`endif

  localparam int unsigned Lanes = int'(CFG.lanes);
  localparam int unsigned LanesLog = $clog2(Lanes);
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned ColumnLog = $clog2(Columns);
  localparam int unsigned MaxStates = 256;
  localparam int unsigned MaxContexts = 8;
  localparam int unsigned MetMod = 1 << MetW;
  localparam int unsigned Half = 1 << (MetW - 1);
  localparam int unsigned ScheduleDepth = 64;
  localparam int unsigned DoneLatency = 2;
  localparam longint Watchdog = 400000;
  localparam int unsigned ReportLimit = 40;

  logic clk;
  logic rst_n;
  fm_issue_t issue;
  fm_bm_t [LanesAll-1:0] bm;
  fm_sel_t sel;
  fm_done_t done;
  logic final_valid;
  logic [CtxW-1:0] final_ctx;
  logic [MetW-1:0] final_metric;
  fm_sova_sel_t sova;

  fm_acs #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .bm          (bm),
      .sel         (sel),
      .done        (done),
      .final_valid (final_valid),
      .final_ctx   (final_ctx),
      .final_metric(final_metric),
      .sova        (sova)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint now;
  int unsigned checks;
  int unsigned failures;
  int unsigned wrap_checks;
  int unsigned tie_count;
  int unsigned select_count;
  int unsigned done_count;
  int unsigned final_count;
  longint wide_peak;
  int unsigned sova_count;
  int unsigned soft_checks;
  int unsigned rival_ties;
  int unsigned parallel_rivals;
  int unsigned flip_rivals;
  int unsigned split_rivals;
  int unsigned sova_skipped;

  always @(posedge clk) now <= now + 1;

  function automatic void fail(string what);
    failures++;
    if (failures <= ReportLimit) $display("FAIL @%0d: %s", now, what);
  endfunction

  function automatic void expect_equal(longint actual, longint expected, string what);
    checks++;
    if (actual != expected) fail($sformatf("%s: got %0d, expected %0d", what, actual, expected));
  endfunction

  // Contexts under test
  typedef struct {
    int unsigned m_log;
    int unsigned n;
    int unsigned k;
    int unsigned z;
    int unsigned nu;
    bit r1;
    bit sova_rule;  // SOVA checked: z >= k and at most three parallel-index bits
  } shape_t;

  int unsigned context_count;
  shape_t shape[MaxContexts];
  int unsigned ctx_id[MaxContexts];
  fm_ctx_cfg_t ctx_cfg[MaxContexts];
  fm_geom_t geom[MaxContexts];
  fm_init_t ctx_init[MaxContexts];
  bit bank[MaxContexts];
  longint ready_time[MaxContexts];
  logic [LabelW-1:0] table_entry[MaxContexts][TableAll];

  // Burst script
  fm_step_e script[MaxContexts][$];
  int unsigned steps_since_init[MaxContexts];
  int unsigned true_state[MaxContexts];
  int unsigned last_best[MaxContexts];

  // Model memories, modulo and unwrapped
  int unsigned metric_mem[MaxContexts][2][MaxStates];
  bit sv_mem[MaxContexts][2][MaxStates];
  longint wide_mem[MaxContexts][2][MaxStates];

  // Expectations
  typedef struct {
    longint  at;
    fm_sel_t sel;
  } sel_expect_t;

  typedef struct {
    longint   at;
    fm_done_t done;
  } done_expect_t;

  typedef struct {
    longint at;
    int unsigned ctx;
    int unsigned metric;
  } final_expect_t;

  typedef struct {
    longint at;
    bit checked;
    logic [GMaxAll-1:0] lane_valid;
    fm_sova_lane_t [GMaxAll-1:0] lane;
    string where;
  } sova_expect_t;

  sova_expect_t sova_expect[$];

  sel_expect_t sel_expect[$];
  done_expect_t done_expect[$];
  final_expect_t final_expect[$];
  longint bus_free;

  fm_bm_t [LanesAll-1:0] bm_schedule[ScheduleDepth];
  bit bm_scheduled[ScheduleDepth];

  // Branch results of a step, per source and branch label
  // Subset minimum first, then every parallel symbol of the subset
  typedef struct {
    bit allowed;
    int unsigned bm;
    int unsigned p;
    int unsigned label;
    int unsigned e;
    int unsigned ant1_e;
    int unsigned subset;
    bit par_allowed[16];
    int unsigned par_bm[16];
  } branch_t;

  branch_t branch[MaxStates][UAll];

  function automatic int unsigned pred_of(int unsigned d, int unsigned y, int unsigned n,
                                          int unsigned k);
    return (d >> k) | (y << (n - k));
  endfunction

  function automatic bit precedes(int unsigned a, int unsigned b);
    return ((a - b) & (MetMod - 1)) >= Half;
  endfunction

  function automatic int unsigned column_of(int unsigned state, int unsigned c);
    return int'(fm_column(StateW'(state), 4'(shape[c].n), 3'(shape[c].k), geom[c].g_log));
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // Random branch results following the step rule
  task automatic make_branches(int unsigned c, fm_step_e step, int unsigned known,
                               int unsigned true_x);
    int unsigned states;
    int unsigned labels;
    int unsigned parallel;
    int unsigned mode;
    states = 1 << shape[c].n;
    labels = 1 << shape[c].k;
    parallel = 1 << (shape[c].m_log - shape[c].z);
    mode = $urandom % 4;
    for (int unsigned s = 0; s < states; s++) begin
      for (int unsigned x = 0; x < labels; x++) begin
        branch_t b;
        int unsigned subset;
        bit drop;
        if (shape[c].nu == 0) begin
          subset = x;
        end else begin
          subset = table_entry[c][((s&((1<<shape[c].nu)-1))<<shape[c].k)|x];
        end
        b.subset = subset;
        b.e = $urandom;
        // fm_branch gives a one-antenna step a zero antenna-1 error
        b.ant1_e = ctx_cfg[c].two_antennas ? $urandom : 0;
        // A few early steps drop random branches, kept short so the spread stays bounded
        drop = step == StepData && steps_since_init[c] < 3 && !shape[c].r1 && $urandom % 5 == 0;
        for (int unsigned p = 0; p < 16; p++) begin
          int unsigned label;
          label = (subset | (p << shape[c].z)) & 4'hf;
          b.par_allowed[p] = 1'b0;
          b.par_bm[p] = 0;
          if (p >= parallel) continue;
          if (shape[c].r1) begin
            // Maximum metrics off the true path, so the spread reaches its bound
            b.par_bm[p] = (s == true_state[c] && x == true_x) ?
                rand_range(1500, 2500) : (($urandom % 8 == 0) ? 4094 : 4095);
          end else begin
            case (mode)
              0: b.par_bm[p] = $urandom % 3;
              1: b.par_bm[p] = ($urandom % 2) ? 4095 : $urandom % 4096;
              2: b.par_bm[p] = ($urandom % 4) * 1000;
              default: b.par_bm[p] = $urandom % 4096;
            endcase
          end
          case (step)
            StepTrain: b.par_allowed[p] = (label == known);
            StepTail:  b.par_allowed[p] = (x == known);
            StepData: begin
              b.par_allowed[p] = !drop &&
                  !(steps_since_init[c] < 3 && !shape[c].r1 && $urandom % 4 == 0);
            end
            default:   b.par_allowed[p] = $urandom % 2;
          endcase
        end
        // Subset minimum: allowed first, then metric, then lower p
        b.p = 0;
        for (int unsigned p = 1; p < parallel; p++) begin
          if ((b.par_allowed[p] && !b.par_allowed[b.p]) ||
              (b.par_allowed[p] == b.par_allowed[b.p] && b.par_bm[p] < b.par_bm[b.p])) begin
            b.p = p;
          end
        end
        b.allowed = b.par_allowed[b.p];
        b.bm = b.par_bm[b.p];
        b.label = (subset | (b.p << shape[c].z)) & 4'hf;
        branch[s][x] = b;
      end
    end
  endtask

  // Reference SOVA competitors of one destination: every counted candidate (y, p) other than
  // the winner, searched in the order (difference, y, p) per label bit
  task automatic model_soft(int unsigned c, int unsigned d, int unsigned win,
                            int unsigned metric_win, output fm_sova_lane_t rival);
    int unsigned n;
    int unsigned k;
    int unsigned z;
    int unsigned x;
    int unsigned parallel;
    int unsigned win_key;
    int unsigned win_p;
    n = shape[c].n;
    k = shape[c].k;
    z = shape[c].z;
    x = d & ((1 << k) - 1);
    parallel = 1 << (shape[c].m_log - z);
    win_p = branch[pred_of(d, win, n, k)][x].p;
    win_key = (shape[c].nu == 0) ? (win | (win_p << k)) : branch[pred_of(d, win, n, k)][x].label;
    rival = '0;
    for (int unsigned b = 0; b < 4; b++) begin
      int best_y;
      int best_p;
      int unsigned best_delta;
      int unsigned ties;
      best_y = -1;
      best_p = -1;
      best_delta = 0;
      ties = 0;
      rival.d[b] = 5'd31;
      if (b >= shape[c].m_log) continue;
      for (int unsigned y = 0; y < (1 << k); y++) begin
        int unsigned source;
        source = pred_of(d, y, n, k);
        if (!sv_mem[c][bank[c]][source]) continue;
        for (int unsigned p = 0; p < parallel; p++) begin
          int unsigned key;
          int unsigned cost;
          int unsigned delta;
          if (!branch[source][x].par_allowed[p]) continue;
          if (y == win && p == win_p) continue;
          key = (shape[c].nu == 0) ? (y | (p << k)) : (branch[source][x].subset | (p << z));
          if (((key ^ win_key) >> b) % 2 == 0) continue;
          cost  = (metric_mem[c][bank[c]][source] + branch[source][x].par_bm[p]) & (MetMod - 1);
          delta = (cost - metric_win) & (MetMod - 1);
          if (delta > 4095) delta = 4095;
          if (best_y < 0 || delta < best_delta) begin
            best_y = y;
            best_p = p;
            best_delta = delta;
            ties = 0;
          end else if (delta == best_delta) begin
            ties++;
          end
        end
      end
      if (best_y >= 0) begin
        int unsigned source;
        int unsigned scaled;
        source = pred_of(d, best_y, n, k);
        scaled = best_delta >> ctx_cfg[c].llr_shift;
        rival.d[b] = RelW'((scaled > 31) ? 31 : scaled);
        rival.label[b] = LabelW'((branch[source][x].subset | (best_p << z)) & 4'hf);
        rival.pos[b] = (geom[c].g_log >= 3'(k)) ? LabelW'(column_of(source, c)) : LabelW'(best_y);
        if (rival.d[b] < 31) begin
          if (ties > 0) rival_ties++;
          if (best_y == int'(win)) parallel_rivals++;
          if (best_p != int'(branch[source][x].p)) flip_rivals++;
          if (geom[c].r_log > 0 || geom[c].out_log > 0) split_rivals++;
        end
      end
    end
  endtask

  // Reference add-compare-select for one destination
  task automatic model_destination(int unsigned c, int unsigned d, fm_step_e step,
                                   output fm_sel_lane_t lane, output fm_sova_lane_t rival,
                                   output longint wide_metric);
    int unsigned n;
    int unsigned k;
    int unsigned labels;
    int unsigned x;
    int unsigned b;
    int unsigned metric[UAll];
    bit valid[UAll];
    longint wide[UAll];
    int win;
    int wide_win;
    n = shape[c].n;
    k = shape[c].k;
    labels = 1 << k;
    x = d & (labels - 1);
    b = bank[c];
    lane = '0;
    lane.valid = 1'b1;
    lane.state = StateW'(d);
    lane.row = fm_row(StateW'(d), ctx_cfg[c].slot_base, geom[c].g_log);
    wide_metric = 0;
    rival = '0;
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) rival.d[bit_index] = 5'd31;

    if (step == StepInit) begin
      lane.sv = ctx_cfg[c].blind || d == ctx_cfg[c].init_state;
      return;
    end

    for (int unsigned y = 0; y < labels; y++) begin
      int unsigned source;
      source = pred_of(d, y, n, k);
      metric[y] = (metric_mem[c][b][source] + branch[source][x].bm) & (MetMod - 1);
      valid[y] = sv_mem[c][b][source] && branch[source][x].allowed;
      wide[y] = wide_mem[c][b][source] + longint'(branch[source][x].bm);
    end

    // Winner, then runner-up, in the order (valid, modulo metric, lower y)
    win = -1;
    wide_win = -1;
    for (int y = 0; y < int'(labels); y++) begin
      if (valid[y]) begin
        if (win < 0 || precedes(metric[y], metric[win])) win = y;
        if (wide_win < 0 || wide[y] < wide[wide_win]) wide_win = y;
        if (win >= 0 && win != y && metric[y] == metric[win]) tie_count++;
      end
    end
    if (win >= 0) begin
      wrap_checks++;
      checks++;
      if (wide_win != win) begin
        fail($sformatf(
             "ctx %0d state %0d: modulo winner %0d, unwrapped winner %0d",
             ctx_id[c],
             d,
             win,
             wide_win
             ));
      end
    end

    lane.sv = (win >= 0);
    if (win < 0) begin
      win = 0;
    end else begin
      model_soft(c, d, win, metric[win], rival);
    end

    lane.y = LabelW'(win);
    begin
      int unsigned source;
      source = pred_of(d, win, n, k);
      lane.p = LabelW'(branch[source][x].p);
      lane.label = LabelW'(branch[source][x].label);
      lane.e = fm_cy_t'(branch[source][x].e);
      lane.ant1_e = fm_cy_t'(branch[source][x].ant1_e);
      lane.metric = MetW'(metric[win]);
      lane.win_pos = (geom[c].g_log >= 3'(k)) ? LabelW'(column_of(source, c)) : LabelW'(win);
      wide_metric = lane.sv ? wide[win] : 0;
      if (wide_metric > wide_peak) wide_peak = wide_metric;
    end
  endtask

  // Issue bus of one cycle with random values in every field the ACS does not use
  function automatic fm_issue_t random_issue();
    fm_issue_t value;
    logic [$bits(fm_issue_t)-1:0] bits;
    for (int unsigned word = 0; word < ($bits(fm_issue_t) + 31) / 32; word++) begin
      for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
        if (word * 32 + bit_index < $bits(fm_issue_t)) begin
          bits[word*32+bit_index] = $urandom % 2;
        end
      end
    end
    value = fm_issue_t'(bits);
    value.valid = 1'b0;
    return value;
  endfunction

  function automatic fm_bm_t [LanesAll-1:0] random_bm();
    fm_bm_t [LanesAll-1:0] value;
    for (int unsigned index = 0; index < LanesAll; index++) begin
      value[index].allowed = $urandom % 2;
      value[index].bm = BmW'($urandom);
      value[index].flip_valid = 3'($urandom);
      value[index].flip_bm = 36'({$urandom, $urandom});
      value[index].flip_label = 12'($urandom);
      value[index].p = LabelW'($urandom);
      value[index].label = LabelW'($urandom);
      value[index].e = fm_cy_t'($urandom);
      value[index].ant1_e = fm_cy_t'($urandom);
    end
    return value;
  endfunction

  // Drive one step of context c, one issue cycle per clock
  task automatic run_step(int unsigned c, fm_step_e step);
    int unsigned n;
    int unsigned k;
    int unsigned states;
    int unsigned labels;
    int unsigned cycles;
    int unsigned group_cycles;
    int unsigned positions;
    int unsigned cols;
    int unsigned known;
    int unsigned true_x;
    int unsigned ring_row;
    int unsigned out_cycles;
    bit whole;
    fm_sel_lane_t lanes[MaxStates];
    fm_sova_lane_t soft_lanes[MaxStates];
    longint wide_new[MaxStates];
    int best;
    longint start_time;
    longint last_select;
    fm_done_t done_record;

    n = shape[c].n;
    k = shape[c].k;
    states = 1 << n;
    labels = 1 << k;
    cols = 1 << geom[c].g_log;
    cycles = 1 << geom[c].cyc_log;
    group_cycles = 1 << geom[c].grp_log;
    positions = (geom[c].r_log > 0) ? 1 : cols;
    whole = geom[c].g_log >= 3'(k);
    out_cycles = 1 << geom[c].out_log;
    ring_row = $urandom % 128;

    // Final step: metric of one survivor
    if (step == StepFinal) begin
      int unsigned state;
      fm_issue_t   value;
      state = (last_best[c] < states && $urandom % 2) ? last_best[c] : $urandom % states;
      while (now < ready_time[c]) @(posedge clk);
      #1;
      value = random_issue();
      value.valid = 1'b1;
      value.ctx = CtxW'(ctx_id[c]);
      value.step = StepFinal;
      value.bank = bank[c];
      for (int unsigned column = 0; column < GMaxAll; column++) value.src[column].valid = 1'b0;
      value.src[column_of(state, c)].valid = 1'b1;
      value.src[column_of(state, c)].state = StateW'(state);
      value.src[column_of(state, c)].row =
          fm_row(StateW'(state), ctx_cfg[c].slot_base, geom[c].g_log);
      issue = value;
      final_expect.push_back('{at: now + StFinal, ctx: ctx_id[c],
                             metric: metric_mem[c][bank[c]][state]});
      @(posedge clk);
      #1;
      issue = random_issue();
      ready_time[c] = now;
      return;
    end

    if (step == StepInit) steps_since_init[c] = 0;
    known  = (step == StepTrain) ? $urandom % (1 << shape[c].m_log) : $urandom % labels;
    true_x = $urandom % labels;
    make_branches(c, step, known, true_x);

    // Expected destinations of the whole step
    for (int unsigned d = 0; d < states; d++) begin
      model_destination(c, d, step, lanes[d], soft_lanes[d], wide_new[d]);
    end
    best = -1;
    for (int unsigned d = 0; d < states; d++) begin
      if (lanes[d].sv && (best < 0 || precedes(lanes[d].metric, lanes[best].metric))) best = d;
    end
    done_record = '0;
    done_record.valid = 1'b1;
    done_record.ctx = CtxW'(ctx_id[c]);
    done_record.step = step;
    done_record.ring_row = RingRowW'(ring_row);
    done_record.best_valid = (best >= 0);
    done_record.best_state = (best >= 0) ? StateW'(best) : '0;
    done_record.best_metric = (best >= 0) ? lanes[best].metric : lanes[0].metric;
    last_best[c] = (best >= 0) ? best : 0;

    // Wait for the context and for room on the select bus
    while (now < ready_time[c] || now + group_cycles - 1 + StSel <= bus_free) @(posedge clk);
    #1;
    start_time = now;

    for (int unsigned cyc = 0; cyc < cycles; cyc++) begin
      fm_issue_t value;
      fm_bm_t [LanesAll-1:0] results;
      int unsigned x_base;
      value = random_issue();
      results = random_bm();
      x_base = (geom[c].r_log > 0) ? (cyc % (1 << geom[c].r_log)) << geom[c].xc_log : 0;
      value.valid = 1'b1;
      value.ctx = CtxW'(ctx_id[c]);
      value.step = step;
      value.step_first = (cyc == 0);
      value.step_last = (cyc == cycles - 1);
      value.grp_first = (cyc % group_cycles == 0);
      value.grp_last = (cyc % group_cycles == group_cycles - 1);
      value.cycle = CycleW'(cyc);
      value.bank = bank[c];
      value.ring_row = RingRowW'(ring_row);
      value.cfg = ctx_cfg[c];
      value.geom = geom[c];
      value.known = LabelW'(known);
      value.x_base = LabelW'(x_base);
      value.init = ctx_init[c];
      for (int unsigned column = 0; column < GMaxAll; column++) value.src[column].valid = 1'b0;
      for (int unsigned pos = 0; pos < positions; pos++) begin
        int unsigned source;
        int unsigned column;
        source = int'(fm_source(ctx_cfg[c], geom[c], CycleW'(cyc), 4'(pos)));
        column = column_of(source, c);
        if (value.src[column].valid) fail($sformatf("two sources in column %0d", column));
        value.src[column].valid = 1'b1;
        value.src[column].state = StateW'(source);
        value.src[column].row   = fm_row(StateW'(source), ctx_cfg[c].slot_base, geom[c].g_log);
        for (int unsigned j = 0; j < (1 << geom[c].xc_log); j++) begin
          branch_t b;
          int unsigned index;
          b = branch[source][x_base+j];
          index = (column << geom[c].xc_log) + j;
          results[index].allowed = b.allowed;
          results[index].bm = BmW'(b.bm);
          results[index].flip_valid = '0;
          for (int unsigned t = 0; t < 3; t++) begin
            int found;
            found = -1;
            for (int unsigned p = 0; p < (1 << geom[c].p_log); p++) begin
              if (b.par_allowed[p] && ((p ^ b.p) >> t) % 2 == 1 &&
                  (found < 0 || b.par_bm[p] < b.par_bm[found])) begin
                found = p;
              end
            end
            if (found >= 0) begin
              results[index].flip_valid[t] = 1'b1;
              results[index].flip_bm[t] = BmW'(b.par_bm[found]);
              results[index].flip_label[t] = LabelW'((b.subset | (found << shape[c].z)) & 4'hf);
            end
          end
          results[index].p = LabelW'(b.p);
          results[index].label = LabelW'(b.label);
          results[index].e = fm_cy_t'(b.e);
          results[index].ant1_e = fm_cy_t'(b.ant1_e);
        end
      end
      issue = value;
      bm_schedule[(now+StBm)%ScheduleDepth] = results;
      bm_scheduled[(now+StBm)%ScheduleDepth] = 1'b1;

      // Select cycles of a finished group
      if (value.grp_last) begin
        for (int unsigned j = 0; j < out_cycles; j++) begin
          sel_expect_t expect_entry;
          sova_expect_t soft_entry;
          fm_sel_t expected;
          expected = '0;
          soft_entry.lane = '0;
          expected.valid = 1'b1;
          expected.ctx = CtxW'(ctx_id[c]);
          expected.step = step;
          expected.step_last = (cyc == cycles - 1) && (j == out_cycles - 1);
          expected.bank = !bank[c];
          expected.ring_row = RingRowW'(ring_row);
          expected.cfg = carried_cfg(ctx_cfg[c]);
          expected.init = carried_init(ctx_init[c]);
          if (whole) begin
            for (int unsigned pos = 0; pos < positions; pos++) begin
              int unsigned source;
              source = int'(fm_source(ctx_cfg[c], geom[c], CycleW'(cyc), 4'(pos)));
              for (int unsigned x = 0; x < labels; x++) begin
                int unsigned d;
                d = ((source << k) | x) & (states - 1);
                expected.lane[column_of(d, c)] = lanes[d];
                soft_entry.lane[column_of(d, c)] = soft_lanes[d];
              end
            end
          end else begin
            int unsigned butterfly;
            butterfly = int'(fm_source(ctx_cfg[c], geom[c], CycleW'(cyc), 4'(0))) &
                ((1 << (n - k)) - 1);
            for (int unsigned i = 0; i < cols; i++) begin
              int unsigned d;
              d = (butterfly << k) | (j * cols + i);
              if (expected.lane[column_of(d, c)].valid) begin
                fail($sformatf("destinations %0d share column %0d", d, column_of(d, c)));
              end
              expected.lane[column_of(d, c)]   = lanes[d];
              soft_entry.lane[column_of(d, c)] = soft_lanes[d];
            end
          end
          expect_entry.at  = now + StSel + j;
          expect_entry.sel = expected;
          sel_expect.push_back(expect_entry);
          soft_entry.at = now + StSova + j;
          soft_entry.checked = shape[c].sova_rule;
          for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
            soft_entry.lane_valid[lane] = expected.lane[lane].valid;
          end
          soft_entry.where = $sformatf("sova ctx %0d step %0d", ctx_id[c], step);
          sova_expect.push_back(soft_entry);
          bus_free = now + StSel + j;
        end
      end
      @(posedge clk);
      #1;
    end
    issue = random_issue();
    last_select = bus_free;
    done_expect.push_back('{at: last_select + DoneLatency, done: done_record});
    ready_time[c] = start_time + cycles - 1 + StWrite + out_cycles;

    // Model write to the other bank
    for (int unsigned d = 0; d < states; d++) begin
      metric_mem[c][!bank[c]][d] = lanes[d].metric;
      sv_mem[c][!bank[c]][d] = lanes[d].sv;
      wide_mem[c][!bank[c]][d] = wide_new[d];
    end
    bank[c] = !bank[c];
    steps_since_init[c]++;
    true_state[c] = ((true_state[c] << k) | true_x) & (states - 1);
  endtask

  // Branch-result driver, StBm cycles after each issue cycle
  always @(posedge clk) begin
    #1;
    if (bm_scheduled[now%ScheduleDepth]) begin
      bm = bm_schedule[now%ScheduleDepth];
      bm_scheduled[now%ScheduleDepth] = 1'b0;
    end else begin
      bm = random_bm();
    end
  end

  // Output monitor
  // Record fields that the select bus carries. The others are read from the issue bus only and
  // leave as zero, and the RLS fields only in a build with RLS.
  function automatic fm_ctx_cfg_t carried_cfg(fm_ctx_cfg_t cfg);
    fm_ctx_cfg_t result;
    result = '0;
    result.m_log = cfg.m_log;
    result.z = cfg.z;
    result.nu = cfg.nu;
    result.l = cfg.l;
    result.est = cfg.est;
    result.mu = cfg.mu;
    result.g1 = cfg.g1;
    result.g2 = cfg.g2;
    result.ff_mode = cfg.ff_mode;
    result.ff_len = cfg.ff_len;
    result.ff_mu = cfg.ff_mu;
    result.from_saved = cfg.from_saved;
    result.sova_win = cfg.sova_win;
    result.slot_base = cfg.slot_base;
    result.ff_base = cfg.ff_base;
    result.llr_shift = cfg.llr_shift;
    result.two_antennas = cfg.two_antennas;
    if (CFG.rls) begin
      result.forget   = cfg.forget;
      result.rls_base = cfg.rls_base;
    end
    return result;
  endfunction

  function automatic fm_init_t carried_init(fm_init_t init);
    fm_init_t result;
    result = '0;
    for (int unsigned tap = 0; tap < int'(CFG.taps); tap++) result.taps[tap] = init.taps[tap];
    result.phase = init.phase;
    result.freq  = init.freq;
    return result;
  endfunction

  function automatic void check_lane(fm_sel_lane_t actual, fm_sel_lane_t expected, string where);
    expect_equal(actual.valid, expected.valid, {where, " valid"});
    if (!expected.valid || !actual.valid) return;
    expect_equal(actual.state, expected.state, {where, " state"});
    expect_equal(actual.row, expected.row, {where, " row"});
    expect_equal(actual.win_pos, expected.win_pos, {where, " win_pos"});
    expect_equal(actual.y, expected.y, {where, " y"});
    expect_equal(actual.p, expected.p, {where, " p"});
    expect_equal(actual.label, expected.label, {where, " label"});
    expect_equal(actual.e, expected.e, {where, " e"});
    expect_equal(actual.ant1_e, expected.ant1_e, {where, " ant1_e"});
    expect_equal(actual.metric, expected.metric, {where, " metric"});
    expect_equal(actual.sv, expected.sv, {where, " sv"});
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      checks++;
      if (sel.valid || done.valid || final_valid || sova.valid) fail("output valid in reset");
    end else begin
      // Select bus
      if (sel_expect.size() > 0 && sel_expect[0].at < now) begin
        fail($sformatf("select cycle expected at %0d missing", sel_expect[0].at));
        void'(sel_expect.pop_front());
      end
      if (sel_expect.size() > 0 && sel_expect[0].at == now) begin
        sel_expect_t entry;
        string where;
        entry = sel_expect.pop_front();
        select_count++;
        where = $sformatf("sel ctx %0d step %0d", entry.sel.ctx, entry.sel.step);
        expect_equal(sel.valid, 1, {where, " valid"});
        expect_equal(sel.ctx, entry.sel.ctx, {where, " ctx"});
        expect_equal(sel.step, entry.sel.step, {where, " step"});
        expect_equal(sel.step_last, entry.sel.step_last, {where, " step_last"});
        expect_equal(sel.bank, entry.sel.bank, {where, " bank"});
        expect_equal(sel.ring_row, entry.sel.ring_row, {where, " ring_row"});
        checks++;
        if (sel.cfg != entry.sel.cfg || sel.init != entry.sel.init) fail({where, " cfg or init"});
        for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
          check_lane(sel.lane[lane], entry.sel.lane[lane], $sformatf("%s lane %0d", where, lane));
        end
      end else begin
        checks++;
        if (sel.valid) fail("unexpected select cycle");
      end

      // SOVA competitors
      if (sova_expect.size() > 0 && sova_expect[0].at < now) begin
        fail($sformatf("SOVA cycle expected at %0d missing", sova_expect[0].at));
        void'(sova_expect.pop_front());
      end
      if (sova_expect.size() > 0 && sova_expect[0].at == now) begin
        sova_expect_t entry;
        entry = sova_expect.pop_front();
        sova_count++;
        expect_equal(sova.valid, 1, {entry.where, " valid"});
        if (!entry.checked) sova_skipped++;
        for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
          if (!entry.checked || !entry.lane_valid[lane]) continue;
          for (int unsigned b = 0; b < 4; b++) begin
            string where;
            where = $sformatf("%s lane %0d bit %0d", entry.where, lane, b);
            expect_equal(sova.lane[lane].d[b], entry.lane[lane].d[b], {where, " d"});
            if (entry.lane[lane].d[b] < 31) begin
              soft_checks++;
              expect_equal(sova.lane[lane].pos[b], entry.lane[lane].pos[b], {where, " pos"});
              expect_equal(sova.lane[lane].label[b], entry.lane[lane].label[b], {where, " label"});
            end
          end
        end
      end else begin
        checks++;
        if (sova.valid) fail("unexpected SOVA cycle");
      end

      // End of step
      if (done_expect.size() > 0 && done_expect[0].at < now) begin
        fail($sformatf("done expected at %0d missing", done_expect[0].at));
        void'(done_expect.pop_front());
      end
      if (done_expect.size() > 0 && done_expect[0].at == now) begin
        done_expect_t entry;
        string where;
        entry = done_expect.pop_front();
        done_count++;
        where = $sformatf("done ctx %0d", entry.done.ctx);
        expect_equal(done.valid, 1, {where, " valid"});
        expect_equal(done.ctx, entry.done.ctx, {where, " ctx"});
        expect_equal(done.step, entry.done.step, {where, " step"});
        expect_equal(done.ring_row, entry.done.ring_row, {where, " ring_row"});
        expect_equal(done.best_valid, entry.done.best_valid, {where, " best_valid"});
        expect_equal(done.best_state, entry.done.best_state, {where, " best_state"});
        expect_equal(done.best_metric, entry.done.best_metric, {where, " best_metric"});
      end else begin
        checks++;
        if (done.valid) fail("unexpected done record");
      end

      // Final metric
      if (final_expect.size() > 0 && final_expect[0].at == now) begin
        final_expect_t entry;
        entry = final_expect.pop_front();
        final_count++;
        expect_equal(final_valid, 1, "final valid");
        expect_equal(final_ctx, entry.ctx, "final ctx");
        expect_equal(final_metric, entry.metric, "final metric");
      end else begin
        checks++;
        if (final_valid) fail("unexpected final output");
      end
    end
  end

  // Test set per build
  task automatic add_context(int unsigned m_log, int unsigned n, int unsigned k, int unsigned z,
                             int unsigned nu, bit r1);
    int unsigned c;
    c = context_count++;
    shape[c] = '{
        m_log: m_log,
        n: n,
        k: k,
        z: z,
        nu: nu,
        r1: r1,
        sova_rule: z >= k && m_log - z <= 3
    };
  endtask

  task automatic setup_contexts();
    int unsigned next_row;
    int unsigned id_used  [64];
    id_used  = '{default: 0};
    next_row = $urandom % 4;
    for (int unsigned c = 0; c < context_count; c++) begin
      fm_ctx_cfg_t value;
      for (int unsigned word = 0; word < $bits(fm_ctx_cfg_t); word++) value[word] = $urandom % 2;
      value.m_log = 3'(shape[c].m_log);
      value.n = 4'(shape[c].n);
      value.k = 3'(shape[c].k);
      value.z = 3'(shape[c].z);
      value.nu = 4'(shape[c].nu);
      // Only records that the build check accepts, since the geometry follows the modes
      if (value.ff_mode == FfSurvivor && shape[c].n > 4 || value.ff_mode == 2'd3) begin
        value.ff_mode = FfBypass;
      end
      if (value.est == EstRls && (!CFG.rls || shape[c].n > 6) || value.est == 2'd3) begin
        value.est = EstLms;
      end
      geom[c] = fm_geometry(value, LanesLog, ColumnLog);
      value.slot_base = RowW'(next_row);
      next_row += (1 << shape[c].n) >> geom[c].g_log;
      ctx_cfg[c] = value;
      do ctx_id[c] = $urandom % int'(CFG.contexts); while (id_used[ctx_id[c]]);
      id_used[ctx_id[c]] = 1;
      for (int unsigned word = 0; word < $bits(fm_init_t); word++) ctx_init[c][word] = $urandom % 2;
      for (int unsigned entry = 0; entry < TableAll; entry++) begin
        table_entry[c][entry] = LabelW'($urandom % (1 << shape[c].z));
      end
      bank[c] = $urandom % 2;
      ready_time[c] = 0;
      true_state[c] = 0;
      last_best[c] = 0;
      steps_since_init[c] = 0;
      script[c].delete();
      $display("ctx %0d: M=%0d n=%0d k=%0d z=%0d nu=%0d G=%0d r=%0d cycles=%0d group=%0d out=%0d",
               ctx_id[c], 1 << shape[c].m_log, shape[c].n, shape[c].k, shape[c].z, shape[c].nu,
               1 << geom[c].g_log, geom[c].r_log, 1 << geom[c].cyc_log, 1 << geom[c].grp_log,
               1 << geom[c].out_log);
    end
    if (next_row > int'(CFG.slots) / Columns) $fatal(1, "slot pool overflow in the testbench");
  endtask

  // A burst: INIT, preamble, data, tail, FINAL
  task automatic plan_burst(int unsigned c);
    int unsigned data_steps;
    ctx_cfg[c].blind = $urandom % 3 == 0;
    ctx_cfg[c].llr_shift = 3'($urandom);
    ctx_cfg[c].two_antennas = 1'($urandom);
    ctx_cfg[c].init_state = StateW'($urandom % (1 << shape[c].n));
    true_state[c] = ctx_cfg[c].init_state;
    script[c].push_back(StepInit);
    if (shape[c].r1) begin
      ctx_cfg[c].blind = 1'b0;
      data_steps = (shape[c].n >= 8) ? 150 : 160;
      repeat (data_steps) script[c].push_back(StepData);
    end else begin
      repeat ($urandom % 4) script[c].push_back(StepTrain);
      data_steps = rand_range(3, 12);
      repeat (data_steps) script[c].push_back(StepData);
      repeat ($urandom % 4) script[c].push_back(StepTail);
    end
    script[c].push_back(StepFinal);
  endtask

  task automatic run_traffic(int unsigned bursts);
    int unsigned remaining[MaxContexts];
    int unsigned busy;
    for (int unsigned c = 0; c < context_count; c++) remaining[c] = bursts;
    busy = 1;
    while (busy) begin
      int unsigned choice;
      int unsigned tries;
      busy = 0;
      for (int unsigned c = 0; c < context_count; c++) begin
        if (script[c].size() == 0 && remaining[c] > 0) begin
          plan_burst(c);
          remaining[c]--;
        end
        if (script[c].size() > 0) busy = 1;
      end
      if (!busy) break;
      // Prefer a context that is ready now
      choice = $urandom % context_count;
      tries  = 0;
      while ((script[choice].size() == 0 || ready_time[choice] > now) && tries < 4 * context_count)
      begin
        choice = $urandom % context_count;
        tries++;
      end
      if (script[choice].size() == 0) continue;
      if ($urandom % 8 == 0) repeat ($urandom % 5) @(posedge clk);
      run_step(choice, script[choice].pop_front());
    end
  endtask

  task automatic drain_expectations();
    while (sel_expect.size() > 0 || done_expect.size() > 0 || final_expect.size() > 0 ||
           sova_expect.size() > 0) begin
      @(posedge clk);
    end
    repeat (30) @(posedge clk);
  endtask

  // Watchdog
  initial begin
    wait (now > Watchdog);
    $display("FAIL watchdog after %0d cycles", now);
    $finish;
  end

  initial begin
    now = 0;
    checks = 0;
    failures = 0;
    wrap_checks = 0;
    tie_count = 0;
    select_count = 0;
    done_count = 0;
    final_count = 0;
    wide_peak = 0;
    sova_count = 0;
    soft_checks = 0;
    rival_ties = 0;
    parallel_rivals = 0;
    flip_rivals = 0;
    split_rivals = 0;
    sova_skipped = 0;
    bus_free = 0;
    context_count = 0;
    bm_scheduled = '{default: 0};
    issue = random_issue();
    bm = random_bm();

    // Reset with an edge, so flops that start at random values are cleared before the clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;

`ifdef FM_ACS_TB_SMALL
    add_context(2, 4, 2, 2, 0, 0);  // 16-state QPSK, G = 1
    add_context(3, 2, 1, 2, 2, 0);  // 4-state TCM 8-PSK, P = 2
    add_context(3, 3, 3, 3, 0, 0);  // 8-state 8-PSK, one survivor over two cycles
    add_context(1, 4, 1, 1, 0, 1);  // 16-state BPSK, largest D, maximum metrics
    add_context(3, 4, 1, 1, 0, 0);  // 16-state 8-PSK, P = 4, one survivor over two cycles
`else
    add_context(2, 6, 2, 2, 0, 0);  // 64-state QPSK, two butterflies per cycle
    add_context(3, 2, 1, 2, 2, 0);  // 4-state TCM 8-PSK, P = 2
    add_context(4, 8, 4, 4, 0, 0);  // 256-state 16-QAM, G < U
    add_context(3, 3, 3, 3, 0, 0);  // 8-state 8-PSK, G = 4 < U
    add_context(4, 2, 2, 0, 1, 0);  // coded 16-QAM with P = 16, one survivor over two cycles
    add_context(1, 8, 1, 1, 0, 1);  // 256-state BPSK, largest D, maximum metrics
    add_context(4, 4, 1, 1, 0, 0);  // 16-state 16-QAM, P = 8
    add_context(4, 3, 1, 2, 2, 0);  // 8-state TCM 16-QAM, P = 4
`endif
    setup_contexts();

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    // Random traffic over every context
    run_traffic(2);
    drain_expectations();
    $display("phase 1 done at cycle %0d: %0d checks, %0d failures", now, checks, failures);

    // Reset in mid-traffic, then new bursts from INIT
    fork
      run_traffic(1);
      begin
        repeat (300) @(posedge clk);
        #2;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    sel_expect.delete();
    sova_expect.delete();
    done_expect.delete();
    final_expect.delete();
    bm_scheduled = '{default: 0};
    issue = random_issue();
    for (int unsigned c = 0; c < context_count; c++) begin
      script[c].delete();
      ready_time[c] = 0;
    end
    bus_free = 0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    run_traffic(1);
    drain_expectations();

    $display("%0d select cycles, %0d done records, %0d final metrics, largest metric %0d",
             select_count, done_count, final_count, wide_peak);
    $display("%0d checks, %0d unwrapped-winner checks, %0d metric ties, %0d failures", checks,
             wrap_checks, tie_count, failures);
    $display("%0d SOVA cycles (%0d of a context outside the SOVA rule), %0d soft competitors",
             sova_count, sova_skipped, soft_checks);
    $display("competitors: %0d tied, %0d parallel, %0d flipped, %0d over several cycles",
             rival_ties, parallel_rivals, flip_rivals, split_rivals);
    if (failures == 0 && checks > 0 && wrap_checks > 0 && done_count > 0 && final_count > 0 &&
        wide_peak >= MetMod && soft_checks > 0 && rival_ties > 0 && parallel_rivals > 0 &&
        flip_rivals > 0 && split_rivals > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL: %0d failures", failures);
    end
    $finish;
  end

endmodule
