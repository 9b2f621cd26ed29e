// Per-survivor SOVA window of fm_sova against a register-exchange model of the specification
module fm_sova_win_tb;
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
  localparam int unsigned Ages = SovaAges;
  localparam int unsigned MaxContexts = 8;
  localparam int unsigned MaxStates = 1 << StateW;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned ReportLimit = 40;
  localparam int unsigned Bursts = 2;
  localparam int unsigned StepsPerBurst = 72;
  localparam int unsigned ProbesPerStep = 1;
  localparam int unsigned RelTop = (1 << RelW) - 1;

  logic clk;
  logic rst_n;
  fm_issue_t issue;
  fm_sel_t sel;
  fm_sova_sel_t sova;
  fm_rel_t rel;
  fm_sova_final_t sova_final;

  fm_sova #(
      .CFG(Build)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .issue     (issue),
      .sel       (sel),
      .sova      (sova),
      .rel       (rel),
      .sova_final(sova_final)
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
  int unsigned rel_checks;
  int unsigned final_checks;
  int unsigned lowered_own;
  int unsigned lowered_old;
  int unsigned leave_soft[int];

  function automatic void fail(string what);
    failures++;
    if (failures <= ReportLimit) begin
      $display("FAIL %s", what);
    end
  endfunction

  // Model: every survivor's window, age 0 the newest symbol

  byte model_label[MaxContexts][MaxStates][Ages];
  byte model_rel  [MaxContexts][MaxStates][Ages] [4];

  // Contexts under test
  typedef struct {
    fm_ctx_cfg_t cfg;
    fm_geom_t    geom;
    int          ctx;
    int          n;
    int          k;
    int          m_log;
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
    int          windows[Bursts];
    int          last_window;
  } context_t;

  context_t contexts[$];

  // Expected outputs by cycle
  typedef struct packed {
    logic [GMaxAll-1:0]                mask;
    logic [GMaxAll-1:0][3:0][RelW-1:0] rel;
  } rel_expect_t;

  typedef struct packed {
    logic [CtxW-1:0]                    ctx;
    logic [6:0]                         window;
    logic [2:0]                         m_log;
    logic [SovaAges-1:0][LabelW-1:0]    label;
    logic [SovaAges-1:0][3:0][RelW-1:0] rel;
  } final_expect_t;

  fm_issue_t issue_at[int];
  fm_sel_t sel_at[int];
  fm_sova_sel_t sova_at[int];
  rel_expect_t rel_at[int];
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

  function automatic fm_sova_sel_t idle_sova();
    logic [$bits(fm_sova_sel_t)-1:0] bits;
    fm_sova_sel_t value;
    for (int i = 0; i < $bits(fm_sova_sel_t); i++) bits[i] = 1'($urandom);
    value = bits;
    value.valid = 1'b0;
    return value;
  endfunction

  function automatic logic [RelW-1:0] random_d();
    case ($urandom_range(
        7
    ))
      0, 1: return RelW'(RelTop);
      2: return '0;
      3: return RelW'($urandom_range(3));
      default: return RelW'($urandom);
    endcase
  endfunction

  function automatic int column_of(context_t cx, int state);
    return int'(fm_column(StateW'(state), 4'(cx.n), 3'(cx.k), cx.geom.g_log));
  endfunction

  function automatic int row_of(context_t cx, int state);
    return int'(fm_row(StateW'(state), cx.cfg.slot_base, cx.geom.g_log));
  endfunction

  // Place of a source in the butterfly buffer: its column, or its digit y
  function automatic int position_of(context_t cx, int pred, int y);
    return (cx.geom.g_log >= 3'(cx.k)) ? column_of(cx, pred) : y;
  endfunction

  // Issue, select and competitor cycles of one step, with the expected outputs
  function automatic int schedule_step(inout context_t cx, input int t0, input fm_step_e step);
    fm_issue_t base;
    fm_issue_t one;
    fm_sel_t sel_one;
    fm_sova_sel_t sova_one;
    rel_expect_t rel_one;
    byte next_label[MaxStates][Ages];
    byte next_rel[MaxStates][Ages][4];
    bit group_src[MaxStates];
    int cycles;
    int state;
    int col;
    int last_issue;
    int positions;
    int window;
    // A FINAL probe belongs to the step before it, which may have ended a burst
    window = (step == StepFinal) ? cx.last_window : cx.windows[cx.bursts_done];
    cx.last_window = window;
    base = idle_issue();
    base.valid = 1'b1;
    base.ctx = CtxW'(cx.ctx);
    base.step = step;
    base.bank = 1'(cx.bank);
    base.cfg = cx.cfg;
    base.cfg.sova_win = 7'(window);
    base.geom = cx.geom;
    base.x_base = '0;
    cycles = (step == StepFinal) ? 1 : cx.cycles;
    positions = (cx.geom.r_log != 0) ? 1 : (1 << cx.geom.g_log);

    if (step == StepFinal) begin
      final_expect_t exp;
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
      exp.ctx = CtxW'(cx.ctx);
      exp.window = 7'(window);
      exp.m_log = 3'(cx.m_log);
      for (int a = 0; a < Ages; a++) begin
        exp.label[a] = LabelW'(model_label[cx.ctx][state][a]);
        for (int b = 0; b < 4; b++) exp.rel[a][b] = RelW'(model_rel[cx.ctx][state][a][b]);
      end
      final_at[t0+StFinal] = exp;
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
      for (int pos = 0; pos < positions; pos++) begin
        state = int'(fm_source(cx.cfg, cx.geom, CycleW'(cyc), 4'(pos)));
        col = column_of(cx, state);
        one.src[col].valid = 1'b1;
        one.src[col].state = StateW'(state);
        one.src[col].row = RowW'(row_of(cx, state));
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
        sel_one.cfg = base.cfg;
        sova_one = idle_sova();
        sova_one.valid = 1'b1;
        rel_one = '0;
        for (int s = 0; s < cx.states; s++) begin
          if (group_src[s]) begin
            for (int x = 0; x < cx.labels; x++) begin
              int dest;
              int y;
              int pred;
              int new_label;
              int comp_pred[4];
              int comp_label[4];
              int comp_d[4];
              dest = ((s << cx.k) | x) % cx.states;
              // Each destination once, from its digit-0 predecessor's pass
              if (int'(fm_pred(StateW'(dest), 4'(cx.n), 3'(cx.k), '0)) != s) continue;
              if (cx.geom.g_log < 3'(cx.k) && (x >> cx.geom.g_log) != j) continue;
              col = column_of(cx, dest);
              y = $urandom_range(cx.labels - 1);
              pred = int'(fm_pred(StateW'(dest), 4'(cx.n), 3'(cx.k), LabelW'(y)));
              new_label = $urandom_range((1 << cx.m_log) - 1);
              sel_one.lane[col].valid = 1'b1;
              sel_one.lane[col].state = StateW'(dest);
              sel_one.lane[col].row = RowW'(row_of(cx, dest));
              sel_one.lane[col].y = LabelW'(y);
              sel_one.lane[col].label = LabelW'(new_label);
              sel_one.lane[col].sv = 1'b1;
              sel_one.lane[col].win_pos = (step == StepInit) ? LabelW'($urandom) :
                  LabelW'(position_of(cx, pred, y));

              // Competitors: a predecessor each, or none (D = 31) with any position
              for (int b = 0; b < 4; b++) begin
                int yb;
                yb = $urandom_range(cx.labels - 1);
                comp_pred[b] = int'(fm_pred(StateW'(dest), 4'(cx.n), 3'(cx.k), LabelW'(yb)));
                comp_label[b] = $urandom_range((1 << cx.m_log) - 1);
                comp_d[b] = (b < cx.m_log) ? int'(random_d()) : RelTop;
                sova_one.lane[col].d[b] = RelW'(comp_d[b]);
                sova_one.lane[col].label[b] = LabelW'(comp_label[b]);
                sova_one.lane[col].pos[b] = (comp_d[b] == RelTop) ? LabelW'($urandom) :
                    LabelW'(position_of(cx, comp_pred[b], yb));
              end

              if (window == 0) continue;
              if (step == StepInit) begin
                for (int a = 0; a < Ages; a++) begin
                  next_label[dest][a] = 0;
                  for (int x2 = 0; x2 < 4; x2++) next_rel[dest][a][x2] = byte'(RelTop);
                end
                continue;
              end

              // Register exchange: the new symbol, then every older one against the competitors
              next_label[dest][0] = byte'(new_label);
              for (int x2 = 0; x2 < 4; x2++) begin
                int r;
                r = RelTop;
                for (int b = 0; b < cx.m_log; b++) begin
                  if (((comp_label[b] ^ new_label) >> x2) & 1) r = (comp_d[b] < r) ? comp_d[b] : r;
                end
                if (r < RelTop) lowered_own++;
                next_rel[dest][0][x2] = byte'(r);
              end
              for (int a = 1; a < Ages; a++) begin
                next_label[dest][a] = model_label[cx.ctx][pred][a-1];
                for (int x2 = 0; x2 < 4; x2++) begin
                  int r;
                  r = model_rel[cx.ctx][pred][a-1][x2];
                  for (int b = 0; b < cx.m_log; b++) begin
                    if (((model_label[cx.ctx][comp_pred[b]][a-1] ^ model_label[cx.ctx][pred][a-1]) >>
                         x2) & 1) begin
                      if (comp_d[b] < r) begin
                        r = comp_d[b];
                        if (a < window) lowered_old++;
                      end
                    end
                  end
                  next_rel[dest][a][x2] = byte'(r);
                end
              end

              // The symbol at age W - 1 leaves
              rel_one.mask[col] = 1'b1;
              for (int b = 0; b < 4; b++) begin
                rel_one.rel[col][b] = (b < cx.m_log) ? RelW'(next_rel[dest][window-1][b]) :
                    RelW'(RelTop);
                if (b < cx.m_log && next_rel[dest][window-1][b] != RelTop && cx.steps_done >= window)
                  leave_soft[window]++;
              end
            end
          end
        end
        if (sel_at.exists(last_issue + StSel + j)) fail("testbench: two select cycles collide");
        sel_at[last_issue+StSel+j]   = sel_one;
        sova_at[last_issue+StSova+j] = sova_one;
        if (rel_one.mask != '0) rel_at[last_issue+StRel+j] = rel_one;
        last_sel = last_issue + StSel + j;
      end
    end

    if (window != 0) begin
      for (int s = 0; s < cx.states; s++) begin
        for (int a = 0; a < Ages; a++) begin
          model_label[cx.ctx][s][a] = next_label[s][a];
          for (int b = 0; b < 4; b++) model_rel[cx.ctx][s][a][b] = next_rel[s][a][b];
        end
      end
    end
    cx.bank = 1 - cx.bank;
    cx.next_time = t0 + cycles - 1 + StWrite + cx.out_cycles;
    return cycles;
  endfunction

  function automatic void add_context(int n, int k, int m_log, int z, int nu, int slot_base,
                                      int window0, int window1);
    context_t cx;
    cx.cfg = '0;
    cx.cfg.m_log = 3'(m_log);
    cx.cfg.n = 4'(n);
    cx.cfg.k = 3'(k);
    cx.cfg.z = 3'(z);
    cx.cfg.nu = 4'(nu);
    cx.cfg.l = 3'd1;
    cx.cfg.est = EstLms;
    cx.cfg.slot_base = RowW'(slot_base);
    cx.geom = fm_geometry(cx.cfg, LanesLog, GmaxLog);
    cx.ctx = contexts.size();
    cx.n = n;
    cx.k = k;
    cx.m_log = m_log;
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
    cx.windows[0] = window0;
    cx.windows[1] = window1;
    cx.last_window = window0;
    contexts.push_back(cx);
  endfunction

  // Stimulus, checks and watchdog

  int cycle;
  int last_sel;
  int issue_free;
  int turn;
  bit all_done;

  initial begin
    // Geometries of the build, and the window of each burst
    if (Build.g_max == 1) begin
      add_context(4, 2, 2, 2, 0, 0, 64, 1);
      add_context(2, 1, 3, 2, 2, 16, 3, 32);
      add_context(3, 3, 3, 3, 0, 20, 1, 64);
      add_context(4, 1, 1, 1, 0, 28, 0, 7);
    end else begin
      add_context(6, 2, 2, 2, 0, 0, 64, 2);
      add_context(2, 1, 3, 2, 2, 8, 1, 33);
      add_context(3, 3, 3, 3, 0, 9, 32, 1);
      add_context(4, 1, 1, 1, 0, 11, 5, 0);
      add_context(4, 4, 4, 2, 4, 13, 17, 64);
      add_context(8, 4, 4, 4, 0, 29, 64, 3);
    end

    checks = 0;
    failures = 0;
    issue = idle_issue();
    sel = idle_sel();
    sova = idle_sova();
    repeat (3) @(negedge clk);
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
            if (contexts[c].steps_done > StepsPerBurst) begin
              contexts[c].steps_done = 0;
              contexts[c].bursts_done++;
            end
          end
          turn = c + 1;
          break;
        end
      end

      issue = issue_at.exists(cycle) ? issue_at[cycle] : idle_issue();
      sel   = sel_at.exists(cycle) ? sel_at[cycle] : idle_sel();
      sova  = sova_at.exists(cycle) ? sova_at[cycle] : idle_sova();
      issue_at.delete(cycle);
      sel_at.delete(cycle);
      sova_at.delete(cycle);

      if (rel_at.exists(cycle)) begin
        checks++;
        if (rel.valid !== 1'b1) fail($sformatf("%s cycle %0d: rel not valid", BuildName, cycle));
        for (int c = 0; c < Cols; c++) begin
          if (rel_at[cycle].mask[c]) begin
            rel_checks++;
            if (rel.rel[c] !== rel_at[cycle].rel[c]) begin
              fail($sformatf(
                   "%s cycle %0d lane %0d: leaving reliabilities %h, expected %h",
                   BuildName,
                   cycle,
                   c,
                   rel.rel[c],
                   rel_at[cycle].rel[c]
                   ));
            end
          end
        end
        rel_at.delete(cycle);
      end

      if (final_at.exists(cycle)) begin
        final_expect_t exp;
        exp = final_at[cycle];
        checks++;
        if (sova_final.valid !== 1'b1 || sova_final.ctx !== exp.ctx) begin
          fail($sformatf(
               "%s cycle %0d: terminal window valid %b context %0d, expected context %0d",
               BuildName,
               cycle,
               sova_final.valid,
               sova_final.ctx,
               exp.ctx
               ));
        end else if (exp.window != 0) begin
          final_checks++;
          for (int a = 0; a < int'(exp.window); a++) begin
            if (sova_final.label[a] !== exp.label[a]) begin
              fail($sformatf(
                   "%s cycle %0d age %0d: terminal label %0d, expected %0d",
                   BuildName,
                   cycle,
                   a,
                   sova_final.label[a],
                   exp.label[a]
                   ));
            end
            for (int b = 0; b < int'(exp.m_log); b++) begin
              if (sova_final.rel[a][b] !== exp.rel[a][b]) begin
                fail($sformatf(
                     "%s cycle %0d age %0d bit %0d: terminal reliability %0d, expected %0d",
                     BuildName,
                     cycle,
                     a,
                     b,
                     sova_final.rel[a][b],
                     exp.rel[a][b]
                     ));
              end
            end
          end
        end
        final_at.delete(cycle);
      end else if (sova_final.valid !== 1'b0) begin
        fail($sformatf("%s cycle %0d: terminal window without a FINAL cycle", BuildName, cycle));
      end

      all_done = 1;
      foreach (contexts[c]) if (contexts[c].bursts_done < Bursts) all_done = 0;
      if (issue_at.size() != 0 || sel_at.size() != 0 || sova_at.size() != 0 ||
          rel_at.size() != 0 || final_at.size() != 0)
        all_done = 0;

      @(negedge clk);
      cycle++;
    end

    if (!all_done) fail($sformatf("watchdog: stimulus not finished after %0d cycles", cycle));

    // Every window class must have sent soft symbols, and competitors must have lowered both
    // the new symbol and older ones
    $display("%s: %0d checks, %0d leaving lanes, %0d terminal windows", BuildName, checks,
             rel_checks, final_checks);
    $display("%s: lowered %0d new and %0d older reliabilities", BuildName, lowered_own,
             lowered_old);
    foreach (contexts[c]) begin
      for (int b = 0; b < Bursts; b++) begin
        int w;
        w = contexts[c].windows[b];
        if (w == 0) continue;
        $display("%s: window %0d sent %0d soft bits", BuildName, w, leave_soft.exists(w
                 ) ? leave_soft[w] : 0);
        if (!leave_soft.exists(w) || leave_soft[w] == 0)
          fail($sformatf("coverage: window %0d never sent a soft bit", w));
      end
    end
    if (lowered_own == 0 || lowered_old == 0) fail("coverage: competitors never lowered a bit");
    if (rel_checks < 1000) fail($sformatf("only %0d leaving lanes checked", rel_checks));

    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL: %0d failures in %0d checks", failures, checks);
    end
    $finish;
  end

endmodule
