// Per-survivor timing epoch with the interpolated sample for the rotator.
// Every survivor slot holds its epoch, its drift, the timing detector of its last step and the
// sample and derivative that its next step rotates. Sources are read at issue, the stored
// sample goes to the rotator, and the forward side applies the last step's loop correction,
// predicts the next epoch and interpolates the next sample there. After selection each
// destination takes its winner's prediction and forms its detector from the winner's
// derivative and the winning error in the filter frame. A two-antenna context interpolates
// both antennas at the same epoch and sums their detector terms before the rounding.
module fm_timing
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  fm_issue_t                           issue,
    input  fm_sample_t  [          BehindW-1:0] behind,
    input  fm_sample_t  [          BehindW-1:0] behind1,
    input  fm_sel_t                             sel,
    input  fm_cy_t      [          GMaxAll-1:0] sel_eps,
    input  fm_cy_t      [          GMaxAll-1:0] sel_eps1,
    output logic        [          GMaxAll-1:0] rot_valid,
    output fm_sample_t  [          GMaxAll-1:0] rot_sample,
    output fm_sample_t  [          GMaxAll-1:0] rot_sample1,
    output logic signed [           EpochW-1:0] final_epoch,
    output logic signed [           EpochW-1:0] final_drift,
    output logic                                sat_valid,
    output logic        [             CtxW-1:0] sat_ctx,
    output logic        [$clog2(GMaxAll+1)-1:0] sat_count
);

  localparam int unsigned Cols = int'(CFG.g_max);
  localparam int unsigned RowsPerBank = int'(CFG.slots) / Cols;
  localparam int unsigned RowBits = $clog2(RowsPerBank);
  localparam int unsigned Depth = 2 * RowsPerBank;
  localparam int unsigned AddrW = RowBits + 1;
  localparam int unsigned SatW = $clog2(GMaxAll + 1);
  localparam int unsigned Window = 7;
  localparam int unsigned GainProdW = GainW + 1 + TimPhiW;
  localparam int unsigned DriftSumW = EpochW + 2;
  localparam int unsigned EpochSumW = GainProdW + 2;
  localparam int unsigned DotW = 2 * DerivW;
  localparam int unsigned DetectorW = DotW + 2;  // four products
  localparam int unsigned BufStage = 11;
  localparam int unsigned NextStage = 4;  // predicted epoch

  typedef struct packed {
    logic signed [DerivW-1:0] im;
    logic signed [DerivW-1:0] re;
  } deriv_t;

  typedef struct packed {
    logic signed [EpochW-1:0]  epoch;
    logic signed [EpochW-1:0]  drift;
    logic signed [TimPhiW-1:0] phi;
    fm_sample_t sample;
    deriv_t                    deriv;
    fm_sample_t                sample1;  // second antenna
    deriv_t                    deriv1;
  } slot_t;

  // Source values kept with the survivor until the select stage
  typedef struct packed {
    logic signed [EpochW-1:0] epoch;
    logic signed [EpochW-1:0] drift;
    deriv_t                   own_deriv;   // came with the sample rotated in this step
    fm_sample_t sample;
    deriv_t                   deriv;
    deriv_t                   own_deriv1;  // second antenna
    fm_sample_t               sample1;
    deriv_t                   deriv1;
  } source_t;

  typedef struct packed {
    logic signed [EpochW-1:0] epoch;
    logic signed [EpochW-1:0] drift;
  } loop_t;

  // Winner's values on their way to the write
  typedef struct packed {
    loop_t              loop;
    fm_sample_t sample;
    deriv_t             deriv;
    fm_sample_t         sample1;
    deriv_t             deriv1;
  } kept_t;

  // Per issue cycle
  typedef struct packed {
    logic            timing;
    logic            symbol;     // TRAIN, DATA or TAIL
    logic            init;
    logic            last;       // FINAL
    logic            first_rep;  // first of the cycles that repeat a source
    logic            two;        // two-antenna context
    logic [CtxW-1:0] ctx;
  } meta_t;

  typedef logic [AddrW-1:0] addr_t;

  function automatic logic signed [EpochW-1:0] sat_drift(input logic signed [DriftSumW-1:0] value);
    logic signed [DriftSumW-1:0] high;
    logic signed [DriftSumW-1:0] low;
    high = DriftSumW'(2 ** (EpochW - 1) - 1);
    low  = -high - 1;
    if (value > high) return EpochW'(high);
    if (value < low) return EpochW'(low);
    return EpochW'(value);
  endfunction

  function automatic logic signed [EpochW-1:0] clamp_epoch(
      input logic signed [EpochSumW-1:0] value);
    logic signed [EpochSumW-1:0] high;
    logic signed [EpochSumW-1:0] low;
    high = EpochSumW'(2 ** (EpochW - 1) - 1);
    low  = -high - 1;
    if (value > high) return EpochW'(high);
    if (value < low) return EpochW'(low);
    return EpochW'(value);
  endfunction

  function automatic logic signed [TimPhiW-1:0] sat_phi(input logic signed [DetectorW-1:0] value);
    logic signed [DetectorW-1:0] high;
    logic signed [DetectorW-1:0] low;
    high = DetectorW'(2 ** (TimPhiW - 1) - 1);
    low  = -high - 1;
    if (value > high) return TimPhiW'(high);
    if (value < low) return TimPhiW'(low);
    return TimPhiW'(value);
  endfunction

  // Issue side
  logic  [  Cols-1:0] rd_en;
  addr_t [  Cols-1:0] rd_addr;
  slot_t [  Cols-1:0] rd_data;
  meta_t              issue_meta;
  logic  [CycleW-1:0] rep_mask;

  assign rep_mask = (CycleW'(1) << issue.geom.r_log) - CycleW'(1);

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      rd_en[c]   = issue.valid && issue.src[c].valid;
      rd_addr[c] = {issue.bank, issue.src[c].row[RowBits-1:0]};
    end
    issue_meta.timing = issue.cfg.tim_on;
    issue_meta.symbol = issue.step == StepTrain || issue.step == StepData || issue.step == StepTail;
    issue_meta.init = issue.step == StepInit;
    issue_meta.last = issue.step == StepFinal;
    issue_meta.first_rep = (issue.cycle & rep_mask) == '0;
    issue_meta.two = issue.cfg.two_antennas;
    issue_meta.ctx = issue.ctx;
  end

  logic  [Cols-1:0] valid_s1;
  logic  [Cols-1:0] valid_s2;
  logic  [Cols-1:0] valid_s3;
  meta_t            meta_s1;
  meta_t            meta_s2;
  meta_t            meta_s3;
  logic  [CtxW-1:0] ctx_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= '0;
      valid_s2 <= '0;
      valid_s3 <= '0;
      meta_s1  <= '0;
      meta_s2  <= '0;
      meta_s3  <= '0;
      ctx_s4   <= '0;
    end else begin
      valid_s1 <= rd_en;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      meta_s1  <= issue_meta;
      meta_s2  <= meta_s1;
      meta_s3  <= meta_s2;
      ctx_s4   <= meta_s3.ctx;
    end
  end

  // Step values: gains, start values and the pairs ahead
  logic     [GainW-1:0] g1_s1;
  logic     [GainW-1:0] g2_s1;
  loop_t                start_s1;
  loop_t                start_s2;
  loop_t                start_s3;
  fm_pair_t [      1:0] ahead_s1;
  fm_pair_t [      1:0] ahead_s2;
  fm_pair_t [      1:0] ahead1_s1;
  fm_pair_t [      1:0] ahead1_s2;

  always_ff @(posedge clk) begin
    g1_s1    <= issue.cfg.tim_g1;
    g2_s1    <= issue.cfg.tim_g2;
    start_s1 <= {issue.init.epoch, issue.init.drift};
    start_s2 <= start_s1;
    start_s3 <= start_s2;
    ahead_s1 <= {issue.ahead2, issue.ahead};
    ahead_s2 <= ahead_s1;
    ahead1_s1 <= {issue.ant1_ahead2, issue.ant1_ahead};
    ahead1_s2 <= ahead1_s1;
  end

  // Seven samples around the next pair, oldest first
  logic signed [Window-1:0][SampleW-1:0] window_re;
  logic signed [Window-1:0][SampleW-1:0] window_im;
  logic signed [Window-1:0][SampleW-1:0] window1_re;
  logic signed [Window-1:0][SampleW-1:0] window1_im;

  always_comb begin
    for (int i = 0; i < BehindW; i++) begin
      window_re[i] = behind[BehindW-1-i].re;
      window_im[i] = behind[BehindW-1-i].im;
    end
    for (int p = 0; p < 2; p++) begin
      window_re[BehindW+2*p]   = ahead_s2[p].even.re;
      window_im[BehindW+2*p]   = ahead_s2[p].even.im;
      window_re[BehindW+2*p+1] = ahead_s2[p].odd.re;
      window_im[BehindW+2*p+1] = ahead_s2[p].odd.im;
    end
  end

  // Second antenna, all zero in a one-antenna context so that its slot values stay zero
  always_comb begin
    window1_re = '0;
    window1_im = '0;
    if (meta_s2.two) begin
      for (int i = 0; i < BehindW; i++) begin
        window1_re[i] = behind1[BehindW-1-i].re;
        window1_im[i] = behind1[BehindW-1-i].im;
      end
      for (int p = 0; p < 2; p++) begin
        window1_re[BehindW+2*p]   = ahead1_s2[p].even.re;
        window1_im[BehindW+2*p]   = ahead1_s2[p].even.im;
        window1_re[BehindW+2*p+1] = ahead1_s2[p].odd.re;
        window1_im[BehindW+2*p+1] = ahead1_s2[p].odd.im;
      end
    end
  end

  // Column memories, loop prediction and the source delay line
  logic    [Cols-1:0] wr_en;
  addr_t   [Cols-1:0] wr_addr;
  slot_t   [Cols-1:0] wr_data;
  loop_t   [Cols-1:0] stored_s3;
  loop_t   [Cols-1:0] next_s4;
  logic    [Cols-1:0] event_s4;
  deriv_t  [Cols-1:0] own_deriv_s3;
  fm_sample_t [Cols-1:0] sample_s3;
  deriv_t  [Cols-1:0] own_deriv1_s3;
  fm_sample_t [Cols-1:0] sample1_s3;

  for (genvar c = 0; c < Cols; c++) begin : g_col
    logic signed [GainProdW-1:0] gain1_s2;
    logic signed [GainProdW-1:0] gain2_s2;
    loop_t                       stored_s2;
    fm_sample_t                  sample_s2;
    deriv_t                      deriv_s2;
    fm_sample_t                  sample1_s2;
    deriv_t                      deriv1_s2;
    logic signed [DriftSumW-1:0] drift_sum;
    logic                        drift_sat_s3;
    logic signed [EpochSumW-1:0] base_s3;
    logic signed [EpochSumW-1:0] epoch_sum;
    logic                        clamped;

    fm_ram_1r1w #(
        .Depth (Depth),
        .data_t(slot_t)
    ) u_mem (
        .clk    (clk),
        .rd_en  (rd_en[c]),
        .rd_addr(rd_addr[c]),
        .rd_data(rd_data[c]),
        .wr_en  (wr_en[c]),
        .wr_addr(wr_addr[c]),
        .wr_data(wr_data[c])
    );

    // Loop gains on the last detector
    always_ff @(posedge clk) begin
      gain1_s2   <= $signed({1'b0, g1_s1}) * rd_data[c].phi;
      gain2_s2   <= $signed({1'b0, g2_s1}) * rd_data[c].phi;
      stored_s2  <= {rd_data[c].epoch, rd_data[c].drift};
      sample_s2  <= rd_data[c].sample;
      deriv_s2   <= rd_data[c].deriv;
      sample1_s2 <= rd_data[c].sample1;
      deriv1_s2  <= rd_data[c].deriv1;
    end

    // Drift, rounded as a shift plus the carry of the half LSB, and epoch less the gain step
    assign drift_sum = DriftSumW'(stored_s2.drift) - DriftSumW'(gain2_s2 >>> TimDriftShift) -
        DriftSumW'({1'b0, gain2_s2[TimDriftShift-1]});

    always_ff @(posedge clk) begin
      stored_s3[c]     <= {stored_s2.epoch, sat_drift(drift_sum)};
      drift_sat_s3     <= DriftSumW'(sat_drift(drift_sum)) != drift_sum;
      base_s3          <= EpochSumW'(stored_s2.epoch) - EpochSumW'(gain1_s2);
      sample_s3[c]     <= sample_s2;
      own_deriv_s3[c]  <= meta_s2.init ? '0 : deriv_s2;
      sample1_s3[c]    <= sample1_s2;
      own_deriv1_s3[c] <= meta_s2.init ? '0 : deriv1_s2;
    end

    // Predicted epoch, or the start values at INIT
    assign epoch_sum = base_s3 + EpochSumW'(stored_s3[c].drift);
    assign clamped   = EpochSumW'(clamp_epoch(epoch_sum)) != epoch_sum;

    always_ff @(posedge clk) begin
      if (meta_s3.init) begin
        next_s4[c] <= start_s3;
      end else begin
        next_s4[c] <= {clamp_epoch(epoch_sum), stored_s3[c].drift};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_s4[c] <= 1'b0;
      end else begin
        event_s4[c] <= valid_s3[c] && meta_s3.timing && meta_s3.symbol && meta_s3.first_rep &&
            (drift_sat_s3 || clamped);
      end
    end

    assign rot_valid[c]   = valid_s3[c] && meta_s3.timing && meta_s3.symbol;
    assign rot_sample[c]  = sample_s3[c];
    assign rot_sample1[c] = sample1_s3[c];
  end

  for (genvar c = Cols; c < GMaxAll; c++) begin : g_unused_col
    assign rot_valid[c]   = 1'b0;
    assign rot_sample[c]  = '0;
    assign rot_sample1[c] = '0;
  end

  // Saturation events, one per source and step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_valid <= 1'b0;
      sat_count <= '0;
      sat_ctx   <= '0;
    end else begin
      sat_valid <= event_s4 != '0;
      sat_count <= SatW'($countones(event_s4));
      sat_ctx   <= ctx_s4;
    end
  end

  // Terminal survivor of a FINAL cycle, zero for a context without the timing epoch
  loop_t final_select;
  loop_t final_s4;
  loop_t final_s5;
  loop_t final_s6;

  always_comb begin
    final_select = '0;
    for (int c = 0; c < Cols; c++) begin
      if (valid_s3[c] && meta_s3.last && meta_s3.timing) begin
        final_select = final_select | stored_s3[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    final_s4 <= final_select;
    final_s5 <= final_s4;
    final_s6 <= final_s5;
  end

  assign final_epoch = final_s6.epoch;
  assign final_drift = final_s6.drift;

  // Next sample and derivative at the predicted epoch
  logic signed [Cols-1:0][ EpochW-1:0] interp_epoch;
  logic signed [Cols-1:0][SampleW-1:0] next_re;
  logic signed [Cols-1:0][SampleW-1:0] next_im;
  logic signed [Cols-1:0][ DerivW-1:0] next_deriv_re;
  logic signed [Cols-1:0][ DerivW-1:0] next_deriv_im;
  logic signed [Cols-1:0][SampleW-1:0] next1_re;
  logic signed [Cols-1:0][SampleW-1:0] next1_im;
  logic signed [Cols-1:0][ DerivW-1:0] next1_deriv_re;
  logic signed [Cols-1:0][ DerivW-1:0] next1_deriv_im;

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      interp_epoch[c] = next_s4[c].epoch;
    end
  end

  fm_timing_interp #(
      .CFG(CFG)
  ) u_interp_re (
      .clk   (clk),
      .window(window_re),
      .epoch (interp_epoch),
      .sample(next_re),
      .deriv (next_deriv_re)
  );

  fm_timing_interp #(
      .CFG(CFG)
  ) u_interp_im (
      .clk   (clk),
      .window(window_im),
      .epoch (interp_epoch),
      .sample(next_im),
      .deriv (next_deriv_im)
  );

  fm_timing_interp #(
      .CFG(CFG)
  ) u_interp1_re (
      .clk   (clk),
      .window(window1_re),
      .epoch (interp_epoch),
      .sample(next1_re),
      .deriv (next1_deriv_re)
  );

  fm_timing_interp #(
      .CFG(CFG)
  ) u_interp1_im (
      .clk   (clk),
      .window(window1_im),
      .epoch (interp_epoch),
      .sample(next1_im),
      .deriv (next1_deriv_im)
  );

  // Loop values and the source's own derivative wait for the interpolator
  loop_t  [Cols-1:0] next_line  [  BufStage-NextStage];
  deriv_t [Cols-1:0] deriv_line [BufStage-NextStage+1];
  deriv_t [Cols-1:0] deriv1_line[BufStage-NextStage+1];

  always_ff @(posedge clk) begin
    next_line[0]   <= next_s4;
    deriv_line[0]  <= own_deriv_s3;
    deriv1_line[0] <= own_deriv1_s3;
    for (int s = 1; s < BufStage - NextStage; s++) begin
      next_line[s] <= next_line[s-1];
    end
    for (int s = 1; s <= BufStage - NextStage; s++) begin
      deriv_line[s]  <= deriv_line[s-1];
      deriv1_line[s] <= deriv1_line[s-1];
    end
  end

  // Copy on select
  source_t [GMaxAll-1:0] src_state;
  source_t [GMaxAll-1:0] win_state;

  always_comb begin
    src_state = '0;
    for (int c = 0; c < Cols; c++) begin
      src_state[c].epoch      = next_line[BufStage-NextStage-1][c].epoch;
      src_state[c].drift      = next_line[BufStage-NextStage-1][c].drift;
      src_state[c].own_deriv  = deriv_line[BufStage-NextStage][c];
      src_state[c].sample.re  = next_re[c];
      src_state[c].sample.im  = next_im[c];
      src_state[c].deriv.re   = next_deriv_re[c];
      src_state[c].deriv.im   = next_deriv_im[c];
      src_state[c].own_deriv1 = deriv1_line[BufStage-NextStage][c];
      src_state[c].sample1.re = next1_re[c];
      src_state[c].sample1.im = next1_im[c];
      src_state[c].deriv1.re  = next1_deriv_re[c];
      src_state[c].deriv1.im  = next1_deriv_im[c];
    end
  end

  fm_survivor_buf #(
      .CFG       (CFG),
      .state_t   (source_t),
      .InStage   (BufStage),
      .RamBuffers(CFG.g_max == 4'd1)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .src_state(src_state),
      .sel      (sel),
      .win_state(win_state)
  );

  // Select lanes, every destination of every context
  typedef struct packed {
    logic               valid;
    logic               init;
    logic               bank;
    logic [RowBits-1:0] row;
  } lane_ctl_t;

  lane_ctl_t [Cols-1:0] lane_s15;
  lane_ctl_t [Cols-1:0] lane_s16;
  lane_ctl_t [Cols-1:0] lane_s17;
  lane_ctl_t [Cols-1:0] lane_s18;
  logic                 sel_write;

  assign sel_write = sel.valid && sel.step != StepFinal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_s15 <= '0;
      lane_s16 <= '0;
      lane_s17 <= '0;
      lane_s18 <= '0;
    end else begin
      for (int c = 0; c < Cols; c++) begin
        lane_s15[c].valid <= sel_write && sel.lane[c].valid;
        lane_s15[c].init  <= sel.step == StepInit;
        lane_s15[c].bank  <= sel.bank;
        lane_s15[c].row   <= sel.lane[c].row[RowBits-1:0];
      end
      lane_s16 <= lane_s15;
      lane_s17 <= lane_s16;
      lane_s18 <= lane_s17;
    end
  end

  // Detector Re{conj(eps)·r'} from the winner's derivatives, summed over the antennas. The
  // second antenna's derivative is zero in a one-antenna context.
  for (genvar c = 0; c < Cols; c++) begin : g_update
    source_t                     win_s16;
    source_t                     win_s17;
    kept_t                       win_s18;
    logic signed [     DotW-1:0] dot_re_s18;
    logic signed [     DotW-1:0] dot_im_s18;
    logic signed [     DotW-1:0] dot1_re_s18;
    logic signed [     DotW-1:0] dot1_im_s18;
    logic signed [DetectorW-1:0] detector;
    logic signed [  TimPhiW-1:0] phi;

    always_ff @(posedge clk) begin
      win_s16 <= win_state[c];
      win_s17 <= win_s16;
      win_s18 <= '{
          loop: '{epoch: win_s17.epoch, drift: win_s17.drift},
          sample : win_s17.sample,
          deriv: win_s17.deriv,
          sample1: win_s17.sample1,
          deriv1: win_s17.deriv1
      };
      dot_re_s18 <= sel_eps[c].re * win_s17.own_deriv.re;
      dot_im_s18 <= sel_eps[c].im * win_s17.own_deriv.im;
      dot1_re_s18 <= sel_eps1[c].re * win_s17.own_deriv1.re;
      dot1_im_s18 <= sel_eps1[c].im * win_s17.own_deriv1.im;
    end

    // One carry-save sum of the four products and the rounding half
    assign detector = DetectorW'(dot_re_s18) + DetectorW'(dot_im_s18) + DetectorW'(dot1_re_s18) +
        DetectorW'(dot1_im_s18) + DetectorW'(2 ** (TimPhiShift - 1));
    // INIT stores a zero detector even where the error is unknown
    assign phi = lane_s18[c].init ? '0 : sat_phi(detector >>> TimPhiShift);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_en[c] <= 1'b0;
      end else begin
        wr_en[c] <= lane_s18[c].valid;
      end
    end

    always_ff @(posedge clk) begin
      wr_addr[c]         <= {lane_s18[c].bank, lane_s18[c].row};
      wr_data[c].epoch   <= win_s18.loop.epoch;
      wr_data[c].drift   <= win_s18.loop.drift;
      wr_data[c].phi     <= phi;
      wr_data[c].sample  <= win_s18.sample;
      wr_data[c].deriv   <= win_s18.deriv;
      wr_data[c].sample1 <= win_s18.sample1;
      wr_data[c].deriv1  <= win_s18.deriv1;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{sel_eps, sel_eps1, win_state, meta_s3.two};

  // Assertions
