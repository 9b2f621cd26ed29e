// Shared definitions of the Fennimore-MLSE engine
package fm_pkg;

  // Build configuration
  typedef struct packed {
    logic [8:0]  states;       // largest trellis
    logic [4:0]  m_max;        // largest constellation
    logic [3:0]  taps;         // channel taps f_0 .. f_(taps-1)
    logic [4:0]  ff_taps;      // T/2 front-filter taps
    logic [6:0]  contexts;
    logic [5:0]  lanes;        // branch candidates per issue cycle
    logic [3:0]  g_max;        // survivors per issue cycle, also column memories
    logic        rls;
    logic [12:0] slots;        // survivor slots per bank
    logic [10:0] rls_slots;
    logic [8:0]  ff_slots;
    logic [7:0]  ring_rows;    // decision ring rows per context
    logic [6:0]  queue_depth;  // ingress samples per context
  } fm_cfg_t;

  localparam fm_cfg_t FM_CFG_LARGE = '{
      states: 9'd256,
      m_max: 5'd16,
      taps: 4'd8,
      ff_taps: 5'd16,
      contexts: 7'd64,
      lanes: 6'd32,
      g_max: 4'd8,
      rls: 1'b1,
      slots: 13'd4096,
      rls_slots: 11'd1024,
      ff_slots: 9'd256,
      ring_rows: 8'd128,
      queue_depth: 7'd64
  };

  localparam fm_cfg_t FM_CFG_SMALL = '{
      states: 9'd16,
      m_max: 5'd8,
      taps: 4'd4,
      ff_taps: 5'd8,
      contexts: 7'd8,
      lanes: 6'd4,
      g_max: 4'd1,
      rls: 1'b0,
      slots: 13'd128,
      rls_slots: 11'd0,
      ff_slots: 9'd128,
      ring_rows: 8'd128,
      queue_depth: 7'd64
  };

  // Widths shared by every build
  localparam int unsigned CtxW = 6;
  localparam int unsigned StateW = 8;
  localparam int unsigned LabelW = 4;
  localparam int unsigned RowW = 9;
  localparam int unsigned ColW = 3;
  localparam int unsigned GMaxAll = 8;
  localparam int unsigned LanesAll = 32;
  localparam int unsigned TapsAll = 8;
  localparam int unsigned UAll = 16;
  localparam int unsigned CycleW = 11;

  // Fixed-point formats
  localparam int unsigned SampleW = 12;  // input sample, integer units
  localparam int unsigned YW = 16;  // rotated sample and error, two fraction bits
  localparam int unsigned YFrac = 2;
  localparam int unsigned TapW = 16;  // channel tap, 13 fraction bits
  localparam int unsigned TapFrac = 13;
  localparam int unsigned IsiW = 26;  // tap sum, 13 fraction bits
  localparam int unsigned PointW = 6;  // constellation component
  localparam int unsigned BmW = 12;
  localparam int unsigned MetW = 18;
  localparam int unsigned DeltaW = 12;
  localparam int unsigned PhaseW = 24;  // fraction of a turn
  localparam int unsigned FreqW = 24;
  localparam int unsigned TrigW = 16;  // sine table, 14 fraction bits
  localparam int unsigned TrigFrac = 14;
  localparam int unsigned TrigIdxW = 10;
  localparam int unsigned PhiW = 16;  // phase detector output
  localparam int unsigned GainW = 16;
  localparam int unsigned LlrW = 6;
  localparam int unsigned BlockLen = 32;  // traceback block B
  localparam int unsigned TableAll = 256;  // code table entries of the large build
  localparam int unsigned CodeRowLen = 16;  // table entries per code row
  localparam int unsigned CodeRowsAll = TableAll / CodeRowLen;
  localparam int unsigned TailW = 28;  // seven labels, newest in the low nibble
  localparam int unsigned RingRowW = 7;
  localparam int unsigned RingBanks = 2;  // decision ring banks, by step parity
  localparam int unsigned RingGroupDepth = 2048;  // ring entries behind one address register
  localparam int unsigned SovaAges = 64;  // symbols in a SOVA window, the largest sova_win
  localparam int unsigned RelW = 5;  // bit reliability and scaled metric difference
  localparam int unsigned StatusBeats = 3;  // beats ahead of the taps
  localparam int unsigned FfTapsAll = 16;
  localparam int unsigned FfTapFrac = 14;  // front-filter tap, 1.0 is 16384
  localparam int unsigned FfHistAll = FfTapsAll + 2;  // samples kept per context
  localparam int unsigned FfBlock = 16;  // filter slots per pool block
  localparam int unsigned FfBlockW = 4;

  // Timing epoch
  localparam int unsigned EpochW = 24;  // epoch and drift, T/2 samples
  localparam int unsigned EpochFrac = 22;
  localparam int unsigned EpochMuW = 12;  // epoch fraction bits used by the interpolator
  localparam int unsigned DerivW = 16;  // interpolated derivative, one fraction bit
  localparam int unsigned TimPhiW = 16;  // timing detector output
  localparam int unsigned TimPhiShift = 2;
  localparam int unsigned TimDriftShift = 8;
  localparam int unsigned TimingBeats = 2;  // status beats of a timing context
  localparam int unsigned BehindW = 3;  // samples s(2j + 1), s(2j), s(2j - 1) from the history

  // Two-antenna combining
  localparam int unsigned Antennas = 2;
  localparam int unsigned InBeatW = Antennas * 2 * SampleW;  // s_axis_tdata, antenna 0 low

  // RLS estimator
  localparam int unsigned RlsGLog = 2;  // survivors per issue cycle of an RLS context
  localparam int unsigned RlsLanes = 1 << RlsGLog;
  localparam int unsigned RlsTaps = 4;
  localparam int unsigned RlsOff = RlsTaps * (RlsTaps - 1) / 2;  // entries above the diagonal
  localparam int unsigned PW = 32;  // P entry component, 36 fraction bits
  localparam int unsigned PFrac = 36;
  localparam int unsigned GainFrac = 28;  // gain k and rounded P·a
  localparam int unsigned RlsRowW = 8;
  localparam logic [GainW-1:0] ForgetMin = 16'hE000;
  localparam logic [GainW-1:0] ForgetMax = 16'hFFC0;

  localparam logic [BmW-1:0] BmMax = '1;
  localparam logic [DeltaW-1:0] DeltaMax = '1;

  typedef struct packed {
    logic signed [SampleW-1:0] im;
    logic signed [SampleW-1:0] re;
  } fm_sample_t;

  typedef struct packed {
    logic signed [YW-1:0] im;
    logic signed [YW-1:0] re;
  } fm_cy_t;

  typedef struct packed {
    logic signed [TapW-1:0] im;
    logic signed [TapW-1:0] re;
  } fm_tap_t;

  typedef struct packed {
    logic signed [IsiW-1:0] im;
    logic signed [IsiW-1:0] re;
  } fm_isi_t;

  typedef struct packed {
    logic signed [PointW-1:0] im;
    logic signed [PointW-1:0] re;
  } fm_point_t;

  typedef fm_tap_t [TapsAll-1:0] fm_taps_t;
  typedef fm_tap_t [FfTapsAll-1:0] fm_ff_taps_t;

  // One symbol's samples, s(2j + 1) and s(2j)
  typedef struct packed {
    fm_sample_t odd;
    fm_sample_t even;
  } fm_pair_t;

  // Code table, entry c*U + x, and one row of 16 entries of it
  typedef logic [TableAll-1:0][LabelW-1:0] fm_table_t;
  typedef logic [CodeRowLen-1:0][LabelW-1:0] fm_code_row_t;

  typedef struct packed {
    logic signed [PW-1:0] im;
    logic signed [PW-1:0] re;
  } fm_pcx_t;

  // Upper triangle of a Hermitian P, off-diagonal order 01 02 03 12 13 23
  typedef struct packed {
    fm_pcx_t [RlsOff-1:0]              off;
    logic signed [RlsTaps-1:0][PW-1:0] diag;
  } fm_rls_p_t;

  typedef struct packed {
    fm_tap_t [RlsTaps-1:0] ant1_taps;  // second antenna, slot taps RlsTaps and up
    fm_rls_p_t             p;
    fm_tap_t [RlsTaps-1:0] taps;
  } fm_rls_entry_t;

  // Step types
  typedef enum logic [2:0] {
    StepInit  = 3'd0,
    StepTrain = 3'd1,
    StepData  = 3'd2,
    StepTail  = 3'd3,
    StepFinal = 3'd4
  } fm_step_e;

  // Estimator kinds
  typedef enum logic [1:0] {
    EstFixed = 2'd0,
    EstLms   = 2'd1,
    EstRls   = 2'd2
  } fm_est_e;

  // Front-filter modes
  typedef enum logic [1:0] {
    FfBypass   = 2'd0,
    FfSurvivor = 2'd1,
    FfShared   = 2'd2
  } fm_ff_e;

  // Per-context configuration record
  typedef struct packed {
    logic [2:0]        m_log;         // 1 BPSK, 2 QPSK, 3 8-PSK, 4 16-QAM
    logic [3:0]        n;             // log2 S
    logic [2:0]        k;             // log2 U
    logic [2:0]        z;             // partition depth
    logic [3:0]        nu;            // log2 C, 0 when uncoded
    logic [2:0]        l;             // channel memory, taps f_0 .. f_l
    fm_est_e           est;
    logic [GainW-1:0]  mu;
    logic [GainW-1:0]  forget;        // RLS forgetting factor
    logic [GainW-1:0]  g1;
    logic [GainW-1:0]  g2;
    logic [3:0]        bm_shift;
    fm_ff_e            ff_mode;
    logic [4:0]        ff_len;
    logic [GainW-1:0]  ff_mu;
    logic              ff_init;       // start from FF_INIT_TAPS, else a unit tap 1
    logic              blind;
    logic              from_saved;
    logic [StateW-1:0] init_state;
    logic [6:0]        pre_len;       // 0 .. 64 preamble symbols
    logic [4:0]        tail_len;      // 0 .. 16 tail labels
    logic [6:0]        tb_depth;      // 1 .. 64
    logic [6:0]        sova_win;      // 0 .. 64, 0 gives hard LLRs
    logic [RowW-1:0]   slot_base;
    logic [7:0]        rls_base;
    logic [5:0]        ff_base;
    logic [BmW-1:0]    lock_thr;
    logic [2:0]        llr_shift;     // SOVA difference scale
    logic              tim_on;        // per-survivor timing epoch
    logic [GainW-1:0]  tim_g1;
    logic [GainW-1:0]  tim_g2;
    logic              two_antennas;  // second antenna in the high half of every beat
  } fm_ctx_cfg_t;

  // Filter pool block of a context, for the build check
  typedef struct packed {
    logic       own;    // per-survivor filter, so the block is taken
    logic [5:0] block;
  } fm_ff_owner_t;

  // Step geometry, derived from the record and the build
  typedef struct packed {
    logic [2:0] g_log;    // survivors per issue cycle
    logic [2:0] r_log;    // issue cycles per survivor
    logic [2:0] xc_log;   // branch labels per survivor per cycle
    logic [2:0] p_log;    // parallel symbols per subset
    logic [3:0] m_log;    // butterflies per cycle when G exceeds U
    logic [3:0] grp_log;  // issue cycles per butterfly group
    logic [4:0] out_log;  // select cycles per butterfly group
    logic [7:0] cyc_log;  // issue cycles per step (log2)
  } fm_geom_t;

  // Initial values carried by INIT steps
  typedef struct packed {
    fm_taps_t                 taps;
    logic [PhaseW-1:0]        phase;
    logic signed [FreqW-1:0]  freq;
    fm_ff_taps_t              ff_taps;       // filter start taps, already chosen
    logic                     ff_saved;      // saved state holds filter taps
    logic signed [EpochW-1:0] epoch;         // start epoch and drift, already chosen
    logic signed [EpochW-1:0] drift;
    logic                     tim_saved;     // saved state holds an epoch and a drift
    logic                     taps_saved;    // INIT: taps and filter taps from the saved state
    logic                     two_antennas;  // saved state: written by a two-antenna burst
  } fm_init_t;

  // One source survivor of an issue cycle, placed in its column
  typedef struct packed {
    logic              valid;
    logic [StateW-1:0] state;
    logic [RowW-1:0]   row;
  } fm_src_t;

  // Issue bus, one issue cycle
  typedef struct packed {
    logic                       valid;
    logic [CtxW-1:0]            ctx;
    fm_step_e                   step;
    logic                       step_first;
    logic                       step_last;
    logic                       grp_first;
    logic                       grp_last;
    logic [CycleW-1:0]          cycle;
    logic                       bank;         // bank read by this step
    logic [RingRowW-1:0]        ring_row;     // decision ring row of the step
    fm_ctx_cfg_t                cfg;
    fm_geom_t                   geom;
    fm_sample_t sample;
    fm_pair_t                   ahead;        // filter and timing modes: pair of the next symbol
    fm_pair_t                   ahead2;       // timing mode: the pair after that
    fm_sample_t                 ant1_sample;  // second antenna, as the three above
    fm_pair_t                   ant1_ahead;
    fm_pair_t                   ant1_ahead2;
    logic [LabelW-1:0]          known;        // TRAIN symbol or TAIL label
    logic [LabelW-1:0]          x_base;       // first branch label of the cycle
    fm_code_row_t [GMaxAll-1:0] code_row;     // code row of each column's source
    fm_init_t                   init;
    fm_src_t [GMaxAll-1:0]      src;          // indexed by column
  } fm_issue_t;

  // Source tails from the survivor memory, per column
  typedef logic [TailW-1:0] fm_tail_t;

  // Forward bus into the branch lanes, per column
  typedef struct packed {
    fm_cy_t  y_rot;
    fm_isi_t isi;
    fm_tap_t f0;
    fm_cy_t  ant1_y_rot;  // second antenna
    fm_isi_t ant1_isi;
    fm_tap_t ant1_f0;
  } fm_fwd_t;

  // Branch result, one per (source, branch label) of an issue cycle
  typedef struct packed {
    logic                   allowed;
    logic [BmW-1:0]         bm;
    logic [LabelW-1:0]      p;
    logic [LabelW-1:0]      label;       // symbol label of the subset minimum
    fm_cy_t                 e;
    fm_cy_t                 ant1_e;      // second antenna's error
    // Best allowed parallel symbol whose index bit t differs from the subset minimum's
    logic [2:0]             flip_valid;
    logic [2:0][BmW-1:0]    flip_bm;
    logic [2:0][LabelW-1:0] flip_label;
  } fm_bm_t;

  // Select bus, one destination per column
  typedef struct packed {
    logic              valid;
    logic [StateW-1:0] state;
    logic [RowW-1:0]   row;
    logic [LabelW-1:0] win_pos;  // winner's place in the butterfly buffer
    logic [LabelW-1:0] y;
    logic [LabelW-1:0] p;
    logic [LabelW-1:0] label;
    fm_cy_t            e;
    fm_cy_t            ant1_e;   // second antenna's error
    logic [MetW-1:0]   metric;
    logic              sv;       // survivor valid flag
  } fm_sel_lane_t;

  typedef struct packed {
    logic                       valid;
    logic [CtxW-1:0]            ctx;
    fm_step_e                   step;
    logic                       step_last;  // last select cycle of the step
    logic                       bank;       // bank written
    logic [RingRowW-1:0]        ring_row;
    fm_ctx_cfg_t                cfg;
    fm_init_t                   init;
    fm_sel_lane_t [GMaxAll-1:0] lane;       // indexed by column
  } fm_sel_t;

  // SOVA competitors of one destination, two cycles after its select cycle
  typedef struct packed {
    logic [3:0][LabelW-1:0] pos;    // competitor source's place in the butterfly buffer
    logic [3:0][LabelW-1:0] label;  // competitor's symbol label at this step
    logic [3:0][RelW-1:0]   d;      // scaled difference D_b, 31 without a competitor
  } fm_sova_lane_t;

  typedef struct packed {
    logic                        valid;
    fm_sova_lane_t [GMaxAll-1:0] lane;   // indexed by column, as the select bus
  } fm_sova_sel_t;

  // Final reliabilities of the symbol leaving each destination's window
  typedef struct packed {
    logic                              valid;
    logic [GMaxAll-1:0][3:0][RelW-1:0] rel;    // indexed by column, as the select bus
  } fm_rel_t;

  // Terminal survivor's window, read by a FINAL step, age 0 newest
  typedef struct packed {
    logic                               valid;
    logic [CtxW-1:0]                    ctx;
    logic [SovaAges-1:0][LabelW-1:0]    label;
    logic [SovaAges-1:0][3:0][RelW-1:0] rel;
  } fm_sova_final_t;

  // End of step, from the ACS
  typedef struct packed {
    logic                valid;
    logic [CtxW-1:0]     ctx;
    fm_step_e            step;
    logic [RingRowW-1:0] ring_row;
    logic [StateW-1:0]   best_state;
    logic [MetW-1:0]     best_metric;
    logic                best_valid;
  } fm_done_t;

  // Terminal survivor read by a FINAL step
  typedef struct packed {
    logic                     valid;
    logic [CtxW-1:0]          ctx;
    fm_taps_t                 taps;
    logic [PhaseW-1:0]        phase;
    logic signed [FreqW-1:0]  freq;
    logic [MetW-1:0]          metric;
    fm_ff_taps_t              ff_taps;
    logic signed [EpochW-1:0] epoch;
    logic signed [EpochW-1:0] drift;
  } fm_final_t;

  // Traceback job from burst control
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [3:0]          n;
    logic [2:0]          k;
    logic [2:0]          g_log;
    logic [2:0]          m_log;
    logic [RowW-1:0]     slot_base;
    logic [RingRowW-1:0] start_row;    // ring row of the first step walked
    logic [StateW-1:0]   start_state;
    logic [6:0]          skip;         // steps walked before the first output symbol
    logic [5:0]          count;        // symbols sent, 0 .. 32
    logic                last;         // last block of the burst
    logic [6:0]          sova_win;     // soft-output window W, 0 for hard LLRs
  } fm_tb_req_t;

  // Decoded symbol or end-of-burst marker towards egress
  typedef struct packed {
    logic                 marker;
    logic [CtxW-1:0]      ctx;
    logic [LabelW-1:0]    label;
    logic [3:0][LlrW-1:0] llr;
  } fm_sym_t;

  // Burst status record, one per context
  typedef struct packed {
    logic [MetW-1:0]          metric;
    logic                     lock;
    logic                     short_burst;
    logic                     odd;
    logic                     aborted;
    logic                     saturated;
    logic [PhaseW-1:0]        phase;
    logic signed [FreqW-1:0]  freq;
    fm_taps_t                 taps;
    logic                     ff_on;        // filter taps follow the channel taps
    fm_ff_taps_t              ff_taps;
    logic                     tim_on;       // epoch and drift follow the channel taps
    logic signed [EpochW-1:0] epoch;
    logic signed [EpochW-1:0] drift;
  } fm_status_t;

  // Pipeline stages, counted from the issue cycle
  localparam int unsigned StIssue = 0;
  localparam int unsigned StRead = 1;
  localparam int unsigned StFwd = 6;
  localparam int unsigned StBm = 11;
  localparam int unsigned StSel = 14;
  localparam int unsigned StWrite = 19;
  localparam int unsigned StWriteRls = StWrite + 23;
  localparam int unsigned StFinal = StFwd;
  localparam int unsigned StRotIn = 3;  // rotator input, sample or filter output
  localparam int unsigned StEps = StSel + 3;  // filter-frame error from fm_phase
  localparam int unsigned StWriteFf = StWrite + 1;
  localparam int unsigned StSova = StSel + 2;  // SOVA competitors from fm_acs
  localparam int unsigned StRel = StSel + 4;  // leaving reliabilities from fm_sova
  localparam int unsigned StBehind = StRead + 1;  // history samples from fm_ffe to fm_timing

  // Register map, byte addresses
  localparam logic [19:0] RegId = 20'h0_0000;
  localparam logic [19:0] RegBuild0 = 20'h0_0004;
  localparam logic [19:0] RegBuild1 = 20'h0_0008;
  localparam logic [19:0] RegGlbErr = 20'h0_000C;
  localparam logic [19:0] RegIrqEn = 20'h0_0010;
  localparam logic [19:0] RegDropCount = 20'h0_0014;
  localparam logic [19:0] CtxBase = 20'h0_1000;
  localparam int unsigned CtxShift = 10;  // 1 KiB per context

  localparam logic [9:0] CtxCtrl = 10'h000;
  localparam logic [9:0] CtxStatus = 10'h004;
  localparam logic [9:0] CtxErr = 10'h008;
  localparam logic [9:0] CtxTrellis = 10'h010;
  localparam logic [9:0] CtxEst = 10'h014;
  localparam logic [9:0] CtxMu = 10'h018;
  localparam logic [9:0] CtxPhase = 10'h01C;
  localparam logic [9:0] CtxFf = 10'h020;
  localparam logic [9:0] CtxBurst = 10'h024;
  localparam logic [9:0] CtxOutput = 10'h028;
  localparam logic [9:0] CtxPool = 10'h02C;
  localparam logic [9:0] CtxInitPhase = 10'h030;
  localparam logic [9:0] CtxInitFreq = 10'h034;
  localparam logic [9:0] CtxTiming = 10'h038;
  localparam logic [9:0] CtxTimingGain = 10'h03C;
  localparam logic [9:0] CtxInitEpoch = 10'h060;
  localparam logic [9:0] CtxInitDrift = 10'h064;
  localparam logic [9:0] CtxInitTaps = 10'h040;  // 8 words
  localparam logic [9:0] CtxKnown = 10'h080;  // 64 preamble then 16 tail, 8 per word
  localparam logic [9:0] CtxFfInitTaps = 10'h0C0;  // 16 words
  localparam logic [9:0] CtxSubset = 10'h100;  // 256 entries, 8 per word
  localparam logic [9:0] CtxStats = 10'h200;
  localparam logic [9:0] CtxSaved = 10'h280;
  localparam logic [9:0] CtxSavedFf = 10'h2A8;
  localparam logic [9:0] CtxSavedEpoch = 10'h2AC;
  localparam logic [9:0] CtxSavedDrift = 10'h2B0;
  localparam logic [9:0] CtxSavedTiming = 10'h2B4;
  localparam logic [9:0] CtxSavedAntennas = 10'h2B8;
  localparam logic [9:0] CtxSavedFfTaps = 10'h2C0;  // 16 words

  // Code table entries of a build
  function automatic int unsigned fm_table_entries(input fm_cfg_t cfg);
    int unsigned entries;
    entries = 4 * int'(cfg.states);
    return (entries < TableAll) ? entries : TableAll;
  endfunction

  // Largest butterfly width U that the build check accepts: k is at most 4, z and n
  function automatic int unsigned fm_u_max(input fm_cfg_t cfg);
    int unsigned width;
    width = UAll;
    if (int'(cfg.m_max) < width) width = int'(cfg.m_max);
    if (int'(cfg.states) < width) width = int'(cfg.states);
    return width;
  endfunction

  // Butterfly buffer positions of a build, a column or a digit y
  function automatic int unsigned fm_buffer_positions(input fm_cfg_t cfg);
    return (int'(cfg.g_max) > fm_u_max(cfg)) ? int'(cfg.g_max) : fm_u_max(cfg);
  endfunction

  // Code row holding every entry of a source, since U divides the row length
  function automatic logic [3:0] fm_code_row_index(input logic [StateW-1:0] state,
                                                   input logic [3:0] nu, input logic [2:0] k);
    logic [StateW+3:0] first;
    first = {4'd0, state & ((StateW'(1) << nu) - StateW'(1))} << k;
    return 4'(first >> 4);
  endfunction

  // Constellation point of a symbol label, Ungerboeck set-partition labels
  function automatic fm_point_t fm_point(input logic [2:0] m_log, input logic [LabelW-1:0] label);
    fm_point_t pt;
    logic [1:0] i_idx;
    logic [1:0] q_idx;
    pt = '0;
    case (m_log)
      3'd1: begin
        pt.re = label[0] ? -6'sd24 : 6'sd24;
        pt.im = '0;
      end
      3'd2: begin
        pt.re = (label[1:0] == 2'd0 || label[1:0] == 2'd3) ? 6'sd17 : -6'sd17;
        pt.im = label[1] ? -6'sd17 : 6'sd17;
      end
      3'd3: begin
        case (label[2:0])
          3'd0: begin
            pt.re = 6'sd24;
            pt.im = 6'sd0;
          end
          3'd1: begin
            pt.re = 6'sd17;
            pt.im = 6'sd17;
          end
          3'd2: begin
            pt.re = 6'sd0;
            pt.im = 6'sd24;
          end
          3'd3: begin
            pt.re = -6'sd17;
            pt.im = 6'sd17;
          end
          3'd4: begin
            pt.re = -6'sd24;
            pt.im = 6'sd0;
          end
          3'd5: begin
            pt.re = -6'sd17;
            pt.im = -6'sd17;
          end
          3'd6: begin
            pt.re = 6'sd0;
            pt.im = -6'sd24;
          end
          default: begin
            pt.re = 6'sd17;
            pt.im = -6'sd17;
          end
        endcase
      end
      default: begin
        i_idx = {label[3], label[1]};
        q_idx = {label[2] ^ label[3], label[0] ^ label[1]};
        pt.re = 6'(signed'({3'b000, i_idx, 1'b0}) - 6'sd3) <<< 3;
        pt.im = 6'(signed'({3'b000, q_idx, 1'b0}) - 6'sd3) <<< 3;
      end
    endcase
    return pt;
  endfunction

  // Step geometry for a record in a build with 2**lanes_log lanes and 2**gmax_log columns
  function automatic fm_geom_t fm_geometry(input fm_ctx_cfg_t cfg, input int unsigned lanes_log,
                                           input int unsigned gmax_log);
    fm_geom_t geom;
    int unsigned n;
    int unsigned k;
    int unsigned p_log;
    int unsigned up_log;
    int unsigned g_log;
    int unsigned r_log;
    int unsigned m_log;
    int unsigned g_cap;
    n = int'(cfg.n);
    k = int'(cfg.k);
    // A per-survivor filter has one datapath, so its contexts take one survivor per cycle
    g_cap = (cfg.ff_mode == FfSurvivor) ? 0 : gmax_log;
    p_log = int'(cfg.m_log) - int'(cfg.z);
    up_log = k + p_log;
    if (up_log > lanes_log) begin
      g_log = 0;
      r_log = up_log - lanes_log;
    end else begin
      r_log = 0;
      g_log = lanes_log - up_log;
      if (g_log > g_cap) g_log = g_cap;
      if (cfg.est == EstRls && g_log > RlsGLog) g_log = RlsGLog;
      if (g_log > n) g_log = n;
      // Butterflies only pair when the middle digits leave room
      if (g_log > k && g_log < n && n < 2 * k + (g_log - k)) g_log = k;
    end
    m_log = (g_log > k) ? g_log - k : 0;
    geom = '0;
    geom.g_log = 3'(g_log);
    geom.r_log = 3'(r_log);
    geom.xc_log = 3'(k - r_log);
    geom.p_log = 3'(p_log);
    geom.m_log = 4'(m_log);
    geom.grp_log = (g_log >= k) ? 4'(r_log) : 4'(k - g_log + r_log);
    geom.out_log = (g_log >= k) ? 5'd0 : 5'(k - g_log);
    geom.cyc_log = 8'(n - g_log + r_log);
    return geom;
  endfunction

  // Column memory of a state, conflict-free for sources and destinations
  function automatic logic [ColW-1:0] fm_column(input logic [StateW-1:0] state, input logic [3:0] n,
                                                input logic [2:0] k, input logic [2:0] g_log);
    logic [StateW-1:0] top;
    logic [StateW-1:0] mix;
    logic [StateW-1:0] mid;
    logic [StateW-1:0] g_mask;
    logic [StateW-1:0] u_mask;
    g_mask = (StateW'(1) << g_log) - StateW'(1);
    u_mask = (StateW'(1) << k) - StateW'(1);
    top = state >> (n - 4'(k));
    mix = top ^ state;
    if (g_log == 3'd0) return '0;
    if ({1'b0, g_log} >= n) return ColW'(state);
    if (n == {1'b0, k}) return ColW'(state & g_mask);
    if (g_log <= k) return ColW'(mix & g_mask);
    mid = (state >> k) & ((StateW'(1) << (g_log - k)) - StateW'(1));
    return ColW'((mix & u_mask) | (mid << k));
  endfunction

  // Row of a state inside its context's slot range
  function automatic logic [RowW-1:0] fm_row(
      input logic [StateW-1:0] state, input logic [RowW-1:0] slot_base, input logic [2:0] g_log);
    return slot_base + RowW'(state >> g_log);
  endfunction

  // Source state at position pos of issue cycle cyc; pos counts 0 .. G-1
  function automatic logic [StateW-1:0] fm_source(input fm_ctx_cfg_t cfg, input fm_geom_t geom,
                                                  input logic [CycleW-1:0] cyc,
                                                  input logic [3:0] pos);
    int unsigned n;
    int unsigned k;
    int unsigned g_log;
    int unsigned m_log;
    int unsigned cyc_int;
    int unsigned t;
    int unsigned y;
    int unsigned b;
    int unsigned base;
    int unsigned seq;
    n = int'(cfg.n);
    k = int'(cfg.k);
    g_log = int'(geom.g_log);
    m_log = int'(geom.m_log);
    cyc_int = int'(cyc);
    if (geom.r_log != 0) begin
      // One survivor spans several cycles
      seq = cyc_int >> geom.r_log;
      t   = seq >> k;
      y   = seq & ((1 << k) - 1);
    end else if (g_log >= n) begin
      return StateW'(pos);
    end else if (g_log <= k) begin
      t = cyc_int >> (k - g_log);
      y = ((cyc_int & ((1 << (k - g_log)) - 1)) << g_log) | int'(pos);
    end else begin
      // Butterfly group: base has zeros in bits k .. k+m-1
      b = int'(pos) >> k;
      y = int'(pos) & ((1 << k) - 1);
      base = ((cyc_int >> k) << (k + m_log)) | (cyc_int & ((1 << k) - 1));
      t = base ^ b ^ (b << k);
    end
    return StateW'((y << (n - k)) | t);
  endfunction

  // Place of P entry (i, j), i < j, in fm_rls_p_t.off
  function automatic int unsigned fm_rls_off(input int unsigned i, input int unsigned j);
    return i * (2 * RlsTaps - i - 1) / 2 + (j - i - 1);
  endfunction

  // Predecessor of destination d on digit y
  function automatic logic [StateW-1:0] fm_pred(input logic [StateW-1:0] dest, input logic [3:0] n,
                                                input logic [2:0] k, input logic [LabelW-1:0] y);
    return StateW'((dest >> k) | (StateW'(y) << (n - 4'(k))));
  endfunction

endpackage
