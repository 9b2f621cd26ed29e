// Per-context statistics counters and last burst result
//
// Every event port is registered first and then updates its own context through one shared
// saturating adder, so each port can deliver an event every cycle. Counters are flops
// because they reset to zero.
module fm_regs_stats
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned CW = $clog2(CFG.contexts),
    localparam int unsigned SatCountW = ColW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 burst_ev_valid,
    input logic [       CW-1:0] burst_ev_ctx,
    input logic [     MetW-1:0] burst_ev_metric,
    input logic [          4:0] burst_ev_flags,
    input logic                 sym_ev_valid,
    input logic [       CW-1:0] sym_ev_ctx,
    input logic                 drop_ev_valid,
    input logic [       CW-1:0] drop_ev_ctx,
    input logic                 drop_ev_disabled,
    input logic                 sat_valid,
    input logic [       CW-1:0] sat_ctx,
    input logic [SatCountW-1:0] sat_count,
    input logic                 rls_sat_valid,
    input logic [       CW-1:0] rls_sat_ctx,
    input logic [SatCountW-1:0] rls_sat_count,
    input logic                 tim_sat_valid,
    input logic [       CW-1:0] tim_sat_ctx,
    input logic [SatCountW-1:0] tim_sat_count,

    input  logic [CW-1:0] rd_ctx,
    input  logic [   2:0] rd_index,
    output logic [  31:0] rd_data,
    output logic [  31:0] drop_count
);

  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned CountW = 32;
  localparam int unsigned FlagsW = 5;

  typedef logic [CountW-1:0] count_t;

  // Read indices
  localparam logic [2:0] StatBursts = 3'd0;
  localparam logic [2:0] StatSymbols = 3'd1;
  localparam logic [2:0] StatDropped = 3'd2;
  localparam logic [2:0] StatSaturation = 3'd3;
  localparam logic [2:0] StatMetric = 3'd4;
  localparam logic [2:0] StatFlags = 3'd5;

  function automatic count_t add_saturating(count_t value, count_t step);
    logic [CountW:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  count_t bursts_q[Contexts];
  count_t symbols_q[Contexts];
  count_t dropped_q[Contexts];
  count_t saturation_q[Contexts];
  logic [MetW-1:0] metric_q[Contexts];
  logic [FlagsW-1:0] flags_q[Contexts];
  count_t drop_count_q;

  // Registered events
  logic burst_q;
  logic [CW-1:0] burst_ctx_q;
  logic [MetW-1:0] burst_metric_q;
  logic [FlagsW-1:0] burst_flags_q;
  logic sym_q;
  logic [CW-1:0] sym_ctx_q;
  logic drop_q;
  logic [CW-1:0] drop_ctx_q;
  logic drop_disabled_q;
  logic sat_q;
  logic [CW-1:0] sat_ctx_q;
  logic [SatCountW-1:0] sat_count_q;
  logic rls_sat_q;
  logic [CW-1:0] rls_sat_ctx_q;
  logic [SatCountW-1:0] rls_sat_count_q;
  logic tim_sat_q;
  logic [CW-1:0] tim_sat_ctx_q;
  logic [SatCountW-1:0] tim_sat_count_q;

  count_t bursts_next;
  count_t symbols_next;
  count_t dropped_next;
  count_t saturation_next;
  count_t rls_saturation_next;
  count_t tim_saturation_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= 1'b0;
      sym_q <= 1'b0;
      drop_q <= 1'b0;
      sat_q <= 1'b0;
      rls_sat_q <= 1'b0;
      tim_sat_q <= 1'b0;
    end else begin
      rls_sat_q <= rls_sat_valid && rls_sat_count != '0;
      burst_q <= burst_ev_valid;
      sym_q <= sym_ev_valid;
      drop_q <= drop_ev_valid;
      sat_q <= sat_valid && sat_count != '0;
      tim_sat_q <= tim_sat_valid && tim_sat_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    burst_ctx_q <= burst_ev_ctx;
    burst_metric_q <= burst_ev_metric;
    burst_flags_q <= burst_ev_flags;
    sym_ctx_q <= sym_ev_ctx;
    drop_ctx_q <= drop_ev_ctx;
    drop_disabled_q <= drop_ev_disabled;
    sat_ctx_q <= sat_ctx;
    sat_count_q <= sat_count;
    rls_sat_ctx_q <= rls_sat_ctx;
    rls_sat_count_q <= rls_sat_count;
    tim_sat_ctx_q <= tim_sat_ctx;
    tim_sat_count_q <= tim_sat_count;
  end

  // Shared adders
  assign bursts_next  = add_saturating(bursts_q[burst_ctx_q], count_t'(1));
  assign symbols_next = add_saturating(symbols_q[sym_ctx_q], count_t'(1));
  assign dropped_next = add_saturating(dropped_q[drop_ctx_q], count_t'(1));

  // The saturation ports usually name different contexts in one cycle. Each port adds the
  // counts of every port that names its context, so ports that meet write the same value.
  logic [SatCountW+1:0] sat_sum;
  logic [SatCountW+1:0] rls_sat_sum;
  logic [SatCountW+1:0] tim_sat_sum;
  logic rls_with_sat;
  logic tim_with_sat;
  logic tim_with_rls;

  assign rls_with_sat = sat_q && rls_sat_q && sat_ctx_q == rls_sat_ctx_q;
  assign tim_with_sat = sat_q && tim_sat_q && sat_ctx_q == tim_sat_ctx_q;
  assign tim_with_rls = rls_sat_q && tim_sat_q && rls_sat_ctx_q == tim_sat_ctx_q;

  always_comb begin
    sat_sum = (SatCountW + 2)'(sat_count_q);
    rls_sat_sum = (SatCountW + 2)'(rls_sat_count_q);
    tim_sat_sum = (SatCountW + 2)'(tim_sat_count_q);
    if (rls_with_sat) begin
      sat_sum = sat_sum + (SatCountW + 2)'(rls_sat_count_q);
      rls_sat_sum = rls_sat_sum + (SatCountW + 2)'(sat_count_q);
    end
    if (tim_with_sat) begin
      sat_sum = sat_sum + (SatCountW + 2)'(tim_sat_count_q);
      tim_sat_sum = tim_sat_sum + (SatCountW + 2)'(sat_count_q);
    end
    if (tim_with_rls) begin
      rls_sat_sum = rls_sat_sum + (SatCountW + 2)'(tim_sat_count_q);
      tim_sat_sum = tim_sat_sum + (SatCountW + 2)'(rls_sat_count_q);
    end
  end

  assign saturation_next = add_saturating(saturation_q[sat_ctx_q], count_t'(sat_sum));
  assign rls_saturation_next = add_saturating(saturation_q[rls_sat_ctx_q], count_t'(rls_sat_sum));
  assign tim_saturation_next = add_saturating(saturation_q[tim_sat_ctx_q], count_t'(tim_sat_sum));

  // Counter updates, one context per event port and cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_q <= '{default: '0};
      symbols_q <= '{default: '0};
      dropped_q <= '{default: '0};
      saturation_q <= '{default: '0};
      metric_q <= '{default: '0};
      flags_q <= '{default: '0};
    end else begin
      if (burst_q) begin
        bursts_q[burst_ctx_q] <= bursts_next;
        metric_q[burst_ctx_q] <= burst_metric_q;
        flags_q[burst_ctx_q]  <= burst_flags_q;
      end
      if (sym_q) begin
        symbols_q[sym_ctx_q] <= symbols_next;
      end
      if (drop_q) begin
        dropped_q[drop_ctx_q] <= dropped_next;
      end
      if (sat_q) begin
        saturation_q[sat_ctx_q] <= saturation_next;
      end
      if (rls_sat_q) begin
        saturation_q[rls_sat_ctx_q] <= rls_saturation_next;
      end
      if (tim_sat_q) begin
        saturation_q[tim_sat_ctx_q] <= tim_saturation_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else if (drop_q && drop_disabled_q) begin
      drop_count_q <= add_saturating(drop_count_q, count_t'(1));
    end
  end

  assign drop_count = drop_count_q;

  // Read mux
  always_comb begin
    unique case (rd_index)
      StatBursts: rd_data = bursts_q[rd_ctx];
      StatSymbols: rd_data = symbols_q[rd_ctx];
      StatDropped: rd_data = dropped_q[rd_ctx];
      StatSaturation: rd_data = saturation_q[rd_ctx];
      StatMetric: rd_data = 32'(metric_q[rd_ctx]);
      StatFlags: rd_data = 32'(flags_q[rd_ctx]);
      default: rd_data = '0;
    endcase
  end

  // Assertions
`ifndef SYNTHESIS
  // Checks start one cycle after reset, so disable iff never samples rst_n itself.
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_sat_count_range :
  assert property (@(posedge clk) disable iff (!checks_on) sat_valid |-> sat_count <= SatCountW'(GMaxAll + 2));

  a_tim_sat_count_range :
  assert property (@(posedge clk) disable iff (!checks_on)
    tim_sat_valid |-> tim_sat_count <= SatCountW'(GMaxAll));

  a_counter_never_wraps :
  assert property (@(posedge clk) disable iff (!checks_on) burst_q |=> bursts_q[$past(
      burst_ctx_q
  )] != '0);

  a_drop_count_never_wraps :
  assert property (@(posedge clk) disable iff (!checks_on)
    drop_q && drop_disabled_q |=> drop_count_q != '0);
`endif

endmodule