`ifndef SYNTHESIS
  a_final_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue.valid && issue.step == StepFinal |-> $onehot(
      rd_en
  ));

  a_final_read_one :
  assert property (@(posedge clk) disable iff (!rst_n) meta_s3.last && valid_s3 != '0 |-> $onehot(
      valid_s3
  ));

  for (genvar c = 0; c < GMaxAll; c++) begin : g_sva_col
    if (c < Cols) begin : g_used
      a_issue_row_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue.valid && issue.src[c].valid |-> 32'(issue.src[c].row) < RowsPerBank);

      a_sel_row_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          sel.valid && sel.lane[c].valid |-> 32'(sel.lane[c].row) < RowsPerBank);

      a_write_known :
      assert property (@(posedge clk) disable iff (!rst_n) wr_en[c] |-> !$isunknown(wr_addr[c]));

      a_no_bank_race :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_en[c] && wr_en[c] |-> rd_addr[c] != wr_addr[c]);
    end else begin : g_unused
      a_no_issue_beyond_build :
      assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> !issue.src[c].valid);

      a_no_select_beyond_build :
      assert property (@(posedge clk) disable iff (!rst_n) sel.valid |-> !sel.lane[c].valid);
    end
  end

  // Antenna 1 of a one-antenna context: the interpolated sample and derivative, the slot write
  // and the rotator sample read back from the slot
  logic [Depth-1:0] quiet_q     [Cols];
  logic             symbol_step;

  // The memory is not reset, so a slot counts as quiet only once a write left its antenna-1
  // part zero. The formal twin reads slots that no step of the burst wrote.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Cols; c++) begin
        quiet_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Cols; c++) begin
        if (wr_en[c]) begin
          quiet_q[c][wr_addr[c]] <= wr_data[c].sample1 == '0 && wr_data[c].deriv1 == '0;
        end
      end
    end
  end

  assign symbol_step = issue.step == StepTrain || issue.step == StepData || issue.step == StepTail;

  for (genvar c = 0; c < Cols; c++) begin : g_sva_one_antenna
    a_one_antenna_next_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue.valid && issue.src[c].valid && !issue.cfg.two_antennas |->
        ##BufStage src_state[c].sample1 == '0 && src_state[c].deriv1 == '0);

    a_one_antenna_slot_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel.valid && sel.step != StepFinal && sel.lane[c].valid && !sel.cfg.two_antennas |->
        ##(StWrite - StSel) wr_en[c] && wr_data[c].sample1 == '0 && wr_data[c].deriv1 == '0);

    a_one_antenna_rotator_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_en[c] && quiet_q[c][rd_addr[c]] && issue.cfg.tim_on && symbol_step &&
        !issue.cfg.two_antennas |-> ##StRotIn rot_sample1[c] == '0);
  end
`endif

endmodule
