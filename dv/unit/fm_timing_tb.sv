// Timing epoch of fm_timing against an integer model of the specification, with one and two
// antennas
module fm_timing_tb;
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
  localparam int unsigned MaxSamples = 256;
  localparam int unsigned Watchdog = 600000;
  localparam int unsigned ReportLimit = 40;
  localparam int unsigned Bursts = 2;
  localparam int unsigned TrainSteps = 4;
  localparam int unsigned TailSteps = 4;
  localparam int unsigned SymbolSteps = 36;
  localparam int unsigned ProbesPerStep = 1;
  // Stage of the saturation event, the unit's own choice
  localparam int unsigned SatStage = 5;
  localparam longint EpochHigh = (64'sd1 <<< (EpochW - 1)) - 1;
  localparam longint EpochLow = -(64'sd1 <<< (EpochW - 1));

  logic clk;
  logic rst_n;
  fm_issue_t issue;
  fm_sample_t [BehindW-1:0] behind;
  fm_sample_t [BehindW-1:0] behind1;
  fm_sel_t sel;
  fm_cy_t [GMaxAll-1:0] sel_eps;
  fm_cy_t [GMaxAll-1:0] sel_eps1;
  logic [GMaxAll-1:0] rot_valid;
  fm_sample_t [GMaxAll-1:0] rot_sample;
  fm_sample_t [GMaxAll-1:0] rot_sample1;
  logic signed [EpochW-1:0] final_epoch;
  logic signed [EpochW-1:0] final_drift;
  logic sat_valid;
  logic [CtxW-1:0] sat_ctx;
  logic [$clog2(GMaxAll+1)-1:0] sat_count;

  fm_timing #(
      .CFG(Build)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (issue),
      .behind     (behind),
      .behind1    (behind1),
      .sel        (sel),
      .sel_eps    (sel_eps),
      .sel_eps1   (sel_eps1),
      .rot_valid  (rot_valid),
      .rot_sample (rot_sample),
      .rot_sample1(rot_sample1),
      .final_epoch(final_epoch),
      .final_drift(final_drift),
      .sat_valid  (sat_valid),
      .sat_ctx    (sat_ctx),
      .sat_count  (sat_count)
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
  int unsigned rot_checks;
  int unsigned final_checks;
  int unsigned sat_windows;
  int unsigned two_rot_checks;

  function automatic void fail(string what);
    failures++;
    if (failures <= ReportLimit) begin
      $display("FAIL %s", what);
    end
  endfunction

  // Model of the specification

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

  // Coverage of the corner cases, counted in the model
  int unsigned integer_part_seen[4];
  int unsigned clamp_high;
  int unsigned clamp_low;
  int unsigned drift_sat_high;
  int unsigned drift_sat_low;
  int unsigned sample_sat;
  int unsigned phi_sat;
  int unsigned spanning_groups;
  int unsigned two_sample_sat;
  int unsigned two_sum_only_sat;
  int unsigned swaps_to_one;
  int unsigned swaps_to_two;

  // Burst samples of both antennas, s(m) = 0 outside 0 .. 2N - 1. Every context gets second
  // antenna samples, which a one-antenna context must ignore.
  longint samples_re[2][MaxContexts][MaxSamples];
  longint samples_im[2][MaxContexts][MaxSamples];
  int symbol_count[MaxContexts];

  function automatic longint sample_at(int ant, int ctx, int m, bit im);
    if (m < 0 || m >= 2 * symbol_count[ctx]) return 0;
    return im ? samples_im[ant][ctx][m] : samples_re[ant][ctx][m];
  endfunction

  // Catmull-Rom sample and derivative at 2(j + 1) + epoch, one component of one antenna
  function automatic void interpolate(input int ant, input int ctx, input int j,
                                      input longint epoch, input bit im, output longint value,
                                      output longint deriv);
    longint whole;
    longint mu;
    longint x[4];
    longint a3;
    longint a2;
    longint a1;
    longint a0;
    longint h2;
    longint h1;
    longint h0;
    longint g1;
    longint g0;
    whole = 2 * j + 2 + (epoch >>> 22);
    mu = (epoch >>> 10) & 4095;
    for (int m = 0; m < 4; m++) x[m] = sample_at(ant, ctx, int'(whole) + m - 1, im);
    a3 = -x[0] + 3 * x[1] - 3 * x[2] + x[3];
    a2 = 2 * x[0] - 5 * x[1] + 4 * x[2] - x[3];
    a1 = x[2] - x[0];
    a0 = 2 * x[1];
    h2 = a2 + rnd(a3 * mu, 12);
    h1 = a1 + rnd(h2 * mu, 12);
    h0 = a0 + rnd(h1 * mu, 12);
    value = sat(rnd(h0, 1), 12);
    if (value != rnd(h0, 1)) sample_sat++;
    if (ant == 1 && value != rnd(h0, 1)) two_sample_sat++;
    g1 = 2 * a2 + rnd(3 * a3 * mu, 12);
    g0 = a1 + rnd(g1 * mu, 12);
    deriv = sat(g0, 16);
  endfunction

  // Survivor state of the model
  typedef struct {
    longint epoch;
    longint drift;
    longint phi;
    longint r_re;
    longint r_im;
    longint d_re;
    longint d_im;
    longint r1_re;  // second antenna
    longint r1_im;
    longint d1_re;
    longint d1_im;
  } survivor_t;

  survivor_t model[MaxContexts][MaxStates];
  survivor_t model_next[MaxStates];
  int last_sel;

  function automatic longint next_drift(survivor_t s, longint g2);
    return sat(s.drift - rnd(g2 * s.phi, 8), 24);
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
    longint      init_epoch;
    longint      init_drift;
    bit          two;
    bit          swap;          // changes its antenna count at every new burst, on the same rows
  } context_t;

  context_t contexts[$];

  // Schedule by cycle
  typedef fm_sample_t [BehindW-1:0] behind_t;
  typedef fm_cy_t [GMaxAll-1:0] eps_t;

  typedef struct packed {
    logic [GMaxAll-1:0]               mask;
    logic [GMaxAll-1:0]               valid;
    fm_sample_t [GMaxAll-1:0] sample;
    fm_sample_t [GMaxAll-1:0]         sample1;
  } rot_expect_t;

  typedef struct packed {
    logic [EpochW-1:0] epoch;
    logic [EpochW-1:0] drift;
  } final_expect_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [15:0]     total;
    logic            last;
  } sat_expect_t;

  fm_issue_t issue_at[int];
  fm_sel_t sel_at[int];
  behind_t behind_at[int];
  behind_t behind1_at[int];
  eps_t eps_at[int];
  eps_t eps1_at[int];
  rot_expect_t rot_at[int];
  final_expect_t final_at[int];
  sat_expect_t sat_at[int];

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

  function automatic behind_t random_behind();
    behind_t value;
    for (int i = 0; i < BehindW; i++) value[i] = fm_sample_t'($urandom);
    return value;
  endfunction

  function automatic eps_t random_eps();
    eps_t value;
    for (int c = 0; c < GMaxAll; c++) begin
      case ($urandom_range(
          4
      ))
        0: begin
          value[c].re = YW'($urandom);
          value[c].im = YW'($urandom);
        end
        1, 2: begin
          value[c].re = YW'($signed($urandom_range(64)) - 32);
          value[c].im = YW'($signed($urandom_range(64)) - 32);
        end
        default: begin
          value[c].re = YW'($signed($urandom_range(4)) - 2);
          value[c].im = YW'($signed($urandom_range(4)) - 2);
        end
      endcase
    end
    return value;
  endfunction

  function automatic longint random_component();
    case ($urandom_range(
        9
    ))
      0: return 2047;
      1: return -2048;
      2: return 2047 - longint'($urandom_range(60));
      3: return -2048 + longint'($urandom_range(60));
      default: return longint'($signed($urandom_range(4095))) - 2048;
    endcase
  endfunction

  function automatic fm_sample_t pack_sample(longint re, longint im);
    fm_sample_t value;
    value.re = SampleW'(re);
    value.im = SampleW'(im);
    return value;
  endfunction

  function automatic fm_pair_t pair_of(int ant, int ctx, int p);
    fm_pair_t value;
    value.even = pack_sample(sample_at(ant, ctx, 2 * p, 0), sample_at(ant, ctx, 2 * p, 1));
    value.odd  = pack_sample(sample_at(ant, ctx, 2 * p + 1, 0), sample_at(ant, ctx, 2 * p + 1, 1));
    return value;
  endfunction

  function automatic int column_of(context_t cx, int state);
    return int'(fm_column(StateW'(state), 4'(cx.n), 3'(cx.k), cx.geom.g_log));
  endfunction

  function automatic int row_of(context_t cx, int state);
    return int'(fm_row(StateW'(state), cx.cfg.slot_base, cx.geom.g_log));
  endfunction

  function automatic void new_burst(int ctx);
    symbol_count[ctx] = SymbolSteps;
    for (int ant = 0; ant < 2; ant++) begin
      for (int m = 0; m < MaxSamples; m++) begin
        samples_re[ant][ctx][m] = random_component();
        samples_im[ant][ctx][m] = random_component();
      end
    end
  endfunction

  // Issue cycles and select cycles of one step, with the expected outputs. Symbol step j is
  // steps_done - 1, and INIT is step -1.
  function automatic int schedule_step(inout context_t cx, input int t0, input fm_step_e step);
    fm_issue_t base;
    fm_issue_t one;
    fm_sel_t sel_one;
    survivor_t next[MaxStates];
    survivor_t pred_state;
    longint epoch_next[MaxStates];
    longint drift_next[MaxStates];
    bit saturated[MaxStates];
    bit group_src[MaxStates];
    bit timing;
    behind_t history;
    behind_t history1;
    int j;
    int cycles;
    int state;
    int col;
    int last_issue;
    int positions;
    int events;
    timing = cx.cfg.tim_on;
    j = cx.steps_done - 1;
    base = idle_issue();
    base.valid = 1'b1;
    base.ctx = CtxW'(cx.ctx);
    base.step = step;
    base.bank = 1'(cx.bank);
    base.cfg = cx.cfg;
    base.geom = cx.geom;
    base.x_base = '0;
    if (step == StepInit) begin
      base.init.epoch = EpochW'(cx.init_epoch);
      base.init.drift = EpochW'(cx.init_drift);
      base.ahead = pair_of(0, cx.ctx, 0);
      base.ahead2 = pair_of(0, cx.ctx, 1);
      base.ant1_ahead = pair_of(1, cx.ctx, 0);
      base.ant1_ahead2 = pair_of(1, cx.ctx, 1);
    end else if (step != StepFinal) begin
      base.ahead = pair_of(0, cx.ctx, j + 1);
      base.ahead2 = pair_of(0, cx.ctx, j + 2);
      base.ant1_ahead = pair_of(1, cx.ctx, j + 1);
      base.ant1_ahead2 = pair_of(1, cx.ctx, j + 2);
    end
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
      rot_at[t0+StRotIn] = '0;
      rot_at[t0+StRotIn].mask = '1;
      if (timing) begin
        final_at[t0+StFinal] = '{
            epoch: EpochW'(model[cx.ctx][state].epoch),
            drift: EpochW'(next_drift(model[cx.ctx][state], longint'(cx.cfg.tim_g2)))
        };
      end else begin
        final_at[t0+StFinal] = '0;
      end
      cx.next_time = t0 + 1;
      return 1;
    end

    // Forward side of every source
    events = 0;
    for (int s = 0; s < cx.states; s++) begin
      survivor_t src;
      longint drift_sum;
      longint t;
      longint r_re;
      longint r_im;
      longint d_re;
      longint d_im;
      src = model[cx.ctx][s];
      saturated[s] = 0;
      drift_sum = src.drift - rnd(longint'(cx.cfg.tim_g2) * src.phi, 8);
      if (step == StepInit) begin
        epoch_next[s] = cx.init_epoch;
        drift_next[s] = cx.init_drift;
      end else begin
        drift_next[s] = next_drift(src, longint'(cx.cfg.tim_g2));
        t = src.epoch + drift_next[s] - longint'(cx.cfg.tim_g1) * src.phi;
        epoch_next[s] = sat(t, EpochW);
        if (timing) begin
          saturated[s] = drift_next[s] != drift_sum || epoch_next[s] != t;
          if (saturated[s]) events++;
          if (t > EpochHigh) clamp_high++;
          if (t < EpochLow) clamp_low++;
          if (drift_sum > EpochHigh) drift_sat_high++;
          if (drift_sum < EpochLow) drift_sat_low++;
        end
      end
      if (timing) integer_part_seen[2+int'(epoch_next[s]>>>22)]++;
      interpolate(0, cx.ctx, j, epoch_next[s], 0, r_re, d_re);
      interpolate(0, cx.ctx, j, epoch_next[s], 1, r_im, d_im);
      next[s].r1_re = 0;
      next[s].r1_im = 0;
      next[s].d1_re = 0;
      next[s].d1_im = 0;
      if (cx.two) begin
        interpolate(1, cx.ctx, j, epoch_next[s], 0, next[s].r1_re, next[s].d1_re);
        interpolate(1, cx.ctx, j, epoch_next[s], 1, next[s].r1_im, next[s].d1_im);
      end
      next[s].epoch = epoch_next[s];
      next[s].drift = drift_next[s];
      next[s].r_re  = r_re;
      next[s].r_im  = r_im;
      next[s].d_re  = d_re;
      next[s].d_im  = d_im;
      next[s].phi   = 0;
    end

    // Issue cycles, the samples behind and the expected rotator input
    for (int cyc = 0; cyc < cycles; cyc++) begin
      one = base;
      one.cycle = CycleW'(cyc);
      one.step_first = cyc == 0;
      one.step_last = cyc == cycles - 1;
      one.grp_first = cyc % cx.group_cycles == 0;
      one.grp_last = cyc % cx.group_cycles == cx.group_cycles - 1;
      for (int i = 0; i < BehindW; i++) begin
        history[i] = pack_sample(sample_at(0, cx.ctx, 2 * j + 1 - i, 0),
                                 sample_at(0, cx.ctx, 2 * j + 1 - i, 1));
        history1[i] = pack_sample(sample_at(1, cx.ctx, 2 * j + 1 - i, 0),
                                  sample_at(1, cx.ctx, 2 * j + 1 - i, 1));
      end
      behind_at[t0+cyc+StBehind] = (step == StepInit) ? '0 : history;
      behind1_at[t0+cyc+StBehind] = (step == StepInit) ? '0 : history1;
      rot_at[t0+cyc+StRotIn] = '0;
      rot_at[t0+cyc+StRotIn].mask = '1;
      for (int pos = 0; pos < positions; pos++) begin
        state = int'(fm_source(cx.cfg, cx.geom, CycleW'(cyc), 4'(pos)));
        col = column_of(cx, state);
        one.src[col].valid = 1'b1;
        one.src[col].state = StateW'(state);
        one.src[col].row = RowW'(row_of(cx, state));
        if (timing && step != StepInit) begin
          rot_at[t0+cyc+StRotIn].valid[col] = 1'b1;
          rot_at[t0+cyc+StRotIn].sample[col] =
              pack_sample(model[cx.ctx][state].r_re, model[cx.ctx][state].r_im);
          rot_at[t0+cyc+StRotIn].sample1[col] =
              pack_sample(model[cx.ctx][state].r1_re, model[cx.ctx][state].r1_im);
        end
      end
      issue_at[t0+cyc] = one;
      sat_at[t0+cyc+SatStage] = '{
          ctx: CtxW'(cx.ctx),
          total: 16'(events),
          last: cyc == cycles - 1
      };
    end

    // Destinations per butterfly group, each from a random predecessor
    for (int group = 0; group < cycles / cx.group_cycles; group++) begin
      group_src = '{default: 0};
      for (int cyc = group * cx.group_cycles; cyc < (group + 1) * cx.group_cycles; cyc++) begin
        for (int pos = 0; pos < positions; pos++) begin
          group_src[int'(fm_source(cx.cfg, cx.geom, CycleW'(cyc), 4'(pos)))] = 1;
        end
      end
      if (cx.group_cycles > 1) spanning_groups++;
      last_issue = t0 + (group + 1) * cx.group_cycles - 1;
      for (int out = 0; out < cx.out_cycles; out++) begin
        eps_t eps;
        eps_t eps1;
        eps = random_eps();
        eps1 = random_eps();
        sel_one = idle_sel();
        sel_one.valid = 1'b1;
        sel_one.ctx = CtxW'(cx.ctx);
        sel_one.step = step;
        sel_one.step_last = (group == cycles / cx.group_cycles - 1) && (out == cx.out_cycles - 1);
        sel_one.bank = 1'(1 - cx.bank);
        // The select bus does not carry the timing fields of the record.
        sel_one.cfg = cx.cfg;
        sel_one.cfg.tim_on = 1'b0;
        sel_one.cfg.tim_g1 = '0;
        sel_one.cfg.tim_g2 = '0;
        for (int s = 0; s < cx.states; s++) begin
          if (group_src[s]) begin
            for (int x = 0; x < cx.labels; x++) begin
              int dest;
              int y;
              int pred;
              longint detector;
              longint term0;
              longint term1;
              dest = ((s << cx.k) | x) % cx.states;
              if (int'(fm_pred(StateW'(dest), 4'(cx.n), 3'(cx.k), '0)) != s) continue;
              if (cx.geom.g_log < 3'(cx.k) && (x >> cx.geom.g_log) != out) continue;
              col = column_of(cx, dest);
              y = $urandom_range(cx.labels - 1);
              pred = int'(fm_pred(StateW'(dest), 4'(cx.n), 3'(cx.k), LabelW'(y)));
              sel_one.lane[col].valid = 1'b1;
              sel_one.lane[col].state = StateW'(dest);
              sel_one.lane[col].row = RowW'(row_of(cx, dest));
              sel_one.lane[col].y = LabelW'(y);
              sel_one.lane[col].win_pos = (cx.geom.g_log >= 3'(cx.k)) ?
                  LabelW'(column_of(cx, pred)) : LabelW'(y);
              pred_state = next[pred];
              if (step != StepInit) begin
                term0 = longint'(eps[col].re) * model[cx.ctx][pred].d_re +
                    longint'(eps[col].im) * model[cx.ctx][pred].d_im;
                term1 = longint'(eps1[col].re) * model[cx.ctx][pred].d1_re +
                    longint'(eps1[col].im) * model[cx.ctx][pred].d1_im;
                detector = cx.two ? rnd(term0 + term1, 2) : rnd(term0, 2);
                pred_state.phi = sat(detector, 16);
                if (timing && pred_state.phi != detector) phi_sat++;
                if (timing && cx.two && pred_state.phi != detector && sat(
                        rnd(term0, 2), 16
                    ) == rnd(
                        term0, 2
                    ) && sat(
                        rnd(term1, 2), 16
                    ) == rnd(
                        term1, 2
                    ))
                  two_sum_only_sat++;
              end
              model_next[dest] = pred_state;
            end
          end
        end
        eps_at[last_issue+StEps+out]  = eps;
        eps1_at[last_issue+StEps+out] = eps1;
        if (sel_at.exists(last_issue + StSel + out)) fail("testbench: two select cycles collide");
        sel_at[last_issue+StSel+out] = sel_one;
        last_sel = last_issue + StSel + out;
      end
    end

    for (int s = 0; s < cx.states; s++) model[cx.ctx][s] = model_next[s];
    cx.bank = 1 - cx.bank;
    cx.next_time = t0 + cycles - 1 + StWrite + cx.out_cycles;
    return cycles;
  endfunction

  function automatic void add_context(int n, int k, int m_log, int z, int nu, int slot_base,
                                      bit tim_on, int g1, int g2, longint init_epoch,
                                      longint init_drift, bit two = 1'b0, bit swap = 1'b0);
    context_t cx;
    cx.cfg = '0;
    cx.cfg.m_log = 3'(m_log);
    cx.cfg.n = 4'(n);
    cx.cfg.k = 3'(k);
    cx.cfg.z = 3'(z);
    cx.cfg.nu = 4'(nu);
    cx.cfg.l = 3'd1;
    cx.cfg.est = EstLms;
    cx.cfg.g1 = GainW'($urandom);
    cx.cfg.g2 = GainW'($urandom);
    cx.cfg.tim_on = tim_on;
    cx.cfg.tim_g1 = GainW'(g1);
    cx.cfg.tim_g2 = GainW'(g2);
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
    cx.init_epoch = init_epoch;
    cx.init_drift = init_drift;
    cx.two = two;
    cx.swap = swap;
    contexts.push_back(cx);
    new_burst(cx.ctx);
  endfunction

  // Stimulus, checks and watchdog

  int cycle;
  int issue_free;
  int turn;
  bit all_done;
  int sat_seen;
  int sat_owner;

  initial begin
    // Geometries of the build. Drifts sweep the epoch through every integer part into both
    // clamps, and large gains saturate the drift. The one-antenna contexts see random second
    // antenna samples and errors, which must not matter. One context of each antenna count
    // takes the other count for its second burst on the same rows, so a one-antenna burst
    // reads slots that a two-antenna burst left with antenna-1 values.
    if (Build.g_max == 1) begin
      add_context(4, 2, 2, 2, 0, 0, 1, 362, 1851, 64'sh0A0000, 0, 1'b0, 1'b1);
      add_context(3, 3, 3, 3, 0, 16, 1, 0, 0, -64'sh7FF000, 64'sh0A0000);
      add_context(4, 1, 1, 1, 0, 24, 1, 0, 0, 64'sh7FFF00, -64'sh0B0000);
      add_context(2, 1, 3, 2, 2, 40, 1, 65535, 65535, -64'sh200000, 64'sh7FFFF0);
      add_context(2, 2, 2, 2, 0, 44, 0, 362, 1851, 0, 0);
      add_context(4, 2, 2, 2, 0, 48, 1, 362, 1851, -64'sh0A0000, 64'sh080000, 1'b1, 1'b1);
      add_context(2, 1, 3, 2, 2, 64, 1, 65535, 65535, 64'sh200000, -64'sh7FFFF0, 1'b1);
    end else begin
      add_context(6, 2, 2, 2, 0, 0, 1, 362, 1851, 64'sh0A0000, 0, 1'b0, 1'b1);
      add_context(3, 3, 3, 3, 0, 8, 1, 0, 0, -64'sh7FF000, 64'sh0A0000);
      add_context(4, 1, 1, 1, 0, 10, 1, 0, 0, 64'sh7FFF00, -64'sh0B0000);
      add_context(4, 4, 4, 2, 4, 12, 1, 65535, 65535, -64'sh200000, 64'sh7FFFF0);
      add_context(2, 1, 3, 2, 2, 28, 0, 362, 1851, 0, 0);
      add_context(8, 4, 4, 4, 0, 29, 1, 2000, 9000, 64'sh100000, -64'sh001000);
      add_context(6, 2, 2, 2, 0, 300, 1, 362, 1851, -64'sh0A0000, 64'sh080000, 1'b1, 1'b1);
      add_context(4, 4, 4, 2, 4, 320, 1, 65535, 65535, 64'sh200000, -64'sh7FFFF0, 1'b1);
    end

    checks = 0;
    failures = 0;
    issue = idle_issue();
    sel = idle_sel();
    behind = random_behind();
    behind1 = random_behind();
    sel_eps = random_eps();
    sel_eps1 = random_eps();

    // No step in reset, so no sample and no event
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (sat_valid !== 1'b0 || rot_valid !== '0) begin
        fail($sformatf("%s: sat_valid %b, rot_valid %b in reset", BuildName, sat_valid, rot_valid));
      end
    end
    rst_n = 1'b1;
    @(negedge clk);

    cycle = 0;
    last_sel = -1;
    issue_free = 0;
    turn = 0;
    all_done = 0;
    sat_seen = 0;
    sat_owner = -1;
    while (!all_done && cycle < Watchdog) begin
      // Next step, round robin over ready contexts
      if (cycle >= issue_free) begin
        for (int i = 0; i < contexts.size(); i++) begin
          int c;
          fm_step_e step;
          c = (turn + i) % contexts.size();
          if (contexts[c].bursts_done >= Bursts || contexts[c].next_time > cycle) continue;
          if (contexts[c].probes_left == 0 &&
              cycle + contexts[c].group_cycles - 1 + int'(StSel) <= last_sel)
            continue;
          if (contexts[c].probes_left > 0) begin
            step = StepFinal;
            contexts[c].probes_left--;
          end else if (contexts[c].steps_done == 0) begin
            step = StepInit;
          end else if (contexts[c].steps_done <= TrainSteps) begin
            step = StepTrain;
          end else if (contexts[c].steps_done > SymbolSteps - TailSteps) begin
            step = StepTail;
          end else begin
            step = StepData;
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
            if (contexts[c].steps_done > SymbolSteps) begin
              contexts[c].steps_done = 0;
              contexts[c].bursts_done++;
              contexts[c].init_epoch = longint'($signed(EpochW'($urandom)));
              contexts[c].init_drift = longint'($signed(EpochW'($urandom))) >>> 4;
              new_burst(c);
              if (contexts[c].swap && contexts[c].bursts_done < Bursts) begin
                contexts[c].two = !contexts[c].two;
                contexts[c].cfg.two_antennas = contexts[c].two;
                if (contexts[c].two) swaps_to_two++;
                else swaps_to_one++;
              end
            end
          end
          turn = c + 1;
          break;
        end
      end

      issue  = issue_at.exists(cycle) ? issue_at[cycle] : idle_issue();
      sel    = sel_at.exists(cycle) ? sel_at[cycle] : idle_sel();
      behind = behind_at.exists(cycle) ? behind_at[cycle] : random_behind();
      sel_eps = eps_at.exists(cycle) ? eps_at[cycle] : random_eps();
      behind1 = behind1_at.exists(cycle) ? behind1_at[cycle] : random_behind();
      sel_eps1 = eps1_at.exists(cycle) ? eps1_at[cycle] : random_eps();
      issue_at.delete(cycle);
      sel_at.delete(cycle);
      behind_at.delete(cycle);
      eps_at.delete(cycle);
      behind1_at.delete(cycle);
      eps1_at.delete(cycle);

      // Rotator input
      if (rot_at.exists(cycle)) begin
        for (int c = 0; c < GMaxAll; c++) begin
          checks++;
          if (rot_valid[c] !== rot_at[cycle].valid[c]) begin
            fail($sformatf(
                 "%s cycle %0d column %0d: rot_valid %b, expected %b",
                 BuildName,
                 cycle,
                 c,
                 rot_valid[c],
                 rot_at[cycle].valid[c]
                 ));
          end else if (rot_at[cycle].valid[c]) begin
            rot_checks++;
            if (rot_sample[c] !== rot_at[cycle].sample[c]) begin
              fail($sformatf(
                   "%s cycle %0d column %0d: sample (%0d, %0d), expected (%0d, %0d)",
                   BuildName,
                   cycle,
                   c,
                   int'(rot_sample[c].re),
                   int'(rot_sample[c].im),
                   int'(rot_at[cycle].sample[c].re),
                   int'(rot_at[cycle].sample[c].im)
                   ));
            end
            if (rot_at[cycle].sample1[c] != '0) two_rot_checks++;
            if (rot_sample1[c] !== rot_at[cycle].sample1[c]) begin
              fail($sformatf(
                   "%s cycle %0d column %0d: second antenna sample (%0d, %0d), expected (%0d, %0d)",
                   BuildName,
                   cycle,
                   c,
                   int'(rot_sample1[c].re),
                   int'(rot_sample1[c].im),
                   int'(rot_at[cycle].sample1[c].re),
                   int'(rot_at[cycle].sample1[c].im)
                   ));
            end
          end
        end
        rot_at.delete(cycle);
      end else if (rot_valid !== '0) begin
        fail($sformatf("%s cycle %0d: rot_valid %b without a step", BuildName, cycle, rot_valid));
      end

      // Terminal survivor
      if (final_at.exists(cycle)) begin
        checks++;
        final_checks++;
        if (final_epoch !== final_at[cycle].epoch || final_drift !== final_at[cycle].drift) begin
          fail($sformatf(
               "%s cycle %0d: final epoch %06h drift %06h, expected %06h %06h",
               BuildName,
               cycle,
               {
                 final_epoch
               },
               {
                 final_drift
               },
               final_at[cycle].epoch,
               final_at[cycle].drift
               ));
        end
        final_at.delete(cycle);
      end

      // Saturation events, summed over the issue cycles of each step
      if (sat_valid === 1'b1) begin
        if (sat_count == '0)
          fail($sformatf("%s cycle %0d: event without a count", BuildName, cycle));
        if (!sat_at.exists(cycle)) begin
          fail($sformatf("%s cycle %0d: saturation event outside a step", BuildName, cycle));
        end else if (sat_ctx !== sat_at[cycle].ctx) begin
          fail($sformatf(
               "%s cycle %0d: saturation event for context %0d, expected %0d",
               BuildName,
               cycle,
               sat_ctx,
               sat_at[cycle].ctx
               ));
        end
        sat_seen += int'(sat_count);
      end else if (sat_valid !== 1'b0) begin
        fail($sformatf("%s cycle %0d: sat_valid unknown", BuildName, cycle));
      end
      if (sat_at.exists(cycle)) begin
        if (sat_at[cycle].last) begin
          checks++;
          sat_windows++;
          if (sat_seen != int'(sat_at[cycle].total)) begin
            fail($sformatf(
                 "%s cycle %0d: %0d saturation events in the step of context %0d, expected %0d",
                 BuildName,
                 cycle,
                 sat_seen,
                 sat_at[cycle].ctx,
                 sat_at[cycle].total
                 ));
          end
          sat_seen = 0;
        end
        sat_at.delete(cycle);
      end

      all_done = 1;
      foreach (contexts[c]) if (contexts[c].bursts_done < Bursts) all_done = 0;
      if (issue_at.size() != 0 || sel_at.size() != 0 || rot_at.size() != 0 ||
          final_at.size() != 0 || sat_at.size() != 0 || eps_at.size() != 0)
        all_done = 0;

      @(negedge clk);
      cycle++;
    end

    if (!all_done) fail($sformatf("watchdog: stimulus not finished after %0d cycles", cycle));

    // Every corner case of the loop must have been reached
    $display("%s: %0d checks, %0d samples, %0d terminal survivors, %0d event windows", BuildName,
             checks, rot_checks, final_checks, sat_windows);
    $display("%s: integer parts -2 %0d, -1 %0d, 0 %0d, 1 %0d", BuildName, integer_part_seen[0],
             integer_part_seen[1], integer_part_seen[2], integer_part_seen[3]);
    $display("%s: clamps %0d high %0d low, drift saturated %0d high %0d low", BuildName,
             clamp_high, clamp_low, drift_sat_high, drift_sat_low);
    $display("%s: sample saturated %0d, detector saturated %0d, groups over several cycles %0d",
             BuildName, sample_sat, phi_sat, spanning_groups);
    foreach (integer_part_seen[i]) begin
      if (integer_part_seen[i] == 0)
        fail($sformatf("coverage: integer part %0d never used", i - 2));
    end
    if (clamp_high == 0 || clamp_low == 0) fail("coverage: epoch not clamped at both ends");
    if (drift_sat_high == 0 || drift_sat_low == 0) fail("coverage: drift not saturated both ways");
    if (sample_sat == 0) fail("coverage: interpolated sample never saturated");
    if (phi_sat == 0) fail("coverage: timing detector never saturated");
    if (spanning_groups == 0) fail("coverage: no butterfly spanned several issue cycles");
    if (rot_checks < 1000) fail($sformatf("only %0d samples checked", rot_checks));
    $display(
        "%s: second antenna samples %0d nonzero, saturated %0d, detector saturated only as a sum %0d",
        BuildName, two_rot_checks, two_sample_sat, two_sum_only_sat);
    if (two_rot_checks < 500)
      fail($sformatf("only %0d second-antenna samples checked", two_rot_checks));
    if (two_sample_sat == 0) fail("coverage: second antenna's sample never saturated");
    if (two_sum_only_sat == 0) fail("coverage: no two-antenna detector saturated only as a sum");
    $display("%s: bursts after a change to one antenna %0d, to two antennas %0d", BuildName,
             swaps_to_one, swaps_to_two);
    if (swaps_to_one == 0 || swaps_to_two == 0)
      fail("coverage: no context changed its antenna count both ways");

    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL: %0d failures in %0d checks", failures, checks);
    end
    $finish;
  end

endmodule
