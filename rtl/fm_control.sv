// Control block: stream ingress, step scheduler and burst control
module fm_control
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxIdW = $clog2(Contexts)
) (
    input logic clk,
    input logic rst_n,

    input  logic [ InBeatW-1:0] s_axis_tdata,
    input  logic [  CtxIdW-1:0] s_axis_tuser,
    input  logic                s_axis_tlast,
    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    output logic [Contexts-1:0] s_axis_room,

    input logic        [Contexts-1:0] ctx_enable,
    input logic        [Contexts-1:0] ctx_reset,
    input logic        [Contexts-1:0] active_valid,
    input logic        [Contexts-1:0] frozen,
    input fm_ctx_cfg_t                active_cfg  [Contexts],

    output logic              take_valid,
    output logic [CtxIdW-1:0] take_ctx,
    input  logic              take_done,
    input  logic [CtxIdW-1:0] take_done_ctx,

    output logic                                known_rd_en,
    output logic     [  CtxIdW-1:0]             known_rd_ctx,
    output logic     [         6:0]             known_rd_index,
    input  logic     [  LabelW-1:0]             known_rd_label,
    output logic                                table_rd_en,
    output logic     [  CtxIdW-1:0]             table_rd_ctx,
    input  logic     [TableAll-1:0][LabelW-1:0] table_rd_data,
    output logic                                init_rd_en,
    output logic     [  CtxIdW-1:0]             init_rd_ctx,
    input  fm_init_t                            init_rd_data,

    output logic                      saved_wr_en,
    output logic       [  CtxIdW-1:0] saved_wr_ctx,
    output fm_init_t                  saved_wr_data,
    output logic                      burst_ev_valid,
    output logic       [  CtxIdW-1:0] burst_ev_ctx,
    output fm_status_t                burst_ev_status,
    output logic                      drop_ev_valid,
    output logic       [  CtxIdW-1:0] drop_ev_ctx,
    output logic                      drop_ev_disabled,
    output logic       [Contexts-1:0] busy,
    output logic       [Contexts-1:0] in_burst,

    input logic              sat_valid,
    input logic [  CtxW-1:0] sat_ctx,
    input logic              rls_sat_valid,
    input logic [  CtxW-1:0] rls_sat_ctx,
    input logic              tim_sat_valid,
    input logic [CtxIdW-1:0] tim_sat_ctx,

    input  logic       [Contexts-1:0] status_room,
    output logic                      status_wr_en,
    output logic       [  CtxIdW-1:0] status_wr_ctx,
    output fm_status_t                status_wr_data,

    output fm_issue_t issue,
    input  fm_done_t  done,
    input  fm_final_t final_bus,

    output logic                    tb_valid,
    input  logic                    tb_ready,
    output fm_tb_req_t              tb_req,
    input  logic                    tb_done_valid,
    input  logic       [CtxIdW-1:0] tb_done_ctx
);

  localparam int unsigned Pairs = int'(CFG.queue_depth) / 2;
  localparam int unsigned CountW = $clog2(Pairs + 1);

  // A context takes samples only while enabled with a configuration to run them
  logic [Contexts-1:0] ctx_accept;

  assign ctx_accept = ctx_enable & (active_valid | frozen);

  logic [Contexts-1:0] head_active;
  logic pop_valid;
  logic [CtxIdW-1:0] pop_ctx;
  fm_sample_t pop_sample;
  fm_pair_t pop_pair;
  fm_pair_t pop_pair2;
  fm_sample_t pop_ant1_sample;
  fm_pair_t pop_ant1_pair;
  fm_pair_t pop_ant1_pair2;
  logic pop_ahead;
  logic peek_valid;
  logic pair2_valid;
  logic ahead_zero;
  logic ahead2_zero;
  logic skip_valid;
  logic [CtxIdW-1:0] skip_ctx;
  logic [Contexts-1:0][CountW-1:0] q_count;
  logic [Contexts-1:0] q_end_known;
  logic [Contexts-1:0][CountW-1:0] q_head_len;
  logic [Contexts-1:0] q_head_odd;
  logic [Contexts-1:0] q_stable;

  logic [Contexts-1:0] cand_init;
  logic [Contexts-1:0] cand_sym;
  logic [Contexts-1:0] cand_final;
  logic [Contexts-1:0] cand_short;
  logic short_slot_free;
  logic pick_valid;
  logic [CtxIdW-1:0] pick_ctx;
  logic pick_allow_issue;
  logic pick_allow_short;
  logic act_issue;
  logic act_short;
  fm_step_e act_step;
  logic [RingRowW-1:0] act_ring_row;
  logic act_bank;
  logic act_known_en;
  logic [6:0] act_known_index;
  logic [StateW-1:0] act_final_state;
  logic short_init_valid;
  logic [CtxIdW-1:0] short_init_ctx;
  fm_init_t short_init_data;
  logic [Contexts-1:0][2:0] ctx_g_log;
  logic [Contexts-1:0] inflight;

  fm_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_room     (s_axis_room),
      .ctx_accept      (ctx_accept),
      .ctx_reset       (ctx_reset),
      .head_active     (head_active),
      .pop_valid       (pop_valid),
      .pop_ahead       (pop_ahead),
      .peek_valid      (peek_valid),
      .pair2_valid     (pair2_valid),
      .pop_ctx         (pop_ctx),
      .pop_sample      (pop_sample),
      .pop_pair        (pop_pair),
      .pop_pair2       (pop_pair2),
      .pop_ant1_sample (pop_ant1_sample),
      .pop_ant1_pair   (pop_ant1_pair),
      .pop_ant1_pair2  (pop_ant1_pair2),
      .skip_valid      (skip_valid),
      .skip_ctx        (skip_ctx),
      .q_count         (q_count),
      .q_end_known     (q_end_known),
      .q_head_len      (q_head_len),
      .q_head_odd      (q_head_odd),
      .q_stable        (q_stable),
      .drop_ev_valid   (drop_ev_valid),
      .drop_ev_ctx     (drop_ev_ctx),
      .drop_ev_disabled(drop_ev_disabled)
  );

  fm_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .active_cfg      (active_cfg),
      .take_done       (take_done),
      .take_done_ctx   (take_done_ctx),
      .cand_init       (cand_init),
      .cand_sym        (cand_sym),
      .cand_final      (cand_final),
      .cand_short      (cand_short),
      .short_slot_free (short_slot_free),
      .pick_valid      (pick_valid),
      .pick_ctx        (pick_ctx),
      .pick_allow_issue(pick_allow_issue),
      .pick_allow_short(pick_allow_short),
      .act_issue       (act_issue),
      .act_short       (act_short),
      .act_step        (act_step),
      .act_ring_row    (act_ring_row),
      .act_bank        (act_bank),
      .act_known_en    (act_known_en),
      .act_known_index (act_known_index),
      .act_final_state (act_final_state),
      .known_rd_en     (known_rd_en),
      .known_rd_ctx    (known_rd_ctx),
      .known_rd_index  (known_rd_index),
      .known_rd_label  (known_rd_label),
      .table_rd_en     (table_rd_en),
      .table_rd_ctx    (table_rd_ctx),
      .table_rd_data   (table_rd_data),
      .init_rd_en      (init_rd_en),
      .init_rd_ctx     (init_rd_ctx),
      .init_rd_data    (init_rd_data),
      .pop_sample      (pop_sample),
      .pop_pair        (pop_pair),
      .pop_pair2       (pop_pair2),
      .pop_ant1_sample (pop_ant1_sample),
      .pop_ant1_pair   (pop_ant1_pair),
      .pop_ant1_pair2  (pop_ant1_pair2),
      .ahead_zero      (ahead_zero),
      .ahead2_zero     (ahead2_zero),
      .short_init_valid(short_init_valid),
      .short_init_ctx  (short_init_ctx),
      .short_init_data (short_init_data),
      .ctx_g_log       (ctx_g_log),
      .inflight        (inflight),
      .issue           (issue)
  );

  fm_burst #(
      .CFG(CFG)
  ) u_burst (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_accept      (ctx_accept),
      .ctx_reset       (ctx_reset),
      .active_valid    (active_valid),
      .frozen          (frozen),
      .active_cfg      (active_cfg),
      .take_valid      (take_valid),
      .take_ctx        (take_ctx),
      .take_done       (take_done),
      .take_done_ctx   (take_done_ctx),
      .q_count         (q_count),
      .q_end_known     (q_end_known),
      .q_head_len      (q_head_len),
      .q_head_odd      (q_head_odd),
      .q_stable        (q_stable),
      .head_active     (head_active),
      .pop_valid       (pop_valid),
      .pop_ahead       (pop_ahead),
      .peek_valid      (peek_valid),
      .pair2_valid     (pair2_valid),
      .ahead_zero      (ahead_zero),
      .ahead2_zero     (ahead2_zero),
      .pop_ctx         (pop_ctx),
      .skip_valid      (skip_valid),
      .skip_ctx        (skip_ctx),
      .cand_init       (cand_init),
      .cand_sym        (cand_sym),
      .cand_final      (cand_final),
      .cand_short      (cand_short),
      .short_slot_free (short_slot_free),
      .pick_valid      (pick_valid),
      .pick_ctx        (pick_ctx),
      .pick_allow_issue(pick_allow_issue),
      .pick_allow_short(pick_allow_short),
      .act_issue       (act_issue),
      .act_short       (act_short),
      .act_step        (act_step),
      .act_ring_row    (act_ring_row),
      .act_bank        (act_bank),
      .act_known_en    (act_known_en),
      .act_known_index (act_known_index),
      .act_final_state (act_final_state),
      .short_init_valid(short_init_valid),
      .short_init_ctx  (short_init_ctx),
      .short_init_data (short_init_data),
      .ctx_g_log       (ctx_g_log),
      .inflight        (inflight),
      .done            (done),
      .final_bus       (final_bus),
      .sat_valid       (sat_valid),
      .sat_ctx         (sat_ctx),
      .rls_sat_valid   (rls_sat_valid),
      .rls_sat_ctx     (rls_sat_ctx),
      .tim_sat_valid   (tim_sat_valid),
      .tim_sat_ctx     (tim_sat_ctx),
      .tb_valid        (tb_valid),
      .tb_ready        (tb_ready),
      .tb_req          (tb_req),
      .tb_done_valid   (tb_done_valid),
      .tb_done_ctx     (tb_done_ctx),
      .status_wr_en    (status_wr_en),
      .status_wr_ctx   (status_wr_ctx),
      .status_room     (status_room),
      .status_wr_data  (status_wr_data),
      .saved_wr_en     (saved_wr_en),
      .saved_wr_ctx    (saved_wr_ctx),
      .saved_wr_data   (saved_wr_data),
      .burst_ev_valid  (burst_ev_valid),
      .burst_ev_ctx    (burst_ev_ctx),
      .burst_ev_status (burst_ev_status),
      .busy            (busy),
      .in_burst        (in_burst)
  );

endmodule
