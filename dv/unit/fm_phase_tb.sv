// Rotation and phase loop of fm_phase against an integer model of the specification, with one
// and two antennas
`ifndef FM_TB_FWD_LATENCY
`define FM_TB_FWD_LATENCY 6
`endif

module fm_phase_tb;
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
  localparam int unsigned MaxContexts = 8;
  localparam int unsigned MaxStates = 1 << StateW;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned ReportLimit = 40;
  localparam int unsigned Bursts = 2;
  localparam int unsigned StepsPerBurst = 24;
  localparam int unsigned ProbesPerStep = 2;
  localparam longint TurnMod = 64'd1 << PhaseW;

  logic clk;
  logic rst_n;
  fm_issue_t issue;
  fm_sel_t sel;
  fm_cy_t [GMaxAll-1:0] fwd_y;
  fm_cy_t [GMaxAll-1:0] fwd_y1;
  fm_sample_t [GMaxAll-1:0] rot_in;
  fm_sample_t [GMaxAll-1:0] rot_in1;
  logic [GMaxAll-1:0] tim_rot_valid;
  fm_sample_t [GMaxAll-1:0] tim_rot;
  fm_sample_t [GMaxAll-1:0] tim_rot1;
  fm_cy_t [GMaxAll-1:0] sel_eps;
  fm_cy_t [GMaxAll-1:0] sel_eps1;
  logic [PhaseW-1:0] final_phase;
  logic signed [FreqW-1:0] final_freq;

  fm_phase #(
      .CFG(Build)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .rot_in       (rot_in),
      .rot_in1      (rot_in1),
      .tim_rot_valid(tim_rot_valid),
      .tim_rot      (tim_rot),
      .tim_rot1     (tim_rot1),
      .sel          (sel),
      .fwd_y        (fwd_y),
      .fwd_y1       (fwd_y1),
      .sel_eps      (sel_eps),
      .sel_eps1     (sel_eps1),
      .final_phase  (final_phase),
      .final_freq   (final_freq)
  );

  // Rotator inputs as the front filter gives them in bypass: the step's samples, three cycles on.
  // The issue bus carries random second-antenna samples in every cycle.
  fm_sample_t [2:0] sample_line;
  fm_sample_t [2:0] sample1_line;

  always_ff @(posedge clk) begin
    sample_line  <= {sample_line[1:0], issue.sample};
    sample1_line <= {sample1_line[1:0], issue.ant1_sample};
  end

  always_comb begin
    for (int c = 0; c < GMaxAll; c++) begin
      rot_in[c]  = sample_line[2];
      rot_in1[c] = sample1_line[2];
    end
  end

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
  int unsigned eps_checks;
  int unsigned two_fwd_checks;
  int unsigned two_eps_checks;

  function automatic void fail(string what);
    failures++;
    if (failures <= ReportLimit) begin
      $display("FAIL %s", what);
    end
  endfunction

  // Antenna 1 stays zero on the forward bus in every cycle whose issue, valid or idle, had one
  // antenna, from the first cycle after reset. The issue bus is random while idle, so this also
  // watches the cycles around reset.
  localparam int unsigned FwdLatency = `FM_TB_FWD_LATENCY;
  logic [FwdLatency-1:0] two_line = '0;
  int unsigned idle_zero_checks;

  always_ff @(posedge clk) begin
    two_line <= {two_line[FwdLatency-2:0], rst_n && issue.cfg.two_antennas};
  end

  logic reset_seen = 1'b0;

  always @(negedge rst_n) reset_seen = 1'b1;

  always @(negedge clk) begin
    if (reset_seen && rst_n && !two_line[FwdLatency-1]) begin
      for (int c = 0; c < Cols; c++) begin
        idle_zero_checks++;
        if (fwd_y1[c] !== '0) begin
          fail($sformatf(
               "%s column %0d: second antenna y' (%0d, %0d) after a one-antenna issue",
               BuildName,
               c,
               int'(fwd_y1[c].re),
               int'(fwd_y1[c].im)
               ));
        end
      end
    end
  end

  // Model of the specification

  longint cos_table[1024];
  longint sin_table[1024];

  function automatic longint rnd(longint value, int shift);
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat(longint value, int width);
    longint high;
    high = (64'sd1 <<< (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  // Winning error in the frame ahead of the rotator, from the winner's own table entry
  function automatic fm_cy_t derotate(fm_cy_t e, longint theta);
    longint idx;
    fm_cy_t eps;
    idx = ((theta + 8192) >> 14) & 1023;
    eps.re = YW'(sat(rnd(longint'(e.re) * cos_table[idx[9:0]] -
                         longint'(e.im) * sin_table[idx[9:0]], 14), 16));
    eps.im = YW'(sat(rnd(longint'(e.im) * cos_table[idx[9:0]] +
                         longint'(e.re) * sin_table[idx[9:0]], 14), 16));
    return eps;
  endfunction

  function automatic fm_cy_t rotate(fm_sample_t r, longint theta);
    longint idx;
    longint re;
    longint im;
    fm_cy_t y;
    idx  = ((theta + 8192) >> 14) & 1023;
    re   = longint'(r.re) * cos_table[idx[9:0]] + longint'(r.im) * sin_table[idx[9:0]];
    im   = longint'(r.im) * cos_table[idx[9:0]] - longint'(r.re) * sin_table[idx[9:0]];
    y.re = YW'(rnd(re, 12));
    y.im = YW'(rnd(im, 12));
    return y;
  endfunction

  // Coverage of the corner cases, counted in the model
  int unsigned cross_pi_up;
  int unsigned cross_pi_down;
  int unsigned wrap_up;
  int unsigned wrap_down;
  int unsigned index_wrap;
  int unsigned phi_saturated;
  int unsigned freq_saturated;
  int unsigned two_phi_saturated;
  int unsigned two_sum_only_saturated;

  // Detector term of one antenna, Im{y' conj(s_hat)} with s_hat = y' - e
  function automatic longint cross_term(fm_cy_t y, fm_cy_t e);
    longint s_re;
    longint s_im;
    s_re = longint'(y.re) - longint'(e.re);
    s_im = longint'(y.im) - longint'(e.im);
    return longint'(y.im) * s_re - longint'(y.re) * s_im;
  endfunction

  // Both antennas' terms are summed exactly before the one rounding in a two-antenna context
  function automatic void loop_update(input longint theta, input longint omega, input fm_cy_t y,
                                      input fm_cy_t e, input bit two, input fm_cy_t y1,
                                      input fm_cy_t e1, input longint g1, input longint g2,
                                      output longint theta_next, output longint omega_next);
    longint detector;
    longint phi;
    longint theta_sum;
    longint omega_sum;
    if (two) begin
      detector = rnd(cross_term(y, e) + cross_term(y1, e1), 6);
      if (sat(
              rnd(cross_term(y, e), 6), 16
          ) == rnd(
              cross_term(y, e), 6
          ) && sat(
              rnd(cross_term(y1, e1), 6), 16
          ) == rnd(
              cross_term(y1, e1), 6
          ) && sat(
              detector, 16
          ) != detector)
        two_sum_only_saturated++;
    end else begin
      detector = rnd(cross_term(y, e), 6);
    end
    phi = sat(detector, 16);
    if (phi != detector) phi_saturated++;
    if (two && phi != detector) two_phi_saturated++;
    theta_sum  = theta + omega + rnd(g1 * phi, 2);
    theta_next = ((theta_sum % TurnMod) + TurnMod) % TurnMod;
    omega_sum  = omega + rnd(g2 * phi, 10);
    omega_next = sat(omega_sum, 24);
    if (omega_next != omega_sum) freq_saturated++;
    if (theta < (64'd1 << 23) && theta_next >= (64'd1 << 23) && theta_sum < TurnMod) cross_pi_up++;
    if (theta >= (64'd1 << 23) && theta_next < (64'd1 << 23) && theta_sum >= 0 &&
        theta_sum < TurnMod)
      cross_pi_down++;
    if (theta_sum >= TurnMod) wrap_up++;
    if (theta_sum < 0) wrap_down++;
  endfunction

  // Contexts under test
  typedef struct {
    fm_ctx_cfg_t cfg;
    fm_geom_t    geom;
    int          ctx;
    int          n;
    int          k;
    int          states;
    int          labels;
    int          cycles;
    int          group_cycles;
    int          out_cycles;
    int          bank;
    int          next_time;
    int          steps_done;
    int          bursts_done;
    int          probes_left;
    longint      init_phase;
    longint      init_freq;
    bit          two;
  } context_t;

  context_t contexts[$];
  longint theta_model[MaxContexts][MaxStates];
  longint omega_model[MaxContexts][MaxStates];

  // Schedule by cycle
  typedef struct packed {
    logic [GMaxAll-1:0]   mask;
    fm_cy_t [GMaxAll-1:0] y;
    fm_cy_t [GMaxAll-1:0] y1;
  } fwd_expect_t;

  typedef struct packed {
    logic [PhaseW-1:0] theta;
    logic [FreqW-1:0]  omega;
  } final_expect_t;

  // Interpolated samples of the timing epoch, one per source
  typedef struct packed {
    logic [GMaxAll-1:0]               valid;
    fm_sample_t [GMaxAll-1:0] sample;
    fm_sample_t [GMaxAll-1:0]         sample1;
  } tim_drive_t;

  fm_issue_t issue_at[int];
  fm_sel_t sel_at[int];
  fwd_expect_t fwd_at[int];
  tim_drive_t tim_at[int];
  fwd_expect_t eps_at[int];
  final_expect_t final_at[int];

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

  function automatic fm_cy_t random_error();
    fm_cy_t e;
    case ($urandom_range(
        3
    ))
      0: begin
        e.re = YW'($urandom);
        e.im = YW'($urandom);
      end
      default: begin
        e.re = YW'($signed($urandom_range(400)) - 200);
        e.im = YW'($signed($urandom_range(400)) - 200);
      end
    endcase
    return e;
  endfunction

  function automatic fm_sample_t random_sample();
    fm_sample_t r;
    case ($urandom_range(
        7
    ))
      0: begin
        r.re = 12'sh800;
        r.im = 12'sh7FF;
      end
      1: begin
        r.re = 12'sh7FF;
        r.im = 12'sh800;
      end
      default: begin
        r.re = SampleW'($urandom);
        r.im = SampleW'($urandom);
      end
    endcase
    return r;
  endfunction

  function automatic int column_of(context_t cx, int state);
    return int'(fm_column(StateW'(state), 4'(cx.n), 3'(cx.k), cx.geom.g_log));
  endfunction

  function automatic int row_of(context_t cx, int state);
    return int'(fm_row(StateW'(state), cx.cfg.slot_base, cx.geom.g_log));
  endfunction

  // Issue cycles and select cycles of one step, with its expected outputs
  function automatic int schedule_step(inout context_t cx, input int t0, input fm_step_e step);
    fm_issue_t base;
    fm_issue_t one;
    fm_sel_t sel_one;
    fm_sample_t sample;
    fm_sample_t sample1;
    fm_sample_t own_sample[MaxStates];
    fm_sample_t own_sample1[MaxStates];
    bit timing;
    fm_cy_t y_src[MaxStates];
    fm_cy_t y1_src[MaxStates];
    longint theta_next[MaxStates];
    longint omega_next[MaxStates];
    bit group_src[MaxStates];
    int cycles;
    int state;
    int col;
    int last_issue;
    int positions;
    base = idle_issue();
    base.valid = 1'b1;
    base.ctx = CtxW'(cx.ctx);
    base.step = step;
    base.bank = 1'(cx.bank);
    base.cfg = cx.cfg;
    base.geom = cx.geom;
    base.x_base = '0;
    sample = random_sample();
    base.sample = sample;
    sample1 = random_sample();
    base.ant1_sample = sample1;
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
      final_at[t0+StFinal] = '{
          theta: PhaseW'(theta_model[cx.ctx][state]),
          omega: FreqW'(omega_model[cx.ctx][state])
      };
      fwd_at[t0+StFwd] = '0;
      fwd_at[t0+StFwd].mask[col] = 1'b1;
      fwd_at[t0+StFwd].y[col] = rotate(sample, theta_model[cx.ctx][state]);
      fwd_at[t0+StFwd].y1[col] = cx.two ? rotate(sample1, theta_model[cx.ctx][state]) : '0;
      cx.next_time = t0 + 1;
      return 1;
    end

    // Half of the symbol steps rotate a sample of each source's own in place of the step's
    timing = step != StepInit && $urandom_range(1) == 1;
    for (int s = 0; s < cx.states; s++) begin
      own_sample[s] = timing ? random_sample() : sample;
      y_src[s] = rotate(own_sample[s], theta_model[cx.ctx][s]);
      own_sample1[s] = timing ? random_sample() : sample1;
      y1_src[s] = cx.two ? rotate(own_sample1[s], theta_model[cx.ctx][s]) : '0;
    end

    for (int cyc = 0; cyc < cycles; cyc++) begin
      one = base;
      one.cycle = CycleW'(cyc);
      one.step_first = cyc == 0;
      one.step_last = cyc == cycles - 1;
      one.grp_first = cyc % cx.group_cycles == 0;
      one.grp_last = cyc % cx.group_cycles == cx.group_cycles - 1;
      if (step != StepInit) fwd_at[t0+cyc+StFwd] = '0;
      tim_at[t0+cyc+StRotIn] = '0;
      for (int c = 0; c < GMaxAll; c++) begin
        tim_at[t0+cyc+StRotIn].sample[c]  = random_sample();
        tim_at[t0+cyc+StRotIn].sample1[c] = random_sample();
      end
      for (int pos = 0; pos < positions; pos++) begin
        state = int'(fm_source(cx.cfg, cx.geom, CycleW'(cyc), 4'(pos)));
        col = column_of(cx, state);
        one.src[col].valid = 1'b1;
        one.src[col].state = StateW'(state);
        one.src[col].row = RowW'(row_of(cx, state));
        if (step != StepInit) begin
          fwd_at[t0+cyc+StFwd].mask[col] = 1'b1;
          fwd_at[t0+cyc+StFwd].y[col] = y_src[state];
          fwd_at[t0+cyc+StFwd].y1[col] = y1_src[state];
        end
        if (timing) begin
          tim_at[t0+cyc+StRotIn].valid[col]   = 1'b1;
          tim_at[t0+cyc+StRotIn].sample[col]  = own_sample[state];
          tim_at[t0+cyc+StRotIn].sample1[col] = own_sample1[state];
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
        sel_one.valid = 1'b1;
        sel_one.ctx = CtxW'(cx.ctx);
        sel_one.step = step;
        sel_one.step_last = (group == cycles / cx.group_cycles - 1) && (j == cx.out_cycles - 1);
        sel_one.bank = 1'(1 - cx.bank);
        sel_one.cfg = cx.cfg;
        sel_one.init.phase = PhaseW'(cx.init_phase);
        sel_one.init.freq = FreqW'(cx.init_freq);
        for (int s = 0; s < cx.states; s++) begin
          if (group_src[s]) begin
            for (int x = 0; x < cx.labels; x++) begin
              int dest;
              int y;
              int pred;
              fm_cy_t e;
              fm_cy_t e1;
              dest = ((s << cx.k) | x) % cx.states;
              // Each destination once, from its digit-0 predecessor's pass
              if (int'(fm_pred(StateW'(dest), 4'(cx.n), 3'(cx.k), '0)) != s) continue;
              if (cx.geom.g_log < 3'(cx.k) && (x >> cx.geom.g_log) != j) continue;
              col = column_of(cx, dest);
              y = $urandom_range(cx.labels - 1);
              pred = int'(fm_pred(StateW'(dest), 4'(cx.n), 3'(cx.k), LabelW'(y)));
              e = random_error();
              e1 = random_error();
              sel_one.lane[col].valid = 1'b1;
              sel_one.lane[col].state = StateW'(dest);
              sel_one.lane[col].row = RowW'(row_of(cx, dest));
              sel_one.lane[col].y = LabelW'(y);
              sel_one.lane[col].e = e;
              sel_one.lane[col].ant1_e = e1;
              sel_one.lane[col].sv = 1'b1;
              if (step == StepInit) begin
                sel_one.lane[col].win_pos = LabelW'($urandom);
                theta_next[dest] = cx.init_phase;
                omega_next[dest] = cx.init_freq;
              end else begin
                sel_one.lane[col].win_pos = (cx.geom.g_log >= 3'(cx.k)) ?
                    LabelW'(column_of(cx, pred)) : LabelW'(y);
                if (!eps_at.exists(last_issue + StEps + j)) eps_at[last_issue+StEps+j] = '0;
                eps_at[last_issue+StEps+j].mask[col] = 1'b1;
                eps_at[last_issue+StEps+j].y[col] = derotate(e, theta_model[cx.ctx][pred]);
                eps_at[last_issue+StEps+j].y1[col] = cx.two ?
                    derotate(e1, theta_model[cx.ctx][pred]) : '0;
                loop_update(theta_model[cx.ctx][pred], omega_model[cx.ctx][pred], y_src[pred], e,
                            cx.two, y1_src[pred], e1, longint'(cx.cfg.g1), longint'(cx.cfg.g2),
                            theta_next[dest], omega_next[dest]);
              end
            end
          end
        end
        if (sel_at.exists(last_issue + StSel + j)) fail("testbench: two select cycles collide");
        sel_at[last_issue+StSel+j] = sel_one;
        last_sel = last_issue + StSel + j;
      end
    end

    for (int s = 0; s < cx.states; s++) begin
      theta_model[cx.ctx][s] = theta_next[s];
      omega_model[cx.ctx][s] = omega_next[s];
      if (theta_next[s] >= TurnMod - 8192) index_wrap++;
    end
    cx.bank = 1 - cx.bank;
    cx.next_time = t0 + cycles - 1 + StWrite + cx.out_cycles;
    return cycles;
  endfunction

  function automatic void add_context(int n, int k, int m_log, int z, int nu, int slot_base,
                                      longint init_phase, longint init_freq, int g1, int g2,
                                      bit two = 1'b0);
    context_t cx;
    cx.cfg = '0;
    cx.cfg.m_log = 3'(m_log);
    cx.cfg.n = 4'(n);
    cx.cfg.k = 3'(k);
    cx.cfg.z = 3'(z);
    cx.cfg.nu = 4'(nu);
    cx.cfg.l = 3'd1;
    cx.cfg.est = EstLms;
    cx.cfg.g1 = GainW'(g1);
    cx.cfg.g2 = GainW'(g2);
    cx.cfg.slot_base = RowW'(slot_base);
    cx.cfg.two_antennas = two;
    cx.geom = fm_geometry(cx.cfg, LanesLog, GmaxLog);
    cx.ctx = contexts.size();
    cx.n = n;
    cx.k = k;
    cx.states = 1 << n;
    cx.labels = 1 << k;
    cx.cycles = 1 << cx.geom.cyc_log;
    cx.group_cycles = 1 << cx.geom.grp_log;
    cx.out_cycles = 1 << cx.geom.out_log;
    cx.bank = $urandom_range(1);
    cx.next_time = 0;
    cx.steps_done = 0;
    cx.bursts_done = 0;
    cx.probes_left = 0;
    cx.init_phase = init_phase;
    cx.init_freq = init_freq;
    cx.two = two;
    contexts.push_back(cx);
  endfunction

  // Stimulus, checks and watchdog

  int cycle;
  int last_sel;
  int issue_free;
  int turn;
  bit all_done;

  initial begin
    for (int i = 0; i < 1024; i++) begin
      cos_table[i] =
          longint'($floor(16384.0 * $cos(2.0 * 3.14159265358979323846 * real'(i) / 1024.0) + 0.5));
      sin_table[i] =
          longint'($floor(16384.0 * $sin(2.0 * 3.14159265358979323846 * real'(i) / 1024.0) + 0.5));
    end

    // Geometries of the build, with phase and frequency starts near the wrap points. The
    // one-antenna contexts see random second-antenna samples and errors, which must not matter.
    if (Build.g_max == 1) begin
      add_context(4, 2, 2, 2, 0, 0, 64'h7FF000, 64'sd3000, 9000, 30000);
      add_context(2, 1, 3, 2, 2, 16, 64'h000400, -64'sd4000, 7417, 20000);
      add_context(3, 3, 3, 3, 0, 20, 64'hFFE800, 64'sd500, 30000, 60000);
      add_context(4, 1, 1, 1, 0, 28, 64'h800200, 64'sh7FFF00, 1000, 65535);
      add_context(4, 2, 2, 2, 0, 48, 64'hFFF000, -64'sd3000, 9000, 30000, 1'b1);
      add_context(3, 3, 3, 3, 0, 64, 64'h7FE800, 64'sh7FFF00, 30000, 65535, 1'b1);
    end else begin
      add_context(6, 2, 2, 2, 0, 0, 64'h7FF000, 64'sd3000, 9000, 30000);
      add_context(2, 1, 3, 2, 2, 8, 64'h000400, -64'sd4000, 7417, 20000);
      add_context(3, 3, 3, 3, 0, 9, 64'hFFE800, 64'sd500, 30000, 60000);
      add_context(4, 1, 1, 1, 0, 11, 64'h800200, 64'sh7FFF00, 1000, 65535);
      add_context(4, 4, 4, 2, 4, 13, 64'h400000, -64'sh7FFFF0, 20000, 65535);
      add_context(8, 4, 4, 4, 0, 29, 64'hC00000, 64'sd70000, 4000, 8000);
      add_context(6, 2, 2, 2, 0, 300, 64'hFFF000, -64'sd3000, 9000, 30000, 1'b1);
      add_context(3, 3, 3, 3, 0, 320, 64'h7FE800, 64'sh7FFF00, 30000, 65535, 1'b1);
    end

    checks = 0;
    failures = 0;
    issue = idle_issue();
    sel = idle_sel();
    tim_rot_valid = '0;
    tim_rot = '0;
    tim_rot1 = '0;
    // Long enough to flush the unreset data stages, so antenna 1 reads zero from the release on
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    cycle = 0;
    last_sel = -1;
    issue_free = 0;
    turn = 0;
    all_done = 0;
    while (!all_done && cycle < Watchdog) begin
      // Next step, round robin over ready contexts
      if (cycle >= issue_free) begin
        for (int i = 0; i < contexts.size(); i++) begin
          int c;
          fm_step_e step;
          c = (turn + i) % contexts.size();
          if (contexts[c].bursts_done >= Bursts || contexts[c].next_time > cycle) continue;
          // A group's select cycles must not overlap the previous group's, so a short group
          // after a long one waits.
          if (contexts[c].probes_left == 0 &&
              cycle + contexts[c].group_cycles - 1 + int'(StSel) <= last_sel)
            continue;
          if (contexts[c].probes_left > 0) begin
            step = StepFinal;
            contexts[c].probes_left--;
          end else if (contexts[c].steps_done == 0) begin
            step = StepInit;
          end else begin
            step = (contexts[c].steps_done < 4) ? StepTrain : StepData;
          end
          begin
            context_t cx;
            cx = contexts[c];
            issue_free = cycle + schedule_step(cx, cycle, step);
            contexts[c] = cx;
          end
          if (step != StepFinal) begin
            contexts[c].steps_done++;
            contexts[c].probes_left = ProbesPerStep;
            if (contexts[c].steps_done > StepsPerBurst) begin
              contexts[c].steps_done = 0;
              contexts[c].bursts_done++;
              contexts[c].init_phase = (contexts[c].init_phase + 64'h5A5A5A) % TurnMod;
            end
          end
          turn = c + 1;
          break;
        end
      end

      issue = issue_at.exists(cycle) ? issue_at[cycle] : idle_issue();
      sel   = sel_at.exists(cycle) ? sel_at[cycle] : idle_sel();
      issue_at.delete(cycle);
      sel_at.delete(cycle);
      if (tim_at.exists(cycle)) begin
        tim_rot_valid = tim_at[cycle].valid;
        tim_rot = tim_at[cycle].sample;
        tim_rot1 = tim_at[cycle].sample1;
        tim_at.delete(cycle);
      end else begin
        tim_rot_valid = '0;
        for (int c = 0; c < GMaxAll; c++) begin
          tim_rot[c]  = random_sample();
          tim_rot1[c] = random_sample();
        end
      end

      if (fwd_at.exists(cycle)) begin
        for (int c = 0; c < Cols; c++) begin
          if (fwd_at[cycle].mask[c]) begin
            checks++;
            if (fwd_y[c] !== fwd_at[cycle].y[c]) begin
              fail($sformatf(
                   "%s cycle %0d column %0d: y' (%0d, %0d), expected (%0d, %0d)",
                   BuildName,
                   cycle,
                   c,
                   int'(fwd_y[c].re),
                   int'(fwd_y[c].im),
                   int'(fwd_at[cycle].y[c].re),
                   int'(fwd_at[cycle].y[c].im)
                   ));
            end
            checks++;
            if (fwd_at[cycle].y1[c] != '0) two_fwd_checks++;
            if (fwd_y1[c] !== fwd_at[cycle].y1[c]) begin
              fail($sformatf(
                   "%s cycle %0d column %0d: second antenna y' (%0d, %0d), expected (%0d, %0d)",
                   BuildName,
                   cycle,
                   c,
                   int'(fwd_y1[c].re),
                   int'(fwd_y1[c].im),
                   int'(fwd_at[cycle].y1[c].re),
                   int'(fwd_at[cycle].y1[c].im)
                   ));
            end
          end
        end
        fwd_at.delete(cycle);
      end
      if (eps_at.exists(cycle)) begin
        for (int c = 0; c < Cols; c++) begin
          if (eps_at[cycle].mask[c]) begin
            checks++;
            eps_checks++;
            if (sel_eps[c] !== eps_at[cycle].y[c]) begin
              fail($sformatf(
                   "%s cycle %0d lane %0d: filter-frame error (%0d, %0d), expected (%0d, %0d)",
                   BuildName,
                   cycle,
                   c,
                   int'(sel_eps[c].re),
                   int'(sel_eps[c].im),
                   int'(eps_at[cycle].y[c].re),
                   int'(eps_at[cycle].y[c].im)
                   ));
            end
            checks++;
            if (eps_at[cycle].y1[c] != '0) two_eps_checks++;
            if (sel_eps1[c] !== eps_at[cycle].y1[c]) begin
              fail($sformatf(
                   "%s cycle %0d lane %0d: second antenna filter-frame error (%0d, %0d), expected (%0d, %0d)",
                   BuildName,
                   cycle,
                   c,
                   int'(sel_eps1[c].re),
                   int'(sel_eps1[c].im),
                   int'(eps_at[cycle].y1[c].re),
                   int'(eps_at[cycle].y1[c].im)
                   ));
            end
          end
        end
        eps_at.delete(cycle);
      end
      if (final_at.exists(cycle)) begin
        checks++;
        if (final_phase !== final_at[cycle].theta || final_freq !== final_at[cycle].omega) begin
          fail($sformatf(
               "%s cycle %0d: final theta %06h omega %06h, expected %06h %06h",
               BuildName,
               cycle,
               final_phase,
               final_freq,
               final_at[cycle].theta,
               final_at[cycle].omega
               ));
        end
        final_at.delete(cycle);
      end

      all_done = 1;
      foreach (contexts[c]) if (contexts[c].bursts_done < Bursts) all_done = 0;
      if (issue_at.size() != 0 || sel_at.size() != 0 || fwd_at.size() != 0 || final_at.size() != 0 ||
          eps_at.size() != 0)
        all_done = 0;

      @(negedge clk);
      cycle++;
    end

    if (!all_done) fail($sformatf("watchdog: stimulus not finished after %0d cycles", cycle));

    // Every corner case of the loop must have been reached
    $display("%s: %0d checks, crossings of pi %0d up %0d down, wraps %0d up %0d down", BuildName,
             checks, cross_pi_up, cross_pi_down, wrap_up, wrap_down);
    $display("%s: table index wraps %0d, phi saturated %0d, omega saturated %0d", BuildName,
             index_wrap, phi_saturated, freq_saturated);
    if (cross_pi_up == 0 || cross_pi_down == 0) fail("coverage: theta never crossed pi both ways");
    if (wrap_up == 0 || wrap_down == 0) fail("coverage: theta never wrapped through 0 both ways");
    if (index_wrap == 0) fail("coverage: table index never wrapped from 1023 to 0");
    if (eps_checks < 100) fail($sformatf("only %0d filter-frame errors checked", eps_checks));
    if (phi_saturated == 0) fail("coverage: phase detector never saturated");
    if (freq_saturated == 0) fail("coverage: frequency never saturated");
    $display(
        "%s: second antenna y' %0d and errors %0d nonzero, detector sum saturated %0d (%0d only as a sum)",
        BuildName, two_fwd_checks, two_eps_checks, two_phi_saturated, two_sum_only_saturated);
    if (two_fwd_checks < 100)
      fail($sformatf("only %0d second-antenna samples checked", two_fwd_checks));
    if (idle_zero_checks < 1000)
      fail($sformatf("only %0d second-antenna zero checks", idle_zero_checks));
    if (two_eps_checks < 100)
      fail($sformatf("only %0d second-antenna errors checked", two_eps_checks));
    if (two_sum_only_saturated == 0)
      fail("coverage: no two-antenna detector saturated only as a sum");

    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL: %0d failures in %0d checks", failures, checks);
    end
    $finish;
  end

endmodule
