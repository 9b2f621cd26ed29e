// SOVA units against direct models of the reliability rule: the per-bit competitors of
// fm_sova_select against a search over every candidate, and the window update of fm_sova_update
module fm_sova_tb;
  import fm_pkg::*;

`ifdef FM_SMALL
  localparam fm_cfg_t Build = FM_CFG_SMALL;
  localparam string BuildName = "small";
`else
  localparam fm_cfg_t Build = FM_CFG_LARGE;
  localparam string BuildName = "large";
`endif

  localparam int unsigned Bits = $clog2(int'(Build.m_max));
  localparam int unsigned Ages = SovaAges;
  localparam int unsigned Latency = 2;
  localparam int unsigned Vectors = 4000;
  localparam int unsigned ReportLimit = 20;
  localparam int unsigned RelTop = (1 << RelW) - 1;
  localparam int unsigned Watchdog = 100000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [Ages-1:0][Bits-1:0] win_label;
  logic [Ages-1:0][Bits-1:0][RelW-1:0] win_rel;
  logic [Bits-1:0][Ages-1:0][Bits-1:0] competitor_label;
  logic [Bits-1:0][RelW-1:0] competitor_d;
  logic [Bits-1:0][RelW-1:0] new_rel;
  logic [Bits-1:0] new_label;
  logic [6:0] sova_win;
  logic out_valid;
  logic [Ages-1:0][Bits-1:0] out_label;
  logic [Ages-1:0][Bits-1:0][RelW-1:0] out_rel;
  logic [Bits-1:0][RelW-1:0] out_leave;

  fm_sova_update #(
      .CFG(Build)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .win_label       (win_label),
      .win_rel         (win_rel),
      .competitor_label(competitor_label),
      .competitor_d    (competitor_d),
      .new_rel         (new_rel),
      .new_label       (new_label),
      .sova_win        (sova_win),
      .out_valid       (out_valid),
      .out_label       (out_label),
      .out_rel         (out_rel),
      .out_leave       (out_leave)
  );

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Expected windows, in input order

  typedef struct {
    logic [Ages-1:0][Bits-1:0]           label;
    logic [Ages-1:0][Bits-1:0][RelW-1:0] rel;
    logic [Bits-1:0][RelW-1:0]           leave;
  } result_t;

  result_t expected[$];
  int unsigned checks;
  int cycle;
  int unsigned failures;
  int unsigned lowered_seen;
  int unsigned ties_seen;
  int unsigned leave_lowered;

  function automatic void fail(string what);
    failures++;
    if (failures <= ReportLimit) $display("FAIL %s", what);
  endfunction

  // Every competitor lowers each bit it differs in, a plain minimum over all of them
  function automatic result_t model();
    result_t r;
    int bound;
    r.label[0] = new_label;
    r.rel[0]   = new_rel;
    for (int a = 1; a < Ages; a++) begin
      r.label[a] = win_label[a-1];
      for (int x = 0; x < Bits; x++) begin
        bound = int'(win_rel[a-1][x]);
        for (int b = 0; b < Bits; b++) begin
          if (win_label[a-1][x] != competitor_label[b][a-1][x] && int'(competitor_d[b]) < bound)
            bound = int'(competitor_d[b]);
        end
        r.rel[a][x] = RelW'(bound);
      end
    end
    r.leave = r.rel[int'(sova_win)-1];
    return r;
  endfunction

  // Competitor windows follow the winner's with a few differences, as merging paths do
  task automatic draw();
    int merge;
    for (int a = 0; a < Ages; a++) begin
      win_label[a] = Bits'($urandom);
      for (int x = 0; x < Bits; x++) begin
        win_rel[a][x] = ($urandom_range(3) == 0) ? RelW'(RelTop) : RelW'($urandom);
      end
    end
    for (int b = 0; b < Bits; b++) begin
      merge = $urandom_range(Ages);
      for (int a = 0; a < Ages; a++) begin
        competitor_label[b][a] = (a < merge && $urandom_range(2) == 0) ? Bits'($urandom) :
            win_label[a];
      end
      case ($urandom_range(
          5
      ))
        0: competitor_d[b] = RelW'(RelTop);
        1: competitor_d[b] = '0;
        2: competitor_d[b] = (b > 0) ? competitor_d[b-1] : RelW'($urandom);
        default: competitor_d[b] = RelW'($urandom);
      endcase
    end
    for (int b = 0; b < Bits; b++) begin
      new_rel[b] = ($urandom_range(1) == 0) ? RelW'(RelTop) : RelW'($urandom);
    end
    new_label = Bits'($urandom);
    case ($urandom_range(
        3
    ))
      0: sova_win = 7'd1;
      1: sova_win = 7'(Ages);
      default: sova_win = 7'($urandom_range(Ages, 1));
    endcase
  endtask

  task automatic compare(result_t exp, int index);
    checks++;
    if (out_label !== exp.label) fail($sformatf("%s vector %0d: labels differ", BuildName, index));
    for (int a = 0; a < Ages; a++) begin
      for (int x = 0; x < Bits; x++) begin
        if (out_rel[a][x] !== exp.rel[a][x]) begin
          fail($sformatf(
               "%s vector %0d age %0d bit %0d: reliability %0d, expected %0d",
               BuildName,
               index,
               a,
               x,
               out_rel[a][x],
               exp.rel[a][x]
               ));
        end
      end
    end
    if (out_leave !== exp.leave) begin
      fail($sformatf(
           "%s vector %0d: leaving %h, expected %h", BuildName, index, out_leave, exp.leave));
    end
  endtask

  // Directed: the two competitors of an uncoded QPSK decision, one per label bit
  task automatic directed_qpsk();
    result_t exp;
    for (int a = 0; a < Ages; a++) begin
      win_label[a] = '0;
      for (int x = 0; x < Bits; x++) win_rel[a][x] = RelW'(RelTop);
    end
    competitor_label = '0;
    competitor_label[0][0] = Bits'(1);
    competitor_label[1][0] = Bits'(3);
    competitor_d = '1;
    competitor_d[0] = RelW'(17);
    competitor_d[1] = RelW'(25);
    new_rel = '1;
    new_label = '0;
    sova_win = 7'd2;
    exp.label = '0;
    exp.rel = '1;
    exp.rel[1][0] = RelW'(17);
    exp.rel[1][1] = RelW'(25);
    exp.leave = exp.rel[1];
    expected.push_back(exp);
  endtask

  // Per-bit competitors

  localparam int unsigned Preds = 1 << Bits;
  localparam int unsigned MaxParallel = 1 << (Bits - 1);
  localparam int unsigned SelectVectors = 6000;
  localparam longint MetMod = 64'd1 << MetW;

  logic sel_in_valid;
  logic [2:0] sel_m_log;
  logic [2:0] sel_z;
  logic sel_coded;
  logic [2:0] sel_llr_shift;
  logic [LabelW-1:0] sel_win_y;
  logic [LabelW-1:0] sel_win_label;
  logic [MetW-1:0] sel_win_metric;
  logic [3:0][1:0] rival_valid;
  logic [3:0][1:0][MetW-1:0] rival_metric;
  logic [3:0][1:0][LabelW-1:0] rival_pos;
  logic [3:0][1:0][LabelW-1:0] rival_label;
  logic sel_out_valid;
  logic [3:0][LabelW-1:0] competitor_pos;
  logic [3:0][LabelW-1:0] competitor_label_out;
  logic [3:0][RelW-1:0] competitor_d_out;

  fm_sova_select dut_select (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (sel_in_valid),
      .m_log       (sel_m_log),
      .z           (sel_z),
      .coded       (sel_coded),
      .llr_shift   (sel_llr_shift),
      .win_y       (sel_win_y),
      .win_label   (sel_win_label),
      .win_metric  (sel_win_metric),
      .rival_valid (rival_valid),
      .rival_metric(rival_metric),
      .rival_pos   (rival_pos),
      .rival_label (rival_label),
      .out_valid   (sel_out_valid),
      .pos         (competitor_pos),
      .label       (competitor_label_out),
      .d           (competitor_d_out)
  );

  typedef struct {
    bit [3:0] found;
    int pos[4];
    int label[4];
    int d[4];
  } competitors_t;

  competitors_t select_expected [$];
  int unsigned  parallel_picked;
  int unsigned  flip_picked;
  int unsigned  select_ties;
  int unsigned  select_none;

  // Every candidate of a destination is drawn. The inputs are the best candidate on each side
  // of every key bit, as the ACS compare tree keeps them, and the expected competitor comes
  // from the rule's own search over every candidate.
  task automatic draw_select(output competitors_t exp);
    int m_log;
    int z;
    int k;
    int u;
    int parallel_count;
    bit coded;
    int shift;
    int x;
    int subset[Preds];
    int pos_of[Preds];
    bit src_valid[Preds];
    longint base;
    longint metric[Preds];
    bit allowed[Preds][MaxParallel];
    int bm[Preds][MaxParallel];
    int p_min[Preds];
    bit any_valid;
    int y_w;
    int p_w;
    int key_w;
    longint c_w;
    m_log = $urandom_range(Bits, 1);
    z = $urandom_range(m_log, 1);
    coded = 1'($urandom_range(1));
    k = coded ? $urandom_range(z, 1) : z;
    u = 1 << k;
    parallel_count = 1 << (m_log - z);
    shift = $urandom_range(7);
    x = $urandom_range(u - 1);
    base = longint'($urandom) % MetMod;
    any_valid = 0;
    for (int y = 0; y < Preds; y++) begin
      subset[y] = coded ? $urandom_range((1 << z) - 1) : x;
      pos_of[y] = $urandom_range(15);
      src_valid[y] = y < u && $urandom_range(7) != 0;
      metric[y] = base + longint'($urandom_range(2 * 4095));
      for (int p = 0; p < MaxParallel; p++) begin
        allowed[y][p] = p < parallel_count && $urandom_range(9) != 0;
        // Small metrics from a few values, so that ties are common
        bm[y][p] = ($urandom_range(2) == 0) ? $urandom_range(4) * 40 : $urandom_range(4095);
      end
    end
    if (!src_valid[0] && !src_valid[u-1]) src_valid[u-1] = 1;
    for (int y = 0; y < u; y++) begin
      if (src_valid[y]) allowed[y][$urandom_range(parallel_count-1)] = 1;
    end

    // Winner: subset minima by (metric, p), then the least cost, lower digit on a tie
    y_w = -1;
    for (int y = 0; y < u; y++) begin
      p_min[y] = -1;
      for (int p = 0; p < parallel_count; p++) begin
        if (allowed[y][p] && (p_min[y] < 0 || bm[y][p] < bm[y][p_min[y]])) p_min[y] = p;
      end
      if (src_valid[y] && p_min[y] >= 0 && (y_w < 0 ||
          metric[y] + bm[y][p_min[y]] < metric[y_w] + bm[y_w][p_min[y_w]])) begin
        y_w = y;
      end
    end
    p_w = p_min[y_w];
    c_w = metric[y_w] + longint'(bm[y_w][p_w]);
    key_w = coded ? (subset[y_w] | (p_w << z)) : (y_w | (p_w << k));

    // Inputs: best counted candidate with key bit b equal to v, order (cost, y, p)
    rival_valid = '0;
    for (int b = 0; b < 4; b++) begin
      for (int v = 0; v < 2; v++) begin
        longint best;
        best = -1;
        rival_metric[b][v] = MetW'($urandom);
        rival_pos[b][v] = LabelW'($urandom);
        rival_label[b][v] = LabelW'($urandom);
        for (int y = 0; y < u; y++) begin
          if (!src_valid[y]) continue;
          for (int p = 0; p < parallel_count; p++) begin
            int key;
            longint cost;
            if (!allowed[y][p]) continue;
            key = coded ? (subset[y] | (p << z)) : (y | (p << k));
            if (((key >> b) & 1) != v) continue;
            cost = metric[y] + longint'(bm[y][p]);
            if (best < 0 || cost < best) begin
              best = cost;
              rival_valid[b][v] = 1'b1;
              rival_metric[b][v] = MetW'(cost % MetMod);
              rival_pos[b][v] = LabelW'(pos_of[y]);
              rival_label[b][v] = LabelW'(subset[y] | (p << z));
            end
          end
        end
      end
    end

    // Expected: first candidate other than the winner in the order (difference, y, p)
    exp.found = '0;
    for (int b = 0; b < 4; b++) begin
      longint best_delta;
      int best_y;
      int best_p;
      best_delta = -1;
      best_y = 0;
      best_p = 0;
      if (b < m_log) begin
        for (int y = 0; y < u; y++) begin
          if (!src_valid[y]) continue;
          for (int p = 0; p < parallel_count; p++) begin
            int key;
            longint delta;
            if (!allowed[y][p] || (y == y_w && p == p_w)) continue;
            key = coded ? (subset[y] | (p << z)) : (y | (p << k));
            if (((key ^ key_w) >> b & 1) == 0) continue;
            delta = metric[y] + longint'(bm[y][p]) - c_w;
            if (delta > 4095) delta = 4095;
            if (best_delta >= 0 && delta == best_delta && (delta >> shift) < 31) select_ties++;
            if (best_delta < 0 || delta < best_delta) begin
              best_delta = delta;
              best_y = y;
              best_p = p;
            end
          end
        end
      end
      exp.found[b] = best_delta >= 0 && (best_delta >> shift) < 31;
      exp.pos[b] = pos_of[best_y];
      exp.label[b] = subset[best_y] | (best_p << z);
      exp.d[b] = exp.found[b] ? int'(best_delta >> shift) : 31;
      if (b < m_log && best_delta < 0) select_none++;
      if (b >= z && exp.found[b]) begin
        if (best_y == y_w) parallel_picked++;
        else if (best_p != p_min[best_y]) flip_picked++;
      end
    end

    sel_m_log = 3'(m_log);
    sel_z = 3'(z);
    sel_coded = coded;
    sel_llr_shift = 3'(shift);
    sel_win_y = LabelW'(y_w);
    sel_win_label = LabelW'(subset[y_w] | (p_w << z));
    sel_win_metric = MetW'(c_w % MetMod);
  endtask

  task automatic compare_select(competitors_t exp, int index);
    checks++;
    for (int b = 0; b < 4; b++) begin
      if (int'(competitor_d_out[b]) != exp.d[b] || (exp.found[b] &&
          (int'(competitor_pos[b]) != exp.pos[b] ||
           int'(competitor_label_out[b]) != exp.label[b]))) begin
        fail($sformatf(
             "%s select vector %0d bit %0d: pos %0d label %0d d %0d, expected %0d %0d %0d%s",
             BuildName,
             index,
             b,
             competitor_pos[b],
             competitor_label_out[b],
             competitor_d_out[b],
             exp.pos[b],
             exp.label[b],
             exp.d[b],
             exp.found[b] ? "" : " (none)"
             ));
      end
    end
  endtask

  // Directed: the example of the specification, step j after the sample (2, 3) of uncoded QPSK
  task automatic directed_select(output competitors_t exp);
    rival_valid = '0;
    rival_metric = '0;
    rival_pos = '0;
    rival_label = '0;
    // Digit bit 0 set: y = 1 and 3, bit 1 set: y = 2 and 3, cost 1000 + bm
    rival_valid[0][1] = 1'b1;
    rival_metric[0][1] = MetW'(1557);
    rival_pos[0][1] = LabelW'(1);
    rival_valid[0][0] = 1'b1;
    rival_metric[0][0] = MetW'(1421);
    rival_valid[1][1] = 1'b1;
    rival_metric[1][1] = MetW'(1625);
    rival_pos[1][1] = LabelW'(3);
    rival_valid[1][0] = 1'b1;
    rival_metric[1][0] = MetW'(1421);
    sel_m_log = 3'd2;
    sel_z = 3'd2;
    sel_coded = 1'b0;
    sel_llr_shift = 3'd3;
    sel_win_y = '0;
    sel_win_label = '0;
    sel_win_metric = MetW'(1421);
    exp.found = 4'b0011;
    for (int b = 0; b < 4; b++) begin
      exp.pos[b] = 0;
      exp.label[b] = 0;
      exp.d[b] = 31;
    end
    exp.pos[0] = 1;
    exp.d[0]   = 17;
    exp.pos[1] = 3;
    exp.d[1]   = 25;
  endtask

  task automatic run_select();
    int sel_sent;
    int sel_seen;
    sel_sent = 0;
    sel_seen = 0;
    while (sel_seen < int'(SelectVectors)) begin
      @(negedge clk);
      if (++cycle > Watchdog) begin
        fail("watchdog: select outputs stopped");
        break;
      end
      if (sel_out_valid) begin
        if (select_expected.size() == 0) fail("select output with nothing expected");
        else compare_select(select_expected.pop_front(), sel_seen);
        sel_seen++;
      end
      if (sel_sent == 0) begin
        competitors_t exp;
        directed_select(exp);
        select_expected.push_back(exp);
        sel_in_valid = 1'b1;
        sel_sent++;
      end else if (sel_sent < int'(SelectVectors) && $urandom_range(3) != 0) begin
        competitors_t exp;
        draw_select(exp);
        select_expected.push_back(exp);
        sel_in_valid = 1'b1;
        sel_sent++;
      end else begin
        sel_in_valid = 1'b0;
        rival_metric = 'x;
      end
    end
    @(negedge clk);
    sel_in_valid = 1'b0;
    repeat (Latency + 2) begin
      @(negedge clk);
      checks++;
      if (sel_out_valid) fail("select output after the last vector");
    end
    $display(
        "%s: competitors from the parallel symbols %0d, by a flipped bit %0d, tied %0d, none %0d",
        BuildName, parallel_picked, flip_picked, select_ties, select_none);
    if (parallel_picked == 0 || flip_picked == 0 || select_ties == 0 || select_none == 0)
      fail("coverage: a kind of competitor was never picked");
  endtask

  // Valid timing of both units, from the inputs issued Latency cycles earlier. Reset drops
  // whatever is in flight, so no output valid may appear after reset until a new issue reaches it.
  logic [Latency-1:0] window_issued;
  logic [Latency-1:0] select_issued;
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_issued <= '0;
      select_issued <= '0;
      reset_applied <= 1'b1;
    end else begin
      window_issued <= {window_issued[Latency-2:0], in_valid};
      select_issued <= {select_issued[Latency-2:0], sel_in_valid};
    end
  end

  // The clock can start with a falling edge at time 0, before the first reset
  always @(negedge clk) begin
    if (reset_applied) begin
      checks++;
      if (out_valid !== window_issued[Latency-1]) begin
        fail($sformatf(
             "%s window output valid %b, expected %b (reset %b) at %0t",
             BuildName,
             out_valid,
             window_issued[Latency-1],
             rst_n,
             $time
             ));
      end
      if (sel_out_valid !== select_issued[Latency-1]) begin
        fail($sformatf(
             "%s select output valid %b, expected %b (reset %b) at %0t",
             BuildName,
             sel_out_valid,
             select_issued[Latency-1],
             rst_n,
             $time
             ));
      end
    end
  end

  int sent;
  int seen;
  int reset_seen;

  task automatic issue_window();
    result_t exp;
    draw();
    exp = model();
    expected.push_back(exp);
    in_valid = 1'b1;
  endtask

  task automatic issue_select();
    competitors_t exp;
    draw_select(exp);
    select_expected.push_back(exp);
    sel_in_valid = 1'b1;
  endtask

  task automatic collect();
    if (out_valid) begin
      if (expected.size() == 0) fail("output with nothing expected");
      else compare(expected.pop_front(), reset_seen);
      reset_seen++;
    end
    if (sel_out_valid) begin
      if (select_expected.size() == 0) fail("select output with nothing expected");
      else compare_select(select_expected.pop_front(), reset_seen);
      reset_seen++;
    end
  endtask

  // Reset in mid-traffic, then either idle inputs or a vector to each unit in the first cycle
  // after reset. The valid monitor above checks every cycle, and collect checks the data.
  task automatic run_reset(bit access_first);
    int outputs_before;

    // Traffic on both units, full in the last cycles so that both stages hold a vector
    for (int n = 0; n < 24; n++) begin
      @(negedge clk);
      collect();
      if (n >= 22 || $urandom_range(3) != 0) issue_window();
      else in_valid = 1'b0;
      if (n >= 22 || $urandom_range(3) != 0) issue_select();
      else sel_in_valid = 1'b0;
    end

    // Reset between edges, which drops both vectors in flight
    @(posedge clk);
    #1 rst_n = 1'b0;
    expected.delete();
    select_expected.delete();
    in_valid = 1'b0;
    sel_in_valid = 1'b0;
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (out_valid !== 1'b0 || sel_out_valid !== 1'b0) fail("output valid in reset");
    end

    // Release, with or without a vector in the first cycle after reset
    if (access_first) begin
      issue_window();
      issue_select();
    end
    rst_n = 1'b1;
    outputs_before = reset_seen;
    for (int n = 0; n < Latency + 4; n++) begin
      @(negedge clk);
      collect();
      in_valid = 1'b0;
      sel_in_valid = 1'b0;
    end
    checks++;
    if (reset_seen != outputs_before + (access_first ? 2 : 0)) begin
      fail($sformatf(
           "%s: %0d outputs after reset, expected %0d",
           BuildName,
           reset_seen - outputs_before,
           access_first ? 2 : 0
           ));
    end

    // One more vector each, to show both units run after reset
    @(negedge clk);
    issue_window();
    issue_select();
    outputs_before = reset_seen;
    for (int n = 0; n < Latency + 2; n++) begin
      @(negedge clk);
      collect();
      in_valid = 1'b0;
      sel_in_valid = 1'b0;
    end
    checks++;
    if (reset_seen != outputs_before + 2 || expected.size() != 0 || select_expected.size() != 0)
      fail($sformatf("%s: vectors lost after reset", BuildName));
    if (access_first) begin
      $display("%s: reset in traffic, vectors in the first cycle after it, %0d outputs checked",
               BuildName, reset_seen);
    end else begin
      $display("%s: reset in traffic, idle after it, %0d outputs checked", BuildName, reset_seen);
    end
  endtask

  initial begin
    checks = 0;
    failures = 0;
    lowered_seen = 0;
    ties_seen = 0;
    leave_lowered = 0;
    in_valid = 1'b0;
    sel_in_valid = 1'b0;
    parallel_picked = 0;
    flip_picked = 0;
    select_ties = 0;
    select_none = 0;
    sent = 0;
    seen = 0;
    cycle = 0;
    @(negedge clk);
    checks++;
    if (out_valid !== 1'b0 || sel_out_valid !== 1'b0) fail("output valid in reset");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    while (seen < int'(Vectors) + 1) begin
      @(negedge clk);
      if (++cycle > Watchdog) begin
        fail("watchdog: window outputs stopped");
        break;
      end
      if (out_valid) begin
        if (expected.size() == 0) begin
          fail("output with nothing expected");
        end else begin
          compare(expected.pop_front(), seen);
        end
        seen++;
      end
      if (sent == 0) begin
        directed_qpsk();
        in_valid = 1'b1;
        sent++;
      end else if (sent < int'(Vectors) + 1 && $urandom_range(3) != 0) begin
        result_t exp;
        draw();
        exp = model();
        for (int b = 0; b < Bits; b++) begin
          for (int o = 0; o < b; o++)
          if (competitor_d[o] == competitor_d[b] && competitor_d[b] != '1) ties_seen++;
          if (exp.leave[b] != RelW'(RelTop)) leave_lowered++;
        end
        for (int a = 1; a < Ages; a++) begin
          for (int x = 0; x < Bits; x++) if (exp.rel[a][x] < win_rel[a-1][x]) lowered_seen++;
        end
        expected.push_back(exp);
        in_valid = 1'b1;
        sent++;
      end else begin
        in_valid = 1'b0;
        win_label = 'x;
        competitor_d = 'x;
      end
    end

    @(negedge clk);
    in_valid = 1'b0;
    repeat (Latency + 2) begin
      @(negedge clk);
      checks++;
      if (out_valid) fail("output after the last vector");
    end

    run_select();
    reset_seen = 0;
    run_reset(1'b0);
    run_reset(1'b1);

    $display("%s: %0d checks, %0d bits lowered, %0d tied differences, %0d leaving bits lowered",
             BuildName, checks, lowered_seen, ties_seen, leave_lowered);
    if (lowered_seen == 0 || ties_seen == 0 || leave_lowered == 0)
      fail("coverage: no lowered bit, no tie or no lowered leaving bit");
    if (failures == 0 && checks > 0 && expected.size() == 0 && select_expected.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL: %0d failures in %0d checks", failures, checks);
    end
    $finish;
  end

endmodule
