// Best state and end-of-step record
//
// Every select cycle we reduce its lanes to one best state in two halves around a register,
// and merge the result into a running best over the select cycles of the step. The last
// select cycle of a step closes the record, which leaves on done two cycles later.
module fm_acs_best
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic     clk,
    input  logic     rst_n,
    input  fm_sel_t  sel,
    input  logic     select_first,
    output fm_done_t done
);

  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned ColumnLog = $clog2(Columns);
  localparam int unsigned DoneEarly = (ColumnLog < 2) ? ColumnLog : 2;

  typedef struct packed {
    logic              present;
    logic              valid;
    logic [MetW-1:0]   metric;
    logic [StateW-1:0] state;
  } best_t;

  // Best state order: present, valid, modulo metric, lower state
  function automatic logic best_before(input best_t first, input best_t second);
    logic [MetW-1:0] difference;
    difference = first.metric - second.metric;
    if (!first.present) return 1'b0;
    if (!second.present) return 1'b1;
    if (first.valid != second.valid) return first.valid;
    if (first.valid && first.metric != second.metric) return difference[MetW-1];
    return first.state < second.state;
  endfunction

  function automatic best_t best_merge(input best_t first, input best_t second);
    return best_before(second, first) ? second : first;
  endfunction

  // Reduction of a select cycle, first levels
  best_t early_best[DoneEarly+1][Columns];
  best_t early_best_q[Columns];
  logic best_valid_q;
  logic best_first_q;
  logic best_last_q;
  logic [CtxW-1:0] best_ctx_q;
  fm_step_e best_step_q;
  logic [RingRowW-1:0] best_ring_row_q;

  always_comb begin
    for (int unsigned lane = 0; lane < Columns; lane++) begin
      early_best[0][lane] = '{
          present: sel.lane[lane].valid,
          valid: sel.lane[lane].sv,
          metric: sel.lane[lane].metric,
          state: sel.lane[lane].state
      };
    end
    for (int unsigned level = 1; level <= DoneEarly; level++) begin
      for (int unsigned lane = 0; lane < Columns; lane++) begin
        if (lane < (Columns >> level)) begin
          early_best[level][lane] =
              best_merge(early_best[level-1][2*lane], early_best[level-1][2*lane+1]);
        end else begin
          early_best[level][lane] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= 1'b0;
      best_first_q <= 1'b0;
      best_last_q  <= 1'b0;
    end else begin
      best_valid_q <= sel.valid;
      best_first_q <= sel.valid && select_first;
      best_last_q  <= sel.valid && sel.step_last;
    end
  end

  always_ff @(posedge clk) begin
    early_best_q <= early_best[DoneEarly];
    best_ctx_q <= sel.ctx;
    best_step_q <= sel.step;
    best_ring_row_q <= sel.ring_row;
  end

  // Running best over the step
  best_t cycle_best;
  best_t running_q;
  best_t running;

  best_t late_best  [ColumnLog-DoneEarly+1][Columns];

  always_comb begin
    late_best[0] = early_best_q;
    for (int unsigned step = 1; step <= ColumnLog - DoneEarly; step++) begin
      for (int unsigned lane = 0; lane < Columns; lane++) begin
        if (lane < (Columns >> (DoneEarly + step))) begin
          late_best[step][lane] =
              best_merge(late_best[step-1][2*lane], late_best[step-1][2*lane+1]);
        end else begin
          late_best[step][lane] = '0;
        end
      end
    end
    cycle_best = late_best[ColumnLog-DoneEarly][0];
    running = best_first_q ? cycle_best : best_merge(running_q, cycle_best);
  end

  always_ff @(posedge clk) begin
    if (best_valid_q) running_q <= running;
  end

  // Done record
  logic done_valid_q;
  logic [CtxW-1:0] done_ctx_q;
  fm_step_e done_step_q;
  logic [RingRowW-1:0] done_ring_row_q;
  logic done_best_valid_q;
  logic [StateW-1:0] done_best_state_q;
  logic [MetW-1:0] done_best_metric_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= best_valid_q && best_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (best_valid_q && best_last_q) begin
      done_ctx_q <= best_ctx_q;
      done_step_q <= best_step_q;
      done_ring_row_q <= best_ring_row_q;
      done_best_valid_q <= running.present && running.valid;
      done_best_state_q <= (running.present && running.valid) ? running.state : '0;
      done_best_metric_q <= running.metric;
    end
  end

  assign done = '{
          valid: done_valid_q,
          ctx: done_ctx_q,
          step: done_step_q,
          ring_row: done_ring_row_q,
          best_state: done_best_state_q,
          best_metric: done_best_metric_q,
          best_valid: done_best_valid_q
      };

  // Unused inputs
  logic unused_select;
  assign unused_select = ^sel;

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

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!sva_armed) done.valid |-> $past(
      sel.valid && sel.step_last, 2
  ));

`endif

endmodule
