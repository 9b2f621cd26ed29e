// Netlist of fm_control under the RTL module's name, parameter and ports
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

  // The netlist has one build built in, so a testbench of the other build must not pass on it
  initial begin
    if (CFG != `FM_GATE_CFG) $display("FAIL: testbench configuration differs from the netlist's");
  end

  // Yosys flattens the unpacked configuration array with context 0 in the top bits, which is
  // the layout of a packed array with an ascending range.
  fm_ctx_cfg_t [0:Contexts-1] active_cfg_flat;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) active_cfg_flat[c] = active_cfg[c];
  end

  fm_control_netlist u_netlist (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_room     (s_axis_room),
      .ctx_enable      (ctx_enable),
      .ctx_reset       (ctx_reset),
      .active_valid    (active_valid),
      .frozen          (frozen),
      .active_cfg      (active_cfg_flat),
      .take_valid      (take_valid),
      .take_ctx        (take_ctx),
      .take_done       (take_done),
      .take_done_ctx   (take_done_ctx),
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
      .saved_wr_en     (saved_wr_en),
      .saved_wr_ctx    (saved_wr_ctx),
      .saved_wr_data   (saved_wr_data),
      .burst_ev_valid  (burst_ev_valid),
      .burst_ev_ctx    (burst_ev_ctx),
      .burst_ev_status (burst_ev_status),
      .drop_ev_valid   (drop_ev_valid),
      .drop_ev_ctx     (drop_ev_ctx),
      .drop_ev_disabled(drop_ev_disabled),
      .busy            (busy),
      .in_burst        (in_burst),
      .sat_valid       (sat_valid),
      .sat_ctx         (sat_ctx),
      .rls_sat_valid   (rls_sat_valid),
      .rls_sat_ctx     (rls_sat_ctx),
      .tim_sat_valid   (tim_sat_valid),
      .tim_sat_ctx     (tim_sat_ctx),
      .status_room     (status_room),
      .status_wr_en    (status_wr_en),
      .status_wr_ctx   (status_wr_ctx),
      .status_wr_data  (status_wr_data),
      .issue           (issue),
      .done            (done),
      .final_bus       (final_bus),
      .tb_valid        (tb_valid),
      .tb_ready        (tb_ready),
      .tb_req          (tb_req),
      .tb_done_valid   (tb_done_valid),
      .tb_done_ctx     (tb_done_ctx)
  );

endmodule
