// Build check of committed configurations and of enables
//
// Commit and enable requests of all contexts wait in two bit vectors and are served one at a
// time in round-robin order. A commit reads the pending record, checks it against the build
// and then scans every other context once, one per cycle, for slot ranges that overlap its
// own. An enable skips the record check and scans the context's active and frozen ranges.
module fm_regs_check
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    parameter bit TwoAntennaRelease,
    localparam int unsigned CW = $clog2(CFG.contexts),
    localparam int unsigned HiW = RowW + 1,
    localparam int unsigned ReasonW = 10
) (
    input logic clk,
    input logic rst_n,

    input logic          commit_set,
    input logic          enable_set,
    input logic          enable_cancel,
    input logic [CW-1:0] set_ctx,

    output logic [CFG.contexts-1:0] check_busy,

    output logic                 record_rd_req,
    output logic        [CW-1:0] record_rd_ctx,
    input  logic                 record_rd_grant,
    input  fm_ctx_cfg_t          record_cfg,

    input logic         [CFG.contexts-1:0] ctx_enable,
    input logic         [CFG.contexts-1:0] busy,
    input logic         [CFG.contexts-1:0] active_valid,
    input logic         [CFG.contexts-1:0] frozen,
    input logic         [        RowW-1:0] active_lo    [CFG.contexts],
    input logic         [         HiW-1:0] active_hi    [CFG.contexts],
    input logic         [        RowW-1:0] frozen_lo    [CFG.contexts],
    input logic         [         HiW-1:0] frozen_hi    [CFG.contexts],
    input fm_ff_owner_t                    active_ff    [CFG.contexts],
    input fm_ff_owner_t                    frozen_ff    [CFG.contexts],
    input logic                            active_rls   [CFG.contexts],
    input logic         [     RlsRowW-1:0] active_rls_lo[CFG.contexts],
    input logic         [       RlsRowW:0] active_rls_hi[CFG.contexts],
    input logic                            frozen_rls   [CFG.contexts],
    input logic         [     RlsRowW-1:0] frozen_rls_lo[CFG.contexts],
    input logic         [       RlsRowW:0] frozen_rls_hi[CFG.contexts],

    output logic                       done_valid,
    output logic         [     CW-1:0] done_ctx,
    output logic                       done_commit,
    output logic                       done_pass,
    output logic         [ReasonW-1:0] done_reasons,
    output logic         [   RowW-1:0] done_lo,
    output logic         [    HiW-1:0] done_hi,
    output fm_ff_owner_t               done_ff,
    output logic                       done_rls,
    output logic         [RlsRowW-1:0] done_rls_lo,
    output logic         [  RlsRowW:0] done_rls_hi
);

  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned LanesLog = $clog2(CFG.lanes);
  localparam int unsigned GMaxLog = $clog2(CFG.g_max);
  localparam int unsigned PoolRows = int'(CFG.slots) / int'(CFG.g_max);
  localparam int unsigned MLogMax = $clog2(CFG.m_max);
  localparam int unsigned NLogMax = $clog2(CFG.states);
  localparam int unsigned TableLog = $clog2(fm_table_entries(CFG));
  localparam int unsigned SpanW = 17;
  localparam int unsigned FfBlocks = int'(CFG.ff_slots) / FfBlock;
  localparam int unsigned RlsPoolRows = int'(CFG.rls_slots) / RlsLanes;
  // RLS ranges are compared in the same span, above every slot row.
  localparam logic [SpanW-1:0] RlsSpan = SpanW'(1) << 12;
  localparam int unsigned Ranges = 4;  // slot and RLS range, each active and frozen

  // Reason bits, STATUS bit 8 upwards
  localparam int unsigned ReasonTrellis = 0;
  localparam int unsigned ReasonTaps = 1;
  localparam int unsigned ReasonEstimator = 2;
  localparam int unsigned ReasonFilter = 3;
  localparam int unsigned ReasonBurst = 4;

  // The lookahead of a TAIL step needs tail_len + 1 symbol pairs in the queue, and a sender
  // that waits for room stops one pair short of a full queue.
  localparam int unsigned RoomPairs = int'(CFG.queue_depth) / 2 - 1;
  localparam logic [4:0] TailMax = 5'((RoomPairs > 16) ? 16 : RoomPairs - 1);
  localparam int unsigned ReasonTable = 5;
  localparam int unsigned ReasonPool = 6;
  localparam int unsigned ReasonFeature = 7;
  localparam int unsigned ReasonTiming = 8;
  localparam int unsigned ReasonAntennas = 9;

  // Each antenna of a two-antenna context has half of the channel and filter taps
  localparam int unsigned AntennaTaps = int'(CFG.taps) / Antennas;
  localparam int unsigned AntennaFfTaps = int'(CFG.ff_taps) / Antennas;

  typedef enum logic [2:0] {
    EngIdle,
    EngRead,
    EngDecode,
    EngReasons,
    EngScan,
    EngDrain,
    EngFinish
  } eng_state_e;

  eng_state_e state_q;
  logic [Contexts-1:0] commit_req_q;
  logic [Contexts-1:0] enable_req_q;
  logic [CW-1:0] last_q;
  logic [CW-1:0] ctx_q;
  logic commit_q;
  fm_ctx_cfg_t cfg_q;
  logic [ReasonW-1:0] reasons_q;
  logic [CW-1:0] scan_q;

  // Candidate ranges of the context under check
  logic cand_valid_q[Ranges];
  logic [SpanW-1:0] cand_lo_q[Ranges];
  logic [SpanW-1:0] cand_hi_q[Ranges];
  fm_ff_owner_t cand_ff_q[2];

  // Scan stage A, the owner ranges of one other context
  logic scan_valid_q;
  logic scan_self_q;
  logic own_valid_q[Ranges];
  logic [SpanW-1:0] own_lo_q[Ranges];
  logic [SpanW-1:0] own_hi_q[Ranges];
  fm_ff_owner_t own_ff_q[2];
  logic overlap_q;

  logic [Contexts-1:0] requests;
  logic [CW-1:0] pick;
  logic pick_found;
  logic [ReasonW-1:0] reasons;
  // Only the survivors per issue cycle matter for the slot range.
  /* verilator lint_off UNUSEDSIGNAL */
  fm_geom_t geom;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SpanW-1:0] rows;
  logic [SpanW-1:0] range_hi;
  logic [SpanW-1:0] rls_range_hi;
  logic overlap_now;

  // Round-robin pick
  assign requests = commit_req_q | enable_req_q;

  always_comb begin
    pick = '0;
    pick_found = 1'b0;
    for (int i = Contexts - 1; i >= 0; i--) begin
      if (requests[i]) begin
        pick = CW'(i);
        pick_found = 1'b1;
      end
    end
    for (int i = Contexts - 1; i >= 0; i--) begin
      if (requests[i] && CW'(i) > last_q) begin
        pick = CW'(i);
      end
    end
  end

  // Record check
  always_comb begin
    geom = fm_geometry(cfg_q, LanesLog, GMaxLog);
    rows = (cfg_q.n >= 4'(geom.g_log)) ? SpanW'(1) << (cfg_q.n - 4'(geom.g_log)) : SpanW'(1);
    range_hi = SpanW'(cfg_q.slot_base) + rows;
    rls_range_hi = SpanW'(cfg_q.rls_base) + rows;

    reasons = '0;
    reasons[ReasonTrellis] = cfg_q.m_log == 3'd0 || 32'(cfg_q.m_log) > MLogMax
        || 32'(cfg_q.n) > NLogMax || cfg_q.k == 3'd0 || 32'(cfg_q.k) > 32'(cfg_q.n)
        || cfg_q.k > 3'd4 || cfg_q.z > cfg_q.m_log || cfg_q.z < cfg_q.k || cfg_q.nu > cfg_q.n
        || (cfg_q.nu == 4'd0 && cfg_q.z != cfg_q.k);
    reasons[ReasonTaps] = 32'(cfg_q.l) + 1 > 32'(CFG.taps);
    reasons[ReasonEstimator] = cfg_q.est == fm_est_e'(2'd3)
        || (cfg_q.est == EstRls && (!CFG.rls || cfg_q.l > 3'd3 || cfg_q.n > 4'd6
        || cfg_q.forget < ForgetMin || cfg_q.forget > ForgetMax));
    reasons[ReasonFilter] = cfg_q.ff_mode == fm_ff_e'(2'd3) || cfg_q.ff_len > CFG.ff_taps
        || (cfg_q.ff_mode == FfSurvivor && cfg_q.n > 4'd4)
        || (cfg_q.ff_mode != FfBypass && cfg_q.ff_len < 5'd2);
    reasons[ReasonBurst] = cfg_q.pre_len > 7'd64 || cfg_q.tail_len > TailMax
        || cfg_q.tb_depth == 7'd0 || cfg_q.tb_depth > 7'd64 || cfg_q.sova_win > 7'd64;
    reasons[ReasonTable] = 32'(cfg_q.nu) + 32'(cfg_q.k) > TableLog;
    reasons[ReasonPool] = range_hi > SpanW'(PoolRows)
        || (cfg_q.ff_mode == FfSurvivor && 32'(cfg_q.ff_base) >= FfBlocks)
        || (cfg_q.est == EstRls && CFG.rls && rls_range_hi > SpanW'(RlsPoolRows));
    reasons[ReasonFeature] = cfg_q.two_antennas && !TwoAntennaRelease;
    reasons[ReasonTiming] = cfg_q.tim_on
        && (cfg_q.ff_mode == FfSurvivor || cfg_q.ff_mode == FfShared);
    reasons[ReasonAntennas] = cfg_q.two_antennas && (32'(cfg_q.l) + 1 > AntennaTaps
        || ((cfg_q.ff_mode == FfSurvivor || cfg_q.ff_mode == FfShared)
        && 32'(cfg_q.ff_len) > AntennaFfTaps));
  end

  // Overlap of one owner with the candidates
  always_comb begin
    overlap_now = 1'b0;
    for (int c = 0; c < Ranges; c++) begin
      for (int o = 0; o < Ranges; o++) begin
        if (cand_valid_q[c] && own_valid_q[o] && cand_lo_q[c] < own_hi_q[o]
            && own_lo_q[o] < cand_hi_q[c]) begin
          overlap_now = 1'b1;
        end
      end
    end
    for (int c = 0; c < 2; c++) begin
      for (int o = 0; o < 2; o++) begin
        if (cand_ff_q[c].own && own_ff_q[o].own && cand_ff_q[c].block == own_ff_q[o].block) begin
          overlap_now = 1'b1;
        end
      end
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EngIdle;
      commit_req_q <= '0;
      enable_req_q <= '0;
      last_q <= '0;
      scan_valid_q <= 1'b0;
    end else begin
      if (commit_set) begin
        commit_req_q[set_ctx] <= 1'b1;
      end
      if (enable_set) begin
        enable_req_q[set_ctx] <= 1'b1;
      end else if (enable_cancel) begin
        enable_req_q[set_ctx] <= 1'b0;
      end

      scan_valid_q <= state_q == EngScan;

      unique case (state_q)
        EngIdle: begin
          if (pick_found) begin
            last_q <= pick;
            if (commit_req_q[pick]) begin
              commit_req_q[pick] <= 1'b0;
              state_q <= EngRead;
            end else begin
              enable_req_q[pick] <= 1'b0;
              state_q <= EngScan;
            end
          end
        end
        EngRead: begin
          if (record_rd_grant) begin
            state_q <= EngDecode;
          end
        end
        EngDecode: state_q <= EngReasons;
        EngReasons: state_q <= EngScan;
        EngScan: begin
          if (scan_q == CW'(Contexts - 1)) begin
            state_q <= EngDrain;
          end
        end
        EngDrain: state_q <= EngFinish;
        EngFinish: state_q <= EngIdle;
        default: state_q <= EngIdle;
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    unique case (state_q)
      EngIdle: begin
        ctx_q <= pick;
        commit_q <= commit_req_q[pick];
        reasons_q <= '0;
        scan_q <= '0;
        overlap_q <= 1'b0;
        cand_valid_q[0] <= active_valid[pick];
        cand_lo_q[0] <= SpanW'(active_lo[pick]);
        cand_hi_q[0] <= SpanW'(active_hi[pick]);
        cand_valid_q[1] <= frozen[pick];
        cand_lo_q[1] <= SpanW'(frozen_lo[pick]);
        cand_hi_q[1] <= SpanW'(frozen_hi[pick]);
        cand_ff_q[0] <= active_ff[pick];
        cand_ff_q[0].own <= active_ff[pick].own && active_valid[pick];
        cand_ff_q[1] <= frozen_ff[pick];
        cand_ff_q[1].own <= frozen_ff[pick].own && frozen[pick];
        cand_valid_q[2] <= active_valid[pick] && active_rls[pick];
        cand_lo_q[2] <= RlsSpan + SpanW'(active_rls_lo[pick]);
        cand_hi_q[2] <= RlsSpan + SpanW'(active_rls_hi[pick]);
        cand_valid_q[3] <= frozen[pick] && frozen_rls[pick];
        cand_lo_q[3] <= RlsSpan + SpanW'(frozen_rls_lo[pick]);
        cand_hi_q[3] <= RlsSpan + SpanW'(frozen_rls_hi[pick]);
      end
      EngDecode: cfg_q <= record_cfg;
      EngReasons: begin
        reasons_q <= reasons;
        cand_valid_q[0] <= 1'b1;
        cand_lo_q[0] <= SpanW'(cfg_q.slot_base);
        cand_hi_q[0] <= range_hi;
        cand_valid_q[1] <= 1'b0;
        cand_ff_q[0].own <= cfg_q.ff_mode == FfSurvivor;
        cand_ff_q[0].block <= cfg_q.ff_base;
        cand_ff_q[1].own <= 1'b0;
        cand_valid_q[2] <= cfg_q.est == EstRls;
        cand_lo_q[2] <= RlsSpan + SpanW'(cfg_q.rls_base);
        cand_hi_q[2] <= RlsSpan + rls_range_hi;
        cand_valid_q[3] <= 1'b0;
      end
      EngScan:   scan_q <= scan_q + CW'(1);
      default:   ;
    endcase

    scan_self_q <= scan_q == ctx_q;
    own_valid_q[0] <= active_valid[scan_q] && (ctx_enable[scan_q] || busy[scan_q]);
    own_lo_q[0] <= SpanW'(active_lo[scan_q]);
    own_hi_q[0] <= SpanW'(active_hi[scan_q]);
    own_valid_q[1] <= frozen[scan_q];
    own_lo_q[1] <= SpanW'(frozen_lo[scan_q]);
    own_hi_q[1] <= SpanW'(frozen_hi[scan_q]);
    own_ff_q[0] <= active_ff[scan_q];
    own_ff_q[0].own <= active_ff[scan_q].own && active_valid[scan_q] &&
        (ctx_enable[scan_q] || busy[scan_q]);
    own_ff_q[1] <= frozen_ff[scan_q];
    own_ff_q[1].own <= frozen_ff[scan_q].own && frozen[scan_q];
    own_valid_q[2] <= active_valid[scan_q] && active_rls[scan_q] && (ctx_enable[scan_q] ||
        busy[scan_q]);
    own_lo_q[2] <= RlsSpan + SpanW'(active_rls_lo[scan_q]);
    own_hi_q[2] <= RlsSpan + SpanW'(active_rls_hi[scan_q]);
    own_valid_q[3] <= frozen[scan_q] && frozen_rls[scan_q];
    own_lo_q[3] <= RlsSpan + SpanW'(frozen_rls_lo[scan_q]);
    own_hi_q[3] <= RlsSpan + SpanW'(frozen_rls_hi[scan_q]);

    // Stage B, accumulate
    if (scan_valid_q && !scan_self_q && overlap_now) begin
      overlap_q <= 1'b1;
    end
  end

  // Outputs
  always_comb begin
    check_busy = commit_req_q | enable_req_q;
    if (state_q != EngIdle) begin
      check_busy[ctx_q] = 1'b1;
    end
  end

  assign record_rd_req = state_q == EngRead;
  assign record_rd_ctx = ctx_q;

  assign done_valid = state_q == EngFinish;
  assign done_ctx = ctx_q;
  assign done_commit = commit_q;
  assign done_reasons = reasons_q | (overlap_q ? ReasonW'(1) << ReasonPool : '0);
  assign done_pass = done_reasons == '0;
  assign done_lo = RowW'(cand_lo_q[0]);
  assign done_hi = HiW'(cand_hi_q[0]);
  assign done_ff = cand_ff_q[0];
  assign done_rls = cand_valid_q[2];
  assign done_rls_lo = RlsRowW'(cand_lo_q[2]);
  assign done_rls_hi = (RlsRowW + 1)'(cand_hi_q[2]);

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

  a_grant_only_on_request :
  assert property (@(posedge clk) disable iff (!checks_on) record_rd_grant |-> record_rd_req);

  a_done_is_one_cycle :
  assert property (@(posedge clk) disable iff (!checks_on) done_valid |=> !done_valid);

  a_busy_during_check :
  assert property (@(posedge clk) disable iff (!checks_on)
    state_q != EngIdle |-> check_busy[ctx_q]);

  a_scan_bounded :
  assert property (@(posedge clk) disable iff (!checks_on)
    state_q == EngReasons |-> ##(Contexts + 2) done_valid);

  a_passed_range_in_pool :
  assert property (@(posedge clk) disable iff (!checks_on)
    done_valid && done_pass && done_commit |-> 32'(done_hi) <= PoolRows && HiW'(done_lo) < done_hi);

  a_passed_rls_range_in_pool :
  assert property (@(posedge clk) disable iff (!checks_on)
    done_valid && done_pass && done_commit && done_rls |->
    32'(done_rls_hi) <= RlsPoolRows && 32'(done_rls_lo) < 32'(done_rls_hi));

  a_set_and_cancel_exclusive :
  assert property (@(posedge clk) disable iff (!checks_on) !(enable_set && enable_cancel));
`endif

endmodule
