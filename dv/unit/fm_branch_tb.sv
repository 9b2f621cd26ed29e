// Branch lane test against a reference model of the error, metric, subset minimum and flips,
// for one and two antennas
module fm_branch_tb;
  import fm_pkg::*;

`ifdef FM_BRANCH_TB_SMALL
  localparam fm_cfg_t CFG = FM_CFG_SMALL;
`else
  localparam fm_cfg_t CFG = FM_CFG_LARGE;
`endif

  localparam int unsigned Lanes = int'(CFG.lanes);
  localparam int unsigned LanesLog = $clog2(Lanes);
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned ColumnLog = $clog2(Columns);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Depth = 32;
  localparam int unsigned ReportLimit = 40;

  logic clk;
  logic rst_n;
  fm_issue_t issue;
  fm_fwd_t [GMaxAll-1:0] fwd;
  fm_bm_t [LanesAll-1:0] bm;

  fm_branch #(
      .CFG(CFG)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .issue(issue),
      .fwd  (fwd),
      .bm   (bm)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint now;
  int unsigned checks;
  int unsigned failures;
  int unsigned saturations;
  int unsigned clamps;
  int unsigned allowed_count;
  int unsigned flip_count;
  int unsigned flip_ties;

  // Two-antenna events
  int unsigned pair_results;
  int unsigned pair_clamps;
  int unsigned pair_wide;
  int unsigned pair_carries;
  int unsigned pair_edges;
  int unsigned pair_moved;
  int unsigned pair_flips;
  int unsigned ignored_results;
  logic [15:0] pair_shifts;

  // The worked example of the interface specification, section Branch error and metric
  longint example_at;
  int unsigned example_checks;

  always @(posedge clk) now <= now + 1;

  function automatic void expect_equal(longint actual, longint expected, string what);
    checks++;
    if (actual != expected) begin
      failures++;
      if (failures <= ReportLimit) begin
        $display("FAIL @%0d: %s: got %0d, expected %0d", now, what, actual, expected);
      end
    end
  endfunction

  // Shapes of the build
  typedef struct {
    int unsigned m_log;
    int unsigned n;
    int unsigned k;
    int unsigned z;
    int unsigned nu;
  } shape_t;

  shape_t shapes[$];

  // Issue cycles waiting for their forward bus and results
  fm_issue_t issue_line[Depth];
  fm_table_t table_line[Depth];
  bit issue_live[Depth];
  fm_fwd_t [GMaxAll-1:0] fwd_line[Depth];

  function automatic longint rnd11(longint value);
    return (value + 1024) >>> 11;
  endfunction

  function automatic longint sat16(longint value);
    if (value > 32767) begin
      saturations++;
      return 32767;
    end
    if (value < -32768) begin
      saturations++;
      return -32768;
    end
    return value;
  endfunction

  // Candidate error of one antenna, e = sat_16(rnd(y'*2^11 - isi - f_0*a, 11))
  function automatic fm_cy_t antenna_error(fm_cy_t y_rot, fm_isi_t isi, fm_tap_t f0,
                                           fm_point_t point);
    longint re;
    longint im;
    fm_cy_t error;
    re = longint'(y_rot.re) * 2048 - longint'(isi.re) -
        (longint'(f0.re) * longint'(point.re) - longint'(f0.im) * longint'(point.im));
    im = longint'(y_rot.im) * 2048 - longint'(isi.im) -
        (longint'(f0.re) * longint'(point.im) + longint'(f0.im) * longint'(point.re));
    error.re = YW'(sat16(rnd11(re)));
    error.im = YW'(sat16(rnd11(im)));
    return error;
  endfunction

  function automatic longint distance(fm_cy_t error);
    return longint'(error.re) * longint'(error.re) + longint'(error.im) * longint'(error.im);
  endfunction

  // Reference result of one source and branch label
  function automatic fm_bm_t expected_result(fm_issue_t cycle, fm_table_t code_table,
                                             fm_fwd_t source, int unsigned state, int unsigned x);
    int unsigned parallel;
    int unsigned subset;
    fm_bm_t best;
    bit have;
    int unsigned metrics[16];
    int unsigned labels[16];
    bit allowed_p[16];
    int first_only_p;
    longint first_only_bm;
    parallel = 1 << cycle.geom.p_log;
    if (cycle.cfg.nu == 0) begin
      subset = x;
    end else begin
      subset = code_table[((state&((1<<cycle.cfg.nu)-1))<<cycle.cfg.k)|x];
    end
    best = '0;
    have = 0;
    first_only_p = -1;
    first_only_bm = 0;
    // Candidates in p order, the first minimum by (allowed, bm) wins. With two antennas the
    // metric is min(4095, (d2_0 + d2_1) >> bm_shift), the sum exact before the shift.
    for (int unsigned p = 0; p < parallel; p++) begin
      int unsigned label;
      fm_point_t point;
      fm_cy_t error;
      fm_cy_t ant1_error;
      longint d2;
      longint ant1_d2;
      longint sum;
      int unsigned metric;
      bit allowed;
      label = (subset | (p << cycle.cfg.z)) & 4'hf;
      point = fm_point(cycle.cfg.m_log, LabelW'(label));
      error = antenna_error(source.y_rot, source.isi, source.f0, point);
      d2 = distance(error);
      ant1_error = '0;
      ant1_d2 = 0;
      if (cycle.cfg.two_antennas) begin
        ant1_error = antenna_error(source.ant1_y_rot, source.ant1_isi, source.ant1_f0, point);
        ant1_d2 = distance(ant1_error);
      end
      sum = (d2 + ant1_d2) >> cycle.cfg.bm_shift;
      if (sum > 4095) clamps++;
      metric = (sum > 4095) ? 4095 : int'(sum);
      case (cycle.step)
        StepTrain: allowed = (label == cycle.known);
        StepTail:  allowed = (x == cycle.known);
        default:   allowed = 1'b1;
      endcase
      if (cycle.cfg.two_antennas && allowed) begin
        longint alone;
        longint ant1_alone;
        alone = d2 >> cycle.cfg.bm_shift;
        ant1_alone = ant1_d2 >> cycle.cfg.bm_shift;
        pair_shifts[cycle.cfg.bm_shift] = 1'b1;
        if (sum > 4095 && alone <= 4095 && ant1_alone <= 4095) pair_clamps++;
        if (d2 + ant1_d2 >= (longint'(1) << 32)) pair_wide++;
        if (sum <= 4095 && sum != alone + ant1_alone) pair_carries++;
        if (sum == 4095 || sum == 4096) pair_edges++;
        // Winner by antenna 0 alone, to see the sum move the subset minimum
        if (first_only_p < 0 || d2 < first_only_bm) begin
          first_only_p  = p;
          first_only_bm = d2;
        end
      end
      if (!have || (allowed && !best.allowed) || (allowed == best.allowed && metric < best.bm))
      begin
        best.allowed = allowed;
        best.bm = BmW'(metric);
        best.p = LabelW'(p);
        best.label = LabelW'(label);
        best.e = error;
        best.ant1_e = ant1_error;
        have = 1;
      end
      metrics[p] = metric;
      labels[p] = label;
      allowed_p[p] = allowed;
    end
    if (first_only_p >= 0 && best.allowed && best.p != LabelW'(first_only_p) &&
        metrics[first_only_p] != best.bm) begin
      pair_moved++;
    end

    // Flip of parallel-index bit t: first allowed symbol in p order with the least metric
    // among those whose bit t differs from the subset minimum's
    best.flip_valid = '0;
    best.flip_bm = '0;
    best.flip_label = '0;
    for (int unsigned t = 0; t < 3; t++) begin
      int found;
      int unsigned equal;
      found = -1;
      equal = 0;
      for (int unsigned p = 0; p < parallel; p++) begin
        if (allowed_p[p] && ((p >> t) & 1) != ((int'(best.p) >> t) & 1)) begin
          if (found < 0 || metrics[p] < metrics[found]) begin
            found = p;
            equal = 0;
          end else if (metrics[p] == metrics[found]) begin
            equal++;
          end
        end
      end
      if (found >= 0) begin
        best.flip_valid[t] = 1'b1;
        best.flip_bm[t] = BmW'(metrics[found]);
        best.flip_label[t] = LabelW'(labels[found]);
        flip_count++;
        if (equal > 0) flip_ties++;
        if (cycle.cfg.two_antennas) pair_flips++;
      end
    end
    return best;
  endfunction

  function automatic logic [31:0] random_word();
    return $urandom;
  endfunction

  function automatic fm_issue_t random_issue();
    logic [$bits(fm_issue_t)-1:0] bits;
    for (int unsigned index = 0; index < $bits(fm_issue_t); index++) bits[index] = $urandom % 2;
    return fm_issue_t'(bits);
  endfunction

  // Sample magnitudes from small to saturating
  function automatic logic signed [31:0] random_value(int unsigned width);
    int unsigned scale;
    logic signed [31:0] value;
    scale = $urandom % 4;
    value = $signed(random_word());
    case (scale)
      0: value = value >>> (32 - 4);
      1: value = value >>> (32 - width + 6);
      2: value = value >>> (32 - width + 2);
      default: value = value >>> (32 - width);
    endcase
    return value;
  endfunction

  // The issue bus carries, for each column, the 16 entries from (c*U) & ~15 of the table
  // Four components whose squares sum to total exactly, so a column without ISI and f_0 has
  // its two antennas' distances at a chosen sum
  function automatic bit four_squares(longint total, output longint part[4]);
    for (int unsigned attempt = 0; attempt < 64; attempt++) begin
      longint rest;
      part[0] = longint'($urandom % (int'($sqrt(real'(total))) + 1));
      rest = total - part[0] * part[0];
      part[1] = longint'($urandom % (int'($sqrt(real'(rest))) + 1));
      rest = rest - part[1] * part[1];
      for (longint w = longint'($sqrt(real'(rest))) + 1; w >= 0; w--) begin
        longint v;
        if (w * w > rest) continue;
        v = longint'($sqrt(real'(rest - w * w)));
        while (v * v > rest - w * w) v--;
        while ((v + 1) * (v + 1) <= rest - w * w) v++;
        if (v * v == rest - w * w) begin
          part[2] = w;
          part[3] = v;
          if (part[0] <= 32767 && part[1] <= 32767 && part[2] <= 32767 && part[3] <= 32767) begin
            return 1;
          end
        end
        if (2 * w * w < rest) break;
      end
    end
    return 0;
  endfunction

  function automatic fm_issue_t make_issue(output fm_table_t code_table);
    fm_issue_t value;
    shape_t shape;
    fm_ctx_cfg_t cfg;
    fm_geom_t geom;
    int unsigned kinds;
    value = random_issue();
    shape = shapes[$urandom%shapes.size()];
    cfg = value.cfg;
    cfg.m_log = 3'(shape.m_log);
    cfg.n = 4'(shape.n);
    cfg.k = 3'(shape.k);
    cfg.z = 3'(shape.z);
    cfg.nu = 4'(shape.nu);
    cfg.bm_shift = ($urandom % 2) ? 4'($urandom % 16) : 4'(4 + $urandom % 6);
    cfg.two_antennas = $urandom % 2;
    geom = fm_geometry(cfg, LanesLog, ColumnLog);
    value.cfg = cfg;
    value.geom = geom;
    value.valid = ($urandom % 8) != 0;
    kinds = $urandom % 10;
    value.step = (kinds < 5) ? StepData : (kinds < 7) ? StepTrain : (kinds < 9) ? StepTail : StepInit;
    value.known = (value.step == StepTrain) ? LabelW'($urandom % (1 << shape.m_log)) :
        LabelW'($urandom % (1 << shape.k));
    value.x_base = (geom.r_log > 0) ? LabelW'(($urandom % (1 << geom.r_log)) << geom.xc_log) : '0;
    for (int unsigned entry = 0; entry < TableAll; entry++) begin
      code_table[entry] = LabelW'($urandom % (1 << shape.z));
    end
    for (int unsigned column = 0; column < GMaxAll; column++) begin
      int unsigned first;
      value.src[column].valid = (column < (1 << geom.g_log)) && ($urandom % 8 != 0);
      value.src[column].state = StateW'($urandom % (1 << shape.n));
      first = (int'(value.src[column].state) % (1 << shape.nu)) * (1 << shape.k);
      first = first - first % CodeRowLen;
      for (int unsigned entry = 0; entry < CodeRowLen; entry++) begin
        value.code_row[column][entry] = code_table[first+entry];
      end
    end
    return value;
  endfunction

  // Example: two-antenna QPSK, L = 1, bm_shift = 4, one source in column 0
  function automatic fm_issue_t example_issue();
    fm_issue_t   value;
    fm_ctx_cfg_t cfg;
    value = random_issue();
    cfg = value.cfg;
    cfg.m_log = 3'd2;
    cfg.n = 4'd2;
    cfg.k = 3'd2;
    cfg.z = 3'd2;
    cfg.nu = 4'd0;
    cfg.l = 3'd1;
    cfg.bm_shift = 4'd4;
    cfg.two_antennas = 1'b1;
    value.cfg = cfg;
    value.geom = fm_geometry(cfg, LanesLog, ColumnLog);
    value.valid = 1'b1;
    value.step = StepData;
    value.x_base = '0;
    for (int unsigned column = 0; column < GMaxAll; column++) begin
      value.src[column].valid = column == 0;
    end
    return value;
  endfunction

  // Its source: y'_a, isi_a and f_(a,0) of both antennas, as the specification tabulates them
  function automatic fm_fwd_t example_source();
    fm_fwd_t value;
    value.y_rot = '{re: YW'(30), im: YW'(50)};
    value.isi = '{re: IsiW'(-55709), im: IsiW'(-27863)};
    value.f0 = '{re: TapW'(7373), im: TapW'(1229)};
    value.ant1_y_rot = '{re: YW'(-63), im: YW'(6)};
    value.ant1_isi = '{re: IsiW'(0), im: IsiW'(-55692)};
    value.ant1_f0 = '{re: TapW'(-2458), im: TapW'(5734)};
    return value;
  endfunction

  // Forward bus for the issue cycle StFwd cycles back. Antenna 1 always carries random values,
  // which a one-antenna context must ignore. Some columns instead carry errors of -32768 in all
  // four components (a distance sum of 2^32), or errors whose distances sum to a value at the
  // saturation threshold of that cycle's bm_shift.
  function automatic fm_fwd_t [GMaxAll-1:0] make_fwd(int unsigned bm_shift);
    fm_fwd_t [GMaxAll-1:0] value;
    for (int unsigned column = 0; column < GMaxAll; column++) begin
      int unsigned kind;
      value[column].y_rot.re = YW'(random_value(YW));
      value[column].y_rot.im = YW'(random_value(YW));
      value[column].isi.re = IsiW'(random_value(IsiW));
      value[column].isi.im = IsiW'(random_value(IsiW));
      value[column].f0.re = TapW'(random_value(TapW));
      value[column].f0.im = TapW'(random_value(TapW));
      value[column].ant1_y_rot.re = YW'(random_value(YW));
      value[column].ant1_y_rot.im = YW'(random_value(YW));
      value[column].ant1_isi.re = IsiW'(random_value(IsiW));
      value[column].ant1_isi.im = IsiW'(random_value(IsiW));
      value[column].ant1_f0.re = TapW'(random_value(TapW));
      value[column].ant1_f0.im = TapW'(random_value(TapW));
      kind = $urandom % 16;
      if (kind == 0) begin
        value[column].y_rot = '{re: YW'(-32768), im: YW'(-32768)};
        value[column].ant1_y_rot = '{re: YW'(-32768), im: YW'(-32768)};
        value[column].isi = '{re: IsiW'((1 << 25) - 1), im: IsiW'((1 << 25) - 1)};
        value[column].ant1_isi = '{re: IsiW'((1 << 25) - 1), im: IsiW'((1 << 25) - 1)};
        value[column].f0 = '0;
        value[column].ant1_f0 = '0;
      end else if (kind == 1) begin
        longint threshold;
        longint total;
        longint part[4];
        threshold = longint'(4096) << bm_shift;
        case ($urandom % 5)
          0: total = threshold - (longint'(1) << bm_shift) - 1;
          1: total = threshold - (longint'(1) << bm_shift);
          2: total = threshold - 1;
          3: total = threshold;
          default: total = threshold + (longint'(1) << bm_shift);
        endcase
        if (four_squares(total, part)) begin
          value[column].y_rot = '{re: YW'(part[0]), im: YW'(-part[1])};
          value[column].ant1_y_rot = '{re: YW'(-part[2]), im: YW'(part[3])};
          value[column].isi = '0;
          value[column].ant1_isi = '0;
          value[column].f0 = '0;
          value[column].ant1_f0 = '0;
        end
      end
    end
    if (example_at >= 0 && now == example_at + StFwd) value[0] = example_source();
    return value;
  endfunction

  function automatic int unsigned fwd_shift();
    return (now >= StFwd) ? int'(issue_line[(now-StFwd)%Depth].cfg.bm_shift) : 0;
  endfunction

  // Results of the issue cycle StBm cycles back
  always @(negedge clk) begin
    int unsigned slot;
    fm_issue_t   cycle;
    slot = int'((now - StBm) % Depth);
    if (rst_n && now >= StBm && issue_live[slot]) begin
      cycle = issue_line[slot];
      issue_live[slot] = 0;
      for (int unsigned column = 0; column < (1 << cycle.geom.g_log); column++) begin
        for (int unsigned j = 0; j < (1 << cycle.geom.xc_log); j++) begin
          int unsigned index;
          fm_bm_t expected;
          string where;
          index = (column << cycle.geom.xc_log) + j;
          where = $sformatf(
              "result %0d (step %0d M=%0d k=%0d z=%0d P=%0d)",
              index,
              cycle.step,
              1 << cycle.cfg.m_log,
              cycle.cfg.k,
              cycle.cfg.z,
              1 << cycle.geom.p_log
          );
          if (!cycle.src[column].valid) begin
            expect_equal(bm[index].allowed, 0, {where, " allowed without a source"});
            continue;
          end
          expected = expected_result(
            cycle,
            table_line[slot],
            fwd_line[(slot+StFwd)%Depth][column],
            cycle.src[column].state,
            cycle.x_base + j
          );
          if (expected.allowed) allowed_count++;
          expect_equal(bm[index].allowed, expected.allowed, {where, " allowed"});
          expect_equal(bm[index].bm, expected.bm, {where, " bm"});
          for (int unsigned t = 0; t < 3; t++) begin
            expect_equal(bm[index].flip_valid[t], expected.flip_valid[t], $sformatf(
                         "%s flip %0d valid", where, t));
            if (expected.flip_valid[t]) begin
              expect_equal(bm[index].flip_bm[t], expected.flip_bm[t], $sformatf(
                           "%s flip %0d bm", where, t));
              expect_equal(bm[index].flip_label[t], expected.flip_label[t], $sformatf(
                           "%s flip %0d label", where, t));
            end
          end
          expect_equal(bm[index].p, expected.p, {where, " p"});
          expect_equal(bm[index].label, expected.label, {where, " label"});
          expect_equal(bm[index].e.re, expected.e.re, {where, " e.re"});
          expect_equal(bm[index].e.im, expected.e.im, {where, " e.im"});
          expect_equal(bm[index].ant1_e.re, expected.ant1_e.re, {where, " ant1_e.re"});
          expect_equal(bm[index].ant1_e.im, expected.ant1_e.im, {where, " ant1_e.im"});
          if (cycle.cfg.two_antennas && expected.allowed) pair_results++;
          if (!cycle.cfg.two_antennas && expected.allowed &&
              fwd_line[(slot+StFwd)%Depth][column].ant1_y_rot != '0) begin
            ignored_results++;
          end
        end
      end
      for (int unsigned index = Lanes; index < LanesAll; index++) begin
        expect_equal(bm[index], 0, $sformatf("result %0d beyond the build", index));
      end

      // Branch label 0, the candidate a = (17, 17) of the example: e_0 = (6, -8),
      // e_1 = (5, 6) and bm = (100 + 61) >> 4 = 10
      if (example_at >= 0 && now - StBm == example_at) begin
        expect_equal(bm[0].allowed, 1, "example allowed");
        expect_equal(bm[0].label, 0, "example label");
        expect_equal(bm[0].e.re, 6, "example e_0.re");
        expect_equal(bm[0].e.im, -8, "example e_0.im");
        expect_equal(bm[0].ant1_e.re, 5, "example e_1.re");
        expect_equal(bm[0].ant1_e.im, 6, "example e_1.im");
        expect_equal(bm[0].bm, 10, "example bm");
        example_checks++;
      end
    end
  end

  initial begin
    wait (now > Cycles + 1000);
    $display("FAIL watchdog");
    $finish;
  end

  initial begin
    now = 0;
    checks = 0;
    failures = 0;
    saturations = 0;
    clamps = 0;
    allowed_count = 0;
    flip_count = 0;
    flip_ties = 0;
    pair_results = 0;
    pair_clamps = 0;
    pair_wide = 0;
    pair_carries = 0;
    pair_edges = 0;
    pair_moved = 0;
    pair_flips = 0;
    ignored_results = 0;
    pair_shifts = '0;
    example_at = -1;
    example_checks = 0;
    issue_live = '{default: 0};
`ifdef FM_BRANCH_TB_SMALL
    shapes.push_back('{m_log: 2, n: 4, k: 2, z: 2, nu: 0});
    shapes.push_back('{m_log: 3, n: 2, k: 1, z: 2, nu: 2});
    shapes.push_back('{m_log: 3, n: 3, k: 3, z: 3, nu: 0});
    shapes.push_back('{m_log: 3, n: 4, k: 1, z: 1, nu: 0});
    shapes.push_back('{m_log: 1, n: 4, k: 1, z: 1, nu: 0});
    shapes.push_back('{m_log: 3, n: 4, k: 2, z: 3, nu: 4});
    shapes.push_back('{m_log: 3, n: 4, k: 2, z: 2, nu: 4});
    shapes.push_back('{m_log: 3, n: 4, k: 1, z: 1, nu: 4});
    shapes.push_back('{m_log: 2, n: 4, k: 2, z: 2, nu: 3});
`else
    shapes.push_back('{m_log: 2, n: 6, k: 2, z: 2, nu: 0});
    shapes.push_back('{m_log: 3, n: 2, k: 1, z: 2, nu: 2});
    shapes.push_back('{m_log: 4, n: 8, k: 4, z: 4, nu: 0});
    shapes.push_back('{m_log: 4, n: 4, k: 1, z: 1, nu: 0});
    shapes.push_back('{m_log: 4, n: 2, k: 2, z: 0, nu: 1});
    shapes.push_back('{m_log: 4, n: 3, k: 1, z: 2, nu: 2});
    shapes.push_back('{m_log: 1, n: 8, k: 1, z: 1, nu: 0});
    shapes.push_back('{m_log: 3, n: 6, k: 2, z: 3, nu: 6});
    shapes.push_back('{m_log: 4, n: 6, k: 2, z: 2, nu: 6});
    shapes.push_back('{m_log: 4, n: 8, k: 4, z: 4, nu: 4});
    shapes.push_back('{m_log: 3, n: 8, k: 2, z: 3, nu: 6});
    shapes.push_back('{m_log: 2, n: 7, k: 1, z: 1, nu: 7});
    shapes.push_back('{m_log: 3, n: 5, k: 3, z: 3, nu: 5});
`endif
    issue = random_issue();
    issue.valid = 1'b0;
    fwd = make_fwd(fwd_shift());
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      fm_issue_t value;
      fm_table_t code_table;
      value = make_issue(code_table);
      if (cycle == 100) begin
        value = example_issue();
        example_at = now;
      end
      issue = value;
      issue_line[now%Depth] = value;
      table_line[now%Depth] = code_table;
      issue_live[now%Depth] = value.valid && value.step != StepFinal && value.step != StepInit;
      fwd = make_fwd(fwd_shift());
      fwd_line[now%Depth] = fwd;
      @(posedge clk);
      #1;
    end
    issue.valid = 1'b0;
    repeat (StBm + 2) begin
      fwd = make_fwd(fwd_shift());
      fwd_line[now%Depth] = fwd;
      @(posedge clk);
      #1;
    end
    $display("%0d checks, %0d allowed results, %0d saturated errors, %0d clamped metrics", checks,
             allowed_count, saturations, clamps);
    $display("%0d parallel flips, %0d of them tied with a higher index", flip_count, flip_ties);
    $display("two antennas: %0d allowed results, %0d flips, bm_shift values 0x%04h", pair_results,
             pair_flips, pair_shifts);
    $display("two antennas: %0d clamped by the sum only, %0d sums of 2^32 or more", pair_clamps,
             pair_wide);
    $display(
        "two antennas: %0d sums whose shift differs from the shifted parts, %0d at 4095 or 4096",
        pair_carries, pair_edges);
    $display("two antennas: %0d subset minima moved by antenna 1", pair_moved);
    $display("one antenna: %0d allowed results with antenna 1 inputs ignored", ignored_results);
    $display("worked example of the specification checked %0d time(s)", example_checks);
    if (failures == 0 && checks > 0 && saturations > 0 && clamps > 0 && allowed_count > 0 &&
        flip_count > 0 && flip_ties > 0 && pair_results > 0 && pair_flips > 0 &&
        pair_shifts == '1 && pair_clamps > 0 && pair_wide > 0 && pair_carries > 0 &&
        pair_edges > 0 && pair_moved > 0 && ignored_results > 0 && example_checks == 1) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL: %0d failures", failures);
    end
    $finish;
  end

endmodule
