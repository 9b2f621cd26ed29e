// Random step sequences through fm_est against a per-survivor LMS and RLS reference model,
// with one and two antennas
module fm_est_tb;
  import fm_pkg::*;

`ifdef FM_TB_SMALL
  localparam fm_cfg_t CFG = FM_CFG_SMALL;
`else
  localparam fm_cfg_t CFG = FM_CFG_LARGE;
`endif

  localparam int Taps = int'(CFG.taps);
  localparam int Half = Taps / 2;  // antenna 1's tap i is slot tap Half + i
  localparam int Columns = int'(CFG.g_max);
  localparam int LanesLog = $clog2(int'(CFG.lanes));
  localparam int GMaxLog = $clog2(int'(CFG.g_max));
  localparam int Rows = int'(CFG.slots) / Columns;
  localparam int RowsW = $clog2(Rows);
  localparam int TailLabels = Taps - 1;
  localparam int MaxStates = 1 << StateW;
  localparam int Contexts = 3;
  localparam int BurstsPerContext = 12;
  localparam longint Watchdog = 400000;
  localparam int ReportLimit = 40;
  localparam int WriteDeadline = StWrite - StSel - 1;
  localparam int SatDelay = 4;
  localparam int RlsWriteDeadline = StWriteRls - StSel - 1;
  localparam int RlsSatDelay = SatDelay + StWriteRls - StWrite;
  localparam int SavedDelay = StFinal + 3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Reset starts with an edge, before the first clock
  initial #1 rst_n = 1'b0;

  // Design under test
  fm_issue_t                                  issue;
  fm_tail_t  [                   GMaxAll-1:0] tail;
  fm_sel_t                                    sel;
  fm_isi_t   [                   GMaxAll-1:0] fwd_isi;
  fm_tap_t   [                   GMaxAll-1:0] fwd_f0;
  fm_isi_t   [                   GMaxAll-1:0] fwd_ant1_isi;
  fm_tap_t   [                   GMaxAll-1:0] fwd_ant1_f0;
  fm_taps_t                                   final_taps;
  logic                                       sat_valid;
  logic      [                      CtxW-1:0] sat_ctx;
  logic      [         $clog2(GMaxAll+1)-1:0] sat_count;
  logic                                       rls_sat_valid;
  logic      [                      CtxW-1:0] rls_sat_ctx;
  logic      [         $clog2(GMaxAll+1)-1:0] rls_sat_count;
  logic                                       saved_wr_en;
  logic      [$clog2(int'(CFG.contexts))-1:0] saved_wr_ctx;

  fm_est #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .tail         (tail),
      .sel          (sel),
      .saved_wr_en  (saved_wr_en),
      .saved_wr_ctx (saved_wr_ctx),
      .fwd_isi      (fwd_isi),
      .fwd_f0       (fwd_f0),
      .fwd_ant1_isi (fwd_ant1_isi),
      .fwd_ant1_f0  (fwd_ant1_f0),
      .final_taps   (final_taps),
      .sat_valid    (sat_valid),
      .sat_ctx      (sat_ctx),
      .sat_count    (sat_count),
      .rls_sat_valid(rls_sat_valid),
      .rls_sat_ctx  (rls_sat_ctx),
      .rls_sat_count(rls_sat_count)
  );

  // Bookkeeping
  int unsigned checks;
  int unsigned failures;
  int unsigned write_checks;
  int unsigned read_checks;
  int unsigned saturations_seen;
  int unsigned steps_run[int];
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
    int re;
    int im;
  } cpx_t;

  typedef struct {
    longint re;
    longint im;
  } wide_t;

  typedef cpx_t taps_model_t[TapsAll];

  function automatic cpx_t point_of(int m_log, int label);
    cpx_t pt;
    int   i_idx;
    int   q_idx;
    int l0, l1, l2, l3;
    l0 = label & 1;
    l1 = (label >> 1) & 1;
    l2 = (label >> 2) & 1;
    l3 = (label >> 3) & 1;
    case (m_log)
      1: pt = '{re: (l0 != 0) ? -24 : 24, im: 0};
      2: begin
        case (label & 3)
          0: pt = '{re: 17, im: 17};
          1: pt = '{re: -17, im: 17};
          2: pt = '{re: -17, im: -17};
          default: pt = '{re: 17, im: -17};
        endcase
      end
      3: begin
        case (label & 7)
          0: pt = '{re: 24, im: 0};
          1: pt = '{re: 17, im: 17};
          2: pt = '{re: 0, im: 24};
          3: pt = '{re: -17, im: 17};
          4: pt = '{re: -24, im: 0};
          5: pt = '{re: -17, im: -17};
          6: pt = '{re: 0, im: -24};
          default: pt = '{re: 17, im: -17};
        endcase
      end
      default: begin
        i_idx = 2 * l3 + l1;
        q_idx = 2 * (l2 ^ l3) + (l0 ^ l1);
        pt = '{re: 8 * (2 * i_idx - 3), im: 8 * (2 * q_idx - 3)};
      end
    endcase
    return pt;
  endfunction

  function automatic longint rnd(longint x, int s);
    return (x + (longint'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic int sat16(longint x, ref bit saturated);
    if (x > 32767) begin
      saturated = 1'b1;
      return 32767;
    end
    if (x < -32768) begin
      saturated = 1'b1;
      return -32768;
    end
    return int'(x);
  endfunction

  function automatic int tail_label(logic [TailW-1:0] t, int i);
    return int'((t >> (LabelW * (i - 1))) & 4'hf);
  endfunction

  // ISI of the antenna whose tap 0 is slot tap base
  function automatic wide_t isi_of(taps_model_t f, logic [TailW-1:0] t, int l, int m_log, int base);
    wide_t sum;
    cpx_t  a;
    sum = '{re: 0, im: 0};
    for (int i = 1; i <= l; i++) begin
      a = point_of(m_log, tail_label(t, i));
      sum.re += longint'(f[base+i].re) * a.re - longint'(f[base+i].im) * a.im;
      sum.im += longint'(f[base+i].re) * a.im + longint'(f[base+i].im) * a.re;
    end
    return sum;
  endfunction

  int unsigned ant1_only_saturations;
  int unsigned rls_ant1_only_saturations;

  // LMS update of one survivor; returns whether any component saturated. With two antennas,
  // antenna a's taps start at slot tap a·Half and take its own error.
  function automatic bit lms_of(ref taps_model_t f, input logic [TailW-1:0] t, input int label,
                                input cpx_t e, input int l, input int m_log, input int mu,
                                input bit hold_f0, input bit two, input cpx_t e1);
    bit saturated[2];
    cpx_t a;
    cpx_t ea;
    longint grad_re;
    longint grad_im;
    int base;
    saturated = '{1'b0, 1'b0};
    for (int ant = 0; ant < (two ? 2 : 1); ant++) begin
      base = ant * Half;
      ea   = (ant == 0) ? e : e1;
      // While a front filter adapts, f_0 keeps its value
      for (int i = hold_f0 ? 1 : 0; i <= l; i++) begin
        a = (i == 0) ? point_of(m_log, label) : point_of(m_log, tail_label(t, i));
        grad_re = longint'(ea.re) * a.re + longint'(ea.im) * a.im;
        grad_im = longint'(ea.im) * a.re - longint'(ea.re) * a.im;
        f[base+i].re =
            sat16(longint'(f[base+i].re) + rnd(longint'(mu) * grad_re, 14), saturated[ant]);
        f[base+i].im =
            sat16(longint'(f[base+i].im) + rnd(longint'(mu) * grad_im, 14), saturated[ant]);
      end
    end
    if (saturated[1] && !saturated[0]) ant1_only_saturations++;
    return saturated[0] || saturated[1];
  endfunction

  // RLS reference, written from the interface specification with 128-bit integers
  typedef logic signed [127:0] big_t;

  typedef struct {
    longint diag[4];
    longint off_re[6];
    longint off_im[6];
  } p_model_t;

  typedef struct {
    big_t re;
    big_t im;
  } bigc_t;

  function automatic big_t brnd(big_t x, int s);
    return (x + (big_t'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic int off_index(int i, int j);
    int idx;
    idx = 0;
    for (int a = 0; a < 4; a++) begin
      for (int b = a + 1; b < 4; b++) begin
        if (a == i && b == j) return idx;
        idx++;
      end
    end
    return -1;
  endfunction

  // Seed table from its definition, 2^16 over the middle of each interval
  function automatic longint seed_of(int i);
    return longint'($floor(8388608.0 / real'(129 + 2 * i) + 0.5));
  endfunction

  // Mantissa y (24 fraction bits) and leading-one position t of a positive d
  function automatic void recip_of(big_t d, output big_t y, output int t);
    big_t x;
    big_t h;
    t = 0;
    for (int b = 0; b < 127; b++) begin
      if (d[b]) t = b;
    end
    x = d >>> (t - 23);
    y = big_t'(seed_of(int'(x >>> 17) - 64)) <<< 8;
    for (int n = 0; n < 2; n++) begin
      h = brnd(x * y, 23);
      y = brnd(y * ((big_t'(1) <<< 25) - h), 24);
    end
  endfunction

  function automatic bigc_t p_at(p_model_t p, int i, int j);
    bigc_t v;
    if (i == j) v = '{re: big_t'(p.diag[i]), im: 0};
    else if (i < j)
      v = '{re: big_t'(p.off_re[off_index(i, j)]), im: big_t'(p.off_im[off_index(i, j)])};
    else v = '{re: big_t'(p.off_re[off_index(j, i)]), im: -big_t'(p.off_im[off_index(j, i)])};
    return v;
  endfunction

  function automatic longint clamp(big_t x, big_t lo, big_t hi, ref bit clamped);
    if (x > hi) begin
      clamped = 1'b1;
      return longint'(hi);
    end
    if (x < lo) begin
      clamped = 1'b1;
      return longint'(lo);
    end
    return longint'(x);
  endfunction

  int unsigned negative_s_seen;

  // RLS update of one survivor; returns whether a tap saturated or a P entry was clamped
  function automatic bit rls_of(ref taps_model_t f, ref p_model_t p, input logic [TailW-1:0] t,
                                input int label, input cpx_t e, input int l, input int m_log,
                                input bit ff_adapt, input int forget, input bit two,
                                input cpx_t e1);
    bit    active[4];
    cpx_t  a[4];
    bigc_t u[4];
    bigc_t uh[4];
    bigc_t k[4];
    bigc_t pij;
    big_t  s;
    big_t  d;
    big_t  y;
    big_t  v;
    big_t  tre;
    big_t  tim;
    int    exponent;
    int    w_exponent;
    bit    clamped;
    bit    ant1_saturated;
    p_model_t old;
    clamped = 1'b0;
    ant1_saturated = 1'b0;
    old = p;
    for (int i = 0; i < 4; i++) begin
      active[i] = i <= l && !(i == 0 && ff_adapt);
      a[i] = '{re: 0, im: 0};
      if (active[i]) a[i] = (i == 0) ? point_of(m_log, label) : point_of(m_log, tail_label(t, i));
    end
    s = 0;
    for (int i = 0; i < 4; i++) begin
      u[i] = '{re: 0, im: 0};
      if (!active[i]) continue;
      for (int j = 0; j < 4; j++) begin
        if (!active[j]) continue;
        pij = p_at(old, i, j);
        u[i].re += pij.re * a[j].re - pij.im * a[j].im;
        u[i].im += pij.re * a[j].im + pij.im * a[j].re;
      end
      s += big_t'(a[i].re) * u[i].re + big_t'(a[i].im) * u[i].im;
    end
    if (s < 0) negative_s_seen++;
    d = (big_t'(forget) <<< 20) + ((s < 0) ? big_t'(0) : s);
    recip_of(d, y, exponent);
    recip_of(big_t'(forget) <<< 20, v, w_exponent);
    for (int i = 0; i < 4; i++) begin
      uh[i] = '{re: brnd(u[i].re, 8), im: brnd(u[i].im, 8)};
      k[i]  = '{re: brnd(uh[i].re * y, exponent - 12), im: brnd(uh[i].im * y, exponent - 12)};
    end
    for (int i = 0; i < 4; i++) begin
      if (!active[i]) continue;
      for (int j = i; j < 4; j++) begin
        if (!active[j]) continue;
        tre = k[i].re * uh[j].re + k[i].im * uh[j].im;
        tim = k[i].im * uh[j].re - k[i].re * uh[j].im;
        if (i == j) begin
          p.diag[i] = clamp(brnd((big_t'(old.diag[i]) - brnd(tre, 20)) * v, 23), 0,
                            big_t'(32'h7FFF_FFFF), clamped);
        end else begin
          p.off_re[off_index(
              i, j
          )] = clamp(
              brnd(
                  (big_t'(old.off_re[off_index(i, j)]) - brnd(tre, 20)) * v, 23
              ),
              -big_t'(64'h8000_0000),
              big_t'(32'h7FFF_FFFF),
              clamped
          );
          p.off_im[off_index(
              i, j
          )] = clamp(
              brnd(
                  (big_t'(old.off_im[off_index(i, j)]) - brnd(tim, 20)) * v, 23
              ),
              -big_t'(64'h8000_0000),
              big_t'(32'h7FFF_FFFF),
              clamped
          );
        end
      end
      f[i].re = sat16(
          longint'(f[i].re) + longint'(brnd(
              big_t'(e.re) * k[i].re + big_t'(e.im) * k[i].im, 17
          )),
          clamped
      );
      f[i].im = sat16(
          longint'(f[i].im) + longint'(brnd(
              big_t'(e.im) * k[i].re - big_t'(e.re) * k[i].im, 17
          )),
          clamped
      );
      // Antenna 1's taps take the same gain with their own error
      if (two) begin
        f[Half+i].re = sat16(
            longint'(f[Half+i].re) + longint'(brnd(
                big_t'(e1.re) * k[i].re + big_t'(e1.im) * k[i].im, 17
            )),
            ant1_saturated
        );
        f[Half+i].im = sat16(
            longint'(f[Half+i].im) + longint'(brnd(
                big_t'(e1.im) * k[i].re - big_t'(e1.re) * k[i].im, 17
            )),
            ant1_saturated
        );
      end
    end
    if (ant1_saturated && !clamped) rls_ant1_only_saturations++;
    return clamped || ant1_saturated;
  endfunction

  // Per-context model: taps and tail of every state in both banks
  taps_model_t model_taps[Contexts][2][MaxStates];
  logic [TailW-1:0] model_tail[Contexts][2][MaxStates];
  bit model_known[Contexts][2][MaxStates];
  p_model_t model_p[Contexts][2][MaxStates];

  // Saved P of each context, written by a FINAL step unless its burst was aborted
  bit saved_rls_m[Contexts];
  bit saved_known_m[Contexts];
  p_model_t saved_p_m[Contexts];

  // Trellis settings under test: m_log, n, k, z, nu
  typedef struct {
    int m_log;
    int n;
    int k;
    int z;
    int nu;
  } setting_t;

  setting_t settings[$];

  initial begin
`ifdef FM_TB_SMALL
    settings.push_back('{2, 4, 2, 2, 0});  // 16-state QPSK, G = 1
    settings.push_back('{1, 3, 1, 1, 0});  // 8-state BPSK
    settings.push_back('{3, 3, 3, 3, 0});  // 8-state 8-PSK, a survivor spans two cycles
    settings.push_back('{3, 2, 1, 2, 2});  // 4-state TCM 8-PSK
    settings.push_back('{3, 4, 3, 3, 0});  // 16-state 8-PSK
    settings.push_back('{2, 2, 2, 2, 0});  // 4-state QPSK
`else
    settings.push_back('{4, 8, 4, 4, 0});  // 256-state 16-QAM, G = 2
    settings.push_back('{2, 6, 2, 2, 0});  // 64-state QPSK, two butterflies per cycle
    settings.push_back('{3, 2, 1, 2, 2});  // 4-state TCM 8-PSK
    settings.push_back('{4, 4, 4, 2, 4});  // 16-state coded 16-QAM, a survivor spans two cycles
    settings.push_back('{2, 4, 2, 2, 0});  // 16-state QPSK
    settings.push_back('{1, 3, 1, 1, 0});  // 8-state BPSK
    settings.push_back('{3, 6, 3, 3, 0});  // 64-state 8-PSK, G = 4
    settings.push_back('{1, 7, 1, 1, 0});  // 128-state BPSK, four butterflies per cycle
`endif
  end

  // Context slots of the testbench
  int ctx_id[Contexts];
  int ctx_base[Contexts];
  int ctx_rls_base[Contexts];
  fm_ctx_cfg_t ctx_cfg[Contexts];
  int ctx_bank[Contexts];
  int ctx_bursts[Contexts];
  int ctx_steps_left[Contexts];
  fm_step_e ctx_next[Contexts];
  longint ctx_ready_at[Contexts];
  fm_taps_t ctx_init_taps[Contexts];
  bit ctx_taps_saved[Contexts];

  initial begin
`ifdef FM_TB_SMALL
    ctx_id = '{1, 4, 7};
    ctx_base = '{3, 50, 100};
    ctx_rls_base = '{0, 0, 0};
`else
    ctx_id = '{5, 33, 62};
    ctx_base = '{0, 160, 320};
    ctx_rls_base = '{0, 64, 128};
`endif
  end

  // Cycle schedule
  typedef fm_tail_t [GMaxAll-1:0] tails_t;

  typedef struct packed {
    logic [GMaxAll-1:0] valid;
    fm_isi_t [GMaxAll-1:0] isi;
    fm_tap_t [GMaxAll-1:0] f0;
    fm_isi_t [GMaxAll-1:0] ant1_isi;
    fm_tap_t [GMaxAll-1:0] ant1_f0;
  } fwd_expect_t;

  typedef struct {
    longint deadline;
    int ctx;
    int state;
    logic [RowsW:0] addr;
    bit data_known;
    taps_model_t taps;
    p_model_t p;
  } write_expect_t;

  typedef struct {
    bit known;
    int count;
    int ctx;
  } sat_expect_t;

  fm_issue_t issue_at[longint];
  tails_t tail_at[longint];
  fm_sel_t sel_at[longint];
  fwd_expect_t fwd_at[longint];
  taps_model_t final_at[longint];
  sat_expect_t sat_at[longint];
  sat_expect_t rls_sat_at[longint];
  int saved_at[longint];
  write_expect_t write_queue[GMaxAll][$];
  write_expect_t rls_write_queue[RlsLanes][$];

  // What the RLS part of the run reached
  int unsigned rls_bursts;
  int unsigned rls_write_checks;
  int unsigned rls_saturations_seen;
  int unsigned forget_min_bursts;
  int unsigned forget_max_bursts;
  int unsigned shared_winners;
  int unsigned empty_regressor_bursts;
  int unsigned saved_restores;
  int unsigned saved_p_skipped;
  int unsigned two_lms_bursts;
  int unsigned two_rls_bursts;

  function automatic logic [31:0] random_word();
    return $urandom;
  endfunction

  function automatic cpx_t random_error();
    cpx_t e;
    case ($urandom_range(
        9
    ))
      0, 1: e = '{re: $urandom_range(65535) - 32768, im: $urandom_range(65535) - 32768};
      2:
      e = '{re: ($urandom_range(1)) ? 32767 : -32768, im: ($urandom_range(1)) ? 32767 : -32768};
      default: e = '{re: $urandom_range(800) - 400, im: $urandom_range(800) - 400};
    endcase
    return e;
  endfunction

  function automatic fm_tap_t to_tap(cpx_t c);
    fm_tap_t t;
    t.re = TapW'(c.re);
    t.im = TapW'(c.im);
    return t;
  endfunction

  // Butterfly group layout of one step
  function automatic fm_geom_t geometry_of(fm_ctx_cfg_t cfg);
    return fm_geometry(cfg, LanesLog, GMaxLog);
  endfunction

  // New burst of context m: trellis, estimator and INIT values
  function automatic void start_burst(int m);
    setting_t set;
    fm_ctx_cfg_t cfg;
    set = settings[(m+ctx_bursts[m]*Contexts)%settings.size()];
    cfg = fm_ctx_cfg_t'({
      random_word(),
      random_word(),
      random_word(),
      random_word(),
      random_word(),
      random_word(),
      random_word()
    });
    cfg.m_log = 3'(set.m_log);
    cfg.n = 4'(set.n);
    cfg.k = 3'(set.k);
    cfg.z = 3'(set.z);
    cfg.nu = 4'(set.nu);
    // A per-survivor filter is legal only up to 16 states
    if (cfg.ff_mode == FfSurvivor && set.n > 4) cfg.ff_mode = FfShared;
    cfg.l = 3'($urandom_range(Taps - 1));
    if (ctx_bursts[m] == 0) begin
      cfg.l = 3'(Taps - 1);
    end
    cfg.est = ($urandom_range(5) == 0) ? EstFixed : EstLms;
    case ($urandom_range(
        7
    ))
      0: cfg.mu = 16'hffff;
      1: cfg.mu = 16'($urandom);
      2: cfg.mu = 16'd0;
      default: cfg.mu = 16'($urandom_range(2000));
    endcase
    cfg.slot_base = RowW'(ctx_base[m]);

    // Two antennas with up to half the taps each
    cfg.two_antennas = 1'b0;
    if (ctx_bursts[m] > 0 && $urandom_range(2) == 0) begin
      cfg.two_antennas = 1'b1;
      cfg.l = 3'($urandom_range(Half - 1));
    end

    // RLS for up to 4 taps and 64 states, with the forgetting factor at both limits
    if (CFG.rls && set.n <= 6 && ($urandom_range(1) == 0 || saved_rls_m[m])) begin
      cfg.est = EstRls;
      if (saved_rls_m[m]) cfg.from_saved = $urandom_range(3) != 0;
      cfg.l = 3'($urandom_range(3));
      if (ctx_bursts[m] == 0) cfg.l = 3'd3;
      case ($urandom_range(
          3
      ))
        0: cfg.forget = ForgetMin;
        1: cfg.forget = ForgetMax;
        default: cfg.forget = 16'($urandom_range(int'(ForgetMax), int'(ForgetMin)));
      endcase
      case ($urandom_range(
          5
      ))
        0: cfg.mu = 16'hffff;
        1: cfg.mu = 16'd0;
        2: cfg.mu = 16'($urandom);
        default: cfg.mu = 16'($urandom_range(30000, 10000));
      endcase
      cfg.rls_base = 8'(ctx_rls_base[m]);
      if (ctx_bursts[m] > 0 && $urandom_range(4) == 0) begin
        cfg.l = 3'd0;
        cfg.ff_mode = FfSurvivor;
        cfg.ff_mu = 16'($urandom_range(65535, 1));
      end
      rls_bursts++;
      if (cfg.two_antennas) two_rls_bursts++;
      if (cfg.forget == ForgetMin) forget_min_bursts++;
      if (cfg.forget == ForgetMax) forget_max_bursts++;
      if (cfg.l == 0 && (cfg.ff_mode == FfSurvivor || cfg.ff_mode == FfShared) && cfg.ff_mu != 0) begin
        empty_regressor_bursts++;
      end
    end
    if (cfg.est == EstLms && cfg.two_antennas) two_lms_bursts++;

    // Burst control takes the taps from the saved state only when the antenna counts match,
    // which the testbench draws.
    ctx_taps_saved[m] = cfg.from_saved && $urandom_range(3) != 0;
    ctx_cfg[m] = cfg;
    for (int i = 0; i < TapsAll; i++) begin
      ctx_init_taps[m][i] = (i < Taps) ? fm_tap_t'(random_word()) : fm_tap_t'(0);
    end
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < MaxStates; s++) begin
        model_known[m][b][s] = 1'b0;
      end
    end
    ctx_steps_left[m] = (set.n >= 8) ? 3 : $urandom_range(9, 4);
    ctx_next[m] = StepInit;
    $display(
        "ctx %0d burst %0d: M %0d, %0d states, U %0d, L %0d, %s mu %0d, G %0d, R %0d, antennas %0d",
        ctx_id[m], ctx_bursts[m], 1 << set.m_log, 1 << set.n, 1 << set.k, cfg.l, cfg.est.name(),
        cfg.mu, 1 << geometry_of(cfg).g_log, 1 << geometry_of(cfg).r_log, cfg.two_antennas + 1);
  endfunction

  // Overwrite one source entry in the RLS memory and the model with an arbitrary P, which is
  // the only way to reach a P that is not positive definite and a negative aᴴPa.
  function automatic void poke_rls(int m, int p, int s);
`ifndef FM_TB_SMALL
`ifndef FM_GATE_CFG
    fm_ctx_cfg_t cfg;
    fm_geom_t geom;
    fm_rls_entry_t entry;
    int col;
    int addr;
    cfg  = ctx_cfg[m];
    geom = geometry_of(cfg);
    col  = int'(fm_column(StateW'(s), cfg.n, cfg.k, geom.g_log));
    addr = (p << 8) | (ctx_rls_base[m] + (s >> geom.g_log));
    for (int i = 0; i < 4; i++) begin
      model_p[m][p][s].diag[i] = longint'($urandom_range(32'h7FFF_FFFF));
      entry.p.diag[i] = PW'(model_p[m][p][s].diag[i]);
      entry.taps[i] = to_tap(model_taps[m][p][s][i]);
      entry.ant1_taps[i] = to_tap(model_taps[m][p][s][RlsTaps+i]);
    end
    for (int o = 0; o < 6; o++) begin
      model_p[m][p][s].off_re[o] = longint'(signed'(32'($urandom)));
      model_p[m][p][s].off_im[o] = longint'(signed'(32'($urandom)));
      entry.p.off[o].re = PW'(model_p[m][p][s].off_re[o]);
      entry.p.off[o].im = PW'(model_p[m][p][s].off_im[o]);
    end
    case (col)
      0: dut.g_rls.u_rls.g_memory[0].u_entries.mem_q[addr] = entry;
      1: dut.g_rls.u_rls.g_memory[1].u_entries.mem_q[addr] = entry;
      2: dut.g_rls.u_rls.g_memory[2].u_entries.mem_q[addr] = entry;
      default: dut.g_rls.u_rls.g_memory[3].u_entries.mem_q[addr] = entry;
    endcase
`endif
`endif
  endfunction

  // Plan every issue, tail, select and check of one step of context m starting at c0.
  // Returns 0, touching nothing, when one of its select cycles is already taken.
  function automatic bit plan_step(int m, longint c0);
    fm_ctx_cfg_t cfg;
    fm_geom_t geom;
    fm_step_e step;
    int n, k, g_log, groups, group_len, outs, cycles, size_g, size_u, states, p;
    bit column_mode;
    fm_issue_t iss;
    tails_t tails;
    fwd_expect_t fwd;
    fm_sel_t sl;
    fm_sel_lane_t lane;
    int dest_list[$];
    bit src_in_group[MaxStates];
    int best;
    longint last;
    longint sel_cycle;
    taps_model_t f;
    wide_t isi;
    int col;
    bit used_col[GMaxAll];
    int sat_in_cycle;
    bit sat_known;
    int lane_states[GMaxAll];
    bit saturated;
    bit rls;
    p_model_t pm;
    taps_model_t copied;
    int rls_sat_in_cycle;
    int winners[$];

    cfg = ctx_cfg[m];
    geom = geometry_of(cfg);
    step = ctx_next[m];
    rls = cfg.est == EstRls;
    n = cfg.n;
    k = cfg.k;
    g_log = geom.g_log;
    size_g = 1 << g_log;
    size_u = 1 << k;
    states = 1 << n;
    column_mode = g_log >= k && geom.r_log == 0;
    p = ctx_bank[m];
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

    // Select cycles must be free
    for (int gi = 0; gi < groups; gi++) begin
      for (int j = 0; j < outs; j++) begin
        if (sel_at.exists(c0 + gi * group_len + group_len - 1 + StSel + j)) return 1'b0;
      end
    end

    // An arbitrary P in a few sources of some RLS steps
    if (rls && step != StepInit && step != StepFinal && $urandom_range(7) == 0) begin
      for (int s = 0; s < states; s++) begin
        if (model_known[m][p][s] && $urandom_range(3) == 0) poke_rls(m, p, s);
      end
    end

    // FINAL reads one known state
    best = 0;
    if (step == StepFinal) begin
      int known_states[$];
      for (int s = 0; s < states; s++) begin
        if (model_known[m][p][s]) known_states.push_back(s);
      end
      best = (known_states.size() > 0) ? known_states[$urandom_range(known_states.size()-1)] :
          $urandom_range(states - 1);
    end

    for (int gi = 0; gi < groups; gi++) begin
      for (int s = 0; s < MaxStates; s++) src_in_group[s] = 1'b0;
      dest_list.delete();

      // Issue cycles of the group
      for (int cg = 0; cg < group_len; cg++) begin
        int cyc;
        cyc = gi * group_len + cg;
        iss = fm_issue_t'({
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word()
        });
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
        iss.init.taps = ctx_init_taps[m];
        iss.init.taps_saved = ctx_taps_saved[m];
        for (int c = 0; c < GMaxAll; c++) begin
          iss.src[c].valid = 1'b0;
          used_col[c] = 1'b0;
          tails[c] = fm_tail_t'(random_word());
        end
        fwd = '0;
        for (int pos = 0; pos < ((step == StepFinal) ? 1 : size_g); pos++) begin
          int s;
          s   = (step == StepFinal) ? best : int'(fm_source(cfg, geom, CycleW'(cyc), 4'(pos)));
          col = int'(fm_column(StateW'(s), cfg.n, cfg.k, geom.g_log));
          check(col < Columns && !used_col[col], $sformatf(
                "testbench geometry: source %0d of ctx %0d lands on a used column %0d",
                s,
                ctx_id[m],
                col
                ));
          used_col[col] = 1'b1;
          src_in_group[s] = 1'b1;
          iss.src[col].valid = 1'b1;
          iss.src[col].state = StateW'(s);
          iss.src[col].row = fm_row(StateW'(s), cfg.slot_base, geom.g_log);
          tails[col] = model_tail[m][p][s];
          if (TailLabels < 7) tails[col] &= (fm_tail_t'(1) << (LabelW * TailLabels)) - 1;
          if (step != StepInit && model_known[m][p][s]) begin
            f = model_taps[m][p][s];
            isi = isi_of(f, model_tail[m][p][s], cfg.l, cfg.m_log, 0);
            fwd.valid[col] = 1'b1;
            fwd.isi[col].re = IsiW'(isi.re);
            fwd.isi[col].im = IsiW'(isi.im);
            fwd.f0[col] = to_tap(f[0]);
            if (cfg.two_antennas) begin
              isi = isi_of(f, model_tail[m][p][s], cfg.l, cfg.m_log, Half);
              fwd.ant1_isi[col].re = IsiW'(isi.re);
              fwd.ant1_isi[col].im = IsiW'(isi.im);
              fwd.ant1_f0[col] = to_tap(f[Half]);
            end
          end
        end
        issue_at[c0+cyc] = iss;
        tail_at[c0+cyc+2] = tails;
        fwd_at[c0+cyc+StFwd] = fwd;
        if (step == StepFinal && model_known[m][p][best]) begin
          final_at[c0+cyc+StFinal] = model_taps[m][p][best];
        end

        // Burst control writes the saved state unless the burst was aborted.
        if (step == StepFinal && $urandom_range(3) != 0) begin
          saved_at[c0+cyc+SavedDelay] = ctx_id[m];
          saved_rls_m[m] = rls;
          saved_known_m[m] = model_known[m][p][best];
          saved_p_m[m] = model_p[m][p][best];
        end
      end

      // Destinations of the group's butterflies
      if (step != StepFinal) begin
        for (int s = 0; s < states; s++) begin
          if (src_in_group[s] && (s >> (n - k)) == 0) begin
            for (int x = 0; x < size_u; x++) dest_list.push_back((s << k) | x);
          end
        end
        check(dest_list.size() == outs * size_g, $sformatf(
              "testbench geometry: group %0d of ctx %0d has %0d destinations",
              gi,
              ctx_id[m],
              dest_list.size()
              ));
      end

      // Select cycles of the group
      last = c0 + gi * group_len + group_len - 1;
      for (int j = 0; j < outs; j++) begin
        sel_cycle = last + StSel + j;
        sl = fm_sel_t'({
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word(),
          random_word()
        });
        sl.valid = 1'b1;
        sl.ctx = CtxW'(ctx_id[m]);
        sl.step = step;
        sl.step_last = gi == groups - 1 && j == outs - 1;
        sl.bank = !p[0];
        sl.cfg = cfg;
        sl.init.taps = ctx_init_taps[m];
        sat_in_cycle = 0;
        rls_sat_in_cycle = 0;
        sat_known = 1'b1;
        winners.delete();
        for (int c = 0; c < GMaxAll; c++) begin
          sl.lane[c].valid = 1'b0;
          used_col[c] = 1'b0;
        end
        for (int i = 0; i < size_g; i++) begin
          int d, y, label, src;
          cpx_t e;
          cpx_t e1;
          write_expect_t wr;
          d   = dest_list[j*size_g+i];
          col = int'(fm_column(StateW'(d), cfg.n, cfg.k, geom.g_log));
          check(col < Columns && !used_col[col], $sformatf(
                "testbench geometry: destination %0d of ctx %0d lands on a used column %0d",
                d,
                ctx_id[m],
                col
                ));
          used_col[col] = 1'b1;
          y = $urandom_range(size_u - 1);
          label = $urandom_range((1 << cfg.m_log) - 1);
          e = random_error();
          src = int'(fm_pred(StateW'(d), cfg.n, cfg.k, LabelW'(y)));
          check(src_in_group[src], $sformatf(
                "testbench geometry: winner %0d of destination %0d is outside its group", src, d));
          lane = fm_sel_lane_t'({random_word(), random_word(), random_word(), random_word()});
          lane.valid = (step == StepInit) || ($urandom_range(19) != 0);
          lane.state = StateW'(d);
          lane.row = fm_row(StateW'(d), cfg.slot_base, geom.g_log);
          lane.y = LabelW'(y);
          lane.win_pos = column_mode ? LabelW'(fm_column(StateW'(src), cfg.n, cfg.k, geom.g_log)) :
              LabelW'(y);
          lane.label = LabelW'(label);
          lane.e.re = YW'(e.re);
          lane.e.im = YW'(e.im);
          // A one-antenna context must ignore whatever antenna 1's error holds
          e1 = random_error();
          if (cfg.two_antennas || $urandom_range(1) == 0) begin
            lane.ant1_e.re = YW'(e1.re);
            lane.ant1_e.im = YW'(e1.im);
          end
          sl.lane[col] = lane;
          lane_states[col] = d;
          if (!lane.valid) continue;

          // Reference copy-on-select
          wr.deadline = sel_cycle + (rls ? RlsWriteDeadline : WriteDeadline);
          wr.ctx = m;
          wr.state = d;
          wr.addr = {!p[0], RowsW'(lane.row)};
          if (rls) wr.addr = (RowsW + 1)'({!p[0], 8'(ctx_rls_base[m] + (d >> geom.g_log))});
          if (step == StepInit) begin
            for (int t = 0; t < TapsAll; t++) begin
              f[t] = '{re: int'(ctx_init_taps[m][t].re), im: int'(ctx_init_taps[m][t].im)};
            end
            copied = f;
            model_tail[m][!p[0]][d] = fm_tail_t'(random_word());
            model_known[m][!p[0]][d] = 1'b1;
            if (rls) begin
              if (cfg.from_saved && saved_rls_m[m] && ctx_taps_saved[m]) begin
                model_p[m][!p[0]][d] = saved_p_m[m];
                model_known[m][!p[0]][d] = saved_known_m[m];
                if (j == 0 && i == 0) saved_restores++;
              end else begin
                if (cfg.from_saved && saved_rls_m[m] && j == 0 && i == 0) saved_p_skipped++;
                for (int t = 0; t < 4; t++) begin
                  model_p[m][!p[0]][d].diag[t] = longint'(cfg.mu) <<< 15;
                end
                for (int t = 0; t < 6; t++) begin
                  model_p[m][!p[0]][d].off_re[t] = 0;
                  model_p[m][!p[0]][d].off_im[t] = 0;
                end
              end
            end
          end else begin
            f = model_taps[m][p][src];
            copied = f;
            pm = model_p[m][p][src];
            saturated = 1'b0;
            if (cfg.est == EstLms) begin
              saturated = lms_of(
                  f,
                  model_tail[m][p][src],
                  label,
                  e,
                  cfg.l,
                  cfg.m_log,
                  cfg.mu,
                  cfg.ff_mode != FfBypass && cfg.ff_mu != 0,
                  cfg.two_antennas,
                  e1
              );
            end else if (rls) begin
              saturated = rls_of(
                  f,
                  pm,
                  model_tail[m][p][src],
                  label,
                  e,
                  cfg.l,
                  cfg.m_log,
                  (cfg.ff_mode == FfSurvivor || cfg.ff_mode == FfShared) && cfg.ff_mu != 0,
                  int'(cfg.forget),
                  cfg.two_antennas,
                  e1
              );
              if (src inside {winners}) shared_winners++;
              winners.push_back(src);
            end
            if (!model_known[m][p][src]) sat_known = 1'b0;
            else if (saturated && rls) rls_sat_in_cycle++;
            else if (saturated) sat_in_cycle++;
            model_tail[m][!p[0]][d] = (model_tail[m][p][src] << LabelW) | fm_tail_t'(label);
            model_known[m][!p[0]][d] = model_known[m][p][src];
            model_p[m][!p[0]][d] = pm;
          end
          if (TailLabels < 7) begin
            model_tail[m][!p[0]][d] &= (fm_tail_t'(1) << (LabelW * TailLabels)) - 1;
          end
          model_taps[m][!p[0]][d] = f;
          wr.data_known = model_known[m][!p[0]][d];
          wr.taps = f;
          wr.p = model_p[m][!p[0]][d];
`ifndef FM_GATE_CFG
          if (rls) begin
            // The tap memory of an RLS context takes a plain copy, which keeps taps 4 to 7.
            rls_write_queue[col].push_back(wr);
            wr.deadline = sel_cycle + WriteDeadline;
            wr.addr = {!p[0], RowsW'(lane.row)};
            wr.taps = copied;
          end
          write_queue[col].push_back(wr);
`endif
        end
        sel_at[sel_cycle] = sl;
        if (rls) begin
          rls_sat_at[sel_cycle+RlsSatDelay] = '{
              known: sat_known,
              count: rls_sat_in_cycle,
              ctx: ctx_id[m]
          };
        end else begin
          sat_at[sel_cycle+SatDelay] = '{known: sat_known, count: sat_in_cycle, ctx: ctx_id[m]};
        end
      end
    end

    // Context timing and next step
    ctx_bank[m] = (step == StepFinal) ? p : 1 - p;
    ctx_ready_at[m] = c0 + cycles + (rls ? StWriteRls : StWrite) + outs;
    if ($test$plusargs("trace"))
      $display(
          "plan ctx %0d step %0d at %0d cycles %0d outs %0d ready %0d",
          ctx_id[m],
          step,
          c0,
          cycles,
          outs,
          ctx_ready_at[m]
      );
    steps_run[int'(step)] = steps_run.exists(int'(step)) ? steps_run[int'(step)] + 1 : 1;
    if (step == StepInit) begin
      ctx_next[m] = StepData;
    end else if (step == StepFinal) begin
      ctx_bursts[m]++;
      if (ctx_bursts[m] < BurstsPerContext) start_burst(m);
    end else begin
      ctx_steps_left[m]--;
      if (ctx_steps_left[m] == 0) ctx_next[m] = StepFinal;
      else ctx_next[m] = fm_step_e'($urandom_range(3, 1));
    end
    return 1'b1;
  endfunction

  function automatic string tap_text(fm_tap_t t);
    return $sformatf("(%0d, %0d)", t.re, t.im);
  endfunction

  function automatic string isi_text(fm_isi_t t);
    return $sformatf("(%0d, %0d)", t.re, t.im);
  endfunction

  // Output checks of the current cycle
  function automatic void check_outputs();
    fm_tap_t expected;
    fm_tap_t stored;
    logic [RowsW:0] address;
    write_expect_t wr;

    if (fwd_at.exists(now)) begin
      for (int c = 0; c < Columns; c++) begin
        if (fwd_at[now].valid[c]) begin
          read_checks++;
          check(fwd_isi[c] == fwd_at[now].isi[c], $sformatf(
                "column %0d isi %s, expected %s",
                c,
                isi_text(
                    fwd_isi[c]
                ),
                isi_text(
                    fwd_at[now].isi[c]
                )
                ));
          check(fwd_f0[c] == fwd_at[now].f0[c], $sformatf(
                "column %0d f0 %s, expected %s", c, tap_text(fwd_f0[c]), tap_text(fwd_at[now].f0[c])
                ));
          check(fwd_ant1_isi[c] == fwd_at[now].ant1_isi[c], $sformatf(
                "column %0d antenna 1 isi %s, expected %s",
                c,
                isi_text(
                    fwd_ant1_isi[c]
                ),
                isi_text(
                    fwd_at[now].ant1_isi[c]
                )
                ));
          check(fwd_ant1_f0[c] == fwd_at[now].ant1_f0[c], $sformatf(
                "column %0d antenna 1 f0 %s, expected %s",
                c,
                tap_text(
                    fwd_ant1_f0[c]
                ),
                tap_text(
                    fwd_at[now].ant1_f0[c]
                )
                ));
        end
      end
      fwd_at.delete(now);
    end

    if (final_at.exists(now)) begin
      for (int i = 0; i < TapsAll; i++) begin
        expected = (i < Taps) ? to_tap(final_at[now][i]) : fm_tap_t'(0);
        check(final_taps[i] == expected, $sformatf(
              "final tap %0d is %s, expected %s", i, tap_text(final_taps[i]), tap_text(expected)));
      end
      final_at.delete(now);
    end

`ifndef FM_GATE_CFG
    // Every tap write is the winner's taps updated with its branch, in order per column
    for (int c = 0; c < GMaxAll; c++) begin
      if (dut.lms_wr_en[c]) begin
        if (c >= Columns || write_queue[c].size() == 0) begin
          check(1'b0, $sformatf("unexpected tap write in column %0d", c));
        end else begin
          wr = write_queue[c].pop_front();
          write_checks++;
          address = {dut.lms_wr_bank, dut.lms_wr_row[c]};
          check(address == wr.addr, $sformatf(
                "column %0d wrote address %0h for state %0d, expected %0h",
                c,
                address,
                wr.state,
                wr.addr
                ));
          if (wr.data_known) begin
            for (int i = 0; i < Taps; i++) begin
              stored   = dut.lms_wr_taps[c][i];
              expected = to_tap(wr.taps[i]);
              check(stored == expected, $sformatf(
                    "column %0d state %0d of ctx %0d: stored tap %0d is %s, expected %s",
                    c,
                    wr.state,
                    ctx_id[wr.ctx],
                    i,
                    tap_text(
                        stored
                    ),
                    tap_text(
                        expected
                    )
                    ));
            end
          end
        end
      end
      while (write_queue[c].size() > 0 && write_queue[c][0].deadline < now) begin
        check(1'b0, $sformatf("column %0d missed the write of state %0d", c, write_queue[c][0].state
              ));
        void'(write_queue[c].pop_front());
      end
    end

    // Every RLS write is the winner's taps and P updated with its branch, in order per column
`ifndef FM_TB_SMALL
    for (int c = 0; c < RlsLanes; c++) begin
      if (dut.g_rls.u_rls.wr_en[c]) begin
        if (rls_write_queue[c].size() == 0) begin
          check(1'b0, $sformatf("unexpected RLS write in column %0d", c));
        end else begin
          fm_rls_entry_t got;
          wr = rls_write_queue[c].pop_front();
          rls_write_checks++;
          got = dut.g_rls.u_rls.wr_entry[c];
          check(dut.g_rls.u_rls.wr_addr[c] == wr.addr, $sformatf(
                "RLS column %0d wrote address %0h for state %0d, expected %0h",
                c,
                dut.g_rls.u_rls.wr_addr[c],
                wr.state,
                wr.addr
                ));
          if (wr.data_known) begin
            for (int i = 0; i < RlsTaps; i++) begin
              expected = to_tap(wr.taps[i]);
              check(got.taps[i] == expected, $sformatf(
                    "RLS column %0d state %0d of ctx %0d: tap %0d is %s, expected %s",
                    c,
                    wr.state,
                    ctx_id[wr.ctx],
                    i,
                    tap_text(
                        got.taps[i]
                    ),
                    tap_text(
                        expected
                    )
                    ));
              expected = to_tap(wr.taps[RlsTaps+i]);
              check(got.ant1_taps[i] == expected, $sformatf(
                    "RLS column %0d state %0d of ctx %0d: antenna 1 tap %0d is %s, expected %s",
                    c,
                    wr.state,
                    ctx_id[wr.ctx],
                    i,
                    tap_text(
                        got.ant1_taps[i]
                    ),
                    tap_text(
                        expected
                    )
                    ));
              check(longint'(got.p.diag[i]) == wr.p.diag[i], $sformatf(
                    "RLS column %0d state %0d of ctx %0d: p%0d%0d is %0d, expected %0d",
                    c,
                    wr.state,
                    ctx_id[wr.ctx],
                    i,
                    i,
                    got.p.diag[i],
                    wr.p.diag[i]
                    ));
            end
            for (int o = 0; o < 6; o++) begin
              check(
                  longint'(got.p.off[o].re) == wr.p.off_re[o] &&
                    longint'(got.p.off[o].im) == wr.p.off_im[o],
                  $sformatf(
                  "RLS column %0d state %0d of ctx %0d: off-diagonal %0d is (%0d, %0d), expected (%0d, %0d)",
                  c,
                  wr.state,
                  ctx_id[wr.ctx],
                  o,
                  got.p.off[o].re,
                  got.p.off[o].im,
                  wr.p.off_re[o],
                  wr.p.off_im[o]
                  ));
            end
          end
        end
      end
      while (rls_write_queue[c].size() > 0 && rls_write_queue[c][0].deadline < now) begin
        check(1'b0, $sformatf(
              "RLS column %0d missed the write of state %0d", c, rls_write_queue[c][0].state));
        void'(rls_write_queue[c].pop_front());
      end
    end
`endif
`endif

    if (rls_sat_at.exists(now)) begin
      if (rls_sat_at[now].known) begin
        check(
            rls_sat_valid == (rls_sat_at[now].count != 0) &&
              int'(rls_sat_count) == rls_sat_at[now].count,
            $sformatf(
            "RLS saturation count %0d (valid %0b), expected %0d",
            rls_sat_count,
            rls_sat_valid,
            rls_sat_at[now].count
            ));
        if (rls_sat_at[now].count != 0) begin
          rls_saturations_seen++;
          check(int'(rls_sat_ctx) == rls_sat_at[now].ctx, $sformatf(
                "RLS saturation context %0d, expected %0d", rls_sat_ctx, rls_sat_at[now].ctx));
        end
      end
      rls_sat_at.delete(now);
    end else begin
      check(!rls_sat_valid, "RLS saturation reported without a select cycle");
    end

    // Saturation events
    if (sat_at.exists(now)) begin
      if (sat_at[now].known) begin
        check(sat_valid == (sat_at[now].count != 0) && int'(sat_count) == sat_at[now].count,
              $sformatf(
              "saturation count %0d (valid %0b), expected %0d",
              sat_count,
              sat_valid,
              sat_at[now].count
              ));
        if (sat_at[now].count != 0) begin
          saturations_seen++;
          check(int'(sat_ctx) == sat_at[now].ctx, $sformatf(
                "saturation context %0d, expected %0d", sat_ctx, sat_at[now].ctx));
        end
      end
      sat_at.delete(now);
    end else begin
      check(!sat_valid, "saturation reported without a select cycle");
    end
  endfunction

  // Inputs of the current cycle
  function automatic void drive_inputs();
    if (issue_at.exists(now)) begin
      issue = issue_at[now];
      issue_at.delete(now);
    end else begin
      issue = '0;
    end
    if (tail_at.exists(now)) begin
      tail = tail_at[now];
      tail_at.delete(now);
    end else begin
      tail = '0;
    end
    if (sel_at.exists(now)) begin
      sel = sel_at[now];
      sel_at.delete(now);
    end else begin
      sel = '0;
    end
    saved_wr_en  = saved_at.exists(now);
    saved_wr_ctx = '0;
    if (saved_at.exists(now)) begin
      saved_wr_ctx = $bits(saved_wr_ctx)'(saved_at[now]);
      saved_at.delete(now);
    end
  endfunction

  function automatic bit schedule_empty();
    bit empty;
    empty = issue_at.size() == 0 && tail_at.size() == 0 && sel_at.size() == 0 &&
        fwd_at.size() == 0 && final_at.size() == 0 && sat_at.size() == 0 &&
        rls_sat_at.size() == 0 && saved_at.size() == 0;
    for (int c = 0; c < GMaxAll; c++) begin
      if (write_queue[c].size() != 0) empty = 1'b0;
    end
    for (int c = 0; c < RlsLanes; c++) begin
      if (rls_write_queue[c].size() != 0) empty = 1'b0;
    end
    return empty;
  endfunction

  // Reset in mid-traffic: everything in flight is lost and every context starts a new burst
  function automatic void reset_schedule();
    issue_at.delete();
    tail_at.delete();
    sel_at.delete();
    fwd_at.delete();
    final_at.delete();
    sat_at.delete();
    rls_sat_at.delete();
    saved_at.delete();
    for (int c = 0; c < GMaxAll; c++) write_queue[c].delete();
    for (int c = 0; c < RlsLanes; c++) rls_write_queue[c].delete();
    for (int m = 0; m < Contexts; m++) begin
      saved_rls_m[m] = 1'b0;
    end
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
    tail = '0;
    sel = '0;
    saved_wr_en = 1'b0;
    saved_wr_ctx = '0;
    now = 0;
    for (int m = 0; m < Contexts; m++) saved_rls_m[m] = 1'b0;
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

      // One reset in mid-traffic, after the first bursts
      if (reset_at < 0 && ctx_bursts[0] == 1 && ctx_next[0] == StepData) begin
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

      // Scheduler: one step at a time, random order, occasional idle cycles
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
      if ($test$plusargs("trace")) begin
`ifndef FM_GATE_CFG
        $display(
            "%0d issue v%0b ctx %0d bank %0d step %0d grp %0b%0b | sel v%0b ctx %0d bank %0d | wr %b bank %0d | saved %0b ctx %0d",
            now, issue.valid, issue.ctx, issue.bank, issue.step, issue.grp_first, issue.grp_last,
            sel.valid, sel.ctx, sel.bank, dut.lms_wr_en, dut.lms_wr_bank, saved_wr_en,
            saved_wr_ctx);
`else
        $display(
            "%0d issue v%0b ctx %0d bank %0d step %0d grp %0b%0b | sel v%0b ctx %0d bank %0d | saved %0b ctx %0d",
            now, issue.valid, issue.ctx, issue.bank, issue.step, issue.grp_first, issue.grp_last,
            sel.valid, sel.ctx, sel.bank, saved_wr_en, saved_wr_ctx);
`endif
        $fflush();
      end

      all_done = 1'b1;
      for (int m = 0; m < Contexts; m++) begin
        if (ctx_bursts[m] < BurstsPerContext) all_done = 1'b0;
      end
      if (all_done && schedule_empty()) break;

      if (now > Watchdog) begin
        check(1'b0, "watchdog: the step sequence did not finish");
        break;
      end
    end

    // The last cycle's inputs were driven just before the loop ended.
    @(negedge clk);
    issue = '0;
    tail = '0;
    sel = '0;
    saved_wr_en = 1'b0;
    repeat (8) @(negedge clk);
`ifndef FM_GATE_CFG
    $display("checks %0d, tap writes %0d, saturating select cycles %0d, INIT %0d, FINAL %0d",
             checks, write_checks, saturations_seen, steps_run[int'(StepInit)],
             steps_run[int'(StepFinal)]);
    check(write_checks > 0 && saturations_seen > 0 && reset_at >= 0,
          "the run did not reach writes, saturation and the mid-traffic reset");
`else
    $display("checks %0d, tap reads %0d, saturating select cycles %0d, INIT %0d, FINAL %0d", checks,
             read_checks, saturations_seen, steps_run[int'(StepInit)], steps_run[int'(StepFinal)]);
    // Every forwarded tap was written by an earlier select, so reads stand in for the writes.
    check(read_checks > 0 && saturations_seen > 0 && reset_at >= 0,
          "the run did not reach tap reads, saturation and the mid-traffic reset");
`endif
    $display("RLS: bursts %0d, writes %0d, saturating select cycles %0d, forget at 0xE000 %0d",
             rls_bursts, rls_write_checks, rls_saturations_seen, forget_min_bursts);
    $display("RLS: forget at 0xFFC0 %0d, shared winners %0d, empty regressor bursts %0d",
             forget_max_bursts, shared_winners, empty_regressor_bursts);
    $display("RLS: restores from saved P %0d, negative aHPa %0d", saved_restores, negative_s_seen);
    $display("RLS: saved P left for restarted taps %0d, two-antenna bursts %0d", saved_p_skipped,
             two_rls_bursts);
    $display("two-antenna LMS bursts %0d, destinations saturating on antenna 1 alone %0d (RLS %0d)",
             two_lms_bursts, ant1_only_saturations, rls_ant1_only_saturations);
    check(two_lms_bursts > 0 && ant1_only_saturations > 0,
          "the run did not reach two-antenna LMS bursts and an antenna-1 saturation");
    if (CFG.rls) begin
      check(two_rls_bursts > 0 && saved_p_skipped > 0 && rls_ant1_only_saturations > 0,
            "the run did not reach two-antenna RLS bursts, a saved P left and an antenna-1 saturation");
    end
    if (CFG.rls) begin
`ifndef FM_GATE_CFG
      check(
          rls_write_checks > 0 && rls_saturations_seen > 0 && forget_min_bursts > 0 &&
            forget_max_bursts > 0 && shared_winners > 0 && empty_regressor_bursts > 0 &&
            saved_restores > 0,
          "the run did not reach every RLS case");
`else
      check(
          rls_saturations_seen > 0 && forget_min_bursts > 0 && forget_max_bursts > 0 &&
            shared_winners > 0 && empty_regressor_bursts > 0 && saved_restores > 0,
          "the run did not reach every RLS case");
`endif
    end
    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d failures", failures);
    end
    $finish;
  end

endmodule
