// Register block: pending, frozen and active configuration, tables, status and statistics
//
// Software writes the pending copy of each context (fm_regs_pending). A commit freezes it
// while fm_regs_check runs the build check, and a take from burst control copies the frozen
// rows in one cycle to the active record, which sits in flops, and to the active tables
// (fm_regs_active). Pending and frozen share storage, because writes are refused from the
// commit until the take. Software accesses run one at a time through a small sequencer
// (fm_regs_core), and fm_regs_err keeps the error bits and the interrupt.
module fm_regs
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    // Two-antenna combining is listed in BUILD1 and accepted by the build check only once
    // every unit contains it. Until then a commit that selects it is refused with reason 15.
    parameter bit TwoAntennaRelease = 1'b1,
    localparam int unsigned CW = $clog2(CFG.contexts),
    localparam int unsigned SatCountW = ColW + 1
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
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
    output logic        irq,

    // Context state towards control
    output logic        [CFG.contexts-1:0] ctx_enable,
    output logic        [CFG.contexts-1:0] ctx_reset,
    output logic        [CFG.contexts-1:0] active_valid,
    output logic        [CFG.contexts-1:0] frozen,
    output fm_ctx_cfg_t                    active_cfg  [CFG.contexts],

    // Take of the frozen copy
    input  logic          take_valid,
    input  logic [CW-1:0] take_ctx,
    output logic          take_done,
    output logic [CW-1:0] take_done_ctx,

    // Active table reads
    input  logic                                known_rd_en,
    input  logic     [      CW-1:0]             known_rd_ctx,
    input  logic     [         6:0]             known_rd_index,
    output logic     [  LabelW-1:0]             known_rd_label,
    input  logic                                table_rd_en,
    input  logic     [      CW-1:0]             table_rd_ctx,
    output logic     [TableAll-1:0][LabelW-1:0] table_rd_data,
    input  logic                                init_rd_en,
    input  logic     [      CW-1:0]             init_rd_ctx,
    output fm_init_t                            init_rd_data,

    // Events from control and datapath
    input logic                          saved_wr_en,
    input logic       [          CW-1:0] saved_wr_ctx,
    input fm_init_t                      saved_wr_data,
    input logic                          burst_ev_valid,
    input logic       [          CW-1:0] burst_ev_ctx,
    // The registers keep only the metric and the flags of the status record.
    /* verilator lint_off UNUSEDSIGNAL */
    input fm_status_t                    burst_ev_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          drop_ev_valid,
    input logic       [          CW-1:0] drop_ev_ctx,
    input logic                          drop_ev_disabled,
    input logic       [CFG.contexts-1:0] busy,
    input logic       [CFG.contexts-1:0] in_burst,
    input logic                          sat_valid,
    input logic       [        CtxW-1:0] sat_ctx,
    input logic       [   SatCountW-1:0] sat_count,
    input logic                          rls_sat_valid,
    input logic       [        CtxW-1:0] rls_sat_ctx,
    input logic       [   SatCountW-1:0] rls_sat_count,
    input logic                          tim_sat_valid,
    input logic       [          CW-1:0] tim_sat_ctx,
    input logic       [   SatCountW-1:0] tim_sat_count,
    input logic                          sym_ev_valid,
    input logic       [          CW-1:0] sym_ev_ctx
);

  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned HiW = RowW + 1;
  localparam int unsigned ReasonW = 10;
  localparam int unsigned TableEntries = fm_table_entries(CFG);
  localparam int unsigned FfTaps = int'(CFG.ff_taps);
  localparam int unsigned ErrW = 7;
  localparam int unsigned GlbW = 6;

  // Pending rows
  localparam int unsigned RecordWords = 14;
  localparam int unsigned KnownWords = 10;
  localparam int unsigned SubsetWords = TableEntries / 8;

  typedef logic [RecordWords-1:0][31:0] record_row_t;
  localparam int unsigned TapRowWords = TapsAll + FfTapsAll;

  typedef logic [TapRowWords-1:0][31:0] taps_row_t;
  typedef logic [KnownWords-1:0][31:0] known_row_t;
  typedef logic [SubsetWords-1:0][31:0] subset_row_t;

  // CTRL bits
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlReset = 1;
  localparam int unsigned CtrlCommit = 2;

  function automatic fm_ctx_cfg_t decode_record(logic [7:0][31:0] row, logic [1:0][31:0] timing);
    fm_ctx_cfg_t cfg;
    cfg.m_log = row[0][2:0];
    cfg.n = row[0][7:4];
    cfg.k = row[0][10:8];
    cfg.z = row[0][14:12];
    cfg.nu = row[0][19:16];
    cfg.l = row[0][22:20];
    cfg.init_state = row[0][31:24];
    cfg.est = fm_est_e'(row[1][1:0]);
    cfg.bm_shift = row[1][7:4];
    cfg.blind = row[1][8];
    cfg.from_saved = row[1][9];
    cfg.two_antennas = row[1][10];
    cfg.forget = row[1][31:16];
    cfg.mu = row[2][15:0];
    cfg.ff_mu = row[2][31:16];
    cfg.g1 = row[3][15:0];
    cfg.g2 = row[3][31:16];
    cfg.ff_mode = fm_ff_e'(row[4][1:0]);
    cfg.ff_len = row[4][8:4];
    cfg.ff_base = row[4][21:16];
    cfg.ff_init = row[4][24];
    cfg.pre_len = row[5][6:0];
    cfg.tail_len = row[5][12:8];
    cfg.tb_depth = row[5][22:16];
    cfg.sova_win = row[5][30:24];
    cfg.lock_thr = row[6][11:0];
    cfg.llr_shift = row[6][18:16];
    cfg.slot_base = row[7][8:0];
    cfg.rls_base = row[7][23:16];
    cfg.tim_on = timing[0][0];
    cfg.tim_g1 = timing[1][15:0];
    cfg.tim_g2 = timing[1][31:16];
    return cfg;
  endfunction

  // Front end
  logic acc_valid;
  logic acc_write;
  logic acc_global;
  logic acc_bad;
  logic [CW-1:0] acc_ctx;
  logic [9:0] acc_word;
  logic [31:0] acc_wdata;
  logic [3:0] acc_wstrb;
  logic acc_done;
  logic [31:0] acc_rdata;
  logic acc_slverr;

  fm_regs_axil #(
      .CFG(CFG)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .acc_valid     (acc_valid),
      .acc_write     (acc_write),
      .acc_global    (acc_global),
      .acc_bad       (acc_bad),
      .acc_ctx       (acc_ctx),
      .acc_word      (acc_word),
      .acc_wdata     (acc_wdata),
      .acc_wstrb     (acc_wstrb),
      .acc_done      (acc_done),
      .acc_rdata     (acc_rdata),
      .acc_slverr    (acc_slverr)
  );

  // Context state
  logic [Contexts-1:0] enable_q;
  logic [Contexts-1:0] enable_want_q;
  logic [Contexts-1:0] reset_q;
  logic [Contexts-1:0] active_valid_q;
  logic [Contexts-1:0] frozen_q;
  logic [Contexts-1:0] saved_exists_q;
  logic [Contexts-1:0] saved_antennas_q;
  logic [Contexts-1:0][ErrW-1:0] err;
  logic [ReasonW-1:0] reasons_q[Contexts];
  logic [RowW-1:0] active_lo_q[Contexts];
  logic [HiW-1:0] active_hi_q[Contexts];
  logic [RowW-1:0] frozen_lo_q[Contexts];
  logic [HiW-1:0] frozen_hi_q[Contexts];
  fm_ff_owner_t active_ff_q[Contexts];
  fm_ff_owner_t frozen_ff_q[Contexts];
  fm_ff_owner_t check_ff;
  logic active_rls_q[Contexts];
  logic [RlsRowW-1:0] active_rls_lo_q[Contexts];
  logic [RlsRowW:0] active_rls_hi_q[Contexts];
  logic frozen_rls_q[Contexts];
  logic [RlsRowW-1:0] frozen_rls_lo_q[Contexts];
  logic [RlsRowW:0] frozen_rls_hi_q[Contexts];
  fm_ctx_cfg_t active_cfg_q[Contexts];
  logic [GlbW-1:0] glb_err;
  logic [GlbW-1:0] irq_en;

  // Core
  logic [31:0] byte_mask;
  logic pending_refused;
  logic core_pending_req;
  logic core_saved_req;
  logic core_pending_write;
  logic [1:0] core_group;
  logic [7:0] core_word;
  logic pending_grant;
  logic [31:0] pending_word;
  logic saved_grant;

  // One-cycle pulses from the core
  logic ctrl_write;
  logic err_write;
  logic glb_err_write;
  logic irq_en_write;
  logic refused_pulse;
  logic commit_set;
  logic enable_set;
  logic enable_cancel;

  // Check engine
  logic [Contexts-1:0] check_busy;
  logic record_rd_req;
  logic [CW-1:0] record_rd_ctx;
  logic record_rd_grant;
  fm_ctx_cfg_t record_cfg;
  logic check_done;
  logic [CW-1:0] check_ctx;
  logic check_commit;
  logic check_pass;
  logic [ReasonW-1:0] check_reasons;
  logic [RowW-1:0] check_lo;
  logic [HiW-1:0] check_hi;
  logic check_rls;
  logic [RlsRowW-1:0] check_rls_lo;
  logic [RlsRowW:0] check_rls_hi;

  // Pending rows and take
  logic take_read;
  record_row_t record_row;
  taps_row_t taps_row;
  known_row_t known_row;
  subset_row_t subset_row;
  logic take_q;
  logic take_copy_q;
  logic [CW-1:0] take_ctx_q;
  fm_init_t take_init;
  fm_init_t saved_data;
  logic [Contexts-1:0] use_saved;
  logic [Contexts-1:0] saved_match;

  // Statistics
  logic [2:0] stats_index;
  logic [31:0] stats_data;
  logic [31:0] drop_count;

  fm_regs_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .burst_ev_valid(burst_ev_valid),
      .burst_ev_ctx(burst_ev_ctx),
      .burst_ev_metric(burst_ev_status.metric),
      .burst_ev_flags({
        burst_ev_status.saturated,
        burst_ev_status.aborted,
        burst_ev_status.odd,
        burst_ev_status.short_burst,
        burst_ev_status.lock
      }),
      .sym_ev_valid(sym_ev_valid),
      .sym_ev_ctx(sym_ev_ctx),
      .drop_ev_valid(drop_ev_valid),
      .drop_ev_ctx(drop_ev_ctx),
      .drop_ev_disabled(drop_ev_disabled),
      .sat_valid(sat_valid),
      .sat_ctx(sat_ctx[CW-1:0]),
      .sat_count(sat_count),
      .rls_sat_valid(rls_sat_valid),
      .rls_sat_ctx(rls_sat_ctx[CW-1:0]),
      .rls_sat_count(rls_sat_count),
      .tim_sat_valid(tim_sat_valid),
      .tim_sat_ctx(tim_sat_ctx),
      .tim_sat_count(tim_sat_count),
      .rd_ctx(acc_ctx),
      .rd_index(stats_index),
      .rd_data(stats_data),
      .drop_count(drop_count)
  );

  fm_regs_check #(
      .CFG(CFG),
      .TwoAntennaRelease(TwoAntennaRelease)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit_set     (commit_set),
      .enable_set     (enable_set),
      .enable_cancel  (enable_cancel),
      .set_ctx        (acc_ctx),
      .check_busy     (check_busy),
      .record_rd_req  (record_rd_req),
      .record_rd_ctx  (record_rd_ctx),
      .record_rd_grant(record_rd_grant),
      .record_cfg     (record_cfg),
      .ctx_enable     (enable_q),
      .busy           (busy),
      .active_valid   (active_valid_q),
      .frozen         (frozen_q),
      .active_lo      (active_lo_q),
      .active_hi      (active_hi_q),
      .frozen_lo      (frozen_lo_q),
      .frozen_hi      (frozen_hi_q),
      .active_ff      (active_ff_q),
      .frozen_ff      (frozen_ff_q),
      .active_rls     (active_rls_q),
      .active_rls_lo  (active_rls_lo_q),
      .active_rls_hi  (active_rls_hi_q),
      .frozen_rls     (frozen_rls_q),
      .frozen_rls_lo  (frozen_rls_lo_q),
      .frozen_rls_hi  (frozen_rls_hi_q),
      .done_valid     (check_done),
      .done_ctx       (check_ctx),
      .done_commit    (check_commit),
      .done_pass      (check_pass),
      .done_reasons   (check_reasons),
      .done_lo        (check_lo),
      .done_hi        (check_hi),
      .done_ff        (check_ff),
      .done_rls       (check_rls),
      .done_rls_lo    (check_rls_lo),
      .done_rls_hi    (check_rls_hi)
  );

  // Access sequencer
  fm_regs_core #(
      .CFG(CFG),
      .TwoAntennaRelease(TwoAntennaRelease)
  ) u_core (
      .clk               (clk),
      .rst_n             (rst_n),
      .acc_valid         (acc_valid),
      .acc_write         (acc_write),
      .acc_global        (acc_global),
      .acc_bad           (acc_bad),
      .acc_ctx           (acc_ctx),
      .acc_word          (acc_word),
      .acc_low_strobe    (acc_wstrb[0]),
      .acc_done          (acc_done),
      .acc_rdata         (acc_rdata),
      .acc_slverr        (acc_slverr),
      .ctrl_write        (ctrl_write),
      .err_write         (err_write),
      .glb_err_write     (glb_err_write),
      .irq_en_write      (irq_en_write),
      .enable_set        (enable_set),
      .core_pending_req  (core_pending_req),
      .core_saved_req    (core_saved_req),
      .core_group        (core_group),
      .core_word         (core_word),
      .pending_grant     (pending_grant),
      .saved_grant       (saved_grant),
      .pending_word      (pending_word),
      .pending_refused   (pending_refused),
      .core_pending_write(core_pending_write),
      .saved_data        (saved_data),
      .stats_index       (stats_index),
      .stats_data        (stats_data),
      .drop_count        (drop_count),
      .ctx_enable        (enable_q),
      .enable_want       (enable_want_q),
      .check_busy        (check_busy),
      .in_burst          (in_burst),
      .active_valid      (active_valid_q),
      .frozen            (frozen_q),
      .saved_exists      (saved_exists_q),
      .saved_antennas    (saved_antennas_q),
      .reasons           (reasons_q),
      .err               (err),
      .glb_err           (glb_err),
      .irq_en            (irq_en)
  );

  assign byte_mask = {{8{acc_wstrb[3]}}, {8{acc_wstrb[2]}}, {8{acc_wstrb[1]}}, {8{acc_wstrb[0]}}};
  assign take_read = take_valid && frozen_q[take_ctx];

  // The refusal is decided in the cycle that forms the response, which is where a take meets it
  assign pending_refused = frozen_q[acc_ctx] || check_busy[acc_ctx]
      || (take_valid && take_ctx == acc_ctx);
  assign refused_pulse = core_pending_write && pending_refused;

  fm_regs_pending #(
      .CFG(CFG)
  ) u_pending (
      .clk            (clk),
      .rst_n          (rst_n),
      .take_read      (take_read),
      .take_ctx       (take_ctx),
      .record_rd_req  (record_rd_req),
      .record_rd_ctx  (record_rd_ctx),
      .record_rd_grant(record_rd_grant),
      .core_req       (core_pending_req),
      .core_group     (core_group),
      .core_ctx       (acc_ctx),
      .core_word      (core_word),
      .core_grant     (pending_grant),
      .core_write     (core_pending_write && !pending_refused),
      .core_wdata     (acc_wdata),
      .core_wstrb     (acc_wstrb),
      .core_rdata     (pending_word),
      .record_row     (record_row),
      .taps_row       (taps_row),
      .known_row      (known_row),
      .subset_row     (subset_row)
  );

  assign record_cfg = decode_record(record_row[7:0], record_row[11:10]);

  // CTRL actions
  assign commit_set = ctrl_write && acc_wdata[CtrlCommit] && !frozen_q[acc_ctx]
      && !check_busy[acc_ctx];
  assign enable_set = ctrl_write && acc_wdata[CtrlEnable] && !enable_q[acc_ctx]
      && !enable_want_q[acc_ctx];
  assign enable_cancel = ctrl_write && !acc_wdata[CtrlEnable];

  // Take pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      take_done <= 1'b0;
    end else begin
      take_q <= take_valid;
      take_done <= take_q;
    end
  end

  always_ff @(posedge clk) begin
    take_copy_q <= take_read;
    take_ctx_q <= take_ctx;
    take_done_ctx <= take_ctx_q;
  end

  // Filter start taps: FF_INIT_TAPS, or a unit tap at position 1 of each antenna's half
  always_comb begin
    take_init.taps = taps_row[TapsAll-1:0];
    take_init.phase = record_row[8][PhaseW-1:0];
    take_init.freq = record_row[9][FreqW-1:0];
    take_init.ff_saved = 1'b0;
    take_init.epoch = record_row[12][EpochW-1:0];
    take_init.drift = record_row[13][EpochW-1:0];
    take_init.tim_saved = 1'b0;
    take_init.taps_saved = 1'b0;
    take_init.two_antennas = 1'b0;
    for (int i = 0; i < FfTapsAll; i++) begin
      if (record_row[4][24]) begin
        take_init.ff_taps[i] = (i < FfTaps) ? fm_tap_t'(taps_row[TapsAll+i]) : '0;
      end else begin
        take_init.ff_taps[i] = (i == 1 || (record_row[1][10] && i == FfTaps / 2 + 1)) ?
            fm_tap_t'({16'd0, 16'(2 ** FfTapFrac)}) : '0;
      end
    end
  end

  fm_regs_active #(
      .CFG(CFG)
  ) u_active (
      .clk             (clk),
      .rst_n           (rst_n),
      .take_copy       (take_copy_q),
      .take_ctx        (take_ctx_q),
      .take_known      (known_row),
      .take_table      (subset_row),
      .take_init       (take_init),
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
      .use_saved       (use_saved),
      .saved_match     (saved_match),
      .saved_wr_en     (saved_wr_en),
      .saved_wr_ctx    (saved_wr_ctx),
      .saved_wr_data   (saved_wr_data),
      .core_saved_req  (core_saved_req),
      .core_ctx        (acc_ctx),
      .core_saved_grant(saved_grant),
      .saved_data      (saved_data)
  );

  // Error status and interrupt
  logic check_refused;

  assign check_refused = check_done && !check_pass && (check_commit || enable_want_q[check_ctx]);

  fm_regs_err #(
      .CFG(CFG)
  ) u_err (
      .clk             (clk),
      .rst_n           (rst_n),
      .err_write       (err_write),
      .glb_err_write   (glb_err_write),
      .irq_en_write    (irq_en_write),
      .acc_ctx         (acc_ctx),
      .acc_wdata       (acc_wdata),
      .byte_mask       (byte_mask),
      .burst_ev_valid  (burst_ev_valid),
      .burst_ev_ctx    (burst_ev_ctx),
      .burst_ev_status (burst_ev_status),
      .sat_valid       (sat_valid),
      .sat_ctx         (sat_ctx[CW-1:0]),
      .sat_count       (sat_count),
      .rls_sat_valid   (rls_sat_valid),
      .rls_sat_ctx     (rls_sat_ctx[CW-1:0]),
      .rls_sat_count   (rls_sat_count),
      .tim_sat_valid   (tim_sat_valid),
      .tim_sat_ctx     (tim_sat_ctx),
      .tim_sat_count   (tim_sat_count),
      .drop_ev_valid   (drop_ev_valid),
      .drop_ev_ctx     (drop_ev_ctx),
      .drop_ev_disabled(drop_ev_disabled),
      .check_refused   (check_refused),
      .check_ctx       (check_ctx),
      .refused_pulse   (refused_pulse),
      .err             (err),
      .glb_err         (glb_err),
      .irq_en          (irq_en),
      .irq             (irq)
  );

  // Per-context state, one indexed update per source and cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reasons_q <= '{default: '0};
      enable_q <= '0;
      enable_want_q <= '0;
      reset_q <= '0;
      frozen_q <= '0;
      active_valid_q <= '0;
      saved_exists_q <= '0;
      saved_antennas_q <= '0;
      active_lo_q <= '{default: '0};
      active_hi_q <= '{default: '0};
      frozen_lo_q <= '{default: '0};
      frozen_hi_q <= '{default: '0};
      active_ff_q <= '{default: '0};
      frozen_ff_q <= '{default: '0};
      active_rls_q <= '{default: '0};
      active_rls_lo_q <= '{default: '0};
      active_rls_hi_q <= '{default: '0};
      frozen_rls_q <= '{default: '0};
      frozen_rls_lo_q <= '{default: '0};
      frozen_rls_hi_q <= '{default: '0};
      for (int c = 0; c < Contexts; c++) begin
        active_cfg_q[c] <= '0;
      end
    end else begin
      reset_q <= '0;
      if (ctrl_write && acc_wdata[CtrlReset]) begin
        reset_q[acc_ctx] <= 1'b1;
      end

      // Check results
      if (check_refused) begin
        reasons_q[check_ctx] <= check_reasons;
      end
      if (check_done && check_commit && check_pass) begin
        frozen_q[check_ctx] <= 1'b1;
        frozen_lo_q[check_ctx] <= check_lo;
        frozen_hi_q[check_ctx] <= check_hi;
        frozen_ff_q[check_ctx] <= check_ff;
        frozen_rls_q[check_ctx] <= check_rls;
        frozen_rls_lo_q[check_ctx] <= check_rls_lo;
        frozen_rls_hi_q[check_ctx] <= check_rls_hi;
      end
      if (check_done && !check_commit) begin
        enable_q[check_ctx] <= enable_q[check_ctx] || (check_pass && enable_want_q[check_ctx]);
        enable_want_q[check_ctx] <= 1'b0;
      end

      // Software enable and disable, after the check so that a disable wins
      if (ctrl_write) begin
        if (!acc_wdata[CtrlEnable]) begin
          enable_q[acc_ctx] <= 1'b0;
          enable_want_q[acc_ctx] <= 1'b0;
        end else if (!enable_q[acc_ctx]) begin
          enable_want_q[acc_ctx] <= 1'b1;
        end
      end

      // Take
      if (take_copy_q) begin
        frozen_q[take_ctx_q] <= 1'b0;
        active_valid_q[take_ctx_q] <= 1'b1;
        active_lo_q[take_ctx_q] <= frozen_lo_q[take_ctx_q];
        active_hi_q[take_ctx_q] <= frozen_hi_q[take_ctx_q];
        active_ff_q[take_ctx_q] <= frozen_ff_q[take_ctx_q];
        active_rls_q[take_ctx_q] <= frozen_rls_q[take_ctx_q];
        active_rls_lo_q[take_ctx_q] <= frozen_rls_lo_q[take_ctx_q];
        active_rls_hi_q[take_ctx_q] <= frozen_rls_hi_q[take_ctx_q];
        active_cfg_q[take_ctx_q] <= record_cfg;
      end

      // Saved state
      if (saved_wr_en) begin
        saved_exists_q[saved_wr_ctx]   <= 1'b1;
        saved_antennas_q[saved_wr_ctx] <= saved_wr_data.two_antennas;
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_ctx
    assign use_saved[c]   = active_cfg_q[c].from_saved && saved_exists_q[c];
    assign saved_match[c] = saved_antennas_q[c] == active_cfg_q[c].two_antennas;
  end

  assign ctx_enable = enable_q;
  assign ctx_reset = reset_q;
  assign active_valid = active_valid_q;
  assign frozen = frozen_q;
  assign active_cfg = active_cfg_q;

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

  a_take_done_pulse :
  assert property (@(posedge clk) disable iff (!checks_on) take_valid |-> ##2 take_done);

  a_take_done_has_request :
  assert property (@(posedge clk) disable iff (!checks_on) take_done |-> $past(take_valid, 2));

  a_no_pending_write_while_frozen :
  assert property (@(posedge clk) disable iff (!checks_on)
    core_pending_write && !pending_refused |-> !frozen_q[acc_ctx] && !check_busy[acc_ctx]);

  a_frozen_not_taken_twice :
  assert property (@(posedge clk) disable iff (!checks_on) take_copy_q |-> frozen_q[take_ctx_q]);

  for (genvar c = 0; c < Contexts; c++) begin : g_ctx_assert
    a_enable_needs_check :
    assert property (@(posedge clk) disable iff (!checks_on) $rose(
        enable_q[c]
    ) |-> $past(
        check_done && check_ctx == CW'(c) && check_pass
    ));

    a_frozen_needs_check :
    assert property (@(posedge clk) disable iff (!checks_on) $rose(
        frozen_q[c]
    ) |-> $past(
        check_done && check_ctx == CW'(c) && check_pass
    ));
  end

  a_sat_ctx_range :
  assert property (@(posedge clk) disable iff (!checks_on) sat_valid |-> 32'(sat_ctx) < Contexts);

  a_rls_sat_ctx_range :
  assert property (@(posedge clk) disable iff (!checks_on)
      rls_sat_valid |-> 32'(rls_sat_ctx) < Contexts);

  // A context reset leaves the saved antenna count alone, because it orders the saved taps
  for (genvar c = 0; c < Contexts; c++) begin : g_saved_assert
    a_saved_antennas_kept :
    assert property (@(posedge clk) disable iff (!checks_on)
      !(saved_wr_en && saved_wr_ctx == CW'(c)) |=> $stable(
        saved_antennas_q[c]
    ));

    a_saved_antennas_written :
    assert property (@(posedge clk) disable iff (!checks_on)
      saved_wr_en && saved_wr_ctx == CW'(c) |=>
          saved_antennas_q[c] == $past(
        saved_wr_data.two_antennas
    ));
  end
`endif

endmodule
