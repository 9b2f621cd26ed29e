// Add and compare tree of the ACS
//
// We add each source metric to its branch results at StBm, gather the candidates of every
// destination into compare slots along the route, and merge them in a two-level tree. An
// accumulator per position carries the winner and the SOVA rivals across the issue cycles of a
// butterfly group, and fm_acs_select takes the merged lane records on the group's last cycle.
module fm_acs_compare
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    parameter type metric_line_t = logic,
    parameter type source_t = logic,
    parameter type route_t = logic,
    parameter type shape_t = logic,
    parameter type position_t = logic,
    parameter type rival_t = logic,
    parameter type rivals_t = logic
) (
    input  logic                        clk,
    // Reset of the assertions only, the datapath holds no control state
    input  logic                        rst_n,
    input  fm_bm_t       [LanesAll-1:0] bm,
    input  metric_line_t                metric,
    input  route_t                      route,
    input  logic                        bm_init,
    // Gather stage valid, used by the assertions only
    input  logic                        gather_valid,
    input  logic                        select_valid,
    input  logic                        select_init,
    input  logic                        select_grp_first,
    output shape_t                      shape,
    output fm_sel_lane_t                finished        [UAll],
    output rivals_t                     finished_rival  [UAll]
);

  localparam int unsigned Lanes = int'(CFG.lanes);
  localparam int unsigned LanesLog = $clog2(Lanes);
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned ColumnLog = $clog2(Columns);
  localparam int unsigned Positions = UAll;
  localparam int unsigned WLogMax = (ColumnLog < LanesLog / 2) ? ColumnLog : LanesLog / 2;
  localparam int unsigned Slots = (Lanes > Positions) ? Lanes : Positions;
  localparam int unsigned StateMaxLog = $clog2(int'(CFG.states));
  localparam int unsigned SpreadMax = (StateMaxLog + 1) * int'(BmMax);

  // Candidate of one (source, branch) pair
  typedef struct packed {
    logic                   valid;
    logic [MetW-1:0]        metric;
    logic [LabelW-1:0]      p;
    logic [LabelW-1:0]      label;
    fm_cy_t                 e;
    fm_cy_t                 ant1_e;
    logic [2:0]             flip_valid;
    logic [2:0][MetW-1:0]   flip_metric;
    logic [2:0][LabelW-1:0] flip_label;
  } result_t;

  typedef struct packed {
    logic              present;
    logic [LabelW-1:0] y;
    logic [LabelW-1:0] pos;
    result_t           result;
  } candidate_t;

  // Winner and rivals of a destination
  typedef struct packed {
    candidate_t win;
    rivals_t    rival;
  } pair_t;


  // Later candidate (higher y) comes first: valid before invalid, then modulo metric
  function automatic logic later_first(input logic later_present, input logic later_valid,
                                       input logic [MetW-1:0] later_metric,
                                       input logic earlier_present, input logic earlier_valid,
                                       input logic [MetW-1:0] earlier_metric);
    logic [MetW-1:0] difference;
    difference = later_metric - earlier_metric;
    if (!later_present) return 1'b0;
    if (!earlier_present) return 1'b1;
    if (later_valid != earlier_valid) return later_valid;
    return later_valid && difference[MetW-1];
  endfunction

  // Rivals keep the lower y on a tie, as the winner does
  function automatic rivals_t rival_merge(input rivals_t lower, input rivals_t upper);
    rivals_t result;
    for (int unsigned b = 0; b < 4; b++) begin
      for (int unsigned v = 0; v < 2; v++) begin
        result[b][v] = later_first(upper[b][v].valid, 1'b1, upper[b][v].metric, lower[b][v].valid,
                                   1'b1, lower[b][v].metric) ? upper[b][v] : lower[b][v];
      end
    end
    return result;
  endfunction

  // Rivals of one candidate. The key is the label, except below z in an uncoded context,
  // where it is the digit y. Only a parallel-index bit offers a second symbol.
  function automatic rivals_t leaf_rivals(input candidate_t candidate, input logic [2:0] z,
                                          input logic coded);
    rivals_t result;
    result = '0;
    for (int unsigned b = 0; b < 4; b++) begin
      logic key;
      logic [2:0] t;
      rival_t own;
      rival_t flip;
      key = (!coded && 3'(b) < z) ? candidate.y[b] : candidate.result.label[b];
      t = 3'(b) - z;
      own = '{
          valid: candidate.present && candidate.result.valid,
          metric: candidate.result.metric,
          pos: candidate.pos,
          label: candidate.result.label
      };
      flip = '0;
      if (3'(b) >= z && t < 3'd3) begin
        flip = '{
            valid: own.valid && candidate.result.flip_valid[t[1:0]],
            metric: candidate.result.flip_metric[t[1:0]],
            pos: candidate.pos,
            label: candidate.result.flip_label[t[1:0]]
        };
      end
      result[b][key]  = own;
      result[b][!key] = flip;
    end
    return result;
  endfunction

  function automatic pair_t as_pair(input candidate_t candidate, input logic [2:0] z,
                                    input logic coded);
    pair_t pair;
    pair = '0;
    pair.win = candidate;
    pair.rival = leaf_rivals(candidate, z, coded);
    return pair;
  endfunction


  // Merge of two pairs, every candidate of lower has a lower y than those of upper
  function automatic pair_t pair_merge(input pair_t lower, input pair_t upper);
    logic  upper_wins;
    pair_t result;
    upper_wins = later_first(
        upper.win.present,
        upper.win.result.valid,
        upper.win.result.metric,
        lower.win.present,
        lower.win.result.valid,
        lower.win.result.metric
    );
    result.win = upper_wins ? upper.win : lower.win;
    result.rival = rival_merge(lower.rival, upper.rival);
    return result;
  endfunction


  // Add: source metric plus branch metric per result
  // The add and compare registers are packed arrays, because Yosys infers unpacked ones as
  // memories and three of them exceed the flow's 4,096-bit limit.
  result_t [Lanes-1:0] result_q;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < Lanes; index++) begin
      int unsigned column;
      source_t source;
      column = index >> metric.xc_log;
      source = (column < Columns) ? metric.source[column] : '0;
      result_q[index].valid <= source.src_valid && source.sv && bm[index].allowed && !bm_init;
      result_q[index].metric <= source.metric + MetW'(bm[index].bm);
      result_q[index].p <= bm[index].p;
      result_q[index].label <= bm[index].label;
      result_q[index].e <= bm[index].e;
      result_q[index].ant1_e <= bm[index].ant1_e;
      for (int unsigned t = 0; t < 3; t++) begin
        result_q[index].flip_valid[t]  <= bm[index].flip_valid[t];
        result_q[index].flip_metric[t] <= source.metric + MetW'(bm[index].flip_bm[t]);
        result_q[index].flip_label[t]  <= bm[index].flip_label[t];
      end
    end
  end

  // Gather into slots and first compare level
  pair_t leaf[Slots];
  pair_t [Positions-1:0] leaf_q;
  pair_t [Slots/2-1:0] level1_q;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      candidate_t candidate;
      candidate.present = route.slot[slot].present;
      candidate.y = route.slot[slot].y;
      candidate.pos = route.slot[slot].pos;
      candidate.result = result_q[route.slot[slot].result];
      leaf[slot] = as_pair(candidate, route.shape.z, route.shape.coded);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned position = 0; position < Positions; position++) begin
      leaf_q[position] <= leaf[position];
    end
    for (int unsigned node = 0; node < Slots / 2; node++) begin
      level1_q[node] <= pair_merge(leaf[2*node], leaf[2*node+1]);
    end
  end

  // Per-position data for the select stage
  shape_t shape_q;
  position_t [Positions-1:0] position_q;

  always_ff @(posedge clk) begin
    shape_q <= route.shape;
    position_q <= route.position;
  end

  // Second compare level and accumulation over the group
  pair_t level2[Slots/4];
  pair_t fresh[Positions];
  pair_t merged[Positions];
  pair_t [Positions-1:0] accumulator_q;

  always_comb begin
    for (int unsigned node = 0; node < Slots / 4; node++) begin
      level2[node] = pair_merge(level1_q[2*node], level1_q[2*node+1]);
    end
    for (int unsigned position = 0; position < Positions; position++) begin
      if (WLogMax >= 2 && shape_q.w_log == 2'd2) begin
        fresh[position] = (position < Slots / 4) ? level2[position] : '0;
      end else if (WLogMax >= 1 && shape_q.w_log == 2'd1) begin
        fresh[position] = level1_q[position];
      end else begin
        fresh[position] = leaf_q[position];
      end
      merged[position] = select_grp_first ? fresh[position] :
          pair_merge(accumulator_q[position], fresh[position]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned position = 0; position < Positions; position++) begin
      if (select_valid && position_q[position].active) begin
        accumulator_q[position] <= merged[position];
      end
    end
  end

  // Select lane records
  always_comb begin
    for (int unsigned position = 0; position < Positions; position++) begin
      pair_t pair;
      fm_sel_lane_t lane;
      pair = merged[position];
      lane = '0;
      lane.valid = position_q[position].active;
      lane.state = position_q[position].state;
      lane.row = position_q[position].row;
      if (select_init) begin
        lane.sv = shape_q.blind || position_q[position].state == shape_q.init_state;
      end else begin
        lane.win_pos = pair.win.pos;
        lane.y = pair.win.y;
        lane.p = pair.win.result.p;
        lane.label = pair.win.result.label;
        lane.e = pair.win.result.e;
        lane.ant1_e = pair.win.result.ant1_e;
        lane.metric = pair.win.result.metric;
        lane.sv = pair.win.result.valid;
      end
      finished[position] = lane;
      finished_rival[position] = select_init ? '0 : pair.rival;
    end
  end

  assign shape = shape_q;

  // Unused inputs
  logic unused_bm;
  assign unused_bm = ^bm;

`ifndef SYNTHESIS
  // Assertions are armed one cycle after reset, so rst_n stays a pure asynchronous reset.
  logic sva_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_armed <= 1'b0;
    end else begin
      sva_armed <= 1'b1;
    end
  end

  function automatic logic near(input logic first_valid, input logic [MetW-1:0] first_metric,
                                input logic second_valid, input logic [MetW-1:0] second_metric);
    logic [MetW-1:0] difference;
    logic [MetW-1:0] distance;
    difference = first_metric - second_metric;
    distance   = difference[MetW-1] ? -difference : difference;
    return !(first_valid && second_valid) || 32'(distance) <= SpreadMax;
  endfunction

  function automatic logic pair_near(input pair_t lower, input pair_t upper);
    logic result;
    result = near(
        lower.win.present && lower.win.result.valid,
        lower.win.result.metric,
        upper.win.present && upper.win.result.valid,
        upper.win.result.metric
    );
    // A rival may carry a parallel symbol, one branch metric above its subset minimum
    for (int unsigned b = 0; b < 4; b++) begin
      for (int unsigned v = 0; v < 2; v++) begin
        logic [MetW-1:0] difference;
        logic [MetW-1:0] distance;
        difference = lower.rival[b][v].metric - upper.rival[b][v].metric;
        distance   = difference[MetW-1] ? -difference : difference;
        if (lower.rival[b][v].valid && upper.rival[b][v].valid &&
            32'(distance) > SpreadMax + int'(BmMax)) begin
          result = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // Compared valid candidates stay inside the spread bound, far below the modulo range
  logic [  Slots/2-1:0] level1_near;
  logic [  Slots/4-1:0] level2_near;
  logic [Positions-1:0] merge_near;

  always_comb begin
    for (int unsigned node = 0; node < Slots / 2; node++) begin
      level1_near[node] = pair_near(leaf[2*node], leaf[2*node+1]);
    end
    for (int unsigned node = 0; node < Slots / 4; node++) begin
      level2_near[node] = pair_near(level1_q[2*node], level1_q[2*node+1]);
    end
    for (int unsigned position = 0; position < Positions; position++) begin
      merge_near[position] = select_grp_first ||
          pair_near(accumulator_q[position], fresh[position]);
    end
  end

  a_spread_level1 :
  assert property (@(posedge clk) disable iff (!sva_armed) gather_valid |-> &level1_near);

  a_spread_level2 :
  assert property (@(posedge clk) disable iff (!sva_armed)
      select_valid && shape_q.w_log == 2'd2 |-> &level2_near);

  logic [Positions-1:0] position_active;

  always_comb begin
    for (int unsigned position = 0; position < Positions; position++) begin
      position_active[position] = position_q[position].active;
    end
  end

  a_spread_group :
  assert property (@(posedge clk) disable iff (!sva_armed)
      select_valid |-> &(merge_near | ~position_active));
`endif

endmodule
