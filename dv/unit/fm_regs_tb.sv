// Register block test against a register model written from the interface specification
module fm_regs_tb;
  import fm_pkg::*;

`ifdef FM_TB_SMALL
  localparam fm_cfg_t CFG = FM_CFG_SMALL;
`else
  localparam fm_cfg_t CFG = FM_CFG_LARGE;
`endif
  localparam int unsigned CW = $clog2(CFG.contexts);
  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned PoolRows = (Contexts == 64) ? 512 : 128;
  localparam int unsigned TableSize = (Contexts == 64) ? 256 : 64;
  localparam int unsigned MLogMax = (Contexts == 64) ? 4 : 3;
  localparam int unsigned NMax = (Contexts == 64) ? 8 : 4;
  localparam int unsigned BuildTaps = (Contexts == 64) ? 8 : 4;
  localparam int unsigned BuildFilterTaps = (Contexts == 64) ? 16 : 8;
  localparam bit BuildRls = Contexts == 64;
  // Half of the build's channel and filter taps for each antenna of a two-antenna context
  localparam int unsigned AntennaTaps = (Contexts == 64) ? 4 : 2;
  localparam int unsigned AntennaFilterTaps = (Contexts == 64) ? 8 : 4;
  // The product refuses two antennas until the feature is complete. This build of the
  // testbench can open it to reach the two-antenna INIT choice.
`ifdef FM_TB_ANTENNAS_OPEN
  localparam bit AntennasOpen = 1'b1;
