// Source routing for the ACS compare tree
//
// From the issued sources we generate the destinations of the cycle, find each one's
// column, and place it at position j * G + column. The last stage names, for every
// compare slot, the branch result that feeds it and the predecessor digit y. The
// route of an issue cycle is ready in stage 3.
module fm_acs_route
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    parameter type route_t = logic
) (
    input  logic      clk,
    input  logic      rst_n,
    input  fm_issue_t issue,
    // Stage 2 and 3 valids, used by the assertions only
    input  logic      position_valid,
    input  logic      route_valid,
    output route_t    route
);

  localparam int unsigned Lanes = int'(CFG.lanes);
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned Positions = UAll;
  localparam int unsigned Slots = (Lanes > Positions) ? Lanes : Positions;
  localparam int unsigned ResultW = $clog2(Lanes);

  typedef struct packed {
    logic [3:0]        n;
    logic [2:0]        k;
    logic [2:0]        g_log;
    logic [2:0]        xc_log;
    logic [LabelW-1:0] x_base;
    logic [RowW-1:0]   slot_base;
    logic              regime_whole;  // G >= U, whole butterflies per cycle
    logic [1:0]        w_log;
    logic [4:0]        out_log;
    logic [LabelW-1:0] y_base;
    logic              blind;
    logic [StateW-1:0] init_state;
    logic [2:0]        z;
    logic              coded;
  } shape_t;

  typedef struct packed {
    logic              valid;
    logic [StateW-1:0] state;
  } entry_t;

  typedef struct packed {
    shape_t                 shape;
    entry_t [Positions-1:0] entry;
  } route1_t;

  typedef struct packed {
    shape_t                         shape;
    entry_t [Positions-1:0]         entry;
    logic [Positions-1:0][ColW-1:0] column;
  } route2_t;

  typedef struct packed {
    shape_t                 shape;
    entry_t [Positions-1:0] position;
  } route3_t;

  // Route, stage 0: generated destinations
  route1_t route1_d;
  route1_t route1_q;

  always_comb begin
    logic [3:0] tail_shift;
    logic [StateW-1:0] state_mask;
    logic [StateW-1:0] tail_mask;
    logic [StateW-1:0] digit_mask;
    logic [StateW-1:0] group_mask;
    logic [StateW-1:0] butterfly;
    logic [StateW-1:0] digit;
    logic regime_whole;

    tail_shift = issue.cfg.n - 4'(issue.cfg.k);
    state_mask = (StateW'(1) << issue.cfg.n) - StateW'(1);
    tail_mask = (StateW'(1) << tail_shift) - StateW'(1);
    digit_mask = (StateW'(1) << issue.cfg.k) - StateW'(1);
    group_mask = (StateW'(1) << issue.geom.g_log) - StateW'(1);
    regime_whole = issue.geom.g_log >= issue.cfg.k;

    butterfly = '0;
    digit = '0;
    for (int column = Columns - 1; column >= 0; column--) begin
      if (issue.src[column].valid) begin
        butterfly = issue.src[column].state & tail_mask;
        digit = (issue.src[column].state >> tail_shift) & digit_mask;
      end
    end

    route1_d = '0;
    route1_d.shape.n = issue.cfg.n;
    route1_d.shape.k = issue.cfg.k;
    route1_d.shape.g_log = issue.geom.g_log;
    route1_d.shape.xc_log = issue.geom.xc_log;
    route1_d.shape.x_base = issue.x_base;
    route1_d.shape.slot_base = issue.cfg.slot_base;
    route1_d.shape.regime_whole = regime_whole;
    route1_d.shape.w_log = regime_whole ? 2'(issue.cfg.k) :
        (issue.geom.r_log != '0) ? 2'd0 : 2'(issue.geom.g_log);
    route1_d.shape.out_log = issue.geom.out_log;
    route1_d.shape.y_base = LabelW'(digit & ~group_mask);
    route1_d.shape.blind = issue.cfg.blind;
    route1_d.shape.init_state = issue.cfg.init_state;
    route1_d.shape.z = issue.cfg.z;
    route1_d.shape.coded = issue.cfg.nu != '0;

    for (int unsigned index = 0; index < Positions; index++) begin
      if (regime_whole) begin
        if (index < Columns) begin
          route1_d.entry[index].valid = issue.src[index].valid && StateW'(index) <= group_mask;
          route1_d.entry[index].state = ((issue.src[index].state << issue.cfg.k) |
                                         ((issue.src[index].state >> tail_shift) & digit_mask)) &
              state_mask;
        end
      end else begin
        route1_d.entry[index].valid = StateW'(index) <= digit_mask;
        route1_d.entry[index].state = ((butterfly << issue.cfg.k) | StateW'(index)) & state_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    route1_q <= route1_d;
  end

  // Route, stage 1: destination columns
  route2_t route2_q;

  always_ff @(posedge clk) begin
    route2_q.shape <= route1_q.shape;
    route2_q.entry <= route1_q.entry;
    for (int unsigned index = 0; index < Positions; index++) begin
      route2_q.column[index] <= fm_column(route1_q.entry[index].state, route1_q.shape.n,
                                          route1_q.shape.k, route1_q.shape.g_log);
    end
  end

  // Route, stage 2: position j * G + column of every destination
  route3_t route3_q;
  logic [Positions-1:0][Positions-1:0] position_match;

  always_comb begin
    for (int unsigned position = 0; position < Positions; position++) begin
      for (int unsigned index = 0; index < Positions; index++) begin
        position_match[position][index] = route2_q.entry[index].valid &&
            (index >> route2_q.shape.g_log) == (position >> route2_q.shape.g_log) &&
            ColW'(position & ((1 << route2_q.shape.g_log) - 1)) == route2_q.column[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    route3_q.shape <= route2_q.shape;
    for (int unsigned position = 0; position < Positions; position++) begin
      logic [StateW-1:0] state;
      state = '0;
      for (int unsigned index = 0; index < Positions; index++) begin
        if (position_match[position][index]) state = state | route2_q.entry[index].state;
      end
      route3_q.position[position].valid <= |position_match[position];
      route3_q.position[position].state <= state;
    end
  end

  // Route, stage 3: slot sources
  always_comb begin
    shape_t shape;
    shape = route3_q.shape;
    route = '0;
    route.shape.g_log = shape.g_log;
    route.shape.w_log = shape.w_log;
    route.shape.out_log = shape.out_log;
    route.shape.blind = shape.blind;
    route.shape.init_state = shape.init_state;
    route.shape.z = shape.z;
    route.shape.coded = shape.coded;

    for (int unsigned position = 0; position < Positions; position++) begin
      route.position[position].active = route3_q.position[position].valid;
      route.position[position].state = route3_q.position[position].state;
      route.position[position].row =
          fm_row(route3_q.position[position].state, shape.slot_base, shape.g_log);
    end

    for (int unsigned slot = 0; slot < Slots; slot++) begin
      int unsigned position;
      logic [LabelW-1:0] w;
      logic [LabelW-1:0] y;
      logic [LabelW-1:0] x;
      logic [LabelW-1:0] offset;
      logic [StateW-1:0] destination;
      logic [ColW-1:0] column;
      position = slot >> shape.w_log;
      w = LabelW'(slot) & ((LabelW'(1) << shape.w_log) - LabelW'(1));
      y = shape.regime_whole ? w : (shape.y_base | w);
      if (position < Positions) begin
        destination = route3_q.position[position].state;
        x = LabelW'(destination) & ((LabelW'(1) << shape.k) - LabelW'(1));
        offset = x - shape.x_base;
        column =
            fm_column(fm_pred(destination, shape.n, shape.k, y), shape.n, shape.k, shape.g_log);
        route.slot[slot].present = route3_q.position[position].valid && x >= shape.x_base &&
            (offset >> shape.xc_log) == '0;
        route.slot[slot].result = ResultW'((32'(column) << shape.xc_log) | 32'(offset));
        route.slot[slot].y = y;
        route.slot[slot].pos = shape.regime_whole ? LabelW'(column) : y;
      end
    end
  end

  // Unused inputs
  logic unused_issue;
  assign unused_issue = ^issue;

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

  // Every destination of a cycle finds exactly one position, every result feeds one slot
  for (genvar position = 0; position < Positions; position++) begin : g_position_check
    a_position_unique :
    assert property (@(posedge clk) disable iff (!sva_armed) position_valid |-> $onehot0(
        position_match[position]
    ));
  end

  logic [Lanes-1:0] result_used;
  logic result_twice;

  always_comb begin
    result_used  = '0;
    result_twice = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (route.slot[slot].present) begin
        if (result_used[route.slot[slot].result]) result_twice = 1'b1;
        result_used[route.slot[slot].result] = 1'b1;
      end
    end
  end

  a_result_once :
  assert property (@(posedge clk) disable iff (!sva_armed) route_valid |-> !result_twice);

  a_result_range :
  assert property (@(posedge clk) disable iff (!sva_armed)
      route_valid |-> (32'(1) << (32'(route3_q.shape.g_log) +
      32'(route3_q.shape.xc_log))) <= Lanes);
`endif

endmodule
