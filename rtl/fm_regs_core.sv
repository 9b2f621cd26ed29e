// Register access sequencer
//
// Each access from the AXI4-Lite front end is decoded to a target in CoreExec. Flop registers
// are read there and raise their write pulses, while RAM-backed words wait for a slot of the
// pending or saved RAM and are read or written in CoreRam. An enable is held in CoreEnable
// until its check has finished, and the response goes back one cycle later in CoreReply.
module fm_regs_core
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    parameter bit TwoAntennaRelease,
    localparam int unsigned CW = $clog2(CFG.contexts),
    localparam int unsigned ReasonW = 10,
    localparam int unsigned ErrW = 7,
    localparam int unsigned GlbW = 6
) (
    input logic clk,
    input logic rst_n,

    // Access from the front end
    input  logic          acc_valid,
    input  logic          acc_write,
    input  logic          acc_global,
    input  logic          acc_bad,
    input  logic [CW-1:0] acc_ctx,
    input  logic [   9:0] acc_word,
    input  logic          acc_low_strobe,
    output logic          acc_done,
    output logic [  31:0] acc_rdata,
    output logic          acc_slverr,

    // Write pulses
    output logic ctrl_write,
    output logic err_write,
    output logic glb_err_write,
    output logic irq_en_write,
    input  logic enable_set,

    // Pending and saved RAM words
    output logic            core_pending_req,
    output logic            core_saved_req,
    output logic     [ 1:0] core_group,
    output logic     [ 7:0] core_word,
    input  logic            pending_grant,
    input  logic            saved_grant,
    input  logic     [31:0] pending_word,
    input  logic            pending_refused,
    output logic            core_pending_write,
    input  fm_init_t        saved_data,
    output logic     [ 2:0] stats_index,
    input  logic     [31:0] stats_data,
    input  logic     [31:0] drop_count,

    // Register values
    input logic [CFG.contexts-1:0]           ctx_enable,
    input logic [CFG.contexts-1:0]           enable_want,
    input logic [CFG.contexts-1:0]           check_busy,
    input logic [CFG.contexts-1:0]           in_burst,
    input logic [CFG.contexts-1:0]           active_valid,
    input logic [CFG.contexts-1:0]           frozen,
    input logic [CFG.contexts-1:0]           saved_exists,
    input logic [CFG.contexts-1:0]           saved_antennas,
    input logic [     ReasonW-1:0]           reasons       [CFG.contexts],
    input logic [CFG.contexts-1:0][ErrW-1:0] err,
    input logic [        GlbW-1:0]           glb_err,
    input logic [        GlbW-1:0]           irq_en
);

  localparam int unsigned TableEntries = fm_table_entries(CFG);
  // TRELLIS .. TIMING_GAIN, and INIT_EPOCH and INIT_DRIFT after them in the record row
  localparam int unsigned RecordBlockWords = 12;
  localparam int unsigned KnownWords = 10;
  localparam int unsigned SubsetWords = TableEntries / 8;

  // Word offsets inside a context block
  localparam logic [7:0] WordCtrl = 8'(CtxCtrl >> 2);
  localparam logic [7:0] WordStatus = 8'(CtxStatus >> 2);
  localparam logic [7:0] WordErr = 8'(CtxErr >> 2);
  localparam logic [7:0] WordRecord = 8'(CtxTrellis >> 2);
  localparam logic [7:0] WordTaps = 8'(CtxInitTaps >> 2);
  localparam logic [7:0] WordEpoch = 8'(CtxInitEpoch >> 2);
  localparam logic [7:0] WordKnown = 8'(CtxKnown >> 2);
  localparam logic [7:0] WordSubset = 8'(CtxSubset >> 2);
  localparam logic [7:0] WordStats = 8'(CtxStats >> 2);
  localparam logic [7:0] WordSaved = 8'(CtxSaved >> 2);
  localparam logic [7:0] WordFfTaps = 8'(CtxFfInitTaps >> 2);
  localparam int unsigned StatsWords = 6;
  localparam int unsigned FfTaps = int'(CFG.ff_taps);
  localparam int unsigned SavedWords = 32;  // through SAVED_FF_TAPS
  localparam logic [7:0] SavedFfIndex = 8'((CtxSavedFf - CtxSaved) >> 2);
  localparam logic [7:0] SavedFfTapsIndex = 8'((CtxSavedFfTaps - CtxSaved) >> 2);
  localparam logic [7:0] SavedEpochIndex = 8'((CtxSavedEpoch - CtxSaved) >> 2);
  localparam logic [7:0] SavedDriftIndex = 8'((CtxSavedDrift - CtxSaved) >> 2);
  localparam logic [7:0] SavedTimingIndex = 8'((CtxSavedTiming - CtxSaved) >> 2);
  localparam logic [7:0] WordSavedAntennas = 8'(CtxSavedAntennas >> 2);

  // Global registers, as in the interface specification
  localparam logic [9:0] GlobalId = 10'd0;
  localparam logic [9:0] GlobalBuild0 = 10'd1;
  localparam logic [9:0] GlobalBuild1 = 10'd2;
  localparam logic [9:0] GlobalErr = 10'd3;
  localparam logic [9:0] GlobalIrqEn = 10'd4;
  localparam logic [9:0] GlobalDropCount = 10'd5;
  localparam logic [31:0] IdValue = 32'h464D_4C01;
  localparam logic [31:0] Build0Value = {8'(CFG.lanes), 8'(CFG.contexts), 16'(CFG.states)};
  localparam logic [31:0] Build1Value = {
    5'd0, TwoAntennaRelease, 1'b1, CFG.rls, 3'd0, CFG.m_max, 7'd0, CFG.ff_taps, CFG.taps
  };

  typedef enum logic [2:0] {
    CoreIdle,
    CoreExec,
    CoreRam,
    CoreEnable,
    CoreReply
  } core_state_e;

  typedef enum logic [3:0] {
    TgtUnused,
    TgtGlobal,
    TgtCtrl,
    TgtStatus,
    TgtErr,
    TgtRecord,
    TgtEpoch,
    TgtTaps,
    TgtFfTaps,
    TgtKnown,
    TgtSubset,
    TgtStats,
    TgtSaved,
    TgtAntennas
  } target_e;

  core_state_e core_q;
  target_e target;
  target_e target_q;
  logic [7:0] ctx_word;
  logic [7:0] word_index_q;
  logic [31:0] rdata_q;
  logic slverr_q;
  logic core_ram_req;
  logic core_ram_grant;
  logic [31:0] saved_word;

  // Access decode
  assign ctx_word = acc_word[7:0];

  always_comb begin
    target = TgtUnused;
    if (acc_global) begin
      target = TgtGlobal;
    end else if (ctx_word == WordCtrl) begin
      target = TgtCtrl;
    end else if (ctx_word == WordStatus) begin
      target = TgtStatus;
    end else if (ctx_word == WordErr) begin
      target = TgtErr;
    end else if (ctx_word == WordSavedAntennas) begin
      target = TgtAntennas;
    end else if (ctx_word >= WordRecord && ctx_word < WordRecord + 8'(RecordBlockWords)) begin
      target = TgtRecord;
    end else if (ctx_word == WordEpoch || ctx_word == WordEpoch + 8'd1) begin
      target = TgtEpoch;
    end else if (ctx_word >= WordTaps && ctx_word < WordTaps + 8'(TapsAll)) begin
      target = TgtTaps;
    end else if (ctx_word >= WordFfTaps && ctx_word < WordFfTaps + 8'(FfTaps)) begin
      target = TgtFfTaps;
    end else if (ctx_word >= WordKnown && ctx_word < WordKnown + 8'(KnownWords)) begin
      target = TgtKnown;
    end else if (ctx_word >= WordSubset && ctx_word < WordSubset + 8'(SubsetWords)) begin
      target = TgtSubset;
    end else if (ctx_word >= WordStats && ctx_word < WordStats + 8'(StatsWords)) begin
      target = TgtStats;
    end else if (ctx_word >= WordSaved && ctx_word < WordSaved + 8'(SavedWords)) begin
      target = TgtSaved;
    end
  end

  assign stats_index = 3'(ctx_word - WordStats);

  // RAM-backed targets wait in CoreExec for a read slot
  always_comb begin
    core_ram_req = 1'b0;
    if (core_q == CoreExec && !acc_bad) begin
      unique case (target)
        TgtRecord, TgtEpoch, TgtTaps, TgtFfTaps, TgtKnown, TgtSubset: core_ram_req = 1'b1;
        TgtSaved: core_ram_req = !acc_write && saved_exists[acc_ctx];
        default: core_ram_req = 1'b0;
      endcase
    end
    unique case (target)
      TgtEpoch: begin
        core_group = 2'd0;
        core_word  = ctx_word - WordEpoch + 8'(RecordBlockWords);
      end
      TgtTaps: begin
        core_group = 2'd1;
        core_word  = ctx_word - WordTaps;
      end
      TgtFfTaps: begin
        core_group = 2'd1;
        core_word  = ctx_word - WordFfTaps + 8'(TapsAll);
      end
      TgtKnown: begin
        core_group = 2'd2;
        core_word  = ctx_word - WordKnown;
      end
      TgtSubset: begin
        core_group = 2'd3;
        core_word  = ctx_word - WordSubset;
      end
      default: begin
        core_group = 2'd0;
        core_word  = ctx_word - WordRecord;
      end
    endcase
  end

  assign core_pending_req = core_ram_req && target != TgtSaved;
  assign core_saved_req   = core_ram_req && target == TgtSaved;
  assign core_ram_grant   = (target == TgtSaved) ? saved_grant : pending_grant;

  // Saved state words
  always_comb begin
    saved_word = '0;
    if (word_index_q == 8'd0) begin
      saved_word = 32'(saved_data.phase);
    end else if (word_index_q == 8'd1) begin
      saved_word = 32'(unsigned'(saved_data.freq));
    end else if (word_index_q < 8'(2 + TapsAll)) begin
      saved_word = saved_data.taps[3'(word_index_q-8'd2)];
    end else if (word_index_q == SavedFfIndex) begin
      saved_word = 32'(saved_data.ff_saved);
    end else if (word_index_q == SavedEpochIndex) begin
      saved_word = 32'(unsigned'(saved_data.epoch));
    end else if (word_index_q == SavedDriftIndex) begin
      saved_word = 32'(unsigned'(saved_data.drift));
    end else if (word_index_q == SavedTimingIndex) begin
      saved_word = 32'(saved_data.tim_saved);
    end else if (word_index_q >= SavedFfTapsIndex && word_index_q < SavedFfTapsIndex + 8'(FfTaps)) begin
      saved_word = saved_data.ff_taps[4'(word_index_q-SavedFfTapsIndex)];
    end
  end

  // The antenna count of the saved state is read from its flop, not from the saved RAM
  logic unused_saved;
  assign unused_saved = saved_data.taps_saved ^ saved_data.two_antennas;

  // Core sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_q <= CoreIdle;
    end else begin
      unique case (core_q)
        CoreIdle: begin
          if (acc_valid) begin
            core_q <= CoreExec;
          end
        end
        CoreExec: begin
          if (core_ram_req && core_ram_grant) begin
            core_q <= CoreRam;
          end else if (!core_ram_req) begin
            core_q <= enable_set ? CoreEnable : CoreReply;
          end
        end
        CoreRam:   core_q <= CoreReply;
        // An enable is answered once its pool check has finished, so samples sent after
        // the response find the context enabled.
        CoreEnable: begin
          if (!enable_want[acc_ctx]) begin
            core_q <= CoreReply;
          end
        end
        CoreReply: core_q <= CoreIdle;
        default:   core_q <= CoreIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (core_q == CoreExec) begin
      target_q <= target;
      slverr_q <= acc_bad;
      rdata_q <= '0;
      word_index_q <= ctx_word - WordSaved;
      if (!acc_bad && !acc_write) begin
        unique case (target)
          TgtGlobal: begin
            unique case (acc_word)
              GlobalId: rdata_q <= IdValue;
              GlobalBuild0: rdata_q <= Build0Value;
              GlobalBuild1: rdata_q <= Build1Value;
              GlobalErr: rdata_q <= 32'(glb_err);
              GlobalIrqEn: rdata_q <= 32'(irq_en);
              GlobalDropCount: rdata_q <= drop_count;
              default: rdata_q <= '0;
            endcase
          end
          TgtCtrl: rdata_q <= 32'(ctx_enable[acc_ctx]);
          TgtStatus: begin
            rdata_q <= {
              14'd0,
              reasons[acc_ctx],
              4'd0,
              check_busy[acc_ctx],
              in_burst[acc_ctx],
              active_valid[acc_ctx],
              frozen[acc_ctx]
            };
          end
          TgtErr: rdata_q <= 32'(err[acc_ctx]);
          TgtAntennas: rdata_q <= 32'(saved_antennas[acc_ctx]);
          TgtStats: rdata_q <= stats_data;
          default: rdata_q <= '0;
        endcase
      end
    end else if (core_q == CoreRam) begin
      if (acc_write) begin
        slverr_q <= pending_refused;
      end else begin
        rdata_q <= (target_q == TgtSaved) ? saved_word : pending_word;
      end
    end
  end

  assign acc_done   = core_q == CoreReply;
  assign acc_rdata  = rdata_q;
  assign acc_slverr = slverr_q;

  // Register write pulses
  logic core_write_now;
  assign core_write_now = core_q == CoreExec && acc_write && !acc_bad;
  assign ctrl_write = core_write_now && target == TgtCtrl && acc_low_strobe;
  assign err_write = core_write_now && target == TgtErr;
  assign glb_err_write = core_write_now && target == TgtGlobal && acc_word == GlobalErr;
  assign irq_en_write = core_write_now && target == TgtGlobal && acc_word == GlobalIrqEn;
  assign core_pending_write = core_q == CoreRam && acc_write && target_q != TgtSaved;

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

  a_core_reply_once :
  assert property (@(posedge clk) disable iff (!checks_on) acc_done |=> !acc_done);
`endif

endmodule
