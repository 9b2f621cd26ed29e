// Exhaustive check of the column map, source order and predecessor function in fm_pkg
module fm_pkg_tb;
  import fm_pkg::*;

  localparam int unsigned MaxStates = 1 << StateW;
  localparam int unsigned MaxCycles = 1 << CycleW;
  localparam int unsigned ReportLimit = 30;

  int unsigned configs;
  int unsigned checks;
  int unsigned failures;

  // Scratch for one configuration
  int unsigned source_count[MaxStates];
  int unsigned pred_count[MaxStates];
  int unsigned pred_list[MaxStates][UAll];
  bit slot_used[MaxStates];
  bit group_source[MaxStates];
  bit group_dest[MaxStates];
  bit column_used[GMaxAll];
  bit block_column_used[UAll][GMaxAll];
  bit digit_used[MaxStates];

  string where;

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= ReportLimit) begin
        $display("FAIL %s: %s", where, what);
      end
    end
  endfunction

  // Successor of state s on label x, straight from the trellis definition
  function automatic int unsigned successor(int unsigned s, int unsigned x, int unsigned n,
                                            int unsigned k);
    return ((s << k) | x) & ((1 << n) - 1);
  endfunction

  function automatic int unsigned column_of(int unsigned s, int unsigned n, int unsigned k,
                                            int unsigned g_log);
    return int'(fm_column(StateW'(s), 4'(n), 3'(k), 3'(g_log)));
  endfunction

  function automatic void check_config(string build, int unsigned lanes_log, int unsigned gmax_log,
                                       int unsigned m_log, int unsigned n, int unsigned k,
                                       int unsigned z);
    fm_ctx_cfg_t cfg;
    fm_geom_t geom;
    int unsigned states;
    int unsigned labels;
    int unsigned p_log;
    int unsigned g_log;
    int unsigned r_log;
    int unsigned cols;
    int unsigned reps;
    int unsigned cycles;
    int unsigned group_cycles;
    int unsigned positions;
    int unsigned first_source;
    int unsigned source_cnt;
    int unsigned dest_cnt;
    int unsigned s;
    int unsigned d;
    int unsigned col;
    int unsigned row;
    int unsigned pred;
    bit found;

    cfg = '0;
    cfg.m_log = 3'(m_log);
    cfg.n = 4'(n);
    cfg.k = 3'(k);
    cfg.z = 3'(z);
    geom = fm_geometry(cfg, lanes_log, gmax_log);
    $sformat(where, "%s m_log=%0d n=%0d k=%0d z=%0d (g_log=%0d r_log=%0d cyc_log=%0d)", build,
             m_log, n, k, z, geom.g_log, geom.r_log, geom.cyc_log);
    configs++;

    states = 1 << n;
    labels = 1 << k;
    p_log  = m_log - z;
    g_log  = int'(geom.g_log);
    r_log  = int'(geom.r_log);
    cols   = 1 << g_log;
    reps   = 1 << r_log;

    // Geometry against the lane budget
    expect_true(g_log <= gmax_log && g_log <= n, "more survivors per cycle than columns or states");
    if (r_log == 0) begin
      expect_true(g_log + k + p_log <= lanes_log, "more candidates per cycle than lanes");
    end else begin
      expect_true(g_log == 0 && k + p_log == lanes_log + r_log,
                  "survivor split over cycles does not fill the lanes");
    end
    cycles = (states * reps) / cols;
    expect_true((1 << geom.cyc_log) == cycles, "cycle count is not S*R/G");
    group_cycles = (g_log >= k) ? 1 : (labels / cols) * reps;
    expect_true((1 << geom.grp_log) == group_cycles, "butterfly group length");
    if (cycles > MaxCycles) begin
      expect_true(0, $sformatf("%0d issue cycles do not fit the %0d-bit cycle field", cycles, CycleW
                  ));
      return;
    end

    // (c) row and column place every state in its own slot
    slot_used = '{default: 0};
    for (s = 0; s < states; s++) begin
      row = int'(fm_row(StateW'(s), '0, 3'(g_log)));
      col = column_of(s, n, k, g_log);
      expect_true(col < cols, $sformatf("state %0d in column %0d of %0d", s, col, cols));
      expect_true(row < states / cols, $sformatf("state %0d in row %0d", s, row));
      if (col < cols && row < states / cols) begin
        expect_true(!slot_used[row*cols+col], $sformatf(
                    "state %0d shares row %0d column %0d", s, row, col));
        slot_used[row*cols+col] = 1;
      end
    end

    // (e) predecessors by brute force over the successor relation
    pred_count = '{default: 0};
    for (s = 0; s < states; s++) begin
      for (int unsigned x = 0; x < labels; x++) begin
        d = successor(s, x, n, k);
        if (pred_count[d] < UAll) pred_list[d][pred_count[d]] = s;
        pred_count[d]++;
      end
    end
    for (d = 0; d < states; d++) begin
      expect_true(pred_count[d] == labels, $sformatf(
                  "state %0d has %0d predecessors", d, pred_count[d]));
      digit_used = '{default: 0};
      for (int unsigned y = 0; y < labels; y++) begin
        pred  = int'(fm_pred(StateW'(d), 4'(n), 3'(k), LabelW'(y)));
        found = 0;
        for (int unsigned i = 0; i < pred_count[d] && i < UAll; i++) begin
          if (pred_list[d][i] == pred) found = 1;
        end
        expect_true(found && !digit_used[pred], $sformatf(
                    "fm_pred(%0d, y=%0d) = %0d is not a new predecessor", d, y, pred));
        if (pred < MaxStates) digit_used[pred] = 1;
      end
    end

    // (a) one column per source in every issue cycle, (b) every state sourced once per step
    source_count = '{default: 0};
    positions = (r_log > 0) ? 1 : cols;
    first_source = 0;
    for (int unsigned cyc = 0; cyc < cycles; cyc++) begin
      column_used = '{default: 0};
      for (int unsigned pos = 0; pos < positions; pos++) begin
        s   = int'(fm_source(cfg, geom, CycleW'(cyc), 4'(pos)));
        col = column_of(s, n, k, g_log);
        expect_true(s < states, $sformatf("cycle %0d pos %0d source %0d", cyc, pos, s));
        expect_true(
            col < cols && !column_used[col], $sformatf(
            "cycle %0d pos %0d source %0d in column %0d, taken or out of range", cyc, pos, s, col));
        if (col < GMaxAll) column_used[col] = 1;
        if (s < states) source_count[s]++;
        if (cyc % reps == 0) first_source = s;
        expect_true(s == first_source, $sformatf(
                    "cycle %0d leaves survivor %0d early for %0d", cyc, first_source, s));
      end
    end
    for (s = 0; s < states; s++) begin
      expect_true(source_count[s] == reps, $sformatf(
                  "state %0d sourced %0d times, expected %0d", s, source_count[s], reps));
    end

    // (d) whole butterflies per group, destinations spread over columns
    for (int unsigned group = 0; group < cycles / group_cycles; group++) begin
      group_source = '{default: 0};
      group_dest = '{default: 0};
      source_cnt = 0;
      dest_cnt = 0;
      for (int unsigned cyc = group * group_cycles; cyc < (group + 1) * group_cycles; cyc++) begin
        for (int unsigned pos = 0; pos < positions; pos++) begin
          s = int'(fm_source(cfg, geom, CycleW'(cyc), 4'(pos))) & (states - 1);
          if (!group_source[s]) begin
            group_source[s] = 1;
            source_cnt++;
          end
          for (int unsigned x = 0; x < labels; x++) begin
            d = successor(s, x, n, k);
            if (!group_dest[d]) begin
              group_dest[d] = 1;
              dest_cnt++;
            end
          end
        end
      end

      for (d = 0; d < states; d++) begin
        if (group_dest[d]) begin
          for (int unsigned i = 0; i < pred_count[d] && i < UAll; i++) begin
            expect_true(group_source[pred_list[d][i]], $sformatf(
                        "group %0d holds part of the butterfly of destination %0d", group, d));
          end
        end
      end

      column_used = '{default: 0};
      block_column_used = '{default: 0};
      if (g_log >= k) begin
        expect_true(dest_cnt == cols, $sformatf("group %0d writes %0d destinations", group, dest_cnt
                    ));
      end else begin
        expect_true(dest_cnt == labels, $sformatf(
                    "group %0d writes %0d destinations", group, dest_cnt));
      end
      for (d = 0; d < states; d++) begin
        if (group_dest[d]) begin
          col = column_of(d, n, k, g_log);
          if (g_log >= k) begin
            expect_true(
                col < cols && !column_used[col], $sformatf(
                "group %0d destination %0d in column %0d, taken or out of range", group, d, col));
            if (col < GMaxAll) column_used[col] = 1;
          end else begin
            expect_true(col < cols && !block_column_used[(d%labels)/cols][col], $sformatf(
                        "group %0d destination %0d (label %0d) in column %0d, taken",
                        group,
                        d,
                        d % labels,
                        col
                        ));
            if (col < GMaxAll) block_column_used[(d%labels)/cols][col] = 1;
          end
        end
      end
    end
  endfunction

  function automatic void check_build(string build, fm_cfg_t build_cfg);
    int unsigned lanes_log;
    int unsigned gmax_log;
    int unsigned n_max;
    int unsigned m_log_max;
    lanes_log = $clog2(int'(build_cfg.lanes));
    gmax_log = $clog2(int'(build_cfg.g_max));
    n_max = $clog2(int'(build_cfg.states));
    m_log_max = $clog2(int'(build_cfg.m_max));
    for (int unsigned m_log = 1; m_log <= m_log_max; m_log++) begin
      for (int unsigned n = 1; n <= n_max; n++) begin
        for (int unsigned k = 1; k <= n && k <= $clog2(UAll); k++) begin
          for (int unsigned z = 0; z <= m_log; z++) begin
            check_config(build, lanes_log, gmax_log, m_log, n, k, z);
          end
        end
      end
    end
  endfunction

  initial begin
    configs  = 0;
    checks   = 0;
    failures = 0;
    check_build("large", FM_CFG_LARGE);
    $display("large build: %0d configurations", configs);
    check_build("small", FM_CFG_SMALL);
    $display("%0d configurations, %0d checks, %0d failures", configs, checks, failures);
    if (failures == 0 && configs > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "column map check failed");
    end
  end

endmodule
