// Status records of burst control.
// A FINAL read-out passes two register stages, where we compare the metric gained over the tail
// with the lock threshold, and then becomes the status record and the saved state of its
// context. A short burst's initial values wait in a one-entry hold and go out as a short-burst
// record in a cycle that carries no FINAL record.
module fm_burst_status
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxIdW = $clog2(Contexts)
) (
    input logic clk,
    input logic rst_n,

    input fm_ctx_cfg_t active_cfg[Contexts],

    input fm_final_t                          final_bus,
    input logic      [Contexts-1:0][MetW-1:0] snap,
    input logic      [Contexts-1:0]           odd,
    input logic      [Contexts-1:0]           aborted,
    input logic      [Contexts-1:0]           saturated,

    input  logic                  short_init_valid,
    input  logic     [CtxIdW-1:0] short_init_ctx,
    input  fm_init_t              short_init_data,
    output logic                  short_slot_free,

    output logic              status_out,
    output logic [CtxIdW-1:0] status_ctx,

    output logic                    status_wr_en,
    output logic       [CtxIdW-1:0] status_wr_ctx,
    output fm_status_t              status_wr_data,
    output logic                    saved_wr_en,
    output logic       [CtxIdW-1:0] saved_wr_ctx,
    output fm_init_t                saved_wr_data,
    output logic                    burst_ev_valid,
    output logic       [CtxIdW-1:0] burst_ev_ctx,
    output fm_status_t              burst_ev_status
);

  localparam int unsigned ThrW = BmW + 5;

  localparam int unsigned HalfFfTaps = int'(CFG.ff_taps) / Antennas;

  // Filter tap i within N_f, counted in its antenna's half of the list with two antennas
  function automatic logic in_filter(int i, logic [4:0] len, logic two);
    if (two && i >= HalfFfTaps) begin
      return 5'(i - HalfFfTaps) < len;
    end
    return 5'(i) < len;
  endfunction

  // FINAL read-out, then lock and outputs
  logic                    status_final;
  logic                    fs1_valid_q;
  logic       [CtxIdW-1:0] fs1_ctx_q;
  fm_init_t                fs1_values_q;
  logic       [  MetW-1:0] fs1_metric_q;
  logic       [  MetW-1:0] fs1_snap_q;
  logic       [       4:0] fs1_tail_len_q;
  logic       [   BmW-1:0] fs1_lock_thr_q;
  logic                    fs1_odd_q;
  logic                    fs1_abort_q;
  logic                    fs2_valid_q;
  logic       [CtxIdW-1:0] fs2_ctx_q;
  fm_init_t                fs2_values_q;
  logic       [  MetW-1:0] fs2_metric_q;
  logic       [  MetW-1:0] fs2_diff_q;
  logic       [  ThrW-1:0] fs2_thr_q;
  logic                    fs2_has_tail_q;
  logic                    fs2_odd_q;
  logic                    fs2_abort_q;
  logic                    hold_valid_q;
  logic       [CtxIdW-1:0] hold_ctx_q;
  fm_init_t                hold_init_q;
  fm_status_t              status_d;
  logic                    fs2_lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs1_valid_q  <= 1'b0;
      fs2_valid_q  <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      fs1_valid_q <= final_bus.valid;
      fs2_valid_q <= fs1_valid_q;
      if (short_init_valid) begin
        hold_valid_q <= 1'b1;
      end else if (!fs2_valid_q) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  // A burst without the timing epoch saves a zero epoch and drift with the flag clear
  logic final_tim;

  assign final_tim = active_cfg[final_bus.ctx[CtxIdW-1:0]].tim_on;

  always_ff @(posedge clk) begin
    fs1_ctx_q <= final_bus.ctx[CtxIdW-1:0];
    fs1_values_q.taps <= final_bus.taps;
    fs1_values_q.phase <= final_bus.phase;
    fs1_values_q.freq <= final_bus.freq;
    fs1_values_q.ff_taps <= final_bus.ff_taps;
    fs1_values_q.ff_saved <= active_cfg[final_bus.ctx[CtxIdW-1:0]].ff_mode != FfBypass;
    fs1_values_q.epoch <= final_tim ? final_bus.epoch : '0;
    fs1_values_q.drift <= final_tim ? final_bus.drift : '0;
    fs1_values_q.tim_saved <= final_tim;
    fs1_values_q.taps_saved <= 1'b0;
    fs1_values_q.two_antennas <= active_cfg[final_bus.ctx[CtxIdW-1:0]].two_antennas;
    fs1_metric_q <= final_bus.metric;
    fs1_snap_q <= snap[final_bus.ctx[CtxIdW-1:0]];
    fs1_tail_len_q <= active_cfg[final_bus.ctx[CtxIdW-1:0]].tail_len;
    fs1_lock_thr_q <= active_cfg[final_bus.ctx[CtxIdW-1:0]].lock_thr;
    fs1_odd_q <= odd[final_bus.ctx[CtxIdW-1:0]];
    fs1_abort_q <= aborted[final_bus.ctx[CtxIdW-1:0]];
    fs2_ctx_q <= fs1_ctx_q;
    fs2_values_q <= fs1_values_q;
    fs2_metric_q <= fs1_metric_q;
    fs2_diff_q <= fs1_metric_q - fs1_snap_q;
    fs2_thr_q <= ThrW'(fs1_lock_thr_q * fs1_tail_len_q);
    fs2_has_tail_q <= fs1_tail_len_q != '0;
    fs2_odd_q <= fs1_odd_q;
    fs2_abort_q <= fs1_abort_q;
    if (short_init_valid) begin
      hold_ctx_q  <= short_init_ctx;
      hold_init_q <= short_init_data;
    end
  end

  // The saved-state flags play no part in a short burst's record
  logic unused_hold;
  assign unused_hold = hold_init_q.ff_saved ^ hold_init_q.tim_saved ^ hold_init_q.taps_saved ^
      hold_init_q.two_antennas;

  assign fs2_lock = fs2_has_tail_q && !fs2_abort_q && $signed(
      fs2_diff_q
  ) <= $signed(
      {1'b0, fs2_thr_q}
  );
  assign status_final = fs2_valid_q;
  assign status_out = fs2_valid_q || hold_valid_q;
  assign status_ctx = fs2_valid_q ? fs2_ctx_q : hold_ctx_q;
  assign short_slot_free = !hold_valid_q;

  always_comb begin
    status_d = '0;
    if (status_final) begin
      status_d.metric = fs2_metric_q;
      status_d.lock = fs2_lock;
      status_d.odd = fs2_odd_q;
      status_d.aborted = fs2_abort_q;
      status_d.saturated = saturated[fs2_ctx_q];
      status_d.phase = fs2_values_q.phase;
      status_d.freq = fs2_values_q.freq;
      status_d.taps = fs2_values_q.taps;
      status_d.ff_on = fs2_values_q.ff_saved;
      status_d.ff_taps = fs2_values_q.ff_taps;
      status_d.tim_on = fs2_values_q.tim_saved;
      status_d.epoch = fs2_values_q.epoch;
      status_d.drift = fs2_values_q.drift;
    end else begin
      status_d.short_burst = 1'b1;
      status_d.odd = odd[hold_ctx_q];
      status_d.phase = hold_init_q.phase;
      status_d.freq = hold_init_q.freq;
      status_d.taps = hold_init_q.taps;
      status_d.ff_on = active_cfg[hold_ctx_q].ff_mode != FfBypass;
      for (int i = 0; i < FfTapsAll; i++) begin
        if (status_d.ff_on && in_filter(
                i, active_cfg[hold_ctx_q].ff_len, active_cfg[hold_ctx_q].two_antennas
            )) begin
          status_d.ff_taps[i] = hold_init_q.ff_taps[i];
        end
      end
      status_d.tim_on = active_cfg[hold_ctx_q].tim_on;
      if (status_d.tim_on) begin
        status_d.epoch = hold_init_q.epoch;
        status_d.drift = hold_init_q.drift;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_wr_en <= 1'b0;
      saved_wr_en <= 1'b0;
      burst_ev_valid <= 1'b0;
    end else begin
      status_wr_en <= status_out;
      saved_wr_en <= status_final && !fs2_abort_q;
      burst_ev_valid <= status_out;
    end
  end

  always_ff @(posedge clk) begin
    status_wr_ctx <= status_ctx;
    status_wr_data <= status_d;
    burst_ev_ctx <= status_ctx;
    burst_ev_status <= status_d;
    saved_wr_ctx <= fs2_ctx_q;
    saved_wr_data <= fs2_values_q;
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_short_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      short_init_valid |-> !hold_valid_q);
`endif

endmodule
