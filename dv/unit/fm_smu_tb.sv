// Tails, decision ring, soft output and traceback of fm_smu against a trellis model with random
// winners, reliabilities and terminal windows
module fm_smu_tb;
  import fm_pkg::*;

`ifdef FM_SMALL
  localparam fm_cfg_t Build = FM_CFG_SMALL;
  localparam string BuildName = "small";
`else
  localparam fm_cfg_t Build = FM_CFG_LARGE;
  localparam string BuildName = "large";
`endif

  localparam int unsigned LanesLog = $clog2(int'(Build.lanes));
  localparam int unsigned GmaxLog = $clog2(int'(Build.g_max));
  localparam int unsigned Cols = int'(Build.g_max);
  localparam int unsigned TailBits = (int'(Build.taps) - 1) * LabelW;
  localparam int unsigned MaxContexts = 8;
  localparam int unsigned MaxStates = 1 << StateW;
  localparam int unsigned RingRows = 1 << RingRowW;
  localparam int unsigned Watchdog = 600000;
  localparam int unsigned ReportLimit = 40;
  localparam int unsigned Bursts = 2;
  localparam int unsigned StepsPerBurst = 150;
  localparam int unsigned MaxSkip = 64;
  localparam int unsigned MaxBack = 20;
  localparam int unsigned RateJobs = 16;
  localparam int unsigned RateSkip = 64;
  localparam int unsigned Walkers = 4;
  localparam int unsigned DirectedStall = 200;
  localparam int unsigned DirectedSpan = 500;
  localparam int unsigned CollisionSweep = 32;
  localparam int unsigned RelLag = StRel - StSel;
  // Four walkers at two cycles per step plus start and parity wait per job. The walkers finish
  // their last jobs together, so the output of their last blocks drains after them.
  localparam int unsigned RateBound =
      RateJobs * (2 * (RateSkip + BlockLen) + 5) / Walkers + Walkers * BlockLen + 40;
  // Full blocks of one context, each followed by one-symbol jobs of three others. Blocks leave
  // in job order, so the short jobs keep their buffers until the full block ahead of them has
  // left, and with eight buffers a full block starts only once the one two rounds ahead has
  // been sent. Two rounds then take one walk, the output of one round and a few cycles to hand
  // the buffers back and start.
  localparam int unsigned MixRounds = 16;
  localparam int unsigned MixShort = 3;
  localparam int unsigned MixSymbols = MixRounds * (BlockLen + MixShort);
  localparam int unsigned MixHandover = 8;
  localparam int unsigned MixPeriod =
      2 * (RateSkip + BlockLen) + 5 + BlockLen + MixShort + MixHandover;
  localparam int unsigned MixBound = MixRounds / 2 * MixPeriod + Walkers * BlockLen + 40;

  logic clk;
  logic rst_n;
  fm_issue_t issue;
  fm_tail_t [GMaxAll-1:0] tail;
  fm_sel_t sel;
  fm_rel_t rel;
  fm_sova_final_t sova_final;
  logic tb_valid;
  logic tb_ready;
  fm_tb_req_t tb_req;
  logic tb_done_valid;
  logic [CtxW-1:0] tb_done_ctx;
  logic sym_valid;
  logic sym_ready;
  fm_sym_t sym;

  fm_smu #(
      .CFG(Build)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .tail         (tail),
      .sel          (sel),
      .rel          (rel),
      .sova_final   (sova_final),
      .tb_valid     (tb_valid),
      .tb_ready     (tb_ready),
      .tb_req       (tb_req),
      .tb_done_valid(tb_done_valid),
      .tb_done_ctx  (tb_done_ctx),
      .sym_valid    (sym_valid),
      .sym_ready    (sym_ready),
      .sym          (sym)
  );

  // A reset edge at time 1 clears every flop before the first clock edge.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Bookkeeping

  int unsigned checks;
  int unsigned failures;

  function automatic void fail(string what);
    failures++;
    if (failures <= ReportLimit) begin
      $display("FAIL %s", what);
    end
  endfunction

  // Trellis model: tails per state and decisions per ring row and state

  longint tail_model[MaxContexts][MaxStates];
  int ring_y_model[MaxContexts][RingRows][MaxStates];
  int ring_label_model[MaxContexts][RingRows][MaxStates];
  // Reliabilities stored with each decision, and the terminal window of each context
  int ring_rel_model[MaxContexts][RingRows][MaxStates][LabelW];
  int term_model[MaxContexts][SovaAges][LabelW];

  typedef struct {
    fm_ctx_cfg_t cfg;
    fm_geom_t    geom;
    int          ctx;
    int          n;
    int          k;
    int          states;
    int          labels;
    int          symbols;
    int          cycles;
    int          group_cycles;
    int          out_cycles;
    int          bank;
    int          next_time;
    int          steps_done;
    int          bursts_done;
    int          probes_left;
    int          decisions;     // decision steps so far, sets the ring row
    int          burst_first;   // first decision step of the current burst
    int          win;           // soft-output window W, 0 for hard LLRs
    int          depth;         // block rule d = max(tb_depth, W - 1)
    int          term_time;     // first cycle at which the terminal window has landed
    bit          term_fresh;    // window written since the last job with the end marker
  } context_t;

  context_t contexts[$];

  // Traceback jobs and their expected output
  typedef struct packed {
    logic                 marker;
    logic [CtxW-1:0]      ctx;
    logic [LabelW-1:0]    label;
    logic [3:0][LlrW-1:0] llr;
  } beat_t;

  typedef struct {
    fm_tb_req_t req;
    int         not_before;
    int         lowest_step;
    int         beats;
    int         id;
    bit         reads_term;
  } job_t;

  job_t        jobs_waiting     [$];  // not yet handed to the unit
  job_t        jobs_open        [$];  // handed over, done not yet seen
  beat_t       beats_expected   [$];
  int          beat_job         [$];
  int          beats_left       [int];  // per job id
  int          job_ids;

  // Coverage of the job shapes
  int unsigned jobs_empty;
  int unsigned jobs_marker_only;
  int unsigned jobs_full_block;
  int unsigned jobs_no_skip;
  int unsigned markers_seen;
  int unsigned stalls_seen;
  int unsigned parity_waits;
  int unsigned walkers_together;
  int unsigned symbols_hard;
  int unsigned symbols_ring_rel;
  int unsigned symbols_term_rel;
  int unsigned jobs_depth_rule;
  int unsigned jobs_mixed;
  int unsigned windows_written;
  int unsigned llr_zero_seen;

  // Schedule by cycle
  typedef struct packed {
    logic [GMaxAll-1:0] mask;
    fm_tail_t [GMaxAll-1:0] tail;
  } tail_expect_t;

  fm_issue_t issue_at[int];
  fm_sel_t sel_at[int];
  fm_rel_t rel_at[int];
  fm_sova_final_t final_at[int];
  tail_expect_t tail_at[int];

  function automatic fm_issue_t idle_issue();
    logic [$bits(fm_issue_t)-1:0] bits;
    fm_issue_t value;
    for (int i = 0; i < $bits(fm_issue_t); i++) bits[i] = 1'($urandom);
    value = bits;
    value.valid = 1'b0;
    for (int c = 0; c < GMaxAll; c++) value.src[c].valid = 1'b0;
    return value;
  endfunction

  function automatic fm_sel_t idle_sel();
    logic [$bits(fm_sel_t)-1:0] bits;
    fm_sel_t value;
    for (int i = 0; i < $bits(fm_sel_t); i++) bits[i] = 1'($urandom);
    value = bits;
    value.valid = 1'b0;
    for (int c = 0; c < GMaxAll; c++) value.lane[c].valid = 1'b0;
    return value;
  endfunction

  function automatic fm_rel_t idle_rel();
    logic [$bits(fm_rel_t)-1:0] bits;
    fm_rel_t value;
    for (int i = 0; i < $bits(fm_rel_t); i++) bits[i] = 1'($urandom);
    value = bits;
    value.valid = 1'b0;
    return value;
  endfunction

  function automatic fm_sova_final_t idle_final();
    logic [$bits(fm_sova_final_t)-1:0] bits;
    fm_sova_final_t value;
    for (int i = 0; i < $bits(fm_sova_final_t); i++) bits[i] = 1'($urandom);
    value = bits;
    value.valid = 1'b0;
    return value;
  endfunction

  // A terminal window for a context, landing at cycle at
  function automatic void schedule_window(inout context_t cx, input int at);
    fm_sova_final_t window;
    window = idle_final();
    window.valid = 1'b1;
    window.ctx = CtxW'(cx.ctx);
    for (int a = 0; a < SovaAges; a++) begin
      for (int b = 0; b < LabelW; b++) begin
        term_model[cx.ctx][a][b] = int'(window.rel[a][b]);
      end
    end
    final_at[at]  = window;
    cx.term_time  = at + 1;
    cx.term_fresh = 1;
    windows_written++;
  endfunction

  function automatic bit term_in_use(context_t cx);
    foreach (jobs_waiting[i])
    if (int'(jobs_waiting[i].req.ctx) == cx.ctx && jobs_waiting[i].reads_term) return 1;
    foreach (jobs_open[i])
    if (int'(jobs_open[i].req.ctx) == cx.ctx && jobs_open[i].reads_term) return 1;
    return 0;
  endfunction

  // The next burst's FINAL comes after the last job of the burst before it has been handed over
  function automatic bit last_waiting(context_t cx);
    foreach (jobs_waiting[i])
    if (int'(jobs_waiting[i].req.ctx) == cx.ctx && jobs_waiting[i].req.last) return 1;
    return 0;
  endfunction

  function automatic fm_tb_req_t random_req();
    logic [$bits(fm_tb_req_t)-1:0] bits;
    for (int i = 0; i < $bits(fm_tb_req_t); i++) bits[i] = 1'($urandom);
    return bits;
  endfunction

  function automatic int column_of(context_t cx, int state);
    return int'(fm_column(StateW'(state), 4'(cx.n), 3'(cx.k), cx.geom.g_log));
  endfunction

  function automatic int row_of(context_t cx, int state);
    return int'(fm_row(StateW'(state), cx.cfg.slot_base, cx.geom.g_log));
  endfunction

  // Walk the model ring back from a start state. The entry of step j holds the final
  // reliabilities of symbol j - W + 1, and a symbol whose window reaches past the first step
  // walked takes them from the context's terminal window at age e - i.
  function automatic void expect_job(context_t cx, inout job_t job);
    int state;
    int row;
    int y;
    int skip;
    int count;
    int total;
    int index;
    int labels[BlockLen];
    int rels[BlockLen][LabelW];
    int from_ring;
    int from_term;
    beat_t beat;
    skip  = int'(job.req.skip);
    count = int'(job.req.count);
    total = skip + count;
    state = int'(job.req.start_state);
    for (int i = 0; i < total; i++) begin
      row = (int'(job.req.start_row) - i + RingRows) % RingRows;
      y   = ring_y_model[cx.ctx][row][state];
      if (i >= skip) labels[total-1-i] = ring_label_model[cx.ctx][row][state];
      index = total - cx.win - i;
      if (cx.win > 0 && index >= 0 && index < count) begin
        for (int b = 0; b < LabelW; b++) rels[index][b] = ring_rel_model[cx.ctx][row][state][b];
      end
      state = ((state >> cx.k) | (y << (cx.n - cx.k))) % cx.states;
    end
    job.beats = 0;
    job.reads_term = 0;
    from_ring = 0;
    from_term = 0;
    for (int i = 0; i < count; i++) begin
      beat = '0;
      beat.ctx = CtxW'(cx.ctx);
      beat.label = LabelW'(labels[i]);
      if (cx.win > 0 && i + cx.win > total) begin
        for (int b = 0; b < LabelW; b++) rels[i][b] = term_model[cx.ctx][total-1-i][b];
        job.reads_term = 1;
        from_term++;
      end else if (cx.win > 0) begin
        from_ring++;
      end
      for (int b = 0; b < int'(cx.cfg.m_log); b++) begin
        if (cx.win == 0) beat.llr[b] = labels[i][b] ? -6'sd31 : 6'sd31;
        else beat.llr[b] = labels[i][b] ? -LlrW'(rels[i][b]) : LlrW'(rels[i][b]);
      end
      beats_expected.push_back(beat);
      beat_job.push_back(job.id);
      job.beats++;
    end
    if (cx.win == 0) symbols_hard += count;
    symbols_ring_rel += from_ring;
    symbols_term_rel += from_term;
    if (from_ring > 0 && from_term > 0) jobs_mixed++;
    if (job.req.last) begin
      beat = '0;
      beat.marker = 1'b1;
      beat.ctx = CtxW'(cx.ctx);
      beats_expected.push_back(beat);
      beat_job.push_back(job.id);
      job.beats++;
    end
    beats_left[job.id] = job.beats;
  endfunction

  // A traceback job over the last decision steps of the burst
  function automatic void make_job(inout context_t cx, input int last_sel);
    job_t job;
    int   newest;
    int   avail;
    int   count;
    int   skip;
    newest = cx.decisions - 1 - $urandom_range(MaxBack);
    if (newest < cx.burst_first) newest = cx.decisions - 1;
    avail = newest - cx.burst_first + 1;
    case ($urandom_range(
        9
    ))
      0: count = 0;
      1: count = BlockLen;
      default: count = $urandom_range(BlockLen);
    endcase
    if (count > avail) count = avail;
    skip = $urandom_range(MaxSkip);
    if ($urandom_range(4) == 0) skip = 0;
    if ($urandom_range(2) == 0) skip = cx.depth;
    if (skip > avail - count) skip = avail - count;
    // Blocks reading the window come after the FINAL of their burst, whose last job ends it
    if (!cx.term_fresh && count > 0 && cx.win > skip + 1) count = 0;
    job.req = random_req();
    job.req.ctx = CtxW'(cx.ctx);
    job.req.n = 4'(cx.n);
    job.req.k = 3'(cx.k);
    job.req.g_log = cx.geom.g_log;
    job.req.m_log = cx.cfg.m_log;
    job.req.slot_base = cx.cfg.slot_base;
    job.req.start_row = RingRowW'(newest % RingRows);
    job.req.start_state = StateW'($urandom_range(cx.states - 1));
    job.req.skip = 7'(skip);
    job.req.count = 6'(count);
    job.req.last = $urandom_range(3) == 0;
    job.req.sova_win = 7'(cx.win);
    job.not_before = last_sel + 3;
    job.lowest_step = newest - skip - count + 1;
    job.id = job_ids++;
    if (count == 0 && !job.req.last) jobs_empty++;
    if (count == 0 && job.req.last) jobs_marker_only++;
    if (count == BlockLen) jobs_full_block++;
    if (skip == 0 && count > 0) jobs_no_skip++;
    expect_job(cx, job);
    // A block started d steps after its last symbol has every window whole
    if (skip == cx.depth && count > 0 && cx.win > 0) begin
      jobs_depth_rule++;
      checks++;
      if (job.reads_term) fail($sformatf("job %0d: depth %0d leaves a window cut", job.id, skip));
    end
    if (job.reads_term && job.not_before < cx.term_time) job.not_before = cx.term_time;
    if (job.req.last) cx.term_fresh = 0;
    jobs_waiting.push_back(job);
  endfunction

  // A block of the context's newest steps that takes all its reliabilities from the window
  function automatic int make_term_job(inout context_t cx, input int not_before);
    job_t job;
    int   skip;
    skip = $urandom_range(8);
    job.req = random_req();
    job.req.ctx = CtxW'(cx.ctx);
    job.req.n = 4'(cx.n);
    job.req.k = 3'(cx.k);
    job.req.g_log = cx.geom.g_log;
    job.req.m_log = cx.cfg.m_log;
    job.req.slot_base = cx.cfg.slot_base;
    job.req.start_row = RingRowW'((cx.decisions - 1) % RingRows);
    job.req.start_state = StateW'($urandom_range(cx.states - 1));
    job.req.skip = 7'(skip);
    job.req.count = 6'(BlockLen);
    job.req.last = 1'b1;
    job.req.sova_win = 7'(cx.win);
    job.not_before = (not_before > cx.term_time) ? not_before : cx.term_time;
    job.lowest_step = cx.decisions - skip - BlockLen;
    job.id = job_ids++;
    expect_job(cx, job);
    checks++;
    if (!job.reads_term || !cx.term_fresh) fail("testbench: directed block without its window");
    cx.term_fresh = 0;
    jobs_waiting.push_back(job);
    return job.id;
  endfunction

  // Next cycle from at without a window capture
  function automatic int free_final_cycle(int at);
    while (final_at.exists(at)) at++;
    return at;
  endfunction

  // Issue cycles and select cycles of one step, with its expected outputs
  function automatic int schedule_step(inout context_t cx, input int t0, input fm_step_e step,
                                       inout int last_sel);
    fm_issue_t base;
    fm_issue_t one;
    fm_sel_t sel_one;
    fm_rel_t rel_one;
    longint tail_next[MaxStates];
    bit group_src[MaxStates];
    bit decide;
    int cycles;
    int state;
    int col;
    int last_issue;
    int positions;
    int ring_row;
    longint tail_mask;
    tail_mask = (64'd1 << TailBits) - 1;
    decide = step == StepTrain || step == StepData || step == StepTail;
    ring_row = decide ? cx.decisions % RingRows : $urandom_range(RingRows - 1);
    base = idle_issue();
    base.valid = 1'b1;
    base.ctx = CtxW'(cx.ctx);
    base.step = step;
    base.bank = 1'(cx.bank);
    base.ring_row = RingRowW'(ring_row);
    base.cfg = cx.cfg;
    base.geom = cx.geom;
    base.x_base = '0;
    cycles = (step == StepFinal) ? 1 : cx.cycles;
    positions = (cx.geom.r_log != 0) ? 1 : (1 << cx.geom.g_log);

    if (step == StepFinal) begin
      state = $urandom_range(cx.states - 1);
      one = base;
      one.step_first = 1'b1;
      one.step_last = 1'b1;
      one.grp_first = 1'b1;
      one.grp_last = 1'b1;
      one.cycle = '0;
      col = column_of(cx, state);
      one.src[col].valid = 1'b1;
      one.src[col].state = StateW'(state);
      one.src[col].row = RowW'(row_of(cx, state));
      issue_at[t0] = one;
      tail_at[t0+2] = '0;
      tail_at[t0+2].mask[col] = 1'b1;
      tail_at[t0+2].tail[col] = TailW'(tail_model[cx.ctx][state]);
      // A new terminal window only once no block reads the last one
      if (!term_in_use(cx) && !last_waiting(cx) && !final_at.exists(t0 + StFinal))
        schedule_window(cx, t0 + StFinal);
      cx.next_time = t0 + 1;
      return 1;
    end

    for (int cyc = 0; cyc < cycles; cyc++) begin
      one = base;
      one.cycle = CycleW'(cyc);
      one.step_first = cyc == 0;
      one.step_last = cyc == cycles - 1;
      one.grp_first = cyc % cx.group_cycles == 0;
      one.grp_last = cyc % cx.group_cycles == cx.group_cycles - 1;
      if (step != StepInit) tail_at[t0+cyc+2] = '0;
      for (int pos = 0; pos < positions; pos++) begin
        state = int'(fm_source(cx.cfg, cx.geom, CycleW'(cyc), 4'(pos)));
        col = column_of(cx, state);
        one.src[col].valid = 1'b1;
        one.src[col].state = StateW'(state);
        one.src[col].row = RowW'(row_of(cx, state));
        if (step != StepInit) begin
          tail_at[t0+cyc+2].mask[col] = 1'b1;
          tail_at[t0+cyc+2].tail[col] = TailW'(tail_model[cx.ctx][state]);
        end
      end
      issue_at[t0+cyc] = one;
    end

    // Destinations per butterfly group
    for (int group = 0; group < cycles / cx.group_cycles; group++) begin
      group_src = '{default: 0};
      for (int cyc = group * cx.group_cycles; cyc < (group + 1) * cx.group_cycles; cyc++) begin
        for (int pos = 0; pos < positions; pos++) begin
          group_src[int'(fm_source(cx.cfg, cx.geom, CycleW'(cyc), 4'(pos)))] = 1;
        end
      end
      last_issue = t0 + (group + 1) * cx.group_cycles - 1;
      for (int j = 0; j < cx.out_cycles; j++) begin
        sel_one = idle_sel();
        rel_one = idle_rel();
        rel_one.valid = 1'b1;
        sel_one.valid = 1'b1;
        sel_one.ctx = CtxW'(cx.ctx);
        sel_one.step = step;
        sel_one.step_last = (group == cycles / cx.group_cycles - 1) && (j == cx.out_cycles - 1);
        sel_one.bank = 1'(1 - cx.bank);
        sel_one.ring_row = RingRowW'(ring_row);
        sel_one.cfg = cx.cfg;
        for (int s = 0; s < cx.states; s++) begin
          if (group_src[s]) begin
            for (int x = 0; x < cx.labels; x++) begin
              int dest;
              int y;
              int pred;
              int label;
              dest = ((s << cx.k) | x) % cx.states;
              // Each destination once, from its digit-0 predecessor's pass
              if (int'(fm_pred(StateW'(dest), 4'(cx.n), 3'(cx.k), '0)) != s) continue;
              if (cx.geom.g_log < 3'(cx.k) && (x >> cx.geom.g_log) != j) continue;
              col = column_of(cx, dest);
              y = $urandom_range(cx.labels - 1);
              pred = int'(fm_pred(StateW'(dest), 4'(cx.n), 3'(cx.k), LabelW'(y)));
              label = $urandom_range(cx.symbols - 1);
              sel_one.lane[col].valid = 1'b1;
              sel_one.lane[col].state = StateW'(dest);
              sel_one.lane[col].row = RowW'(row_of(cx, dest));
              sel_one.lane[col].y = LabelW'(y);
              sel_one.lane[col].label = LabelW'(label);
              sel_one.lane[col].sv = 1'b1;
              if (step == StepInit) begin
                sel_one.lane[col].win_pos = LabelW'($urandom);
                tail_next[dest] = 0;
              end else begin
                sel_one.lane[col].win_pos = (cx.geom.g_log >= 3'(cx.k)) ?
                    LabelW'(column_of(cx, pred)) : LabelW'(y);
                tail_next[dest] = ((tail_model[cx.ctx][pred] << LabelW) | longint'(label)) &
                    tail_mask;
              end
              if (decide) begin
                ring_y_model[cx.ctx][ring_row][dest] = y;
                ring_label_model[cx.ctx][ring_row][dest] = label;
                for (int b = 0; b < LabelW; b++) begin
                  ring_rel_model[cx.ctx][ring_row][dest][b] = int'(rel_one.rel[col][b]);
                end
              end
            end
          end
        end
        if (sel_at.exists(last_issue + StSel + j)) fail("testbench: two select cycles collide");
        sel_at[last_issue+StSel+j] = sel_one;
        rel_at[last_issue+StRel+j] = rel_one;
        last_sel = last_issue + StSel + j;
      end
    end

    for (int s = 0; s < cx.states; s++) begin
      tail_model[cx.ctx][s] = tail_next[s];
    end
    cx.bank = 1 - cx.bank;
    cx.next_time = t0 + cycles - 1 + StWrite + cx.out_cycles;
    if (step == StepInit) cx.burst_first = cx.decisions;
    if (decide) cx.decisions++;
    return cycles;
  endfunction

  function automatic void add_context(int n, int k, int m_log, int z, int nu, int slot_base,
                                      int win);
    context_t cx;
    int tb_depth;
    cx.cfg = '0;
    cx.cfg.m_log = 3'(m_log);
    cx.cfg.n = 4'(n);
    cx.cfg.k = 3'(k);
    cx.cfg.z = 3'(z);
    cx.cfg.nu = 4'(nu);
    cx.cfg.l = 3'd1;
    cx.cfg.slot_base = RowW'(slot_base);
    tb_depth = $urandom_range(1, 40);
    cx.cfg.tb_depth = 7'(tb_depth);
    cx.cfg.sova_win = 7'(win);
    cx.win = win;
    cx.depth = (win - 1 > tb_depth) ? win - 1 : tb_depth;
    cx.term_time = 0;
    cx.term_fresh = 0;
    cx.geom = fm_geometry(cx.cfg, LanesLog, GmaxLog);
    cx.ctx = contexts.size();
    cx.n = n;
    cx.k = k;
    cx.states = 1 << n;
    cx.labels = 1 << k;
    cx.symbols = 1 << m_log;
    cx.cycles = 1 << cx.geom.cyc_log;
    cx.group_cycles = 1 << cx.geom.grp_log;
    cx.out_cycles = 1 << cx.geom.out_log;
    cx.bank = $urandom_range(1);
    cx.next_time = 0;
    cx.steps_done = 0;
    cx.bursts_done = 0;
    cx.probes_left = 0;
    cx.decisions = $urandom_range(RingRows - 1);
    cx.burst_first = cx.decisions;
    contexts.push_back(cx);
  endfunction

  // Full blocks at the largest depth, back to back, from the newest row of a context
  function automatic void make_rate_jobs(context_t cx);
    for (int i = 0; i < RateJobs; i++) begin
      make_full_job(cx);
    end
  endfunction

  function automatic void make_full_job(context_t cx);
    begin
      job_t job;
      job.req = random_req();
      job.req.ctx = CtxW'(cx.ctx);
      job.req.n = 4'(cx.n);
      job.req.k = 3'(cx.k);
      job.req.g_log = cx.geom.g_log;
      job.req.m_log = cx.cfg.m_log;
      job.req.slot_base = cx.cfg.slot_base;
      job.req.start_row = RingRowW'((cx.decisions - 1) % RingRows);
      job.req.start_state = StateW'($urandom_range(cx.states - 1));
      job.req.skip = 7'(RateSkip);
      job.req.count = 6'(BlockLen);
      job.req.last = 1'b0;
      job.req.sova_win = 7'(cx.win);
      job.not_before = 0;
      job.lowest_step = cx.decisions - RateSkip - BlockLen;
      job.id = job_ids++;
      expect_job(cx, job);
      jobs_waiting.push_back(job);
    end
  endfunction

  // One hard symbol from the newest row, so that the job reads no terminal window
  function automatic void make_short_job(context_t cx);
    job_t job;
    context_t hard;
    hard = cx;
    hard.win = 0;
    job.req = random_req();
    job.req.ctx = CtxW'(cx.ctx);
    job.req.n = 4'(cx.n);
    job.req.k = 3'(cx.k);
    job.req.g_log = cx.geom.g_log;
    job.req.m_log = cx.cfg.m_log;
    job.req.slot_base = cx.cfg.slot_base;
    job.req.start_row = RingRowW'((cx.decisions - 1) % RingRows);
    job.req.start_state = StateW'($urandom_range(cx.states - 1));
    job.req.skip = 7'(0);
    job.req.count = 6'(1);
    job.req.last = 1'b0;
    job.req.sova_win = 7'(0);
    job.not_before = 0;
    job.lowest_step = cx.decisions - 1;
    job.id = job_ids++;
    expect_job(hard, job);
    jobs_waiting.push_back(job);
  endfunction

  function automatic void make_mix_jobs();
    for (int r = 0; r < MixRounds; r++) begin
      make_full_job(contexts[0]);
      for (int j = 1; j <= MixShort; j++) make_short_job(contexts[j]);
    end
  endfunction

  // A step may not overwrite a ring row that a waiting or open job still reads.
  function automatic bit ring_row_free(context_t cx);
    foreach (jobs_waiting[i]) begin
      if (int'(jobs_waiting[i].req.ctx) == cx.ctx &&
          jobs_waiting[i].lowest_step <= cx.decisions - int'(RingRows))
        return 0;
    end
    foreach (jobs_open[i]) begin
      if (int'(jobs_open[i].req.ctx) == cx.ctx &&
          jobs_open[i].lowest_step <= cx.decisions - int'(RingRows))
        return 0;
    end
    return 1;
  endfunction

  // Stimulus

  int cycle;
  int last_sel;
  int issue_free;
  int turn;
  int ready_percent;
  bit rate_phase;
  int rate_first;
  int rate_last;
  int rate_done_pulses;
  bit mix_phase;
  int mix_first;
  int mix_last;
  int mix_done_pulses;
  bit all_issued;
  bit all_done;
  bit stall_seen_q;
  bit handed;
  fm_sym_t stalled_sym;

  // Directed case: windows written while a block that reads one waits at the output
  bit directed_phase;
  int directed_start;
  int directed_ctx;
  int directed_first;
  int directed_second;
  int directed_gap;
  int captures_stalled;
  int captures_reading;

  function automatic void start_directed();
    context_t cx;
    int at;
    int other;
    directed_ctx = -1;
    foreach (contexts[c]) if (contexts[c].win == int'(SovaAges)) directed_ctx = c;
    cx = contexts[directed_ctx];
    if (!cx.term_fresh) schedule_window(cx, free_final_cycle(cycle + 1));
    directed_first = make_term_job(cx, cycle);
    contexts[directed_ctx] = cx;
    at = cycle + 2;
    other = 0;
    while (at < cycle + int'(DirectedSpan)) begin
      int x;
      x  = (directed_ctx + 1 + other % (contexts.size() - 1)) % contexts.size();
      cx = contexts[x];
      schedule_window(cx, free_final_cycle(at));
      contexts[x] = cx;
      at += 3;
      other++;
    end
  endfunction

  // Ring reads in the cycle of a hold write of their own row and bank. With one column the
  // even ring row of a word is written to the hold alone, and such a read must take the RAM.
  int unsigned hold_collisions;

  always @(posedge clk) begin
    if (rst_n && Cols == 1) begin
      for (int b = 0; b < RingBanks; b++) begin
        if (dut.u_ring.rd_valid[b] && dut.u_ring.wr_en[0] && !dut.u_ring.wr_addr[0][1] &&
            dut.u_ring.wr_addr[0][0] == 1'(b) &&
            (dut.u_ring.rd_addr[b] >> (RingRowW - 1)) == (dut.u_ring.wr_addr[0] >> RingRowW))
          hold_collisions++;
      end
    end
  end

  // Directed case: one more burst of a context with a job from its newest step after every
  // step. Each job is handed one cycle later after its step's last select than the one before,
  // over a sweep of 32 cycles, and a walk of 16 to 24 steps takes 32 to 48 cycles, so the
  // walks meet the ring writes of the next step at every offset.
  bit collision_phase;
  int collision_ctx;
  int collision_offset;
  int collision_jobs;
  int unsigned collisions_before;

  function automatic void make_collision_job(inout context_t cx, input int last_sel);
    job_t job;
    int   total;
    int   count;
    int   skip;
    total = $urandom_range(24, 16);
    if (total > cx.decisions - cx.burst_first) total = cx.decisions - cx.burst_first;
    count = $urandom_range(8, 1);
    if (count > total) count = total;
    skip = total - count;
    job.req = random_req();
    job.req.ctx = CtxW'(cx.ctx);
    job.req.n = 4'(cx.n);
    job.req.k = 3'(cx.k);
    job.req.g_log = cx.geom.g_log;
    job.req.m_log = cx.cfg.m_log;
    job.req.slot_base = cx.cfg.slot_base;
    job.req.start_row = RingRowW'((cx.decisions - 1) % RingRows);
    job.req.start_state = StateW'($urandom_range(cx.states - 1));
    job.req.skip = 7'(skip);
    job.req.count = 6'(count);
    job.req.last = 1'b0;
    job.req.sova_win = 7'(cx.win);
    job.not_before = last_sel + 3 + collision_offset;
    job.lowest_step = cx.decisions - skip - count;
    job.id = job_ids++;
    collision_offset = (collision_offset + 1) % CollisionSweep;
    collision_jobs++;
    expect_job(cx, job);
    jobs_waiting.push_back(job);
  endfunction

  function automatic void start_collision();
    context_t cx;
    collision_ctx = -1;
    foreach (contexts[c]) if (contexts[c].win == 0) collision_ctx = c;
    cx = contexts[collision_ctx];
    cx.bursts_done = Bursts - 1;
    cx.steps_done = 0;
    cx.probes_left = 0;
    if (cx.next_time < cycle) cx.next_time = cycle;
    contexts[collision_ctx] = cx;
    collision_offset = 0;
    collision_jobs = 0;
    collisions_before = hold_collisions;
  endfunction

  // Sampled at the clock edge, after the inputs of the cycle have settled
  always @(posedge clk) begin
    if (directed_phase && sova_final.valid) begin
      if (dut.u_trace.out_valid_q && !dut.u_trace.out_move && dut.u_trace.out_term_q)
        captures_stalled++;
      if (dut.term_rd_en) captures_reading++;
    end
  end

  initial begin
    if (Build.g_max == 1) begin
      add_context(4, 2, 2, 2, 0, 0, 24);
      add_context(2, 1, 3, 2, 2, 16, 64);
      add_context(3, 3, 3, 3, 0, 20, 0);
      add_context(4, 1, 1, 1, 0, 28, 1);
    end else begin
      add_context(6, 2, 2, 2, 0, 0, 33);
      add_context(2, 1, 3, 2, 2, 8, 64);
      add_context(3, 3, 3, 3, 0, 9, 0);
      add_context(4, 1, 1, 1, 0, 11, 1);
      add_context(4, 4, 4, 2, 4, 13, 12);
      add_context(8, 4, 4, 4, 0, 29, 47);
    end

    checks = 0;
    failures = 0;
    job_ids = 0;
    issue = idle_issue();
    sel = idle_sel();
    rel = idle_rel();
    sova_final = idle_final();
    tb_valid = 1'b0;
    tb_req = random_req();
    sym_ready = 1'b0;
    @(negedge clk);
    checks++;
    if (tb_ready !== 1'b0 || sym_valid !== 1'b0 || tb_done_valid !== 1'b0)
      fail("outputs not idle in reset");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    cycle = 0;
    foreach (contexts[c]) begin
      context_t cx;
      cx = contexts[c];
      schedule_window(cx, c);
      contexts[c] = cx;
    end
    last_sel = -1;
    issue_free = 0;
    turn = 0;
    all_done = 0;
    ready_percent = 100;
    rate_phase = 0;
    rate_first = -1;
    rate_last = -1;
    rate_done_pulses = 0;
    mix_phase = 0;
    mix_first = -1;
    mix_last = -1;
    mix_done_pulses = 0;
    stall_seen_q = 0;
    directed_phase = 0;
    collision_phase = 0;
    directed_first = -1;
    directed_second = -1;
    directed_gap = -1;
    captures_stalled = 0;
    captures_reading = 0;
    parity_waits = 0;
    walkers_together = 0;
    hold_collisions = 0;
    while (!all_done && cycle < Watchdog) begin
      // Next step, round robin over ready contexts
      if (cycle >= issue_free) begin
        for (int i = 0; i < contexts.size(); i++) begin
          int c;
          fm_step_e step;
          context_t cx;
          c  = (turn + i) % contexts.size();
          cx = contexts[c];
          if (cx.bursts_done >= Bursts || cx.next_time > cycle) continue;
          if (cx.probes_left == 0 && cx.steps_done > 0 && !ring_row_free(cx)) continue;
          if (cx.probes_left == 0 && cycle + cx.group_cycles - 1 + int'(StSel) <= last_sel)
            continue;
          if (cx.probes_left > 0) begin
            step = StepFinal;
            cx.probes_left--;
          end else if (cx.steps_done == 0) begin
            step = StepInit;
          end else if (cx.steps_done <= 5) begin
            step = StepTrain;
          end else if (cx.steps_done > StepsPerBurst - 4) begin
            step = StepTail;
          end else begin
            step = StepData;
          end
          issue_free = cycle + schedule_step(cx, cycle, step, last_sel);
          if (step != StepFinal) begin
            cx.steps_done++;
            cx.probes_left = $urandom_range(1);
            if (collision_phase && step != StepInit) make_collision_job(cx, last_sel);
            else if (step != StepInit && $urandom_range(2) == 0) make_job(cx, last_sel);
            if (cx.steps_done > StepsPerBurst) begin
              make_job(cx, last_sel);
              cx.steps_done = 0;
              cx.bursts_done++;
            end
          end
          contexts[c] = cx;
          turn = c + 1;
          break;
        end
      end

      issue = issue_at.exists(cycle) ? issue_at[cycle] : idle_issue();
      sel = sel_at.exists(cycle) ? sel_at[cycle] : idle_sel();
      rel = rel_at.exists(cycle) ? rel_at[cycle] : idle_rel();
      sova_final = final_at.exists(cycle) ? final_at[cycle] : idle_final();
      issue_at.delete(cycle);
      sel_at.delete(cycle);
      rel_at.delete(cycle);
      final_at.delete(cycle);

      // Traceback jobs, held until taken
      if (!tb_valid) begin
        if (jobs_waiting.size() != 0 && jobs_waiting[0].not_before <= cycle &&
            (rate_phase || $urandom_range(
                2
            ) != 0)) begin
          tb_valid = 1'b1;
          tb_req   = jobs_waiting[0].req;
        end else begin
          tb_req = random_req();
        end
      end
      handed = tb_valid && tb_ready;
      if (handed && rate_phase && rate_first < 0) rate_first = cycle;
      if (handed && mix_phase && mix_first < 0) mix_first = cycle;
      if (handed) begin
        jobs_open.push_back(jobs_waiting.pop_front());
      end

      // Output backpressure in phases
      if (cycle % 700 == 0) begin
        case ($urandom_range(
            4
        ))
          0: ready_percent = 100;
          1: ready_percent = 70;
          2: ready_percent = 30;
          3: ready_percent = 5;
          default: ready_percent = 0;
        endcase
      end
      if (directed_phase && !collision_phase) begin
        sym_ready = cycle >= directed_start + int'(DirectedStall) && $urandom_range(1) == 0;
      end else begin
        sym_ready = rate_phase || $urandom_range(99) < ready_percent;
      end

      // Beats and their stability under backpressure
      if (stall_seen_q) begin
        checks++;
        if (!sym_valid || sym !== stalled_sym)
          fail($sformatf("cycle %0d: beat changed while stalled", cycle));
      end
      stall_seen_q = sym_valid && !sym_ready;
      stalled_sym  = sym;
      if (stall_seen_q) stalls_seen++;

      // A job held back by its partner's bank, and all four walkers busy at once
      if (dut.u_trace.head_valid_q && |dut.u_trace.member_free && !dut.u_trace.start)
        parity_waits++;
      if (&dut.u_trace.busy_q) walkers_together++;
      if (sym_valid && sym_ready) begin
        checks++;
        if (beats_expected.size() == 0) begin
          fail($sformatf(
               "cycle %0d: unexpected beat marker %0b ctx %0d label %0d",
               cycle,
               sym.marker,
               sym.ctx,
               sym.label
               ));
        end else begin
          beat_t expected;
          logic [3:0][LlrW-1:0] llr;
          int id;
          expected = beats_expected.pop_front();
          id = beat_job.pop_front();
          beats_left[id]--;
          llr = expected.llr;
          if (expected.marker) markers_seen++;
          for (int b = 0; b < int'(contexts[expected.ctx].cfg.m_log); b++) begin
            if (!expected.marker && llr[b] == '0) llr_zero_seen++;
          end
          if (sym.marker !== expected.marker || sym.ctx !== expected.ctx ||
              sym.label !== expected.label || sym.llr !== llr) begin
            fail($sformatf(
                 "cycle %0d job %0d: beat marker %0b ctx %0d label %0d llr %h, expected %0b %0d %0d %h",
                 cycle,
                 id,
                 sym.marker,
                 sym.ctx,
                 sym.label,
                 sym.llr,
                 expected.marker,
                 expected.ctx,
                 expected.label,
                 llr
                 ));
          end
        end
      end

      // Done pulses in job order, after every beat of the job
      if (tb_done_valid) begin
        checks++;
        if (jobs_open.size() == 0) begin
          fail($sformatf("cycle %0d: done for context %0d with no open job", cycle, tb_done_ctx));
        end else begin
          job_t job;
          job = jobs_open.pop_front();
          if (rate_phase && ++rate_done_pulses == RateJobs) rate_last = cycle;
          if (mix_phase && ++mix_done_pulses == MixRounds * (1 + MixShort)) mix_last = cycle;
          if (tb_done_ctx !== job.req.ctx) begin
            fail($sformatf(
                 "cycle %0d: done for context %0d, expected job %0d of context %0d",
                 cycle,
                 tb_done_ctx,
                 job.id,
                 job.req.ctx
                 ));
          end
          if (beats_left[job.id] != 0) begin
            fail($sformatf(
                 "cycle %0d: done for job %0d with %0d beats still to come",
                 cycle,
                 job.id,
                 beats_left[job.id]
                 ));
          end
          // The same context's next window as soon as its block is done
          if (directed_phase && job.id == directed_first) begin
            context_t cx;
            int at;
            cx = contexts[directed_ctx];
            at = free_final_cycle(cycle + 1);
            directed_gap = at - cycle;
            schedule_window(cx, at);
            directed_second = make_term_job(cx, at + 1);
            contexts[directed_ctx] = cx;
          end
        end
      end

      // Tails of the sources
      if (tail_at.exists(cycle)) begin
        for (int c = 0; c < Cols; c++) begin
          if (tail_at[cycle].mask[c]) begin
            checks++;
            if (tail[c] !== tail_at[cycle].tail[c]) begin
              fail($sformatf(
                   "%s cycle %0d column %0d: tail %07h, expected %07h",
                   BuildName,
                   cycle,
                   c,
                   tail[c],
                   tail_at[cycle].tail[c]
                   ));
            end
          end
        end
        tail_at.delete(cycle);
      end

      all_issued = 1;
      foreach (contexts[c]) if (contexts[c].bursts_done < Bursts) all_issued = 0;
      all_done = all_issued && issue_at.size() == 0 && sel_at.size() == 0 &&
          rel_at.size() == 0 && final_at.size() == 0 && tail_at.size() == 0 &&
          jobs_waiting.size() == 0 && jobs_open.size() == 0 && beats_expected.size() == 0;

      // Then the walker rate, with the ring left alone and no backpressure
      if (all_done && !rate_phase) begin
        rate_phase = 1;
        all_done   = 0;
        make_rate_jobs(contexts[0]);
      end

      // Then the mix of full blocks and short jobs
      if (all_done && rate_phase && !mix_phase) begin
        mix_phase = 1;
        all_done  = 0;
        make_mix_jobs();
      end

      if (all_done && mix_phase && !directed_phase) begin
        directed_phase = 1;
        all_done = 0;
        directed_start = cycle;
        $display("%s: directed window case from cycle %0d", BuildName, cycle);
        start_directed();
      end

      if (all_done && directed_phase && !collision_phase) begin
        collision_phase = 1;
        all_done = 0;
        $display("%s: directed hold collision case from cycle %0d", BuildName, cycle);
        start_collision();
      end

      @(negedge clk);
      if (handed) tb_valid = 1'b0;
      cycle++;
    end

    if (!all_done) begin
      fail($sformatf(
           "watchdog: %0d jobs waiting, %0d open, %0d beats missing after %0d cycles",
           jobs_waiting.size(),
           jobs_open.size(),
           beats_expected.size(),
           cycle
           ));
    end

    // Quiet afterwards
    sym_ready = 1'b1;
    repeat (50) begin
      @(negedge clk);
      checks++;
      if (sym_valid || tb_done_valid) fail("output after the last job");
    end

    $display("%s: %0d checks, %0d jobs (%0d empty, %0d marker only, %0d full, %0d unskipped)",
             BuildName, checks, job_ids, jobs_empty, jobs_marker_only, jobs_full_block,
             jobs_no_skip);
    $display("%s: %0d markers, %0d stalled cycles, %0d parity waits, %0d cycles with four walks",
             BuildName, markers_seen, stalls_seen, parity_waits, walkers_together);
    if (Cols == 1) begin
      $display("%s: %0d ring reads at a hold write of their row", BuildName, hold_collisions);
    end
    if (parity_waits == 0 || walkers_together == 0)
      fail("coverage: no parity wait or never four walks at once");
    $display("%s: %0d full blocks at depth %0d in %0d cycles, bound %0d", BuildName, RateJobs,
             RateSkip, rate_last - rate_first + 1, RateBound);
    checks++;
    if (rate_first < 0 || rate_last < 0 || rate_last - rate_first + 1 > int'(RateBound))
      fail("traceback slower than two ring steps per cycle");
    $display(
        "%s: mix of %0d full blocks and %0d short jobs, %0d symbols in %0d cycles (%0.2f per symbol), bound %0d",
        BuildName, MixRounds, MixRounds * MixShort, MixSymbols, mix_last - mix_first + 1,
        real'(mix_last - mix_first + 1) / real'(MixSymbols), MixBound);
    checks++;
    if (mix_first < 0 || mix_last < 0 || mix_last - mix_first + 1 > int'(MixBound))
      fail("mixed traceback jobs slower than one full walk per two rounds");
    if (jobs_empty == 0 || jobs_marker_only == 0 || jobs_full_block == 0 || jobs_no_skip == 0)
      fail("coverage: a job shape was never drawn");
    if (markers_seen == 0 || stalls_seen == 0) fail("coverage: no marker or no stall");
    $display("%s: %0d hard symbols, %0d with ring reliabilities, %0d from terminal windows",
             BuildName, symbols_hard, symbols_ring_rel, symbols_term_rel);
    $display(
        "%s: %0d blocks at depth max(tb_depth, W - 1), %0d mixed blocks, %0d windows, %0d zero LLRs",
        BuildName, jobs_depth_rule, jobs_mixed, windows_written, llr_zero_seen);
    if (symbols_hard == 0 || symbols_ring_rel == 0 || symbols_term_rel == 0 ||
        jobs_depth_rule == 0 || jobs_mixed == 0 || windows_written <= contexts.size() ||
        llr_zero_seen == 0)
      fail("coverage: a soft-output path was never taken");

    $display(
        "%s: directed blocks %0d and %0d of context %0d, %0d captures at a stalled window beat, %0d at a window read, next window %0d cycles after done",
        BuildName, directed_first, directed_second, directed_ctx, captures_stalled,
        captures_reading, directed_gap);
    if (directed_second < 0 || captures_stalled == 0 || captures_reading == 0 ||
        directed_gap < 1 || directed_gap > 2)
      fail("coverage: directed window case incomplete");

    $display(
        "%s: hold collision case, %0d jobs of context %0d, %0d reads at a hold write of their row",
        BuildName, collision_jobs, collision_ctx, hold_collisions - collisions_before);
    if (!collision_phase || collision_jobs == 0 ||
        (Cols == 1 && hold_collisions - collisions_before == 0))
      fail("coverage: directed hold collision case incomplete");

    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL: %0d failures in %0d checks", failures, checks);
    end
    $finish;
  end

endmodule