`else
  localparam bit AntennasOpen = 1'b0;
`endif
  localparam int unsigned RlsPoolRows = BuildRls ? 256 : 0;
  localparam logic [31:0] RlsForgetLimits[2] = '{32'hE000_0002, 32'hFFC0_0002};
  localparam int unsigned SovaWindows[4] = '{1, 2, 33, 64};
  localparam int unsigned Watchdog = 400_000;
  localparam int unsigned ReportLimit = 30;
  localparam int unsigned Words = 256;

  // Context register words (byte offset / 4)
  localparam int unsigned WCtrl = 0;
  localparam int unsigned WStatus = 1;
  localparam int unsigned WErr = 2;
  localparam int unsigned WTrellis = 4;
  localparam int unsigned WEst = 5;
  localparam int unsigned WMu = 6;
  localparam int unsigned WPhase = 7;
  localparam int unsigned WFf = 8;
  localparam int unsigned WBurst = 9;
  localparam int unsigned WOutput = 10;
  localparam int unsigned WPool = 11;
  localparam int unsigned WInitPhase = 12;
  localparam int unsigned WInitFreq = 13;
  localparam int unsigned WTiming = 14;
  localparam int unsigned WTimingGain = 15;
  localparam int unsigned WInitTaps = 16;
  localparam int unsigned WInitEpoch = 24;
  localparam int unsigned WInitDrift = 25;
  localparam int unsigned WKnown = 32;
  localparam int unsigned WSubset = 64;
  localparam int unsigned WBursts = 128;
  localparam int unsigned WSymbols = 129;
  localparam int unsigned WDropped = 130;
  localparam int unsigned WSaturation = 131;
  localparam int unsigned WLastMetric = 132;
  localparam int unsigned WLastFlags = 133;
  localparam int unsigned WSavedPhase = 160;
  localparam int unsigned WSavedFreq = 161;
  localparam int unsigned WSavedTaps = 162;
  localparam int unsigned WFfInitTaps = 48;
  localparam int unsigned WSavedFf = 170;
  localparam int unsigned WSavedEpoch = 171;
  localparam int unsigned WSavedDrift = 172;
  localparam int unsigned WSavedTiming = 173;
  localparam int unsigned WSavedAntennas = 174;
  localparam int unsigned WSavedFfTaps = 176;
  localparam int unsigned FfBlocks = (Contexts == 64) ? 16 : 8;

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  // DUT signals
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [19:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [19:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
  logic irq;
  logic [Contexts-1:0] ctx_enable;
  logic [Contexts-1:0] ctx_reset;
  logic [Contexts-1:0] active_valid;
  logic [Contexts-1:0] frozen;
  fm_ctx_cfg_t active_cfg[Contexts];
  logic take_valid = 1'b0;
  logic [CW-1:0] take_ctx = '0;
  logic take_done;
  logic [CW-1:0] take_done_ctx;
  logic known_rd_en = 1'b0;
  logic [CW-1:0] known_rd_ctx = '0;
  logic [6:0] known_rd_index = '0;
  logic [LabelW-1:0] known_rd_label;
  logic table_rd_en = 1'b0;
  logic [CW-1:0] table_rd_ctx = '0;
  logic [TableAll-1:0][LabelW-1:0] table_rd_data;
  logic init_rd_en = 1'b0;
  logic [CW-1:0] init_rd_ctx = '0;
  fm_init_t init_rd_data;
  logic saved_wr_en = 1'b0;
  logic [CW-1:0] saved_wr_ctx = '0;
  fm_init_t saved_wr_data = '0;
  logic burst_ev_valid = 1'b0;
  logic [CW-1:0] burst_ev_ctx = '0;
  fm_status_t burst_ev_status = '0;
  logic drop_ev_valid = 1'b0;
  logic [CW-1:0] drop_ev_ctx = '0;
  logic drop_ev_disabled = 1'b0;
  logic [Contexts-1:0] busy = '0;
  logic [Contexts-1:0] in_burst = '0;
  logic sat_valid = 1'b0;
  logic [CtxW-1:0] sat_ctx = '0;
  logic [ColW:0] sat_count = '0;
  logic rls_sat_valid = 1'b0;
  logic [CtxW-1:0] rls_sat_ctx = '0;
  logic [ColW:0] rls_sat_count = '0;
  logic tim_sat_valid = 1'b0;
  logic [CW-1:0] tim_sat_ctx = '0;
  logic [$clog2(GMaxAll+1)-1:0] tim_sat_count = '0;
  logic sym_ev_valid = 1'b0;
  logic [CW-1:0] sym_ev_ctx = '0;

  fm_regs #(
      .CFG(CFG),
      .TwoAntennaRelease(AntennasOpen)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (awaddr),
      .s_axil_awvalid  (awvalid),
      .s_axil_awready  (awready),
      .s_axil_wdata    (wdata),
      .s_axil_wstrb    (wstrb),
      .s_axil_wvalid   (wvalid),
      .s_axil_wready   (wready),
      .s_axil_bresp    (bresp),
      .s_axil_bvalid   (bvalid),
      .s_axil_bready   (bready),
      .s_axil_araddr   (araddr),
      .s_axil_arvalid  (arvalid),
      .s_axil_arready  (arready),
      .s_axil_rdata    (rdata),
      .s_axil_rresp    (rresp),
      .s_axil_rvalid   (rvalid),
      .s_axil_rready   (rready),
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
      .tim_sat_ctx     (tim_sat_ctx),
      .tim_sat_count   (tim_sat_count),
      .sym_ev_valid    (sym_ev_valid),
      .sym_ev_ctx      (sym_ev_ctx)
  );

  always #5 clk = !clk;

  // Checking
  int unsigned checks;
  int unsigned failures;
  int unsigned cycle;
  string where = "start";

  // CTRL.reset pulses only after a write, never as a leftover of the block reset
  int unsigned cycles_since_reset = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      cycles_since_reset = 0;
    end else begin
      if (cycles_since_reset < 8) begin
        check(ctx_reset == '0, "ctx_reset pulsed right after reset");
      end
      cycles_since_reset++;
    end
  end

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= ReportLimit) begin
        $display("FAIL cycle %0d [%s]: %s", cycle, where, what);
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("FAIL watchdog expired after %0d cycles in [%s]", Watchdog, where);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register model

  logic [31:0] pend[Contexts][Words];
  logic [31:0] act[Contexts][Words];
  bit act_valid_m[Contexts];
  bit frozen_m[Contexts];
  bit enable_m[Contexts];
  bit saved_m[Contexts];
  fm_init_t saved_data_m[Contexts];
  bit saved_antennas_m[Contexts];
  logic [6:0] err_m[Contexts];
  logic [9:0] reasons_m[Contexts];
  logic [5:0] glb_m;
  logic [5:0] irq_en_m;
  logic [31:0] bursts_m[Contexts];
  logic [31:0] symbols_m[Contexts];
  logic [31:0] dropped_m[Contexts];
  logic [31:0] saturation_m[Contexts];
  logic [31:0] metric_m[Contexts];
  logic [31:0] flags_m[Contexts];
  logic [31:0] drop_count_m;
  int act_lo_m[Contexts];
  int act_hi_m[Contexts];
  int frz_lo_m[Contexts];
  int frz_hi_m[Contexts];
  int act_rls_lo_m[Contexts];
  int act_rls_hi_m[Contexts];
  int frz_rls_lo_m[Contexts];
  int frz_rls_hi_m[Contexts];
  int act_block_m[Contexts];
  int frz_block_m[Contexts];

  // Helpers that read no testbench state are kept out of line (no_inline_task), because
  // otherwise each of them is copied into every call by the simulator.
  function automatic logic [31:0] field(int lsb, int width);
    /*verilator no_inline_task*/
    return 32'(((64'd1 << width) - 1) << lsb);
  endfunction

  // Bits kept by each pending register, from the register table
  function automatic logic [31:0] pending_mask(int word);
    /*verilator no_inline_task*/
    case (word)
      WTrellis:
      return field(
          0, 3
      ) | field(
          4, 4
      ) | field(
          8, 3
      ) | field(
          12, 3
      ) | field(
          16, 4
      ) | field(
          20, 3
      ) | field(
          24, 8
      );
      WEst:
      return field(0, 2) | field(4, 4) | field(8, 1) | field(9, 1) | field(10, 1) | field(16, 16);
      WMu, WPhase: return field(0, 16) | field(16, 16);
      WFf: return field(0, 2) | field(4, 5) | field(16, 6) | field(24, 1);
      WBurst: return field(0, 7) | field(8, 5) | field(16, 7) | field(24, 7);
      WOutput: return field(0, 12) | field(16, 3);
      WPool: return field(0, 9) | field(16, 8);
      WInitPhase, WInitFreq: return field(0, 24);
      WTiming: return field(0, 1);
      WTimingGain: return field(0, 16) | field(16, 16);
      WInitEpoch, WInitDrift: return field(0, 24);
      default: begin
        if (word >= WInitTaps && word < WInitTaps + 8) return '1;
        if (word >= WFfInitTaps && word < WFfInitTaps + BuildFilterTaps) return '1;
        if (word >= WKnown && word < WKnown + 10) return '1;
        if (word >= WSubset && word < WSubset + TableSize / 8) return '1;
        return '0;
      end
    endcase
  endfunction

  function automatic bit is_pending(int word);
    /*verilator no_inline_task*/
    return pending_mask(word) != '0;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    /*verilator no_inline_task*/
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Configuration record of a set of register words, decoded from the register table
  typedef logic [WInitTaps-1:0][31:0] record_words_t;

  function automatic fm_ctx_cfg_t decode(record_words_t w);
    /*verilator no_inline_task*/
    fm_ctx_cfg_t r;
    r = '0;
    r.m_log = w[WTrellis][2:0];
    r.n = w[WTrellis][7:4];
    r.k = w[WTrellis][10:8];
    r.z = w[WTrellis][14:12];
    r.nu = w[WTrellis][19:16];
    r.l = w[WTrellis][22:20];
    r.init_state = w[WTrellis][31:24];
    r.est = fm_est_e'(w[WEst][1:0]);
    r.bm_shift = w[WEst][7:4];
    r.blind = w[WEst][8];
    r.from_saved = w[WEst][9];
    r.two_antennas = w[WEst][10];
    r.forget = w[WEst][31:16];
    r.mu = w[WMu][15:0];
    r.ff_mu = w[WMu][31:16];
    r.g1 = w[WPhase][15:0];
    r.g2 = w[WPhase][31:16];
    r.ff_mode = fm_ff_e'(w[WFf][1:0]);
    r.ff_len = w[WFf][8:4];
    r.ff_base = w[WFf][21:16];
    r.ff_init = w[WFf][24];
    r.pre_len = w[WBurst][6:0];
    r.tail_len = w[WBurst][12:8];
    r.tb_depth = w[WBurst][22:16];
    r.sova_win = w[WBurst][30:24];
    r.lock_thr = w[WOutput][11:0];
    r.llr_shift = w[WOutput][18:16];
    r.slot_base = w[WPool][8:0];
    r.rls_base = w[WPool][23:16];
    r.tim_on = w[WTiming][0];
    r.tim_g1 = w[WTimingGain][15:0];
    r.tim_g2 = w[WTimingGain][31:16];
    return r;
  endfunction

  function automatic record_words_t pending_record(int c);
    record_words_t w;
    for (int i = 0; i < WInitTaps; i++) w[i] = pend[c][i];
    return w;
  endfunction

  function automatic record_words_t active_record(int c);
    record_words_t w;
    for (int i = 0; i < WInitTaps; i++) w[i] = act[c][i];
    return w;
  endfunction

  // The take as the model sees it: the frozen copy becomes the active one
  function automatic void model_take(int c);
    for (int w = 0; w < Words; w++) act[c][w] = pend[c][w];
    act_valid_m[c] = 1;
    frozen_m[c] = 0;
    act_lo_m[c] = frz_lo_m[c];
    act_hi_m[c] = frz_hi_m[c];
    act_block_m[c] = frz_block_m[c];
    act_rls_lo_m[c] = frz_rls_lo_m[c];
    act_rls_hi_m[c] = frz_rls_hi_m[c];
  endfunction

  // Rows owned in the slot pool: S / G
  function automatic int rows_of(fm_ctx_cfg_t r);
    /*verilator no_inline_task*/
    fm_geom_t g;
    g = fm_geometry(r, $clog2(int'(CFG.lanes)), $clog2(int'(CFG.g_max)));
    return 1 << (int'(r.n) - int'(g.g_log));
  endfunction

  // Build check reasons without the overlap part, bit 0 is STATUS bit 8
  function automatic logic [9:0] record_reasons(fm_ctx_cfg_t r);
    /*verilator no_inline_task*/
    logic [9:0] bits;
    int m;
    int n;
    int k;
    int z;
    int nu;
    int l;
    m = int'(r.m_log);
    n = int'(r.n);
    k = int'(r.k);
    z = int'(r.z);
    nu = int'(r.nu);
    l = int'(r.l);
    bits = '0;
    bits[0] = m == 0 || m > MLogMax || n > NMax || k == 0 || k > ((n < 4) ? n : 4) || z > m
        || nu > n || (nu == 0 && z != k);
    bits[1] = l + 1 > BuildTaps;
    bits[2] = r.est == 2'd3 || (r.est == EstRls && (!BuildRls || l + 1 > 4 || (1 << n) > 64
        || r.forget < 16'hE000 || r.forget > 16'hFFC0));
    bits[3] = r.ff_mode == 2'd3 || int'(r.ff_len) > BuildFilterTaps
        || (r.ff_mode == FfSurvivor && (1 << n) > 16) || (r.ff_mode != FfBypass && r.ff_len < 2);
    bits[4] = r.pre_len > 64 || r.tail_len > 16 || r.tb_depth == 0 || r.tb_depth > 64
        || r.sova_win > 64;
    bits[5] = (1 << (nu + k)) > TableSize;
    bits[6] = int'(r.slot_base) + rows_of(r) > PoolRows ||
        (r.ff_mode == FfSurvivor && int'(r.ff_base) >= FfBlocks) ||
        (r.est == EstRls && BuildRls && int'(r.rls_base) + rows_of(r) > RlsPoolRows);
    bits[7] = r.two_antennas && !AntennasOpen;
    bits[8] = r.tim_on && (r.ff_mode == FfSurvivor || r.ff_mode == FfShared);
    bits[9] = r.two_antennas && (l + 1 > AntennaTaps ||
        ((r.ff_mode == FfSurvivor || r.ff_mode == FfShared) && int'(r.ff_len) > AntennaFilterTaps));
    return bits;
  endfunction

  function automatic bit overlaps(int lo1, int hi1, int lo2, int hi2);
    /*verilator no_inline_task*/
    return lo1 < hi2 && lo2 < hi1;
  endfunction

  // RLS pool rows of a record, an empty range when it does not select RLS
  function automatic int rls_lo_of(fm_ctx_cfg_t r);
    /*verilator no_inline_task*/
    return (BuildRls && r.est == EstRls) ? int'(r.rls_base) : 0;
  endfunction

  function automatic int rls_hi_of(fm_ctx_cfg_t r);
    /*verilator no_inline_task*/
    return (BuildRls && r.est == EstRls) ? int'(r.rls_base) + rows_of(r) : 0;
  endfunction

  // Does context c's slot range, RLS range or filter block overlap one owned by another
  // context. An owner holds its active and its frozen ranges at once.
  function automatic bit pool_conflict(int c, int lo, int hi, int block, int rls_lo = 0,
                                       int rls_hi = 0);
    for (int j = 0; j < Contexts; j++) begin
      if (j == c) continue;
      if (act_valid_m[j] && (enable_m[j] || busy[j]) && overlaps(lo, hi, act_lo_m[j], act_hi_m[j]))
        return 1;
      if (frozen_m[j] && overlaps(lo, hi, frz_lo_m[j], frz_hi_m[j])) return 1;
      if (act_valid_m[j] && (enable_m[j] || busy[j]) && overlaps(
              rls_lo, rls_hi, act_rls_lo_m[j], act_rls_hi_m[j]
          ))
        return 1;
      if (frozen_m[j] && overlaps(rls_lo, rls_hi, frz_rls_lo_m[j], frz_rls_hi_m[j])) return 1;
      if (block >= 0 && act_valid_m[j] && (enable_m[j] || busy[j]) && act_block_m[j] == block)
        return 1;
      if (block >= 0 && frozen_m[j] && frz_block_m[j] == block) return 1;
    end
    return 0;
  endfunction

  // Filter block of a record, -1 when it owns none
  function automatic int block_of(fm_ctx_cfg_t r);
    /*verilator no_inline_task*/
    return (r.ff_mode == FfSurvivor) ? int'(r.ff_base) : -1;
  endfunction

  task automatic model_reset();
    for (int c = 0; c < Contexts; c++) begin
      for (int w = 0; w < Words; w++) begin
        pend[c][w] = '0;
      end
      act_valid_m[c] = 0;
      frozen_m[c] = 0;
      enable_m[c] = 0;
      saved_m[c] = 0;
      saved_antennas_m[c] = 0;
      act_block_m[c] = -1;
      frz_block_m[c] = -1;
      act_rls_lo_m[c] = 0;
      act_rls_hi_m[c] = 0;
      frz_rls_lo_m[c] = 0;
      frz_rls_hi_m[c] = 0;
      err_m[c] = '0;
      reasons_m[c] = '0;
      bursts_m[c] = '0;
      symbols_m[c] = '0;
      dropped_m[c] = '0;
      saturation_m[c] = '0;
      metric_m[c] = '0;
      flags_m[c] = '0;
    end
    glb_m = '0;
    irq_en_m = '0;
    drop_count_m = '0;
    busy = '0;
    in_burst = '0;
  endtask

  function automatic logic [31:0] sat_add(logic [31:0] a, logic [31:0] b);
    /*verilator no_inline_task*/
    logic [32:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[32] ? 32'hFFFF_FFFF : s[31:0];
  endfunction

  // ---------------------------------------------------------------------------------------
  // AXI4-Lite master. Drives and samples at the falling edge, so every handshake is decided
  // by the values seen at the next rising edge.

  int unsigned max_delay = 3;

  // A task is copied into every call by the simulator, so the handshakes run in one driver
  // process per direction and the tasks below only hand over a request and wait for its
  // answer.
  typedef struct {
    logic [19:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int          addr_delay;
    int          data_delay;
    int          resp_delay;
  } axi_request_t;

  axi_request_t write_request;
  axi_request_t read_request;
  int unsigned write_asked = 0;
  int unsigned write_served = 0;
  int unsigned read_asked = 0;
  int unsigned read_served = 0;
  logic [1:0] write_answer;
  logic [31:0] read_answer;
  logic [1:0] read_answer_resp;

  initial begin
    axi_request_t request;
    forever begin
      wait (write_asked != write_served);
      request = write_request;
      fork
        begin
          repeat (request.addr_delay) @(negedge clk);
          awvalid = 1'b1;
          awaddr  = request.addr;
          while (!awready && rst_n) @(negedge clk);
          @(negedge clk);
          awvalid = 1'b0;
          awaddr  = 20'($urandom);
        end
        begin
          repeat (request.data_delay) @(negedge clk);
          wvalid = 1'b1;
          wdata  = request.data;
          wstrb  = request.strb;
          while (!wready && rst_n) @(negedge clk);
          @(negedge clk);
          wvalid = 1'b0;
          wdata  = $urandom;
        end
        begin
          repeat (request.resp_delay) @(negedge clk);
          bready = 1'b1;
          while (!bvalid && rst_n) begin
            @(negedge clk);
            bready = $urandom_range(0, 3) != 0;
          end
          while (!bready && rst_n) begin
            @(negedge clk);
            bready = 1'b1;
          end
          write_answer = bresp;
          @(negedge clk);
          bready = 1'b0;
        end
      join
      write_served = write_asked;
    end
  end

  initial begin
    axi_request_t request;
    forever begin
      wait (read_asked != read_served);
      request = read_request;
      fork
        begin
          repeat (request.addr_delay) @(negedge clk);
          arvalid = 1'b1;
          araddr  = request.addr;
          while (!arready && rst_n) @(negedge clk);
          @(negedge clk);
          arvalid = 1'b0;
          araddr  = 20'($urandom);
        end
        begin
          repeat (request.resp_delay) @(negedge clk);
          rready = 1'b1;
          while (!rvalid && rst_n) begin
            @(negedge clk);
            rready = $urandom_range(0, 3) != 0;
          end
          while (!rready && rst_n) begin
            @(negedge clk);
            rready = 1'b1;
          end
          read_answer = rdata;
          read_answer_resp = rresp;
          @(negedge clk);
          rready = 1'b0;
        end
      join
      read_served = read_asked;
    end
  end

  task automatic axi_write(input logic [19:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    write_request.addr_delay = $urandom_range(0, max_delay);
    write_request.data_delay = $urandom_range(0, max_delay);
    write_request.resp_delay = $urandom_range(0, max_delay);
    write_request.addr = addr;
    write_request.data = data;
    write_request.strb = strb;
    write_asked++;
    wait (write_served == write_asked);
    resp = write_answer;
  endtask

  task automatic axi_read(input logic [19:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    read_request.addr_delay = $urandom_range(0, max_delay);
    read_request.resp_delay = $urandom_range(0, max_delay);
    read_request.addr = addr;
    read_asked++;
    wait (read_served == read_asked);
    data = read_answer;
    resp = read_answer_resp;
  endtask

  // A request cut off by a block reset leaves its driver to finish on its own
  task automatic wait_master_idle();
    wait (write_served == write_asked && read_served == read_asked);
  endtask

  function automatic logic [19:0] ctx_addr(int c, int word);
    /*verilator no_inline_task*/
    return 20'h01000 + 20'(c) * 20'h400 + 20'(word * 4);
  endfunction

  // Write through the model: applies wstrb, masks, refusal and W1C, and checks the response
  task automatic reg_write(int c, int word, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [ 1:0] resp;
    logic [ 1:0] expect_resp;
    logic [31:0] m;
    m = strobe_mask(strb);
    axi_write(ctx_addr(c, word), data, strb, resp);
    expect_resp = Okay;
    if (is_pending(word)) begin
      if (frozen_m[c]) begin
        expect_resp = Slverr;
        err_m[c][1] = 1'b1;
        glb_m[5] = 1'b1;
      end else begin
        pend[c][word] = ((pend[c][word] & ~m) | (data & m)) & pending_mask(word);
      end
    end else if (word == WErr) begin
      err_m[c] = err_m[c] & ~7'(data & m);
    end
    check(resp == expect_resp, $sformatf(
          "write ctx %0d word %0d: resp %0d, expected %0d", c, word, resp, expect_resp));
  endtask

  function automatic logic [31:0] expected_word(int c, int word);
    if (is_pending(word)) return pend[c][word];
    case (word)
      WCtrl: return 32'(enable_m[c]);
      WErr: return 32'(err_m[c]);
      WBursts: return bursts_m[c];
      WSymbols: return symbols_m[c];
      WDropped: return dropped_m[c];
      WSaturation: return saturation_m[c];
      WLastMetric: return metric_m[c];
      WLastFlags: return flags_m[c];
      WSavedPhase: return saved_m[c] ? 32'(saved_data_m[c].phase) : '0;
      WSavedFreq: return saved_m[c] ? 32'(unsigned'(saved_data_m[c].freq)) : '0;
      WSavedFf: return saved_m[c] ? 32'(saved_data_m[c].ff_saved) : '0;
      WSavedEpoch: return saved_m[c] ? {8'd0, saved_data_m[c].epoch} : '0;
      WSavedDrift: return saved_m[c] ? {8'd0, saved_data_m[c].drift} : '0;
      WSavedTiming: return saved_m[c] ? 32'(saved_data_m[c].tim_saved) : '0;
      WSavedAntennas: return 32'(saved_antennas_m[c]);
      default: begin
        if (word >= WSavedTaps && word < WSavedTaps + 8)
          return saved_m[c] ? saved_data_m[c].taps[word-WSavedTaps] : '0;
        if (word >= WSavedFfTaps && word < WSavedFfTaps + BuildFilterTaps)
          return saved_m[c] ? saved_data_m[c].ff_taps[word-WSavedFfTaps] : '0;
        return '0;
      end
    endcase
  endfunction

  task automatic reg_check(int c, int word);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(ctx_addr(c, word), data, resp);
    if (word == WStatus) begin
      logic [31:0] status_expect;
      status_expect = {14'd0, reasons_m[c], 5'd0, in_burst[c], act_valid_m[c], frozen_m[c]};
      check(resp == Okay && (data & ~32'h8) == status_expect, $sformatf(
            "STATUS ctx %0d: %h, expected %h", c, data, status_expect));
    end else begin
      logic [31:0] word_expect;
      word_expect = expected_word(c, word);
      check(resp == Okay && data == word_expect, $sformatf(
            "read ctx %0d word %0d: %h resp %0d, expected %h", c, word, data, resp, word_expect));
    end
  endtask

  task automatic glb_check();
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(20'h0000C, data, resp);
    check(resp == Okay && data == 32'(glb_m), $sformatf("GLB_ERR %h, expected %h", data, glb_m));
    axi_read(20'h00010, data, resp);
    check(resp == Okay && data == 32'(irq_en_m), $sformatf(
          "GLB_IRQ_EN %h, expected %h", data, irq_en_m));
    axi_read(20'h00014, data, resp);
    check(resp == Okay && data == drop_count_m, $sformatf(
          "DROP_COUNT %0d, expected %0d", data, drop_count_m));
    check(irq == |(glb_m & irq_en_m), $sformatf(
          "irq %0d, GLB_ERR %h, enables %h", irq, glb_m, irq_en_m));
  endtask

  task automatic check_context(int c);
    int list[] = '{
        WCtrl,
        WStatus,
        WErr,
        WBursts,
        WSymbols,
        WDropped,
        WSaturation,
        WLastMetric,
        WLastFlags,
        WSavedPhase,
        WSavedFreq,
        WSavedTaps,
        WSavedTaps + 7,
        WSavedFf,
        WSavedEpoch,
        WSavedDrift,
        WSavedTiming,
        WSavedAntennas,
        WSavedFfTaps,
        WSavedFfTaps + BuildFilterTaps - 1,
        WSavedFfTaps + BuildFilterTaps
    };
    foreach (list[i]) reg_check(c, list[i]);
    for (int w = 0; w < Words; w++) begin
      if (is_pending(w)) reg_check(c, w);
    end
  endtask

  // Wait until STATUS shows no check running, bounded by the specification's 80 cycles
  task automatic wait_check(int c, int unsigned started);
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned polls;
    do begin
      axi_read(ctx_addr(c, WStatus), data, resp);
      polls++;
    end while (data[3] && polls < 200);
    check(!data[3], $sformatf("check of ctx %0d never finished", c));
    // Allow one poll of AXI latency on top of the 80 cycles
    check(cycle - started <= 80 + 3 * (2 * max_delay + 8), $sformatf(
          "check of ctx %0d took %0d cycles", c, cycle - started));
  endtask

  // Commit, wait for the check and update the model with the expected outcome
  task automatic commit(int c, output bit passed);
    fm_ctx_cfg_t r;
    logic [9:0] expect_reasons;
    int unsigned started;
    logic [31:0] data;
    logic [1:0] resp;
    r = decode(pending_record(c));
    started = cycle;
    reg_write(c, WCtrl, 32'(enable_m[c]) | 32'h4);
    // The large build scans 64 contexts, long enough to see the check running
    if (Contexts == 64) begin
      axi_read(ctx_addr(c, WStatus), data, resp);
      check(data[3], $sformatf("STATUS bit 3 clear right after the commit of ctx %0d", c));
    end
    wait_check(c, started);
    expect_reasons = record_reasons(r);
    if (!expect_reasons[6] && pool_conflict(
            c,
            int'(r.slot_base),
            int'(r.slot_base) + rows_of(
                r
            ),
            block_of(
                r
            ),
            rls_lo_of(
                r
            ),
            rls_hi_of(
                r)
        ))
      expect_reasons[6] = 1'b1;
    passed = expect_reasons == '0;
    if (passed) begin
      frozen_m[c] = 1;
      frz_lo_m[c] = int'(r.slot_base);
      frz_hi_m[c] = int'(r.slot_base) + rows_of(r);
      frz_block_m[c] = block_of(r);
      frz_rls_lo_m[c] = rls_lo_of(r);
      frz_rls_hi_m[c] = rls_hi_of(r);
    end else begin
      reasons_m[c] = expect_reasons;
      err_m[c][0] = 1'b1;
      glb_m[0] = 1'b1;
    end
    reg_check(c, WStatus);
    reg_check(c, WErr);
    @(negedge clk);
    check(frozen[c] == frozen_m[c], $sformatf("frozen port of ctx %0d is %0d", c, frozen[c]));
  endtask

  task automatic enable(int c, output bit passed);
    int unsigned started;
    bit conflict;
    started = cycle;
    reg_write(c, WCtrl, 32'h1);
    wait_check(c, started);
    conflict = 0;
    if (act_valid_m[c] && pool_conflict(
            c, act_lo_m[c], act_hi_m[c], act_block_m[c], act_rls_lo_m[c], act_rls_hi_m[c]
        ))
      conflict = 1;
    if (frozen_m[c] && pool_conflict(
            c, frz_lo_m[c], frz_hi_m[c], frz_block_m[c], frz_rls_lo_m[c], frz_rls_hi_m[c]
        ))
      conflict = 1;
    passed = !conflict;
    if (passed) begin
      enable_m[c] = 1;
    end else begin
      reasons_m[c] = 10'h040;
      err_m[c][0] = 1'b1;
      glb_m[0] = 1'b1;
    end
    reg_check(c, WCtrl);
    reg_check(c, WStatus);
    @(negedge clk);
    check(ctx_enable[c] == enable_m[c], $sformatf("ctx_enable of ctx %0d is %0d", c, ctx_enable[c]
          ));
  endtask

  task automatic disable_ctx(int c);
    reg_write(c, WCtrl, 32'h0);
    enable_m[c] = 0;
    @(negedge clk);
    check(!ctx_enable[c], $sformatf("ctx %0d still enabled", c));
  endtask

  // Take from the control side and compare every active copy with the model
  task automatic take(int c);
    int unsigned started;
    take_valid = 1'b1;
    take_ctx = CW'(c);
    started = cycle;
    @(negedge clk);
    take_valid = 1'b0;
    while (!take_done && cycle - started < 60) @(negedge clk);
    check(take_done && take_done_ctx == CW'(c) && cycle - started <= 40, $sformatf(
          "take of ctx %0d: done %0d ctx %0d after %0d cycles",
          c,
          take_done,
          take_done_ctx,
          cycle - started
          ));
    if (frozen_m[c]) begin
      model_take(c);
    end
    @(negedge clk);
    check_active(c);
  endtask

  task automatic check_active(int c);
    fm_ctx_cfg_t r;
    fm_init_t init_expect;
    bit use_saved;
    bit taps_saved;
    check(active_valid[c] == act_valid_m[c] && frozen[c] == frozen_m[c], $sformatf(
          "ctx %0d: active_valid %0d frozen %0d, expected %0d %0d",
          c,
          active_valid[c],
          frozen[c],
          act_valid_m[c],
          frozen_m[c]
          ));
    if (!act_valid_m[c]) return;
    r = decode(active_record(c));
    check(active_cfg[c] == r, $sformatf(
          "active_cfg of ctx %0d: %h, expected %h", c, active_cfg[c], r));

    // Known labels
    for (int i = 0; i < 80; i += $urandom_range(1, 9)) begin
      known_rd_en = 1'b1;
      known_rd_ctx = CW'(c);
      known_rd_index = 7'(i);
      @(negedge clk);
      known_rd_en = 1'b0;
      check(known_rd_label == act[c][WKnown+i/8][4*(i%8)+:4], $sformatf(
            "known %0d of ctx %0d: %h, expected %h",
            i,
            c,
            known_rd_label,
            act[c][WKnown+i/8][4*(i%8)+:4]
            ));
    end

    // Code table
    table_rd_en  = 1'b1;
    table_rd_ctx = CW'(c);
    @(negedge clk);
    table_rd_en = 1'b0;
    for (int i = 0; i < TableAll; i++) begin
      check(table_rd_data[i] == act[c][WSubset+i/8][4*(i%8)+:4], $sformatf(
            "table entry %0d of ctx %0d: %h", i, c, table_rd_data[i]));
    end

    // Initial state. Saved taps of the other antenna count are not used.
    use_saved  = r.from_saved && saved_m[c];
    taps_saved = use_saved && saved_antennas_m[c] == r.two_antennas;
    if (use_saved) begin
      init_expect = saved_data_m[c];
    end else begin
      init_expect.phase = act[c][WInitPhase][23:0];
      init_expect.freq = act[c][WInitFreq][23:0];
      init_expect.ff_saved = 1'b0;
    end
    if (!taps_saved) begin
      for (int i = 0; i < TapsAll; i++) init_expect.taps[i] = act[c][WInitTaps+i];
    end
    init_expect.taps_saved   = taps_saved;
    init_expect.two_antennas = 1'b0;
    // Epoch and drift: saved ones only when the saved state holds them
    if (!(r.from_saved && saved_m[c] && saved_data_m[c].tim_saved)) begin
      init_expect.epoch = act[c][WInitEpoch][23:0];
      init_expect.drift = act[c][WInitDrift][23:0];
      init_expect.tim_saved = 1'b0;
    end
    // Filter start: saved filter, FF_INIT_TAPS, or a unit tap at position 1 of each antenna
    if (!(taps_saved && saved_data_m[c].ff_saved)) begin
      for (int i = 0; i < FfTapsAll; i++) begin
        if (r.ff_init) init_expect.ff_taps[i] = (i < BuildFilterTaps) ? act[c][WFfInitTaps+i] : '0;
        else
          init_expect.ff_taps[i] = (i == 1 || (r.two_antennas && i == BuildFilterTaps / 2 + 1)) ?
              fm_tap_t'(32'h0000_4000) : '0;
      end
    end
    init_rd_en  = 1'b1;
    init_rd_ctx = CW'(c);
    @(negedge clk);
    init_rd_en = 1'b0;
    check(init_rd_data == init_expect, $sformatf(
          "init of ctx %0d: %h, expected %h", c, init_rd_data, init_expect));
  endtask

  // ---------------------------------------------------------------------------------------
  // Configurations

  // A legal uncoded configuration: 16-state QPSK DFSE (small: 4 states BPSK with K = 2)
  task automatic write_legal(int c, int slot_base);
    logic [31:0] trellis;
    int words[$];
    logic [31:0] values[$];
    if (Contexts == 64) trellis = 32'h0000_2242 | (32'd1 << 20);  // m 2, n 4, k 2, z 2, L 1
    else trellis = 32'h0000_1121 | (32'd1 << 20);  // m 1, n 2, k 1, z 1, L 1
    words = '{
        WTrellis,
        WEst,
        WMu,
        WPhase,
        WFf,
        WBurst,
        WOutput,
        WPool,
        WInitPhase,
        WInitFreq,
        WTiming,
        WTimingGain,
        WInitEpoch,
        WInitDrift
    };
    values = '{
        trellis,
        32'h0000_0031,  // LMS, bm_shift 3
        $urandom,
        $urandom,
        32'h0,
        32'h0020_0408 | 32'($urandom_range(0, 1) << 16),
        $urandom,
        32'(slot_base) | ($urandom & 32'hFF0000),
        $urandom,
        $urandom,
        32'h0,  // timing off, so every filter mode stays legal
        $urandom,
        $urandom,
        $urandom
    };
    for (int i = 0; i < 8; i++) words.push_back(WInitTaps + i);
    for (int i = 0; i < 10; i++) words.push_back(WKnown + i);
    for (int i = 0; i < 4; i++) words.push_back(WSubset + i);
    while (values.size() < words.size()) values.push_back($urandom);
    // One call site, because Verilator copies an inlined task at every call
    foreach (words[i]) reg_write(c, words[i], values[i]);
  endtask

  // Both legal configurations own four rows (S / G = 16 / 4 and 4 / 1)
  function automatic int legal_rows();
    return 4;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Control-side events

  task automatic burst_event(int c, fm_status_t s);
    burst_ev_valid = 1'b1;
    burst_ev_ctx = CW'(c);
    burst_ev_status = s;
    @(negedge clk);
    burst_ev_valid = 1'b0;
    bursts_m[c] = sat_add(bursts_m[c], 1);
    metric_m[c] = 32'(s.metric);
    flags_m[c] = {27'd0, s.saturated, s.aborted, s.odd, s.short_burst, s.lock};
    if (s.short_burst) err_m[c][2] = 1'b1;
    if (s.odd) err_m[c][3] = 1'b1;
    if (s.aborted) err_m[c][4] = 1'b1;
    if (s.saturated) err_m[c][5] = 1'b1;
    if (s.short_burst || s.odd) glb_m[2] = 1'b1;
    if (s.aborted) glb_m[3] = 1'b1;
    if (s.saturated) glb_m[4] = 1'b1;
  endtask

  task automatic drop_event(int c, bit disabled);
    drop_ev_valid = 1'b1;
    drop_ev_ctx = CW'(c);
    drop_ev_disabled = disabled;
    @(negedge clk);
    drop_ev_valid = 1'b0;
    dropped_m[c]  = sat_add(dropped_m[c], 1);
    err_m[c][6]   = 1'b1;
    if (disabled) begin
      drop_count_m = sat_add(drop_count_m, 1);
      glb_m[1] = 1'b1;
    end
  endtask

  task automatic sat_event(int c, int count);
    sat_valid = 1'b1;
    sat_ctx   = CtxW'(c);
    sat_count = (ColW + 1)'(count);
    @(negedge clk);
    sat_valid = 1'b0;
    saturation_m[c] = sat_add(saturation_m[c], 32'(count));
    if (count != 0) begin
      err_m[c][5] = 1'b1;
      glb_m[4] = 1'b1;
    end
  endtask

  // The RLS saturation port, alone or in the cycle of an LMS event
  task automatic rls_sat_event(int c, int count, int lms_ctx = -1, int lms_count = 0);
    rls_sat_valid = 1'b1;
    rls_sat_ctx   = CtxW'(c);
    rls_sat_count = (ColW + 1)'(count);
    if (lms_ctx >= 0) begin
      sat_valid = 1'b1;
      sat_ctx   = CtxW'(lms_ctx);
      sat_count = (ColW + 1)'(lms_count);
    end
    @(negedge clk);
    rls_sat_valid = 1'b0;
    sat_valid = 1'b0;
    saturation_m[c] = sat_add(saturation_m[c], 32'(count));
    if (count != 0) begin
      err_m[c][5] = 1'b1;
      glb_m[4] = 1'b1;
    end
    if (lms_ctx >= 0) begin
      saturation_m[lms_ctx] = sat_add(saturation_m[lms_ctx], 32'(lms_count));
      if (lms_count != 0) begin
        err_m[lms_ctx][5] = 1'b1;
        glb_m[4] = 1'b1;
      end
    end
  endtask

  // All three saturation ports in one cycle, a negative context leaves its port idle
  task automatic sat_ports(int lms_ctx, int lms_count, int rls_ctx, int rls_count, int tim_ctx,
                           int tim_count);
    int port_ctx  [3];
    int port_count[3];
    port_ctx = '{lms_ctx, rls_ctx, tim_ctx};
    port_count = '{lms_count, rls_count, tim_count};
    sat_valid = lms_ctx >= 0;
    sat_ctx = CtxW'(lms_ctx);
    sat_count = (ColW + 1)'(lms_count);
    rls_sat_valid = rls_ctx >= 0;
    rls_sat_ctx = CtxW'(rls_ctx);
    rls_sat_count = (ColW + 1)'(rls_count);
    tim_sat_valid = tim_ctx >= 0;
    tim_sat_ctx = CW'(tim_ctx);
    tim_sat_count = 4'(tim_count);
    @(negedge clk);
    sat_valid = 1'b0;
    rls_sat_valid = 1'b0;
    tim_sat_valid = 1'b0;
    for (int i = 0; i < 3; i++) begin
      if (port_ctx[i] < 0) continue;
      saturation_m[port_ctx[i]] = sat_add(saturation_m[port_ctx[i]], 32'(port_count[i]));
      if (port_count[i] != 0) begin
        err_m[port_ctx[i]][5] = 1'b1;
        glb_m[4] = 1'b1;
      end
    end
  endtask

  task automatic sym_event(int c);
    sym_ev_valid = 1'b1;
    sym_ev_ctx   = CW'(c);
    @(negedge clk);
    sym_ev_valid = 1'b0;
    symbols_m[c] = sat_add(symbols_m[c], 1);
  endtask

  function automatic fm_status_t random_status();
    fm_status_t s;
    s = '0;
    s.metric = MetW'($urandom);
    {s.lock, s.short_burst, s.odd, s.aborted, s.saturated} = 5'($urandom);
    s.phase = PhaseW'($urandom);
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests

  int ctx_list[$];

  task automatic pick_contexts();
    ctx_list.delete();
    ctx_list.push_back(0);
    ctx_list.push_back(Contexts - 1);
    ctx_list.push_back($urandom_range(1, Contexts - 2));
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    logic [ 1:0] resp;
    where = "reset values";
    axi_read(20'h00000, data, resp);
    check(resp == Okay && data == 32'h464D_4C01, $sformatf("ID %h", data));
    axi_read(20'h00004, data, resp);
    check(data == {8'(CFG.lanes), 8'(Contexts), 16'(CFG.states)}, $sformatf("BUILD0 %h", data));
    axi_read(20'h00008, data, resp);
    // Bit 25, the timing epoch, is set in both builds, and bit 26 only once two antennas are
    // contained
    check(
        data == (32'(BuildTaps) | 32'(BuildFilterTaps) << 4 | 32'(CFG.m_max) << 16
                   | 32'(BuildRls) << 24 | 32'd1 << 25 | 32'(AntennasOpen) << 26),
        $sformatf("BUILD1 %h", data));
    glb_check();
    foreach (ctx_list[i]) check_context(ctx_list[i]);
    @(negedge clk);
    check(ctx_enable == '0 && active_valid == '0 && frozen == '0 && ctx_reset == '0 && !irq,
          "control outputs not at reset values");
  endtask

  task automatic test_read_write();
    logic [31:0] data;
    logic [ 1:0] resp;
    where = "read write";
    foreach (ctx_list[i]) begin
      int c;
      c = ctx_list[i];
      for (int n = 0; n < 60; n++) begin
        int w;
        do w = $urandom_range(1, 255); while (!is_pending(w) && $urandom_range(0, 3) != 0);
        reg_write(c, w, $urandom, 4'($urandom_range(1, 15)));
      end
      check_context(c);
    end

    // Read-only and unused words ignore writes
    reg_write(ctx_list[0], WBursts, 32'hFFFF_FFFF);
    reg_write(ctx_list[0], WStatus, 32'hFFFF_FFFF);
    reg_write(ctx_list[0], WSavedPhase, 32'hFFFF_FFFF);
    reg_write(ctx_list[0], 255, 32'hFFFF_FFFF);
    reg_write(ctx_list[0], 3, 32'hFFFF_FFFF);
    check_context(ctx_list[0]);
    axi_write(20'h00000, 32'h1234_5678, 4'hF, resp);
    check(resp == Okay, "write to ID not OKAY");
    axi_read(20'h00000, data, resp);
    check(data == 32'h464D_4C01, "ID changed by a write");
    axi_read(20'h00FFC, data, resp);
    check(resp == Okay && data == '0, "unused global word not 0 with OKAY");
    axi_read(ctx_addr(1, 63), data, resp);
    check(resp == Okay && data == '0, "unused context word not 0 with OKAY");

    // Interrupt enables, bytewise
    axi_write(20'h00010, 32'hFFFF_FF2A, 4'h1, resp);
    irq_en_m = 6'h2A;
    axi_write(20'h00010, 32'hFFFF_FF3F, 4'h2, resp);
    glb_check();
  endtask

  task automatic test_slverr();
    logic [31:0] data;
    logic [ 1:0] resp;
    where = "slverr";
    // Contexts the build does not have and addresses above the last block
    for (int n = 0; n < 8; n++) begin
      logic [19:0] addr;
      addr = (n < 4) ?
          ctx_addr(Contexts + n * ((1024 - 4 - Contexts) / 4), $urandom_range(0, 255)) : 20'h01000 +
          20'(Contexts) * 20'h400 + 20'($urandom_range(0, 32'h000F_EFFF - Contexts * 1024));
      if (n == 7) addr = 20'hFFFFC;
      axi_write(addr, 32'h0000_0001, 4'hF, resp);
      check(resp == Slverr, $sformatf("write to %h: resp %0d", addr, resp));
      axi_read(addr, data, resp);
      check(resp == Slverr, $sformatf("read of %h: resp %0d", addr, resp));
    end
    // The last context still answers OKAY and nothing changed
    check_context(Contexts - 1);
    glb_check();
  endtask

  // Every build-check reason, each from a legal base with one field changed
  task automatic try_reason(int c, int word, logic [31:0] value, logic [31:0] keep_mask,
                            int reason);
    bit passed;
    logic [31:0] old;
    logic [9:0] expect_reasons;
    old = pend[c][word];
    reg_write(c, word, (old & keep_mask) | value);
    expect_reasons = record_reasons(decode(pending_record(c)));
    commit(c, passed);
    check(!passed && reasons_m[c][reason-8], $sformatf(
          "reason %0d not raised by word %0d = %h (STATUS reasons model %h)",
          reason,
          word,
          pend[c][word],
          expect_reasons
          ));
    if (passed) begin
      take(c);
    end
    reg_write(c, word, old);
  endtask

  task automatic test_reasons();
    int c;
    bit passed;
    where = "build check reasons";
    c = ctx_list[2];
    write_legal(c, 0);

    // Reason 8: trellis
    try_reason(c, WTrellis, 32'h0, ~32'h7, 8);  // log2 M 0
    try_reason(c, WTrellis, 32'(MLogMax + 1), ~32'h7, 8);  // M above the build
    try_reason(c, WTrellis, 32'(NMax + 1) << 4, ~32'hF0, 8);  // n above the build
    try_reason(c, WTrellis, 32'h0, ~32'h700, 8);  // k 0
    try_reason(c, WTrellis, 32'h0000_0500, ~32'h700, 8);  // k 5 above min(n, 4)
    try_reason(c, WTrellis, 32'h0000_3000, ~32'h7000, 8);  // Z above log2 M
    try_reason(c, WTrellis, 32'h0005_0000, ~32'hF_0000, 8);  // nu above n
    try_reason(c, WTrellis, 32'h0000_0000, ~32'h7000, 8);  // nu 0 and Z != k

    // Reason 9: taps
    if (BuildTaps < 8) try_reason(c, WTrellis, 32'(BuildTaps) << 20, ~32'h70_0000, 9);

    // Reason 10: estimator
    try_reason(c, WEst, 32'h3, ~32'h3, 10);
    if (BuildRls) begin
      logic [31:0] base;
      base = pend[c][WTrellis];
      reg_write(c, WTrellis, (base & ~32'h70_0000) | (32'd4 << 20));  // five taps
      try_reason(c, WEst, 32'h2, ~32'h3, 10);
      reg_write(c, WTrellis, (base & ~32'hF0) | (32'd7 << 4));  // 128 states
      try_reason(c, WEst, 32'h2, ~32'h3, 10);
      reg_write(c, WTrellis, base);
    end else begin
      try_reason(c, WEst, 32'h2, ~32'h3, 10);  // no RLS in the build
    end

    // Reason 11: front filter
    try_reason(c, WFf, 32'h3, ~32'h3, 11);
    try_reason(c, WFf, 32'(BuildFilterTaps + 1) << 4, ~32'h1F0, 11);
    try_reason(c, WFf, 32'h2 | (32'd1 << 4), ~32'h1F3, 11);  // a shared filter of one tap

    // Reason 12: burst fields
    try_reason(c, WBurst, 32'd65, ~32'h7F, 12);
    try_reason(c, WBurst, 32'd17 << 8, ~32'h1F00, 12);
    try_reason(c, WBurst, 32'd0, ~32'h7F_0000, 12);
    try_reason(c, WBurst, 32'd65 << 16, ~32'h7F_0000, 12);
    try_reason(c, WBurst, 32'd65 << 24, ~32'h7F00_0000, 12);

    // Reason 13: code table beyond the build (nu + k above log2 of the table)
    if (Contexts == 64) try_reason(c, WTrellis, 32'h0018_1181, 32'h0, 13);  // nu 8, k 1
    else try_reason(c, WTrellis, 32'h0014_3343, 32'h0, 13);  // nu 4, k 3

    // Reason 14: pool end
    try_reason(c, WPool, 32'(PoolRows - legal_rows() + 1), ~32'h1FF, 14);
    // Per-survivor filter on a block past the filter pool
    try_reason(c, WFf, 32'h1 | (32'd4 << 4) | (32'(FfBlocks) << 16), ~32'h3F_01F3, 14);

    // RLS forgetting factor outside 0xE000 .. 0xFFC0 and the end of the RLS pool, then both
    // limits on the last rows of the pool, which pass
    if (BuildRls) begin
      logic [31:0] pool;
      logic [31:0] est;
      pool = pend[c][WPool];
      est  = pend[c][WEst];
      try_reason(c, WEst, 32'hDFFF_0002, ~32'hFFFF_0003, 10);
      try_reason(c, WEst, 32'hFFC1_0002, ~32'hFFFF_0003, 10);
      reg_write(c, WPool, (pool & ~32'hFF_0000) | (32'(RlsPoolRows - legal_rows() + 1) << 16));
      try_reason(c, WEst, 32'hF000_0002, ~32'hFFFF_0003, 14);
      reg_write(c, WPool, (pool & ~32'hFF_0000) | (32'(RlsPoolRows - legal_rows()) << 16));
      foreach (RlsForgetLimits[i]) begin
        reg_write(c, WEst, (est & ~32'hFFFF_0003) | RlsForgetLimits[i]);
        commit(c, passed);
        check(passed, $sformatf("RLS with forgetting factor %h refused", RlsForgetLimits[i]));
        if (passed) take(c);
      end
      reg_write(c, WEst, est);
      reg_write(c, WPool, pool);
    end

    // Soft output is contained, so every window up to 64 passes
    foreach (SovaWindows[i]) begin
      logic [31:0] burst;
      burst = pend[c][WBurst];
      reg_write(c, WBurst, (burst & ~32'h7F00_0000) | (32'(SovaWindows[i]) << 24));
      commit(c, passed);
      check(passed, $sformatf("sova_win %0d refused", SovaWindows[i]));
      if (passed) take(c);
      reg_write(c, WBurst, burst);
    end

    // The longest tail passes in both builds
    begin
      logic [31:0] burst;
      burst = pend[c][WBurst];
      reg_write(c, WBurst, (burst & ~32'h1F00) | (32'd16 << 8));
      commit(c, passed);
      check(passed, "tail_len 16 refused");
      if (passed) take(c);
      reg_write(c, WBurst, burst);
    end

    // The legal base still passes and is taken
    commit(c, passed);
    check(passed, "legal configuration refused");
    take(c);
  endtask

  // Pool overlap against frozen, enabled and busy owners, and the enable re-check
  task automatic test_pool();
    int a;
    int b;
    int d;
    bit passed;
    where = "pool";
    a = 1;
    b = 2;
    d = 3;

    // Frozen owner
    write_legal(a, 40);
    commit(a, passed);
    check(passed, "context a refused");
    write_legal(b, 40 + legal_rows() - 1);
    commit(b, passed);
    check(!passed && reasons_m[b][6], "overlap with a frozen context not refused");
    reg_write(b, WPool, 32'(40 + legal_rows()));
    commit(b, passed);
    check(passed, "adjacent range refused");
    take(a);
    take(b);

    // Enabled owner
    enable(a, passed);
    check(passed, "enable of a refused");
    write_legal(d, 40 + legal_rows() / 2);
    commit(d, passed);
    check(!passed && reasons_m[d][6], "overlap with an enabled context not refused");
    disable_ctx(a);

    // Busy owner
    busy[a] = 1'b1;
    commit(d, passed);
    check(!passed && reasons_m[d][6], "overlap with a busy context not refused");
    busy[a] = 1'b0;

    // Two disabled contexts committed on the same rows, then both enabled
    commit(d, passed);
    check(passed, "overlap with an idle disabled context refused");
    take(d);
    enable(a, passed);
    check(passed, "first enable refused");
    enable(d, passed);
    check(!passed && !ctx_enable[d], "second context on the same rows enabled");
    disable_ctx(a);
    enable(d, passed);
    check(passed, "enable after the owner left refused");
    disable_ctx(d);
  endtask

  // Filter pool blocks: overlap at commit and at enable, and shared filters own no block
  task automatic test_ff_pool();
    int a;
    int b;
    int d;
    bit passed;
    logic [31:0] survivor_block2;
    logic [31:0] survivor_block3;
    where = "filter pool";
    a = 4;
    b = 5;
    d = 6;
    survivor_block2 = 32'h1 | (32'd4 << 4) | (32'd2 << 16);
    survivor_block3 = 32'h1 | (32'd4 << 4) | (32'd3 << 16);

    write_legal(a, 100);
    reg_write(a, WFf, survivor_block2);
    commit(a, passed);
    check(passed, "per-survivor filter on a free block refused");
    // The small build's slot pool has 128 rows
    write_legal(b, (Contexts == 64) ? 130 : 104);
    reg_write(b, WFf, survivor_block2);
    commit(b, passed);
    check(!passed && reasons_m[b][6], "filter block of a frozen context not refused");
    reg_write(b, WFf, 32'h2 | (32'd4 << 4) | (32'd2 << 16));
    commit(b, passed);
    check(passed, "shared filter refused for the base of a per-survivor block");
    take(b);
    reg_write(b, WFf, survivor_block3);
    commit(b, passed);
    check(passed, "per-survivor filter on the next block refused");
    take(a);
    take(b);

    // Two disabled contexts on one block, then both enabled
    write_legal(d, (Contexts == 64) ? 160 : 108);
    reg_write(d, WFf, survivor_block3);
    commit(d, passed);
    check(passed, "filter block of an idle disabled context refused");
    take(d);
    enable(b, passed);
    check(passed, "first enable on the block refused");
    enable(d, passed);
    check(!passed && !ctx_enable[d], "second context on the same filter block enabled");
    disable_ctx(b);
    enable(d, passed);
    check(passed, "enable after the block owner left refused");
    disable_ctx(d);
  endtask

  // Frozen copy: refused writes, take, and a write in the same cycle as a take
  task automatic test_freeze();
    int c;
    bit passed;
    logic [1:0] resp;
    where = "freeze and take";
    c = ctx_list[1];
    write_legal(c, 100);
    commit(c, passed);
    check(passed, "legal configuration refused");
    // Every pending group refuses writes while frozen
    reg_write(c, WMu, $urandom);
    reg_write(c, WInitTaps + 3, $urandom);
    reg_write(c, WKnown + 9, $urandom);
    reg_write(c, WSubset + 2, $urandom);
    reg_write(c, WCtrl, 32'h4);  // second commit ignored
    check_context(c);
    glb_check();
    take(c);

    // Pending writes after the take do not reach the active copy
    reg_write(c, WMu, $urandom);
    reg_write(c, WKnown, $urandom);
    check_active(c);
    check_context(c);

    // Take meeting a pending write: the write's response is formed in the take cycle
    for (int n = 0; n < 4; n++) begin
      commit(c, passed);
      fork
        reg_write(c, WPhase, $urandom);
        begin
          while (!u_dut.core_pending_write) @(negedge clk);
          take_valid = 1'b1;
          take_ctx   = CW'(c);
          @(negedge clk);
          take_valid = 1'b0;
        end
      join
      model_take(c);
      repeat (3) @(negedge clk);
      check_active(c);
      check_context(c);
    end

    // Takes swept around a write, from the specification's view: accepted writes never reach
    // the active copy, refused ones leave the pending copy unchanged
    for (int offset = 0; offset < 12; offset++) begin
      logic [31:0] value;
      logic [31:0] old;
      commit(c, passed);
      old   = pend[c][WOutput];
      value = $urandom & 32'hFFF;
      fork
        begin
          axi_write(ctx_addr(c, WOutput), value, 4'hF, resp);
        end
        begin
          repeat (offset) @(negedge clk);
          take_valid = 1'b1;
          take_ctx   = CW'(c);
          @(negedge clk);
          take_valid = 1'b0;
        end
      join
      repeat (3) @(negedge clk);
      model_take(c);
      check(active_cfg[c].lock_thr == old[11:0], $sformatf(
            "offset %0d: active lock_thr %h, frozen value %h",
            offset,
            active_cfg[c].lock_thr,
            old[11:0]
            ));
      if (resp == Okay) begin
        pend[c][WOutput] = value;
      end else begin
        check(resp == Slverr, "write neither OKAY nor SLVERR");
        err_m[c][1] = 1'b1;
        glb_m[5] = 1'b1;
      end
      reg_check(c, WOutput);
    end

    // A take of another context never refuses a write
    for (int offset = 0; offset < 12; offset++) begin
      int other;
      other = (c + 1 + offset % (Contexts - 1)) % Contexts;
      if (frozen_m[other]) continue;
      fork
        reg_write(c, WOutput, $urandom & 32'hFFF);
        begin
          repeat (offset) @(negedge clk);
          repeat (4) begin
            take_valid = 1'b1;
            take_ctx   = CW'(other);
            @(negedge clk);
          end
          take_valid = 1'b0;
        end
      join
      repeat (3) @(negedge clk);
      reg_check(c, WOutput);
    end
    reg_check(c, WErr);
    glb_check();
  endtask

  // Counters, flags, W1C and interrupt
  task automatic test_events();
    int c;
    logic [1:0] resp;
    where = "events";
    c = ctx_list[2];
    axi_write(20'h00010, 32'h3F, 4'hF, resp);
    irq_en_m = 6'h3F;
    for (int n = 0; n < 40; n++) begin
      int e;
      int k;
      e = $urandom_range(0, 7);
      k = ctx_list[$urandom_range(0, 2)];
      case (e)
        0: burst_event(k, random_status());
        1: drop_event(k, 1'($urandom));
        2: sat_event(k, $urandom_range(0, 8));
        3: rls_sat_event(k, $urandom_range(0, 4));
        4:
        rls_sat_event(k, $urandom_range(1, 4), ctx_list[$urandom_range(0, 2)], $urandom_range(0, 8
                      ));
        5: sat_ports(-1, 0, -1, 0, k, $urandom_range(0, 8));
        6:
        sat_ports(ctx_list[$urandom_range(0, 2)], $urandom_range(0, 8), ctx_list[$urandom_range(0, 2
                  )], $urandom_range(0, 4), k, $urandom_range(0, 8));
        default: sym_event(k);
      endcase
    end
    @(negedge clk);
    glb_check();
    foreach (ctx_list[i]) check_context(ctx_list[i]);

    // Clear with W1C, bytewise and partial
    reg_write(c, WErr, 32'h55, 4'h1);
    reg_write(c, WErr, 32'hFF, 4'h2);
    axi_write(20'h0000C, 32'h15, 4'hF, resp);
    glb_m = glb_m & ~6'h15;
    glb_check();
    reg_check(c, WErr);

    // Hardware event in the very cycle of the clear: the event wins. The last round uses the
    // timing saturation port.
    for (int n = 0; n < 3; n++) begin
      sat_event(c, 1);
      fork
        reg_write(c, WErr, 32'h7F);
        begin
          while (!u_dut.err_write) @(negedge clk);
          sat_valid = n < 2;
          sat_ctx = CtxW'(c);
          sat_count = 1;
          tim_sat_valid = n == 2;
          tim_sat_ctx = CW'(c);
          tim_sat_count = 1;
          @(negedge clk);
          sat_valid = 1'b0;
          tim_sat_valid = 1'b0;
        end
      join
      saturation_m[c] = sat_add(saturation_m[c], 1);
      err_m[c][5] = 1'b1;
      glb_m[4] = 1'b1;
      reg_check(c, WErr);
      axi_write(20'h0000C, 32'h3F, 4'hF, resp);
      glb_m = '0;
      glb_check();
      fork
        axi_write(20'h0000C, 32'h3F, 4'hF, resp);
        begin
          while (!u_dut.glb_err_write) @(negedge clk);
          drop_ev_valid = 1'b1;
          drop_ev_ctx = CW'(c);
          drop_ev_disabled = 1'b1;
          @(negedge clk);
          drop_ev_valid = 1'b0;
        end
      join
      dropped_m[c] = sat_add(dropped_m[c], 1);
      drop_count_m = sat_add(drop_count_m, 1);
      err_m[c][6] = 1'b1;
      glb_m = 6'h02;
      glb_check();
    end

    // Saturating counters, preset close to the top
    u_dut.u_stats.bursts_q[c] = 32'hFFFF_FFFE;
    u_dut.u_stats.saturation_q[c] = 32'hFFFF_FFFA;
    bursts_m[c] = 32'hFFFF_FFFE;
    saturation_m[c] = 32'hFFFF_FFFA;
    for (int n = 0; n < 3; n++) begin
      burst_event(c, random_status());
      sat_event(c, 4);
    end
    @(negedge clk);
    reg_check(c, WBursts);
    reg_check(c, WSaturation);

    // Interrupt follows enables
    axi_write(20'h00010, 32'h0, 4'hF, resp);
    irq_en_m = '0;
    repeat (2) @(negedge clk);
    glb_check();
    axi_write(20'h00010, 32'h3F, 4'hF, resp);
    irq_en_m = 6'h3F;
    repeat (2) @(negedge clk);
    glb_check();
    axi_write(20'h0000C, 32'h3F, 4'hF, resp);
    glb_m = '0;
    repeat (2) @(negedge clk);
    glb_check();

    // Short alone and odd alone each set GLB_ERR bit 2
    for (int n = 0; n < 2; n++) begin
      fm_status_t s;
      s = '0;
      s.metric = MetW'($urandom);
      s.short_burst = n == 0;
      s.odd = n == 1;
      burst_event(c, s);
      @(negedge clk);
      check(glb_m == 6'h04, "burst flag missing from the model");
      glb_check();
      reg_check(c, WErr);
      reg_check(c, WLastFlags);
      axi_write(20'h0000C, 32'h04, 4'hF, resp);
      glb_m = '0;
      repeat (2) @(negedge clk);
      glb_check();
    end

    // CTRL.reset pulses for one cycle
    fork
      reg_write(c, WCtrl, 32'h2);
      begin
        int pulses;
        int width;
        pulses = 0;
        width  = 0;
        for (int i = 0; i < 40; i++) begin
          @(negedge clk);
          if (ctx_reset[c]) width++;
          if (ctx_reset != '0 && ctx_reset != (Contexts)'(1) << c) pulses += 100;
        end
        check(width == 1 && pulses == 0, $sformatf("ctx_reset pulse width %0d", width));
      end
    join
  endtask

  // Saved state and its use at INIT
  task automatic test_saved();
    int c;
    bit passed;
    fm_init_t s;
    where = "saved state";
    c = ctx_list[0];
    for (int i = 0; i < TapsAll; i++) s.taps[i] = $urandom;
    s.phase = PhaseW'($urandom);
    s.freq  = FreqW'($urandom);
    for (int i = 0; i < FfTapsAll; i++) s.ff_taps[i] = (i < BuildFilterTaps) ? $urandom : '0;
    s.ff_saved = 1'($urandom);
    s.epoch = EpochW'($urandom);
    s.drift = EpochW'($urandom);
    s.tim_saved = 1'($urandom);
    s.taps_saved = 1'($urandom);
    s.two_antennas = 1'b0;
    saved_wr_en = 1'b1;
    saved_wr_ctx = CW'(c);
    saved_wr_data = s;
    @(negedge clk);
    saved_wr_en = 1'b0;
    saved_m[c] = 1;
    saved_data_m[c] = s;
    saved_antennas_m[c] = s.two_antennas;
    check_context(c);
    write_legal(c, 60);
    reg_write(c, WEst, 32'h0000_0231);  // from_saved
    commit(c, passed);
    check(passed, "from_saved configuration refused");
    take(c);
    reg_write(c, WEst, 32'h0000_0031);
    commit(c, passed);
    take(c);
  endtask

  // Timing registers: access, refusal while frozen, reason 16, take, start epoch and drift
  task automatic test_timing();
    int c;
    bit passed;
    logic [31:0] data;
    logic [1:0] resp;
    fm_init_t s;
    int timing_words[4] = '{WTiming, WTimingGain, WInitEpoch, WInitDrift};
    where = "timing";
    c = ctx_list[1];

    // Whole and partial writes
    for (int n = 0; n < 16; n++) begin
      reg_write(c, timing_words[n%4], $urandom, (n < 4) ? 4'hF : 4'($urandom_range(1, 14)));
      reg_check(c, timing_words[n%4]);
    end

    // Reason 16 alone, with a per-survivor and with a shared filter
    write_legal(c, 100);
    reg_write(c, WTiming, 32'h1);
    for (int mode = 1; mode <= 2; mode++) begin
      reg_write(c, WFf, 32'(mode) | (32'd4 << 4));
      commit(c, passed);
      check(!passed, $sformatf("timing with filter mode %0d not refused", mode));
      axi_read(ctx_addr(c, WStatus), data, resp);
      check(data[31:8] == 24'h0001_00, $sformatf(
            "STATUS %h after timing with filter mode %0d, expected reasons 0x100", data, mode));
    end

    // Timing with the filter bypassed passes, and the frozen copy refuses every timing word
    reg_write(c, WFf, 32'h0);
    commit(c, passed);
    check(passed, "timing with the filter bypassed refused");
    for (int n = 0; n < 4; n++) reg_write(c, timing_words[n], $urandom);
    check_context(c);
    glb_check();
    take(c);
    check(
        active_cfg[c].tim_on && active_cfg[c].tim_g1 == pend[c][WTimingGain][15:0]
            && active_cfg[c].tim_g2 == pend[c][WTimingGain][31:16],
        "timing fields not taken");

    // Start values: no saved state, a saved state without and with an epoch, and a saved
    // epoch that from_saved does not ask for
    for (int variant = 0; variant < 4; variant++) begin
      bit use_epoch;
      if (variant == 1 || variant == 2) begin
        for (int i = 0; i < TapsAll; i++) s.taps[i] = $urandom;
        s.phase = PhaseW'($urandom);
        s.freq = FreqW'($urandom);
        s.ff_taps = '0;
        s.ff_saved = 1'b0;
        s.epoch = EpochW'($urandom) | EpochW'(1) << (EpochW - 1);
        s.drift = EpochW'($urandom);
        s.tim_saved = variant == 2;
        s.taps_saved = 1'b0;
        s.two_antennas = 1'b0;
        saved_wr_en = 1'b1;
        saved_wr_ctx = CW'(c);
        saved_wr_data = s;
        @(negedge clk);
        saved_wr_en = 1'b0;
        saved_m[c] = 1;
        saved_data_m[c] = s;
        saved_antennas_m[c] = s.two_antennas;
      end
      reg_write(c, WEst, (variant == 3) ? 32'h0000_0031 : 32'h0000_0231);
      reg_write(c, WInitEpoch, $urandom);
      reg_write(c, WInitDrift, $urandom);
      commit(c, passed);
      check(passed, $sformatf("start value case %0d refused", variant));
      take(c);
      check_context(c);
      use_epoch   = variant == 2;
      init_rd_en  = 1'b1;
      init_rd_ctx = CW'(c);
      @(negedge clk);
      init_rd_en = 1'b0;
      check(
          init_rd_data.tim_saved == use_epoch
            && init_rd_data.epoch == (use_epoch ? s.epoch : pend[c][WInitEpoch][23:0])
            && init_rd_data.drift == (use_epoch ? s.drift : pend[c][WInitDrift][23:0])
            && init_rd_data.phase == ((variant == 1 || variant == 2) ? s.phase
                                                                     : pend[c][WInitPhase][23:0]),
          $sformatf(
          "start case %0d: epoch %h drift %h saved %0d",
          variant,
          init_rd_data.epoch,
          init_rd_data.drift,
          init_rd_data.tim_saved
          ));
    end
  endtask

  // A context moves its slot or RLS range while it runs, and another context then commits
  // or enables on the rows it left. The mover owns both ranges until its take.
  task automatic pool_union_case(bit rls);
    int x;
    int y;
    int old_slot;
    int new_slot;
    int free_slot;
    int old_rls;
    int new_rls;
    int free_rls;
    bit passed;
    logic [31:0] est;
    x = 1;
    y = 2;
    old_slot = (Contexts == 64) ? 200 : 60;
    new_slot = old_slot + 8;
    free_slot = old_slot + 16;
    old_rls = 20;
    new_rls = 40;
    free_rls = 60;
    est = rls ? 32'hF000_0032 : 32'h0000_0031;

    // Commit then enable: x runs on the old rows and commits the new ones
    write_legal(x, old_slot);
    reg_write(x, WEst, est);
    reg_write(x, WPool, 32'(old_slot) | 32'(old_rls) << 16);
    commit(x, passed);
    check(passed, "mover refused on free rows");
    take(x);
    enable(x, passed);
    check(passed, "enable of the mover refused");
    busy[x] = 1'b1;
    reg_write(x, WPool, 32'(new_slot) | 32'(new_rls) << 16);
    commit(x, passed);
    check(passed, "move to free rows refused");

    write_legal(y, rls ? free_slot : old_slot);
    reg_write(y, WEst, est);
    reg_write(y, WPool, 32'(rls ? free_slot : old_slot) | 32'(rls ? old_rls : free_rls) << 16);
    commit(y, passed);
    check(!passed && reasons_m[y][6], $sformatf(
          "commit on the rows left by a running context passed (RLS %0d)", rls));
    reg_write(y, WPool, 32'(rls ? free_slot : new_slot) | 32'(rls ? new_rls : free_rls) << 16);
    commit(y, passed);
    check(!passed && reasons_m[y][6], $sformatf(
          "commit on the frozen rows of a running context passed (RLS %0d)", rls));

    // Still refused once the mover is disabled, while its work is in flight
    disable_ctx(x);
    reg_write(y, WPool, 32'(rls ? free_slot : old_slot) | 32'(rls ? old_rls : free_rls) << 16);
    commit(y, passed);
    check(!passed && reasons_m[y][6], $sformatf(
          "commit on the rows of a busy disabled context passed (RLS %0d)", rls));
    busy[x] = 1'b0;
    take(x);

    // Enable: y holds the old rows while x is idle, then x runs and moves
    reg_write(x, WPool, 32'(old_slot) | 32'(old_rls) << 16);
    commit(x, passed);
    check(passed, "mover refused on its old rows");
    take(x);
    commit(y, passed);
    check(passed, "commit beside an idle context refused");
    take(y);
    enable(x, passed);
    check(passed, "enable beside an idle context refused");
    busy[x] = 1'b1;
    reg_write(x, WPool, 32'(new_slot) | 32'(new_rls) << 16);
    commit(x, passed);
    check(passed, "move to free rows refused");
    enable(y, passed);
    check(!passed && !ctx_enable[y], $sformatf(
          "enable on the rows left by a running context passed (RLS %0d)", rls));

    // After the take the old rows are free
    take(x);
    enable(y, passed);
    check(passed, $sformatf("enable on rows released by the take refused (RLS %0d)", rls));
    disable_ctx(y);
    disable_ctx(x);
    busy[x] = 1'b0;
  endtask

  task automatic test_pool_union();
    where = "pool union";
    pool_union_case(1'b0);
    if (BuildRls) pool_union_case(1'b1);
  endtask

  // Back-to-back AXI4-Lite traffic: valid held high on every request channel, the response
  // readies held low for a while to fill the response queues, every response in order
  int unsigned runs[5];
  logic [4:0] handshakes_q = '0;

  always @(posedge clk) begin
    logic [4:0] handshakes;
    handshakes = {
      rvalid && rready, arvalid && arready, bvalid && bready, wvalid && wready, awvalid && awready
    };
    if (!rst_n) handshakes = '0;
    for (int i = 0; i < 5; i++) begin
      if (handshakes[i] && handshakes_q[i]) runs[i]++;
    end
    handshakes_q <= handshakes;
  end

  task automatic axil_run(logic [19:0] write_addr[$], logic [31:0] write_data[$],
                          logic [19:0] read_addr[$], int unsigned hold,
                          output logic [1:0] write_resp[$], output logic [31:0] read_data[$],
                          output logic [1:0] read_resp[$]);
    write_resp.delete();
    read_data.delete();
    read_resp.delete();
    fork
      begin
        foreach (write_addr[i]) begin
          awvalid = 1'b1;
          awaddr  = write_addr[i];
          while (!awready) @(negedge clk);
          @(negedge clk);
        end
        awvalid = 1'b0;
      end
      begin
        foreach (write_data[i]) begin
          wvalid = 1'b1;
          wdata  = write_data[i];
          wstrb  = 4'hF;
          while (!wready) @(negedge clk);
          @(negedge clk);
        end
        wvalid = 1'b0;
      end
      begin
        foreach (read_addr[i]) begin
          arvalid = 1'b1;
          araddr  = read_addr[i];
          while (!arready) @(negedge clk);
          @(negedge clk);
        end
        arvalid = 1'b0;
      end
      begin
        bready = 1'b0;
        repeat (hold) @(negedge clk);
        bready = 1'b1;
        while (write_resp.size() < write_addr.size()) begin
          if (bvalid) write_resp.push_back(bresp);
          @(negedge clk);
        end
        bready = 1'b0;
      end
      begin
        rready = 1'b0;
        repeat (hold) @(negedge clk);
        rready = 1'b1;
        while (read_resp.size() < read_addr.size()) begin
          if (rvalid) begin
            read_data.push_back(rdata);
            read_resp.push_back(rresp);
          end
          @(negedge clk);
        end
        rready = 1'b0;
      end
    join
  endtask

  task automatic test_back_to_back();
    int c;
    int words[$];
    logic [19:0] write_addr[$];
    logic [31:0] write_data[$];
    logic [19:0] read_addr[$];
    logic [1:0] write_resp[$];
    logic [31:0] read_data[$];
    logic [1:0] read_resp[$];
    logic [19:0] bad_addr;
    int unsigned runs_before[5];
    string names[5] = '{"AW", "W", "B", "AR", "R"};
    where = "back to back";
    c = -1;
    foreach (ctx_list[i]) if (!frozen_m[ctx_list[i]]) c = ctx_list[i];
    check(c >= 0, "no context without a frozen copy");
    if (c < 0) return;
    for (int w = 0; w < Words; w++) if (is_pending(w)) words.push_back(w);
    bad_addr = ctx_addr(Contexts, 4);
    runs_before = runs;

    for (int round = 0; round < 8; round++) begin
      int unsigned hold;
      int bad_write;
      int bad_read;
      int chosen[$];
      hold = (round % 2 == 0) ? 0 : $urandom_range(8, 20);
      bad_write = $urandom_range(0, 9);
      bad_read = $urandom_range(0, 9);
      write_addr.delete();
      write_data.delete();
      read_addr.delete();
      chosen.delete();

      // Writes alone, reads alone, then both directions at once on disjoint words
      if (round < 6 && round % 4 < 2) begin
        for (int n = 0; n < 8; n++) begin
          chosen.push_back(words[$urandom_range(0, words.size()-1)]);
          write_addr.push_back(n == bad_write ? bad_addr : ctx_addr(c, chosen[n]));
          write_data.push_back($urandom);
        end
        axil_run(write_addr, write_data, read_addr, hold, write_resp, read_data, read_resp);
      end else if (round < 6) begin
        for (int n = 0; n < 8; n++) begin
          chosen.push_back(words[$urandom_range(0, words.size()-1)]);
          read_addr.push_back(n == bad_read ? bad_addr : ctx_addr(c, chosen[n]));
        end
        axil_run(write_addr, write_data, read_addr, hold, write_resp, read_data, read_resp);
      end else begin
        for (int n = 0; n < 8; n++) begin
          chosen.push_back(words[$urandom_range(0, words.size()/2-1)]);
          write_addr.push_back(ctx_addr(c, chosen[n]));
          write_data.push_back($urandom);
        end
        for (int n = 0; n < 8; n++) begin
          chosen.push_back(words[$urandom_range(words.size()/2, words.size()-1)]);
          read_addr.push_back(ctx_addr(c, chosen[8+n]));
        end
        bad_write = -1;
        bad_read  = -1;
        axil_run(write_addr, write_data, read_addr, hold, write_resp, read_data, read_resp);
      end

      // Model, in order
      foreach (read_addr[n]) begin
        if (n == bad_read) begin
          check(read_resp[n] == Slverr, $sformatf(
                "round %0d read %0d: resp %0d, expected SLVERR", round, n, read_resp[n]));
        end else begin
          int w;
          w = chosen[write_addr.size()+n];
          check(read_resp[n] == Okay && read_data[n] == expected_word(c, w), $sformatf(
                "round %0d read %0d of word %0d: %h resp %0d, expected %h",
                round,
                n,
                w,
                read_data[n],
                read_resp[n],
                expected_word(
                    c, w
                )
                ));
        end
      end
      foreach (write_addr[n]) begin
        if (n == bad_write) begin
          check(write_resp[n] == Slverr, $sformatf(
                "round %0d write %0d: resp %0d, expected SLVERR", round, n, write_resp[n]));
        end else begin
          int w;
          w = chosen[n];
          check(write_resp[n] == Okay, $sformatf(
                "round %0d write %0d: resp %0d, expected OKAY", round, n, write_resp[n]));
          pend[c][w] = write_data[n] & pending_mask(w);
        end
      end
    end
    for (int i = 0; i < 5; i++) begin
      check(runs[i] > runs_before[i], $sformatf("no %s transfers in consecutive cycles", names[i]));
    end
    check_context(c);
    glb_check();
  endtask

  // Saved state as a FINAL writes it, with the antenna count of its burst
  task automatic write_saved(int c, bit two);
    fm_init_t s;
    for (int i = 0; i < TapsAll; i++) s.taps[i] = $urandom;
    s.phase = PhaseW'($urandom);
    s.freq  = FreqW'($urandom);
    for (int i = 0; i < FfTapsAll; i++) s.ff_taps[i] = (i < BuildFilterTaps) ? $urandom : '0;
    s.ff_saved = 1'b1;
    s.epoch = EpochW'($urandom);
    s.drift = EpochW'($urandom);
    s.tim_saved = 1'b1;
    s.taps_saved = 1'($urandom);
    s.two_antennas = two;
    saved_wr_en = 1'b1;
    saved_wr_ctx = CW'(c);
    saved_wr_data = s;
    @(negedge clk);
    saved_wr_en = 1'b0;
    saved_m[c] = 1;
    saved_data_m[c] = s;
    saved_antennas_m[c] = two;
  endtask

  // SAVED_ANTENNAS against a fixed value, apart from the model
  task automatic saved_antennas_check(int c, bit two, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(ctx_addr(c, WSavedAntennas), data, resp);
    check(resp == Okay && data == 32'(two), $sformatf(
          "SAVED_ANTENNAS of ctx %0d %s: %h, expected %0d", c, what, data, two));
  endtask

  // One commit of an antenna case: reason 15 follows the gate, reason 17 the per-antenna limits
  task automatic try_antennas(int c, logic [31:0] trellis, logic [31:0] est, logic [31:0] ff,
                              logic [31:0] timing, bit expect_limit, string what);
    bit passed;
    bit two;
    reg_write(c, WTrellis, trellis);
    reg_write(c, WEst, est);
    reg_write(c, WFf, ff);
    reg_write(c, WTiming, timing);
    two = est[10];
    commit(c, passed);
    if (passed) begin
      check(!expect_limit && (!two || AntennasOpen), $sformatf("%s: commit passed", what));
      take(c);
    end else begin
      // commit() has compared STATUS with the model, so the model's reasons are the DUT's
      check(reasons_m[c][9] == expect_limit && reasons_m[c][7] == (two && !AntennasOpen), $sformatf(
            "%s: reasons %h, expected reason 17 %0d and reason 15 %0d",
            what,
            reasons_m[c],
            expect_limit,
            two && !AntennasOpen
            ));
    end
  endtask

  task automatic test_antennas();
    int c;
    int d;
    bit passed;
    logic [31:0] trellis;
    logic [31:0] est;
    logic [31:0] ff_last_block;
    where = "two antennas";
    c = ctx_list[2];
    write_legal(c, 0);
    trellis = pend[c][WTrellis] & ~32'h70_0000;
    est = pend[c][WEst];
    ff_last_block = 32'(FfBlocks - 1) << 16;

    // Channel taps per antenna, at and above the limit, and the same length with one antenna
    try_antennas(c, trellis | 32'(AntennaTaps - 1) << 20, est | 32'h400, 32'h0, 32'h0, 0,
                 "two antennas at the tap limit");
    try_antennas(c, trellis | 32'(AntennaTaps) << 20, est | 32'h400, 32'h0, 32'h0, 1,
                 "two antennas above the tap limit");
    try_antennas(c, trellis | 32'(AntennaTaps) << 20, est, 32'h0, 32'h0, 0,
                 "one antenna above the two-antenna tap limit");

    // Filter taps per antenna in modes 1 and 2, and ignored in bypass
    for (int mode = 1; mode <= 2; mode++) begin
      try_antennas(c, trellis | 32'd1 << 20, est | 32'h400,
                   32'(mode) | 32'(AntennaFilterTaps) << 4 | ff_last_block, 32'h0, 0, $sformatf(
                   "two antennas at the filter limit in mode %0d", mode));
      try_antennas(c, trellis | 32'd1 << 20, est | 32'h400,
                   32'(mode) | 32'(AntennaFilterTaps + 1) << 4 | ff_last_block, 32'h0, 1, $sformatf(
                   "two antennas above the filter limit in mode %0d", mode));
      try_antennas(c, trellis | 32'd1 << 20, est,
                   32'(mode) | 32'(AntennaFilterTaps + 1) << 4 | ff_last_block, 32'h0, 0, $sformatf(
                   "one antenna above the two-antenna filter limit in mode %0d", mode));
    end
    try_antennas(c, trellis | 32'd1 << 20, est | 32'h400, 32'(AntennaFilterTaps + 1) << 4, 32'h0, 0,
                 "two antennas with a long filter in bypass");

    // The timing epoch and RLS add nothing to reason 17
    try_antennas(c, trellis | 32'd1 << 20, est | 32'h400, 32'h0, 32'h1, 0,
                 "two antennas with the timing epoch");
    if (BuildRls) begin
      try_antennas(c, trellis | 32'd3 << 20, (est & ~32'hFFFF_0003) | 32'hF000_0402, 32'h0, 32'h0,
                   0, "two antennas with RLS on four taps");
    end

    // Reason 15 alone with every length legal, read back through STATUS
    if (!AntennasOpen) begin
      logic [31:0] data;
      logic [ 1:0] resp;
      try_antennas(c, trellis | 32'd1 << 20, est | 32'h400, 32'h0, 32'h0, 0,
                   "two antennas while the feature is not contained");
      axi_read(ctx_addr(c, WStatus), data, resp);
      check(data[31:8] == 24'h0000_80, $sformatf(
            "STATUS %h with two antennas refused, expected reasons 0x080", data));
    end
    reg_write(c, WTrellis, pend[c][WTrellis] & ~32'h70_0000 | 32'd1 << 20);
    reg_write(c, WEst, est);
    reg_write(c, WFf, 32'h0);
    reg_write(c, WTiming, 32'h0);

    // SAVED_ANTENNAS follows each saved write, and a context reset keeps it with the saved
    // state. INIT of a one-antenna context with from_saved takes the saved taps only while
    // the count matches, and θ and ω in either case.
    d = ctx_list[1];
    write_legal(d, 100);
    reg_write(d, WEst, 32'h0000_0231);  // LMS, from_saved
    reg_write(d, WFf, 32'h0100_0042);  // shared filter of four taps from FF_INIT_TAPS
    write_saved(d, 1'b1);
    check_context(d);
    write_saved(d, 1'b0);
    check_context(d);
    write_saved(d, 1'b1);
    commit(d, passed);
    check(passed, "one-antenna from_saved configuration refused");
    take(d);
    check(init_rd_data.taps_saved == 1'b0, "taps of a two-antenna saved state taken");
    reg_write(d, WCtrl, 32'(enable_m[d]) | 32'h2);
    saved_antennas_check(d, 1'b1, "after a two-antenna saved write and a context reset");
    check_context(d);
    commit(d, passed);
    take(d);
    check(init_rd_data.taps_saved == 1'b0,
          "taps of a two-antenna saved state taken by one antenna after a context reset");
    write_saved(d, 1'b0);
    reg_write(d, WCtrl, 32'(enable_m[d]) | 32'h2);
    saved_antennas_check(d, 1'b0, "after a one-antenna saved write and a context reset");
    commit(d, passed);
    take(d);
    check(init_rd_data.taps_saved == 1'b1,
          "one-antenna saved taps not taken after a context reset");

    // With the feature contained, the same choice for a two-antenna context
    if (AntennasOpen) begin
      reg_write(d, WEst, 32'h0000_0631);
      write_saved(d, 1'b1);
      commit(d, passed);
      check(passed, "two-antenna from_saved configuration refused");
      take(d);
      check(init_rd_data.taps_saved == 1'b1, "taps of a two-antenna saved state not taken");
      write_saved(d, 1'b0);
      commit(d, passed);
      take(d);
      check(init_rd_data.taps_saved == 1'b0, "taps of a one-antenna saved state taken");
      reg_write(d, WCtrl, 32'(enable_m[d]) | 32'h2);
      write_saved(d, 1'b1);
      reg_write(d, WCtrl, 32'(enable_m[d]) | 32'h2);
      saved_antennas_check(d, 1'b1, "after two context resets around a two-antenna saved write");
      commit(d, passed);
      take(d);
      check(init_rd_data.taps_saved == 1'b1,
            "taps of a two-antenna saved state not taken after a context reset");
      reg_write(d, WEst, 32'h0000_0231);
    end

    // Left with a two-antenna saved state, which the block reset must clear
    write_saved(d, 1'b1);
    check_context(d);
  endtask

  // Reset in mid-traffic, then accesses offered in the first cycle after reset
  task automatic test_reset_traffic();
    logic [31:0] data;
    logic [ 1:0] resp;
    where = "reset in traffic";
    fork
      begin
        for (int n = 0; n < 200; n++) begin
          reg_write(ctx_list[$urandom_range(0, 2)], WMu, $urandom);
        end
      end
      begin
        for (int n = 0; n < 200; n++) begin
          axi_read(ctx_addr(ctx_list[$urandom_range(0, 2)], WMu), data, resp);
        end
      end
      begin
        repeat (150) @(negedge clk);
        #2 rst_n = 1'b0;
      end
    join_any
    disable fork;
    wait_master_idle();
    @(negedge clk);
    check(
        !awready && !wready && !arready && !bvalid && !rvalid && !irq && ctx_enable == '0
          && frozen == '0 && active_valid == '0,
        "outputs not idle in reset");
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();

    // Offer a write and a read in the first cycle after reset
    awvalid = 1'b1;
    awaddr  = ctx_addr(ctx_list[1], WPhase);
    wvalid  = 1'b1;
    wdata   = 32'hCAFE_F00D;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = ctx_addr(ctx_list[1], WMu);
    rst_n   = 1'b1;
    check(!awready && !wready && !arready, "ready in the first cycle after reset");
    fork
      begin
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
      end
      begin
        while (!arready) @(negedge clk);
        @(negedge clk);
        arvalid = 1'b0;
      end
      begin
        bready = 1'b1;
        while (!bvalid) @(negedge clk);
        check(bresp == Okay, "write after reset not OKAY");
        @(negedge clk);
        bready = 1'b0;
      end
      begin
        rready = 1'b1;
        while (!rvalid) @(negedge clk);
        check(rresp == Okay && rdata == '0, $sformatf("read after reset: %h", rdata));
        @(negedge clk);
        rready = 1'b0;
      end
    join
    pend[ctx_list[1]][WPhase] = 32'hCAFE_F00D;
    glb_check();
    foreach (ctx_list[i]) check_context(ctx_list[i]);
    check_active(ctx_list[0]);
  endtask

  initial begin
    #1 rst_n = 1'b0;
    model_reset();
    pick_contexts();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_read_write();
    test_slverr();
    test_reasons();
    test_pool();
    test_ff_pool();
    test_pool_union();
    test_freeze();
    test_events();
    test_saved();
    test_timing();
    test_antennas();
    max_delay = 0;
    test_freeze();
    max_delay = 3;
    test_back_to_back();
    test_reset_traffic();

    if (failures == 0 && checks > 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("FAIL %0d of %0d checks failed", failures, checks);
    end
    $finish;
  end

endmodule
