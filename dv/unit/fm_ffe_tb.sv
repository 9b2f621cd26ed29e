// Random step sequences through fm_ffe against a front-filter model of the specification
module fm_ffe_tb;
  import fm_pkg::*;

`ifdef FM_TB_SMALL
  localparam fm_cfg_t CFG = FM_CFG_SMALL;
`else
  localparam fm_cfg_t CFG = FM_CFG_LARGE;
`endif

  localparam int Taps = int'(CFG.ff_taps);
  localparam int HalfTaps = Taps / 2;
  localparam int Columns = int'(CFG.g_max);
  localparam int LanesLog = $clog2(int'(CFG.lanes));
  localparam int GMaxLog = $clog2(int'(CFG.g_max));
  localparam int Blocks = int'(CFG.ff_slots) / FfBlock;
  localparam int BlockW = $clog2(Blocks);
  localparam int MaxStates = 1 << StateW;
  localparam int Contexts = 3;
  localparam int BurstsPerContext = 14;
  localparam longint Watchdog = 600000;
  localparam int ReportLimit = 40;
  localparam int WriteDelay = StWriteFf - StSel;
  localparam int SatDelay = StWriteFf + 1 - StSel;
  localparam int EstSatDelay = 4;
  localparam int MaxSamples = 4096;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  initial #1 rst_n = 1'b0;

  // Design under test
  fm_issue_t                           issue;
  fm_sel_t                             sel;
  fm_cy_t      [          GMaxAll-1:0] sel_eps;
  fm_cy_t      [          GMaxAll-1:0] sel_eps1;
  fm_sample_t  [          GMaxAll-1:0] rot_in;
  fm_sample_t  [          GMaxAll-1:0] rot_in1;
  fm_sample_t  [          BehindW-1:0] tim_behind;
  fm_sample_t  [          BehindW-1:0] tim_behind1;
  fm_ff_taps_t                         final_ff_taps;
  logic                                est_sat_valid;
  logic        [             CtxW-1:0] est_sat_ctx;
  logic        [$clog2(GMaxAll+1)-1:0] est_sat_count;
  logic                                sat_valid;
  logic        [             CtxW-1:0] sat_ctx;
  logic        [$clog2(GMaxAll+1)-1:0] sat_count;

  fm_ffe #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .sel          (sel),
      .sel_eps      (sel_eps),
      .sel_eps1     (sel_eps1),
      .rot_in       (rot_in),
      .rot_in1      (rot_in1),
      .tim_behind   (tim_behind),
      .tim_behind1  (tim_behind1),
      .final_ff_taps(final_ff_taps),
      .est_sat_valid(est_sat_valid),
      .est_sat_ctx  (est_sat_ctx),
      .est_sat_count(est_sat_count),
      .sat_valid    (sat_valid),
      .sat_ctx      (sat_ctx),
      .sat_count    (sat_count)
  );

  // Bookkeeping
  int unsigned checks;
  int unsigned failures;
  int unsigned write_checks;
  int unsigned rot_checks;
  int unsigned behind_checks;
  int unsigned saturations_seen;
  int unsigned bound_landings[2][2];
  int unsigned mode_steps[3];
  int unsigned two_steps[3];
  int unsigned second_only_saturations;
  longint now;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= ReportLimit) begin
        $display("FAIL cycle %0d: %s", now, what);
      end
    end
  endfunction

  // Reference arithmetic, written from the interface specification
  typedef struct {
    longint re;
    longint im;
  } cpx_t;

  typedef cpx_t filter_t[FfTapsAll];

  function automatic longint rnd(longint x, int s);
    return (x + (longint'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic longint clamp(longint x, int bits, ref bit hit);
    longint high;
    high = (longint'(1) <<< (bits - 1)) - 1;
    if (x > high) begin
      hit = 1'b1;
      return high;
    end
    if (x < -high - 1) begin
      hit = 1'b1;
      return -high - 1;
    end
    return x;
  endfunction

  // a·b, or a·conj(b)
  function automatic cpx_t mul(cpx_t a, cpx_t b, bit conj_b);
    cpx_t r;
    if (conj_b) begin
      r.re = a.re * b.re + a.im * b.im;
      r.im = a.im * b.re - a.re * b.im;
    end else begin
      r.re = a.re * b.re - a.im * b.im;
      r.im = a.re * b.im + a.im * b.re;
    end
    return r;
  endfunction

  // Samples of each context's burst per antenna, s_a(m) with s_a(m) = 0 for m < 0
  cpx_t samples[Contexts][2][MaxSamples];

  function automatic cpx_t sample_at(int m, int a, int index);
    if (index < 0) return '{re: 0, im: 0};
    return samples[m][a][index];
  endfunction

  // x_{a,j}[i] = s_a(2j + 1 - i), cut to the context's length
  function automatic cpx_t regressor(int m, int a, int j, int i, int len);
    if (i >= len) return '{re: 0, im: 0};
    return sample_at(m, a, 2 * j + 1 - i);
  endfunction

  // Filter tap i of antenna a: the upper half of the taps belongs to antenna 1
  function automatic int tap_of(int a, int i);
    return a * HalfTaps + i;
  endfunction

  // Start taps, with the taps beyond N_f of each antenna's half cleared
  function automatic filter_t start_taps(fm_ff_taps_t start, int len, bit two);
    filter_t b;
    for (int t = 0; t < FfTapsAll; t++) begin
      bit used;
      used = two ? (t < Taps && t % HalfTaps < len) : t < len;
      b[t] = used ? '{re: start[t].re, im: start[t].im} : '{re: 0, im: 0};
    end
    return b;
  endfunction

  function automatic cpx_t dot_next(filter_t b, int m, int a, int j, int len);
    cpx_t sum;
    sum = '{re: 0, im: 0};
    for (int i = 0; i < len; i++) begin
      cpx_t t;
      t = mul(b[tap_of(a, i)], regressor(m, a, j, i, len), 1'b0);
      sum.re += t.re;
      sum.im += t.im;
    end
    return sum;
  endfunction

  function automatic cpx_t output_of(cpx_t p, ref bit hit);
    cpx_t z;
    z.re = clamp(rnd(p.re, 14), 12, hit);
    z.im = clamp(rnd(p.im, 14), 12, hit);
    return z;
  endfunction

  // A sum that ends exactly on +32767 or -32768 is in range, so it must not count as a saturation
  function automatic longint tap_sum(longint tap, longint step);
    longint sum;
    int high;
    int moved;
    sum   = tap - step;
    high  = int'(sum > 0);
    moved = int'(step != 0);
    if (sum == 32767 || sum == -32768) bound_landings[high][moved]++;
    return sum;
  endfunction

  // One LMS step of antenna a's filter with error eps on regressor j; returns whether a
  // component saturated
  function automatic bit lms_step(ref filter_t b, input cpx_t eps, input int alpha, input int m,
                                  input int a, input int j, input int len);
    bit hit;
    hit = 1'b0;
    for (int i = 0; i < len; i++) begin
      cpx_t g;
      int   t;
      t = tap_of(a, i);
      g = mul(eps, regressor(m, a, j, i, len), 1'b1);
      b[t].re = clamp(tap_sum(b[t].re, rnd(longint'(alpha) * g.re, 16)), 16, hit);
      b[t].im = clamp(tap_sum(b[t].im, rnd(longint'(alpha) * g.im, 16)), 16, hit);
    end
    return hit;
  endfunction

  // Lag product c_{a,j} of antenna a
  function automatic cpx_t lag_of(int m, int a, int j, int len);
    cpx_t lag;
    lag = '{re: 0, im: 0};
    for (int i = 0; i < len; i++) begin
      cpx_t t;
      t = mul(regressor(m, a, j + 1, i, len), regressor(m, a, j, i, len), 1'b1);
      lag.re += t.re;
      lag.im += t.im;
    end
    lag.re = rnd(lag.re, 8);
    lag.im = rnd(lag.im, 8);
    return lag;
  endfunction

  // Filter state of the model
  filter_t model_taps[Contexts][2][MaxStates];
  cpx_t model_z[Contexts][2][MaxStates][2];
  filter_t shared_taps[Contexts];
  cpx_t shared_z[Contexts][2];
  cpx_t shared_best_eps[Contexts][2];
  bit shared_best_known[Contexts];
  int shared_pending[Contexts];

  typedef struct {
    int m_log;
    int n;
    int k;
    int z;
    int nu;
  } setting_t;

  setting_t survivor_settings[$];
  setting_t shared_settings  [$];

  initial begin
`ifdef FM_TB_SMALL
    survivor_settings.push_back('{2, 4, 2, 2, 0});  // 16-state QPSK
    survivor_settings.push_back('{1, 3, 1, 1, 0});  // 8-state BPSK
    survivor_settings.push_back('{3, 3, 3, 3, 0});  // 8-state 8-PSK, two cycles per survivor
    survivor_settings.push_back('{3, 2, 1, 2, 2});  // 4-state TCM 8-PSK
    shared_settings = survivor_settings;
`else
    survivor_settings.push_back('{2, 4, 2, 2, 0});  // 16-state QPSK
    survivor_settings.push_back('{1, 3, 1, 1, 0});  // 8-state BPSK
    survivor_settings.push_back('{3, 2, 1, 2, 2});  // 4-state TCM 8-PSK
    survivor_settings.push_back('{4, 4, 4, 4, 0});  // 16-state 16-QAM
    shared_settings.push_back('{2, 6, 2, 2, 0});  // 64-state QPSK, eight lanes
    shared_settings.push_back('{3, 2, 1, 2, 2});  // 4-state TCM 8-PSK, one-cycle steps
    shared_settings.push_back('{1, 7, 1, 1, 0});  // 128-state BPSK
    shared_settings.push_back('{2, 4, 2, 2, 0});  // 16-state QPSK
`endif
  end

  // Context slots of the testbench
  int ctx_id[Contexts];
  int ctx_block[Contexts];
  fm_ctx_cfg_t ctx_cfg[Contexts];
  int ctx_bank[Contexts];
  int ctx_bursts[Contexts];
  int ctx_steps_left[Contexts];
  int ctx_symbol[Contexts];
  fm_step_e ctx_next[Contexts];
  longint ctx_ready_at[Contexts];
  fm_ff_taps_t ctx_start[Contexts];
  int ctx_edge[Contexts];

  initial begin
`ifdef FM_TB_SMALL
    ctx_id    = '{1, 4, 7};
    ctx_block = '{0, 5, 7};
`else
    ctx_id    = '{5, 33, 62};
    ctx_block = '{2, 9, 15};
`endif
  end

  // Cycle schedule
  typedef struct {
    bit   known[GMaxAll];
    cpx_t value[GMaxAll];
    cpx_t value1[GMaxAll];
  } rot_expect_t;

  typedef struct {
    longint deadline;
    int state;
    logic [$clog2(2*int'(CFG.ff_slots))-1:0] addr;
    filter_t taps;
    cpx_t z;
    cpx_t z1;
  } write_expect_t;

  typedef struct {
    int count;
    int ctx;
  } sat_expect_t;

  typedef struct {
    bit valid;
    int count;
    int ctx;
  } est_event_t;

  fm_issue_t issue_at[longint];
  fm_sel_t sel_at[longint];
  fm_cy_t [GMaxAll-1:0] eps_at[longint];
  fm_cy_t [GMaxAll-1:0] eps1_at[longint];
  est_event_t est_at[longint];
  rot_expect_t rot_at[longint];
  fm_sample_t [BehindW-1:0] behind_at[longint];
  fm_sample_t [BehindW-1:0] behind1_at[longint];
  filter_t final_at[longint];
  sat_expect_t sat_at[longint];
  write_expect_t write_queue[$];

  function automatic logic [31:0] random_word();
    return $urandom;
  endfunction

  function automatic longint random_value(int bits, int small_range);
    if ($urandom_range(7) == 0)
      return longint'($urandom_range((1 << bits) - 1)) - (1 << (bits - 1));
    return longint'($urandom_range(2 * small_range)) - small_range;
  endfunction

  function automatic cpx_t random_sample();
    return '{re: random_value(12, 120), im: random_value(12, 120)};
  endfunction

  function automatic cpx_t random_eps();
    return '{re: random_value(16, 300), im: random_value(16, 300)};
  endfunction

  // Edge bursts use samples of ±16 and one error for every destination, so that each tap
  // with a nonzero regressor moves by exactly one LSB per step
  function automatic cpx_t next_sample(int m, int index);
    if (ctx_edge[m] != 0) return '{re: (index % 2 == 1) ? 16 : -16, im: 0};
    return random_sample();
  endfunction

  function automatic cpx_t next_eps(int m);
    if (ctx_edge[m] != 0) return '{re: -16, im: 16};
    return random_eps();
  endfunction

  function automatic fm_tap_t to_tap(cpx_t c);
    fm_tap_t t;
    t.re = TapW'(c.re);
    t.im = TapW'(c.im);
    return t;
  endfunction

  function automatic fm_sample_t to_sample(cpx_t c);
    fm_sample_t t;
    t.re = SampleW'(c.re);
    t.im = SampleW'(c.im);
    return t;
  endfunction

  function automatic fm_geom_t geometry_of(fm_ctx_cfg_t cfg);
    return fm_geometry(cfg, LanesLog, GMaxLog);
  endfunction

  // Best state order of the specification: valid first, then modulo metric, then lower state
  function automatic bit best_before(bit a_valid, int a_metric, int a_state, bit b_valid,
                                     int b_metric, int b_state);
    int difference;
    if (a_valid != b_valid) return a_valid;
    if (a_valid && a_metric != b_metric) begin
      difference = (a_metric - b_metric) & ((1 << MetW) - 1);
      return difference >= (1 << (MetW - 1));
    end
    return a_state < b_state;
  endfunction

  // New burst of context m
  function automatic void start_burst(int m);
    setting_t set;
    fm_ctx_cfg_t cfg;
    int mode_pick;
    cfg = fm_ctx_cfg_t'({
      random_word(),
      random_word(),
      random_word(),
      random_word(),
      random_word(),
      random_word(),
      random_word(),
      random_word()
    });
    mode_pick = (m + ctx_bursts[m]) % 3;
    if (mode_pick == 2 && $urandom_range(3) == 0) mode_pick = 0;

    // Bursts 4 and 5 of the first two contexts are edge bursts in mode 1
    ctx_edge[m] = (m < 2 && ctx_bursts[m] inside {4, 5}) ? ctx_bursts[m] - 3 : 0;
    if (ctx_edge[m] != 0) mode_pick = 0;
    cfg.ff_mode = fm_ff_e'((mode_pick == 0) ? FfSurvivor : (mode_pick == 1) ? FfShared : FfBypass);
    if (cfg.ff_mode == FfShared) begin
      set = shared_settings[$urandom_range(shared_settings.size()-1)];
    end else begin
      set = survivor_settings[$urandom_range(survivor_settings.size()-1)];
    end
    cfg.m_log = 3'(set.m_log);
    cfg.n = 4'(set.n);
    cfg.k = 3'(set.k);
    cfg.z = 3'(set.z);
    cfg.nu = 4'(set.nu);
    // Half of the bursts have two antennas, with at most half the filter taps each. The others
    // get random antenna-1 inputs that must not change anything.
    cfg.two_antennas = ctx_edge[m] == 0 && $urandom_range(1) == 1;
    if (cfg.two_antennas) begin
      cfg.ff_len = 5'($urandom_range(HalfTaps, 2));
      if (ctx_bursts[m] < 2) cfg.ff_len = 5'(HalfTaps);
    end else begin
      cfg.ff_len = 5'($urandom_range(Taps, 2));
      if (ctx_bursts[m] < 2) cfg.ff_len = 5'(Taps);
    end
    case ($urandom_range(
        7
    ))
      0: cfg.ff_mu = 16'hffff;
      1: cfg.ff_mu = 16'($urandom);
      2: cfg.ff_mu = 16'd0;
      default: cfg.ff_mu = 16'($urandom_range(2000));
    endcase
    cfg.ff_base = 6'(ctx_block[m]);
    // The timing epoch runs with the filter bypassed only, and keeps the history then
    cfg.tim_on  = cfg.ff_mode == FfBypass && $urandom_range(1) == 1;
    if (ctx_edge[m] != 0) begin
      cfg.ff_len = 5'(Taps);
      cfg.ff_mu  = (ctx_edge[m] == 1) ? 16'd0 : 16'd256;
    end
    ctx_cfg[m] = cfg;
    for (int i = 0; i < FfTapsAll; i++) begin
      case ($urandom_range(
          2
      ))
        0: ctx_start[m][i] = fm_tap_t'(random_word());
        1: ctx_start[m][i] = (i == 1) ? fm_tap_t'({16'd0, 16'd16384}) : fm_tap_t'(0);
        default: begin
          ctx_start[m][i].re = TapW'($urandom_range(4000) - 2000);
          ctx_start[m][i].im = TapW'($urandom_range(4000) - 2000);
        end
      endcase
    end

    // Edge burst 1 holds every tap on the bounds with α = 0. Edge burst 2 starts one LSB
    // inside them with α = 256, so the first step of a tap ends exactly on the bound and
    // the next one saturates.
    if (ctx_edge[m] != 0) begin
      int offset;
      offset = ctx_edge[m] - 1;
      for (int i = 0; i < FfTapsAll; i++) begin
        if (i % 2 == 0) begin
          ctx_start[m][i].re = TapW'(32767 - offset);
          ctx_start[m][i].im = TapW'(-32768 + offset);
        end else begin
          ctx_start[m][i].re = TapW'(-32768 + offset);
          ctx_start[m][i].im = TapW'(32767 - offset);
        end
      end
    end
    ctx_steps_left[m] = (set.n >= 7) ? 3 : $urandom_range(12, 4);
    ctx_symbol[m] = 0;
    ctx_next[m] = StepInit;
    $display("ctx %0d burst %0d: mode %s, %0d states, U %0d, taps %0d, alpha %0d, G %0d%s%s",
             ctx_id[m], ctx_bursts[m], cfg.ff_mode.name(), 1 << set.n, 1 << set.k, cfg.ff_len,
             cfg.ff_mu, 1 << geometry_of(cfg).g_log, cfg.two_antennas ? ", two antennas" : "",
             (ctx_edge[m] != 0) ? ", edge" : "");
  endfunction

  // Plan one step of context m starting at c0; 0 when a select cycle is taken
  function automatic bit plan_step(int m, longint c0);
    fm_ctx_cfg_t cfg;
    fm_geom_t geom;
    fm_step_e step;
    int n, k, g_log, groups, group_len, outs, cycles, size_g, size_u, states, p, len, alpha;
    int j;
    bit column_mode;
    fm_issue_t iss;
    fm_sel_t sl;
    fm_sel_lane_t lane;
    int dest_list[$];
    bit src_in_group[MaxStates];
    int best;
    longint last;
    longint sel_cycle;
    int col;
    bit used_col[GMaxAll];
    cpx_t ahead_odd[2];
    cpx_t ahead_even[2];
    cpx_t lag[2];
    cpx_t look[MaxStates][2];
    bit best_found;
    bit best_valid;
    int best_metric;
    int best_state;
    cpx_t best_eps[2];
    rot_expect_t rot;
    fm_cy_t [GMaxAll-1:0] eps_lanes;
    fm_cy_t [GMaxAll-1:0] eps1_lanes;
    filter_t new_taps;
    cpx_t new_z[2];
    int metric_base;
    bit two;
    int antennas;

    cfg = ctx_cfg[m];
    two = cfg.two_antennas;
    antennas = two ? 2 : 1;
    geom = geometry_of(cfg);
    step = ctx_next[m];
    n = cfg.n;
    k = cfg.k;
    g_log = geom.g_log;
    size_g = 1 << g_log;
    size_u = 1 << k;
    states = 1 << n;
    len = cfg.ff_len;
    alpha = (step == StepInit) ? 0 : int'(cfg.ff_mu);
    column_mode = g_log >= k && geom.r_log == 0;
    p = ctx_bank[m];
    j = ctx_symbol[m];
    if (step == StepFinal) begin
      cycles = 1;
      group_len = 1;
      outs = 0;
    end else begin
      cycles = 1 << geom.cyc_log;
      group_len = 1 << geom.grp_log;
      outs = 1 << geom.out_log;
    end
    groups = cycles / group_len;

    for (int gi = 0; gi < groups; gi++) begin
      for (int o = 0; o < outs; o++) begin
        if (sel_at.exists(c0 + gi * group_len + group_len - 1 + StSel + o)) return 1'b0;
      end
    end

    // Samples: INIT brings s(0) and s(1), symbol step j brings s(2j + 2) and s(2j + 3), of
    // both antennas
    for (int a = 0; a < 2; a++) begin
      if (step == StepInit) begin
        samples[m][a][0] = next_sample(m, 0);
        samples[m][a][1] = next_sample(m, 1);
        ahead_even[a] = samples[m][a][0];
        ahead_odd[a] = samples[m][a][1];
      end else if (step != StepFinal) begin
        if (ctx_steps_left[m] == 1 && $urandom_range(1) == 0) begin
          samples[m][a][2*j+2] = '{re: 0, im: 0};
          samples[m][a][2*j+3] = '{re: 0, im: 0};
        end else begin
          samples[m][a][2*j+2] = next_sample(m, 2 * j + 2);
          samples[m][a][2*j+3] = next_sample(m, 2 * j + 3);
        end
        ahead_even[a] = samples[m][a][2*j+2];
        ahead_odd[a]  = samples[m][a][2*j+3];
      end
    end

    // Step quantities of the model
    for (int a = 0; a < 2; a++) begin
      lag[a] = '{re: 0, im: 0};
      if (step != StepInit && step != StepFinal && a < antennas) lag[a] = lag_of(m, a, j, len);
    end

    // Metrics of the step stay within a small spread, sometimes across the modulo wrap
    metric_base = $urandom_range((1 << MetW) - 1);

    // FINAL reads the best state
    best = $urandom_range(states - 1);
    best_found = 1'b0;
    best_valid = 1'b0;
    best_metric = 0;
    best_state = 0;
    best_eps = '{'{re: 0, im: 0}, '{re: 0, im: 0}};

    // Mode 2 update of the step: taps with the best error of the step before, next output
    if (cfg.ff_mode == FfShared && step != StepFinal) begin
      bit tap_hit[2];
      bit z_hit  [2];
      new_z[1] = '{re: 0, im: 0};
      if (step == StepInit) begin
        new_taps = start_taps(ctx_start[m], len, two);
        shared_best_known[m] = 1'b0;
      end else begin
        new_taps = shared_taps[m];
      end
      for (int a = 0; a < antennas; a++) begin
        tap_hit[a] = 1'b0;
        z_hit[a]   = 1'b0;
        if (step != StepInit && shared_best_known[m]) begin
          tap_hit[a] = lms_step(new_taps, shared_best_eps[m][a], alpha, m, a, j - 1, len);
        end
        new_z[a] =
            output_of(dot_next(new_taps, m, a, (step == StepInit) ? 0 : j + 1, len), z_hit[a]);
      end
      if (two && !tap_hit[0] && !z_hit[0] && (tap_hit[1] || z_hit[1])) second_only_saturations++;
      if (two) begin
        tap_hit[0] = tap_hit[0] || tap_hit[1];
        z_hit[0]   = z_hit[0] || z_hit[1];
      end
      shared_pending[m] = int'(tap_hit[0]) + int'(z_hit[0]);
    end

    for (int gi = 0; gi < groups; gi++) begin
      for (int s = 0; s < MaxStates; s++) src_in_group[s] = 1'b0;
      dest_list.delete();

      // Issue cycles of the group
      for (int cg = 0; cg < group_len; cg++) begin
        int cyc;
        cyc = gi * group_len + cg;
        iss = fm_issue_t'({32{random_word()}});
        iss.valid = 1'b1;
        iss.ctx = CtxW'(ctx_id[m]);
        iss.step = step;
        iss.step_first = cyc == 0;
        iss.step_last = cyc == cycles - 1;
        iss.grp_first = cg == 0;
        iss.grp_last = cg == group_len - 1;
        iss.cycle = CycleW'(cyc);
        iss.bank = p[0];
        iss.cfg = cfg;
        iss.geom = geom;
        iss.init.ff_taps = ctx_start[m];
        if (step != StepFinal) begin
          iss.ahead.even = to_sample(ahead_even[0]);
          iss.ahead.odd  = to_sample(ahead_odd[0]);
          if (two) begin
            iss.ant1_ahead.even = to_sample(ahead_even[1]);
            iss.ant1_ahead.odd  = to_sample(ahead_odd[1]);
          end
        end
        for (int c = 0; c < GMaxAll; c++) begin
          iss.src[c].valid = 1'b0;
          used_col[c] = 1'b0;
          rot.known[c] = 1'b0;
          rot.value[c] = '{re: 0, im: 0};
          rot.value1[c] = '{re: 0, im: 0};
        end
        for (int pos = 0; pos < ((step == StepFinal) ? 1 : size_g); pos++) begin
          int s;
          s = (step == StepFinal) ? best : int'(fm_source(cfg, geom, CycleW'(cyc), 4'(pos)));
          col = int'(fm_column(StateW'(s), cfg.n, cfg.k, geom.g_log));
          used_col[col] = 1'b1;
          src_in_group[s] = 1'b1;
          iss.src[col].valid = 1'b1;
          iss.src[col].state = StateW'(s);
          iss.src[col].row = fm_row(StateW'(s), cfg.slot_base, geom.g_log);
          if (step != StepFinal && step != StepInit) begin
            rot.known[col] = 1'b1;
            if (cfg.ff_mode == FfSurvivor) begin
              rot.value[col] = model_z[m][p][s][0];
              if (two) rot.value1[col] = model_z[m][p][s][1];
            end else if (cfg.ff_mode == FfShared) begin
              rot.value[col] = shared_z[m][0];
              if (two) rot.value1[col] = shared_z[m][1];
            end else begin
              rot.value[col] = '{re: iss.sample.re, im: iss.sample.im};
              if (two) rot.value1[col] = '{re: iss.ant1_sample.re, im: iss.ant1_sample.im};
            end
          end
          if (cfg.ff_mode == FfSurvivor && step != StepFinal) begin
            filter_t b;
            for (int a = 0; a < 2; a++) look[s][a] = '{re: 0, im: 0};
            for (int a = 0; a < antennas; a++) begin
              if (step == StepInit) begin
                b = start_taps(ctx_start[m], len, two);
                look[s][a] = dot_next(b, m, a, 0, len);
              end else begin
                look[s][a] = dot_next(model_taps[m][p][s], m, a, j + 1, len);
              end
            end
          end
        end
        if (cfg.ff_mode == FfBypass && step != StepFinal && step != StepInit) begin
          for (int c = 0; c < Columns; c++) begin
            rot.known[c] = 1'b1;
            rot.value[c] = '{re: iss.sample.re, im: iss.sample.im};
            rot.value1[c] = two ?
            '{re: iss.ant1_sample.re, im: iss.ant1_sample.im}
            :
            '{re: 0, im: 0};
          end
        end
        issue_at[c0+cyc] = iss;
        rot_at[c0+cyc+StRotIn] = rot;
        if (step != StepFinal && (cfg.ff_mode != FfBypass || cfg.tim_on)) begin
          fm_sample_t [BehindW-1:0] history;
          fm_sample_t [BehindW-1:0] history1;
          for (int i = 0; i < BehindW; i++) begin
            history[i] = (step == StepInit) ? '0 : to_sample(sample_at(m, 0, 2 * j + 1 - i));
            history1[i] = (step == StepInit || !two) ? '0 :
                to_sample(sample_at(m, 1, 2 * j + 1 - i));
          end
          behind_at[c0+cyc+StBehind]  = history;
          behind1_at[c0+cyc+StBehind] = history1;
        end
        if (step == StepFinal) begin
          filter_t f;
          for (int i = 0; i < FfTapsAll; i++) f[i] = '{re: 0, im: 0};
          if (cfg.ff_mode == FfSurvivor) f = model_taps[m][p][best];
          if (cfg.ff_mode == FfShared) f = shared_taps[m];
          final_at[c0+cyc+StFinal] = f;
        end
      end

      // Destinations of the group's butterflies
      if (step != StepFinal) begin
        for (int s = 0; s < states; s++) begin
          if (src_in_group[s] && (s >> (n - k)) == 0) begin
            for (int x = 0; x < size_u; x++) dest_list.push_back((s << k) | x);
          end
        end
      end

      // Select cycles of the group
      last = c0 + gi * group_len + group_len - 1;
      for (int o = 0; o < outs; o++) begin
        int sat_in_cycle;
        est_event_t est_event;
        sel_cycle = last + StSel + o;
        sl = fm_sel_t'({64{random_word()}});
        sl.valid = 1'b1;
        sl.ctx = CtxW'(ctx_id[m]);
        sl.step = step;
        sl.step_last = gi == groups - 1 && o == outs - 1;
        sl.bank = !p[0];
        sl.cfg = cfg;
        sat_in_cycle = 0;
        for (int c = 0; c < GMaxAll; c++) begin
          sl.lane[c].valid = 1'b0;
          eps_lanes[c] = fm_cy_t'(random_word());
          eps1_lanes[c] = fm_cy_t'(random_word());
        end
        for (int i = 0; i < size_g; i++) begin
          int d, y, src, metric;
          bit sv;
          cpx_t eps[2];
          write_expect_t wr;
          d = dest_list[o*size_g+i];
          col = int'(fm_column(StateW'(d), cfg.n, cfg.k, geom.g_log));
          y = (step == StepInit) ? 0 : $urandom_range(size_u - 1);
          src = int'(fm_pred(StateW'(d), cfg.n, cfg.k, LabelW'(y)));
          eps[0] = next_eps(m);
          eps[1] = next_eps(m);
          sv = $urandom_range(5) != 0;
          metric = (metric_base + $urandom_range(300)) % (1 << MetW);
          lane = fm_sel_lane_t'({4{random_word()}});
          lane.valid = 1'b1;
          lane.state = StateW'(d);
          lane.row = fm_row(StateW'(d), cfg.slot_base, geom.g_log);
          lane.y = LabelW'(y);
          lane.win_pos = column_mode ? LabelW'(fm_column(StateW'(src), cfg.n, cfg.k, geom.g_log)) :
              LabelW'(y);
          lane.sv = sv;
          lane.metric = MetW'(metric);
          sl.lane[col] = lane;
          eps_lanes[col].re = YW'(eps[0].re);
          eps_lanes[col].im = YW'(eps[0].im);
          eps1_lanes[col].re = YW'(eps[1].re);
          eps1_lanes[col].im = YW'(eps[1].im);

          // Best state of the step for mode 2
          if (!best_found || best_before(sv, metric, d, best_valid, best_metric, best_state)) begin
            best_found = 1'b1;
            best_valid = sv;
            best_metric = metric;
            best_state = d;
            best_eps = eps;
          end

          // Copy on select for mode 1
          if (cfg.ff_mode == FfSurvivor) begin
            filter_t b;
            cpx_t z[2];
            cpx_t corr;
            bit tap_hit[2];
            bit z_hit[2];
            b = (step == StepInit) ? start_taps(ctx_start[m], len, two) : model_taps[m][p][src];
            z[1] = '{re: 0, im: 0};
            for (int a = 0; a < antennas; a++) begin
              tap_hit[a] = 1'b0;
              z_hit[a]   = 1'b0;
              if (step == StepInit) begin
                z[a] = output_of(look[src][a], z_hit[a]);
              end else begin
                tap_hit[a] = lms_step(b, eps[a], alpha, m, a, j, len);
                corr = mul(eps[a], lag[a], 1'b0);
                z[a].re = clamp(rnd((look[src][a].re <<< 8) - longint'(alpha) * corr.re, 22), 12,
                                z_hit[a]);
                z[a].im = clamp(rnd((look[src][a].im <<< 8) - longint'(alpha) * corr.im, 22), 12,
                                z_hit[a]);
              end
            end
            if (two && !tap_hit[0] && !z_hit[0] && (tap_hit[1] || z_hit[1])) begin
              second_only_saturations++;
            end
            if (two) begin
              tap_hit[0] = tap_hit[0] || tap_hit[1];
              z_hit[0]   = z_hit[0] || z_hit[1];
            end
            model_taps[m][!p[0]][d] = b;
            model_z[m][!p[0]][d] = z;
            sat_in_cycle += int'(tap_hit[0]) + int'(z_hit[0]);
            wr.deadline = sel_cycle + WriteDelay;
            wr.state = d;
            wr.addr = {!p[0], BlockW'(ctx_block[m]), 4'(d)};
            wr.taps = b;
            wr.z = z[0];
            wr.z1 = z[1];
            write_queue.push_back(wr);
          end
        end

        // Estimator events that the filter's merge must add in
        est_event.valid = $urandom_range(3) == 0;
        est_event.count = est_event.valid ? $urandom_range(size_g, 1) : 0;
        est_event.ctx = ctx_id[m];
        est_at[sel_cycle+EstSatDelay] = est_event;
        if (cfg.ff_mode == FfShared && sl.step_last) sat_in_cycle += shared_pending[m];
        sat_at[sel_cycle+SatDelay] = '{count: sat_in_cycle + est_event.count, ctx: ctx_id[m]};
        sel_at[sel_cycle] = sl;
        eps_at[sel_cycle+StEps-StSel] = eps_lanes;
        eps1_at[sel_cycle+StEps-StSel] = eps1_lanes;
      end
    end

    if (cfg.ff_mode == FfShared && step != StepFinal) begin
      shared_taps[m] = new_taps;
      shared_z[m] = new_z;
      if (step != StepInit) begin
        shared_best_known[m] = 1'b1;
        shared_best_eps[m]   = best_eps;
      end
    end

    if ($test$plusargs("trace")) begin
      $display("plan ctx %0d step %s symbol %0d at %0d, %0d cycles", ctx_id[m], step.name(), j, c0,
               cycles);
    end

    // Context timing and next step
    ctx_bank[m] = (step == StepFinal) ? p : 1 - p;
    ctx_ready_at[m] = c0 + cycles + StWriteFf + outs;
    mode_steps[int'(cfg.ff_mode)]++;
    if (two) two_steps[int'(cfg.ff_mode)]++;
    if ($test$plusargs("trace")) $display("ready at %0d", ctx_ready_at[m]);
    if (step == StepInit) begin
      ctx_next[m] = StepData;
    end else if (step == StepFinal) begin
      ctx_bursts[m]++;
      if (ctx_bursts[m] < BurstsPerContext) start_burst(m);
    end else begin
      ctx_symbol[m]++;
      ctx_steps_left[m]--;
      if (ctx_steps_left[m] == 0) ctx_next[m] = StepFinal;
      else ctx_next[m] = fm_step_e'($urandom_range(3, 1));
    end
    return 1'b1;
  endfunction

  function automatic string cpx_text(longint re, longint im);
    return $sformatf("(%0d, %0d)", re, im);
  endfunction

  // Output checks of the current cycle
  function automatic void check_outputs();
    write_expect_t wr;

    if (rot_at.exists(now)) begin
      for (int c = 0; c < Columns; c++) begin
        if (rot_at[now].known[c]) begin
          rot_checks++;
          check(
              rot_in[c].re == SampleW'(rot_at[now].value[c].re) &&
                rot_in[c].im == SampleW'(rot_at[now].value[c].im),
              $sformatf(
              "column %0d rotator input %s, expected %s",
              c,
              cpx_text(
                  rot_in[c].re, rot_in[c].im
              ),
              cpx_text(
                  rot_at[now].value[c].re, rot_at[now].value[c].im
              )
              ));
          check(
              rot_in1[c].re == SampleW'(rot_at[now].value1[c].re) &&
                rot_in1[c].im == SampleW'(rot_at[now].value1[c].im),
              $sformatf(
              "column %0d antenna 1 rotator input %s, expected %s",
              c,
              cpx_text(
                  rot_in1[c].re, rot_in1[c].im
              ),
              cpx_text(
                  rot_at[now].value1[c].re, rot_at[now].value1[c].im
              )
              ));
        end
      end
      rot_at.delete(now);
    end

    if (behind_at.exists(now)) begin
      for (int i = 0; i < BehindW; i++) begin
        behind_checks++;
        check(tim_behind[i] == behind_at[now][i], $sformatf(
              "history sample %0d for the timing epoch %s, expected %s",
              i,
              cpx_text(
                  tim_behind[i].re, tim_behind[i].im
              ),
              cpx_text(
                  behind_at[now][i].re, behind_at[now][i].im
              )
              ));
      end
      behind_at.delete(now);
    end

    if (behind1_at.exists(now)) begin
      for (int i = 0; i < BehindW; i++) begin
        behind_checks++;
        check(tim_behind1[i] == behind1_at[now][i], $sformatf(
              "antenna 1 history sample %0d for the timing epoch %s, expected %s",
              i,
              cpx_text(
                  tim_behind1[i].re, tim_behind1[i].im
              ),
              cpx_text(
                  behind1_at[now][i].re, behind1_at[now][i].im
              )
              ));
      end
      behind1_at.delete(now);
    end

    if (final_at.exists(now)) begin
      for (int i = 0; i < FfTapsAll; i++) begin
        fm_tap_t expected;
        expected = (i < Taps) ? to_tap(final_at[now][i]) : fm_tap_t'(0);
        check(final_ff_taps[i] == expected, $sformatf(
              "final filter tap %0d is %s, expected %s",
              i,
              cpx_text(
                  final_ff_taps[i].re, final_ff_taps[i].im
              ),
              cpx_text(
                  expected.re, expected.im
              )
              ));
      end
      final_at.delete(now);
    end

    if (dut.slot_wr_en) begin
      if (write_queue.size() == 0) begin
        check(1'b0, "unexpected filter slot write");
      end else begin
        wr = write_queue.pop_front();
        write_checks++;
        check(wr.deadline == now, $sformatf(
              "slot write of state %0d at cycle %0d, expected %0d", wr.state, now, wr.deadline));
        check(dut.slot_wr_addr == wr.addr, $sformatf(
              "slot write address %0h for state %0d, expected %0h",
              dut.slot_wr_addr,
              wr.state,
              wr.addr
              ));
        for (int i = 0; i < Taps; i++) begin
          check(dut.slot_wr_data.taps[i] == to_tap(wr.taps[i]), $sformatf(
                "state %0d tap %0d is %s, expected %s",
                wr.state,
                i,
                cpx_text(
                    dut.slot_wr_data.taps[i].re, dut.slot_wr_data.taps[i].im
                ),
                cpx_text(
                    wr.taps[i].re, wr.taps[i].im
                )
                ));
        end
        check(dut.slot_wr_data.z == to_sample(wr.z), $sformatf(
              "state %0d next output %s, expected %s",
              wr.state,
              cpx_text(
                  dut.slot_wr_data.z.re, dut.slot_wr_data.z.im
              ),
              cpx_text(
                  wr.z.re, wr.z.im
              )
              ));
        check(dut.slot_wr_data.z1 == to_sample(wr.z1), $sformatf(
              "state %0d antenna 1 next output %s, expected %s",
              wr.state,
              cpx_text(
                  dut.slot_wr_data.z1.re, dut.slot_wr_data.z1.im
              ),
              cpx_text(
                  wr.z1.re, wr.z1.im
              )
              ));
      end
    end
    while (write_queue.size() > 0 && write_queue[0].deadline < now) begin
      check(1'b0, $sformatf("missed the slot write of state %0d", write_queue[0].state));
      void'(write_queue.pop_front());
    end

    if (sat_at.exists(now)) begin
      check(
          sat_valid == (sat_at[now].count != 0) && int'(sat_count) == sat_at[now].count, $sformatf(
          "saturation count %0d (valid %0b), expected %0d", sat_count, sat_valid, sat_at[now].count
          ));
      if (sat_at[now].count != 0) begin
        saturations_seen++;
        check(int'(sat_ctx) == sat_at[now].ctx, $sformatf(
              "saturation context %0d, expected %0d", sat_ctx, sat_at[now].ctx));
      end
      sat_at.delete(now);
    end else begin
      check(!sat_valid, "saturation reported without a select cycle");
    end
  endfunction

  // Inputs of the current cycle
  function automatic void drive_inputs();
    issue = issue_at.exists(now) ? issue_at[now] : '0;
    issue_at.delete(now);
    sel = sel_at.exists(now) ? sel_at[now] : '0;
    sel_at.delete(now);
    sel_eps = eps_at.exists(now) ? eps_at[now] : fm_cy_t'(random_word());
    eps_at.delete(now);
    sel_eps1 = eps1_at.exists(now) ? eps1_at[now] : fm_cy_t'(random_word());
    eps1_at.delete(now);
    est_sat_valid = 1'b0;
    est_sat_ctx   = CtxW'(random_word());
    est_sat_count = '0;
    if (est_at.exists(now)) begin
      est_sat_valid = est_at[now].valid;
      est_sat_ctx   = CtxW'(est_at[now].ctx);
      est_sat_count = ($clog2(GMaxAll + 1))'(est_at[now].count);
      est_at.delete(now);
    end
  endfunction

  function automatic bit schedule_empty();
    return issue_at.size() == 0 && sel_at.size() == 0 && rot_at.size() == 0 &&
        final_at.size() == 0 && sat_at.size() == 0 && write_queue.size() == 0 &&
        behind_at.size() == 0 && behind1_at.size() == 0 &&
        eps_at.size() == 0 && eps1_at.size() == 0 && est_at.size() == 0;
  endfunction

  // Reset in mid-traffic: everything in flight is lost and every context starts a new burst
  function automatic void reset_schedule();
    issue_at.delete();
    sel_at.delete();
    eps_at.delete();
    eps1_at.delete();
    est_at.delete();
    rot_at.delete();
    behind_at.delete();
    behind1_at.delete();
    final_at.delete();
    sat_at.delete();
    write_queue.delete();
    for (int m = 0; m < Contexts; m++) begin
      if (ctx_bursts[m] < BurstsPerContext) start_burst(m);
      ctx_ready_at[m] = now;
    end
  endfunction

  // Main loop
  longint issue_free;
  longint reset_at;
  int reset_cycles;
  bit all_done;

  initial begin
    issue = '0;
    sel = '0;
    sel_eps = '0;
    sel_eps1 = '0;
    est_sat_valid = 1'b0;
    est_sat_ctx = '0;
    est_sat_count = '0;
    now = 0;
    issue_free = 0;
    for (int m = 0; m < Contexts; m++) begin
      ctx_bank[m] = $urandom_range(1);
      ctx_bursts[m] = 0;
      ctx_ready_at[m] = 0;
      start_burst(m);
    end
    reset_at = -1;
    reset_cycles = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      now++;

      if (rst_n) check_outputs();

      if (reset_at < 0 && ctx_bursts[0] == 2 && ctx_next[0] == StepData) begin
        reset_at = now + $urandom_range(40);
      end
      if (now == reset_at) begin
        rst_n = 1'b0;
        reset_cycles = 3;
        reset_schedule();
        issue_free = now + reset_cycles;
        $display("cycle %0d: reset in mid-traffic", now);
      end else if (reset_cycles > 0) begin
        reset_cycles--;
        if (reset_cycles == 0) rst_n = 1'b1;
        for (int m = 0; m < Contexts; m++) ctx_ready_at[m] = now + 1;
      end

      if (rst_n && reset_cycles == 0 && now >= issue_free && $urandom_range(9) != 0) begin
        int ready[$];
        ready.delete();
        for (int m = 0; m < Contexts; m++) begin
          if (ctx_bursts[m] < BurstsPerContext && ctx_ready_at[m] <= now) ready.push_back(m);
        end
        if (ready.size() > 0) begin
          int m;
          longint length;
          m = ready[$urandom_range(ready.size()-1)];
          length = (ctx_next[m] == StepFinal) ? 1 : (1 << geometry_of(ctx_cfg[m]).cyc_log);
          if (plan_step(m, now)) issue_free = now + length;
        end
      end

      drive_inputs();

      all_done = 1'b1;
      for (int m = 0; m < Contexts; m++) begin
        if (ctx_bursts[m] < BurstsPerContext) all_done = 1'b0;
      end
      if ((all_done && schedule_empty()) || now > Watchdog) break;
    end

    repeat (4) @(negedge clk);
    check(now <= Watchdog, "watchdog expired");
    check(write_checks > 200, $sformatf("only %0d slot writes checked", write_checks));
    check(rot_checks > 200, $sformatf("only %0d rotator inputs checked", rot_checks));
    check(behind_checks > 200, $sformatf("only %0d history samples checked", behind_checks));
    check(saturations_seen > 5, $sformatf("only %0d saturation events seen", saturations_seen));
    for (int high = 0; high < 2; high++) begin
      for (int moved = 0; moved < 2; moved++) begin
        check(bound_landings[high][moved] > 0, $sformatf(
              "no tap update ended exactly on the %s bound with a %s step",
              high ? "upper" : "lower",
              moved ? "nonzero" : "zero"
              ));
      end
    end
    for (int md = 0; md < 3; md++) begin
      check(mode_steps[md] > 20, $sformatf("only %0d steps in filter mode %0d", mode_steps[md], md
            ));
      check(two_steps[md] > 10, $sformatf(
            "only %0d two-antenna steps in filter mode %0d", two_steps[md], md));
    end
    check(second_only_saturations > 0, "no saturation came from antenna 1 alone");
    $display("fm_ffe_tb: %0d checks, %0d slot writes, %0d rotator inputs, %0d saturation events",
             checks, write_checks, rot_checks, saturations_seen);
    $display("fm_ffe_tb: two-antenna steps %0d bypass, %0d mode 1, %0d mode 2, %0d %s",
             two_steps[int'(FfBypass)], two_steps[int'(FfSurvivor)], two_steps[int'(FfShared)],
             second_only_saturations, "steps or destinations saturated by antenna 1 alone");
    $display(
        "fm_ffe_tb: tap updates ending on +32767 %0d (%0d stepped), on -32768 %0d (%0d stepped)",
        bound_landings[1][0] + bound_landings[1][1], bound_landings[1][1],
        bound_landings[0][0] + bound_landings[0][1], bound_landings[0][1]);
    check(reset_at >= 0, "the run did not reach the mid-traffic reset");
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d failures", failures);
    $finish;
  end

endmodule
