// Fennimore-MLSE engine top level. We keep this file structural: the control block
// issues steps into the datapath, the per-survivor units exchange the issue, forward
// and select buses, and the survivor memory feeds egress. Every unit sees the same
// synchronized reset, so no port accepts a transfer until the whole block is out of it.
module fm_mlse
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxBits = $clog2(Contexts)
) (
    input logic clk,
    input logic rst_n,

    // Register interface
    input  logic [19:0] s_axil_awaddr,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [19:0] s_axil_araddr,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    // Sample input
    input  logic [ InBeatW-1:0] s_axis_tdata,
    input  logic [ CtxBits-1:0] s_axis_tuser,
    input  logic                s_axis_tlast,
    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    output logic [Contexts-1:0] s_axis_room,

    // Symbol output
    output logic [       31:0] m_axis_tdata,
    output logic [CtxBits-1:0] m_axis_tdest,
    output logic               m_axis_tuser,
    output logic               m_axis_tlast,
    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,

    output logic irq
);

  logic                                               rst_sync_n;

  // Context table
  logic           [         Contexts-1:0]             ctx_enable;
  logic           [         Contexts-1:0]             ctx_reset;
  logic           [         Contexts-1:0]             active_valid;
  logic           [         Contexts-1:0]             frozen;
  fm_ctx_cfg_t                                        active_cfg       [Contexts];
  logic                                               take_valid;
  logic           [          CtxBits-1:0]             take_ctx;
  logic                                               take_done;
  logic           [          CtxBits-1:0]             take_done_ctx;
  logic                                               known_rd_en;
  logic           [          CtxBits-1:0]             known_rd_ctx;
  logic           [                  6:0]             known_rd_index;
  logic           [           LabelW-1:0]             known_rd_label;
  logic                                               table_rd_en;
  logic           [          CtxBits-1:0]             table_rd_ctx;
  logic           [         TableAll-1:0][LabelW-1:0] table_rd_data;
  logic                                               init_rd_en;
  logic           [          CtxBits-1:0]             init_rd_ctx;
  fm_init_t                                           init_rd_data;
  logic                                               saved_wr_en;
  logic           [          CtxBits-1:0]             saved_wr_ctx;
  fm_init_t                                           saved_wr_data;
  logic                                               burst_ev_valid;
  logic           [          CtxBits-1:0]             burst_ev_ctx;
  fm_status_t                                         burst_ev_status;
  logic                                               drop_ev_valid;
  logic           [          CtxBits-1:0]             drop_ev_ctx;
  logic                                               drop_ev_disabled;
  logic           [         Contexts-1:0]             busy;
  logic           [         Contexts-1:0]             in_burst;

  // Datapath buses
  fm_issue_t                                          issue;
  fm_tail_t       [          GMaxAll-1:0]             tail;
  fm_cy_t         [          GMaxAll-1:0]             fwd_y;
  fm_cy_t         [          GMaxAll-1:0]             fwd_y1;
  fm_isi_t        [          GMaxAll-1:0]             fwd_isi;
  fm_tap_t        [          GMaxAll-1:0]             fwd_f0;
  fm_isi_t        [          GMaxAll-1:0]             fwd_ant1_isi;
  fm_tap_t        [          GMaxAll-1:0]             fwd_ant1_f0;
  fm_fwd_t        [          GMaxAll-1:0]             fwd;
  fm_bm_t         [         LanesAll-1:0]             bm;
  fm_sel_t                                            sel;
  fm_sova_sel_t                                       sova_sel;
  fm_rel_t                                            rel;
  fm_sova_final_t                                     sova_final;
  fm_done_t                                           done;
  fm_final_t                                          final_bus;
  fm_taps_t                                           final_taps;
  logic           [           PhaseW-1:0]             final_phase;
  logic signed    [            FreqW-1:0]             final_freq;
  logic                                               final_valid;
  logic           [             CtxW-1:0]             final_ctx;
  logic           [             MetW-1:0]             final_metric;
  logic                                               sat_valid;
  logic                                               est_sat_valid;
  logic           [             CtxW-1:0]             est_sat_ctx;
  logic           [$clog2(GMaxAll+1)-1:0]             est_sat_count;
  fm_sample_t     [          GMaxAll-1:0]             rot_in;
  fm_sample_t     [          BehindW-1:0]             tim_behind;
  logic           [          GMaxAll-1:0]             tim_rot_valid;
  fm_sample_t     [          GMaxAll-1:0]             tim_rot;
  fm_sample_t     [          GMaxAll-1:0]             rot_in1;
  fm_sample_t     [          BehindW-1:0]             tim_behind1;
  fm_sample_t     [          GMaxAll-1:0]             tim_rot1;
  logic signed    [           EpochW-1:0]             final_epoch;
  logic signed    [           EpochW-1:0]             final_drift;
  logic                                               tim_sat_valid;
  // The timing unit reports a full-width context, and the small build reads its low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [             CtxW-1:0]             tim_sat_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [$clog2(GMaxAll+1)-1:0]             tim_sat_count;
  fm_cy_t         [          GMaxAll-1:0]             sel_eps;
  fm_cy_t         [          GMaxAll-1:0]             sel_eps1;
  fm_ff_taps_t                                        final_ff_taps;
  logic           [             CtxW-1:0]             sat_ctx;
  logic           [$clog2(GMaxAll+1)-1:0]             sat_count;
  logic                                               rls_sat_valid;
  logic           [             CtxW-1:0]             rls_sat_ctx;
  logic           [$clog2(GMaxAll+1)-1:0]             rls_sat_count;

  // Traceback and output
  logic                                               tb_valid;
  logic                                               tb_ready;
  fm_tb_req_t                                         tb_req;
  logic                                               tb_done_valid;
  // The survivor memory reports a full-width context, and the small build reads its low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [             CtxW-1:0]             tb_done_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               sym_valid;
  logic                                               sym_ready;
  fm_sym_t                                            sym;
  logic                                               status_wr_en;
  logic           [         Contexts-1:0]             status_room;
  logic           [          CtxBits-1:0]             status_wr_ctx;
  fm_status_t                                         status_wr_data;
  logic                                               sym_ev_valid;
  logic           [          CtxBits-1:0]             sym_ev_ctx;

  fm_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  fm_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .irq             (irq),
      .ctx_enable      (ctx_enable),
      .ctx_reset       (ctx_reset),
      .active_valid    (active_valid),
      .frozen          (frozen),
      .active_cfg      (active_cfg),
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
      .sat_count       (sat_count),
      .rls_sat_valid   (rls_sat_valid),
      .rls_sat_ctx     (rls_sat_ctx),
      .rls_sat_count   (rls_sat_count),
      .tim_sat_valid   (tim_sat_valid),
      .tim_sat_ctx     (tim_sat_ctx[CtxBits-1:0]),
      .tim_sat_count   (tim_sat_count),
      .sym_ev_valid    (sym_ev_valid),
      .sym_ev_ctx      (sym_ev_ctx)
  );

  fm_control #(
      .CFG(CFG)
  ) u_control (
      .clk             (clk),
      .rst_n           (rst_sync_n),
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
      .active_cfg      (active_cfg),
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
      .tim_sat_ctx     (tim_sat_ctx[CtxBits-1:0]),
      .issue           (issue),
      .done            (done),
      .final_bus       (final_bus),
      .tb_valid        (tb_valid),
      .tb_ready        (tb_ready),
      .tb_req          (tb_req),
      .tb_done_valid   (tb_done_valid),
      .tb_done_ctx     (tb_done_ctx[CtxBits-1:0]),
      .status_wr_en    (status_wr_en),
      .status_wr_ctx   (status_wr_ctx),
      .status_wr_data  (status_wr_data),
      .status_room     (status_room)
  );

  fm_ffe #(
      .CFG(CFG)
  ) u_ffe (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .issue        (issue),
      .sel          (sel),
      .sel_eps      (sel_eps),
      .sel_eps1     (sel_eps1),
      .rot_in       (rot_in),
      .rot_in1      (rot_in1),
      .tim_behind   (tim_behind),
      .tim_behind1  (tim_behind1),
      .final_ff_taps(final_ff_taps),
      .est_sat_valid(est_sat_valid),
      .est_sat_ctx  (est_sat_ctx),
      .est_sat_count(est_sat_count),
      .sat_valid    (sat_valid),
      .sat_ctx      (sat_ctx),
      .sat_count    (sat_count)
  );

  fm_phase #(
      .CFG(CFG)
  ) u_phase (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .issue        (issue),
      .rot_in       (rot_in),
      .rot_in1      (rot_in1),
      .tim_rot_valid(tim_rot_valid),
      .tim_rot      (tim_rot),
      .tim_rot1     (tim_rot1),
      .sel          (sel),
      .fwd_y        (fwd_y),
      .fwd_y1       (fwd_y1),
      .sel_eps      (sel_eps),
      .sel_eps1     (sel_eps1),
      .final_phase  (final_phase),
      .final_freq   (final_freq)
  );

  fm_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .issue      (issue),
      .behind     (tim_behind),
      .behind1    (tim_behind1),
      .sel        (sel),
      .sel_eps    (sel_eps),
      .sel_eps1   (sel_eps1),
      .rot_valid  (tim_rot_valid),
      .rot_sample (tim_rot),
      .rot_sample1(tim_rot1),
      .final_epoch(final_epoch),
      .final_drift(final_drift),
      .sat_valid  (tim_sat_valid),
      .sat_ctx    (tim_sat_ctx),
      .sat_count  (tim_sat_count)
  );

  fm_sova #(
      .CFG(CFG)
  ) u_sova (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .issue     (issue),
      .sel       (sel),
      .sova      (sova_sel),
      .rel       (rel),
      .sova_final(sova_final)
  );

  fm_est #(
      .CFG(CFG)
  ) u_est (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .issue        (issue),
      .tail         (tail),
      .sel          (sel),
      .saved_wr_en  (saved_wr_en),
      .saved_wr_ctx (saved_wr_ctx),
      .fwd_isi      (fwd_isi),
      .fwd_f0       (fwd_f0),
      .fwd_ant1_isi (fwd_ant1_isi),
      .fwd_ant1_f0  (fwd_ant1_f0),
      .final_taps   (final_taps),
      .sat_valid    (est_sat_valid),
      .sat_ctx      (est_sat_ctx),
      .sat_count    (est_sat_count),
      .rls_sat_valid(rls_sat_valid),
      .rls_sat_ctx  (rls_sat_ctx),
      .rls_sat_count(rls_sat_count)
  );

  // Forward bus
  always_comb begin
    for (int col = 0; col < GMaxAll; col++) begin
      fwd[col].y_rot = fwd_y[col];
      fwd[col].ant1_y_rot = fwd_y1[col];
      fwd[col].isi   = fwd_isi[col];
      fwd[col].f0    = fwd_f0[col];
      fwd[col].ant1_isi = fwd_ant1_isi[col];
      fwd[col].ant1_f0 = fwd_ant1_f0[col];
    end
  end

  fm_branch #(
      .CFG(CFG)
  ) u_branch (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .issue(issue),
      .fwd  (fwd),
      .bm   (bm)
  );

  fm_acs #(
      .CFG(CFG)
  ) u_acs (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .issue       (issue),
      .bm          (bm),
      .sel         (sel),
      .done        (done),
      .final_valid (final_valid),
      .final_ctx   (final_ctx),
      .final_metric(final_metric),
      .sova        (sova_sel)
  );

  // Terminal survivor record
  always_comb begin
    final_bus         = '0;
    final_bus.valid   = final_valid;
    final_bus.ctx     = final_ctx;
    final_bus.taps    = final_taps;
    final_bus.phase   = final_phase;
    final_bus.freq    = final_freq;
    final_bus.metric  = final_metric;
    final_bus.ff_taps = final_ff_taps;
    final_bus.epoch   = final_epoch;
    final_bus.drift   = final_drift;
  end

  fm_smu #(
      .CFG(CFG)
  ) u_smu (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .issue        (issue),
      .tail         (tail),
      .sel          (sel),
      .rel          (rel),
      .sova_final   (sova_final),
      .tb_valid     (tb_valid),
      .tb_ready     (tb_ready),
      .tb_req       (tb_req),
      .tb_done_valid(tb_done_valid),
      .tb_done_ctx  (tb_done_ctx),
      .sym_valid    (sym_valid),
      .sym_ready    (sym_ready),
      .sym          (sym)
  );

  fm_egress #(
      .CFG(CFG)
  ) u_egress (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .sym_valid     (sym_valid),
      .sym_ready     (sym_ready),
      .sym           (sym),
      .status_wr_en  (status_wr_en),
      .status_wr_ctx (status_wr_ctx),
      .status_wr_data(status_wr_data),
      .status_room   (status_room),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tdest  (m_axis_tdest),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .sym_ev_valid  (sym_ev_valid),
      .sym_ev_ctx    (sym_ev_ctx)
  );

`ifndef SYNTHESIS
  // Ports quiet in reset
  assert property (@(posedge clk) !rst_sync_n |-> !s_axis_tready && !m_axis_tvalid)
  else $error("port active in reset");
  assert property (@(posedge clk) !rst_sync_n |-> !s_axil_awready && !s_axil_arready)
  else $error("register port active in reset");
`endif

endmodule
