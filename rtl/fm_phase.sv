// Per-survivor phase and frequency with the sample rotator.
// Every survivor slot holds theta and omega in its column memory. Sources are read at issue,
// the step's sample is rotated by -theta for the branch lanes, and the source values travel
// with y' to the select stage. There each destination takes its winner's values, runs one
// step of the second-order loop on the winning error and writes the result to the other bank.
// A two-antenna context rotates the second antenna's sample by the same theta, and its
// detector sums both antennas' terms before the one rounding.
module fm_phase
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  fm_issue_t                 issue,
    input  fm_sample_t  [GMaxAll-1:0] rot_in,
    input  fm_sample_t  [GMaxAll-1:0] rot_in1,
    input  logic        [GMaxAll-1:0] tim_rot_valid,
    input  fm_sample_t  [GMaxAll-1:0] tim_rot,
    input  fm_sample_t  [GMaxAll-1:0] tim_rot1,
    input  fm_sel_t                   sel,
    output fm_cy_t      [GMaxAll-1:0] fwd_y,
    output fm_cy_t      [GMaxAll-1:0] fwd_y1,
    output fm_cy_t      [GMaxAll-1:0] sel_eps,
    output fm_cy_t      [GMaxAll-1:0] sel_eps1,
    output logic        [ PhaseW-1:0] final_phase,
    output logic signed [  FreqW-1:0] final_freq
);

  localparam int unsigned Cols = int'(CFG.g_max);
  localparam int unsigned RowsPerBank = int'(CFG.slots) / Cols;
  localparam int unsigned RowBits = $clog2(RowsPerBank);
  localparam int unsigned Depth = 2 * RowsPerBank;
  localparam int unsigned AddrW = RowBits + 1;
  localparam int unsigned ProdW = SampleW + TrigW;
  localparam int unsigned RotShift = 12;
  localparam int unsigned PhiProdW = 2 * YW;
  localparam int unsigned DetectorW = PhiProdW + 2;  // four products
  localparam int unsigned PhiShift = 6;
  localparam int unsigned GainProdW = GainW + 1 + PhiW;
  localparam int unsigned ThetaShift = 2;
  localparam int unsigned OmegaShift = 10;
  localparam int unsigned IdxLow = PhaseW - TrigIdxW;

  typedef struct packed {
    logic [PhaseW-1:0]       theta;
    logic signed [FreqW-1:0] omega;
  } phase_t;

  // Source values kept with the survivor until the select stage
  typedef struct packed {
    fm_cy_t                  y_rot;
    phase_t                  loop;
    logic signed [TrigW-1:0] cos_value;
    logic signed [TrigW-1:0] sin_value;
    logic                    two;         // two-antenna context
    fm_cy_t                  ant1_y_rot;
  } source_t;

  typedef logic [AddrW-1:0] addr_t;

  function automatic logic signed [PhiW-1:0] sat_phi(input logic signed [DetectorW-1:0] value);
    logic signed [DetectorW-1:0] high;
    logic signed [DetectorW-1:0] low;
    high = DetectorW'(2 ** (PhiW - 1) - 1);
    low  = -high - 1;
    if (value > high) return PhiW'(high);
    if (value < low) return PhiW'(low);
    return PhiW'(value);
  endfunction

  function automatic logic signed [YW-1:0] sat_eps(input logic signed [2*TrigW:0] value);
    logic signed [2*TrigW:0] high;
    logic signed [2*TrigW:0] low;
    high = (2 * TrigW + 1)'(2 ** (YW - 1) - 1);
    low  = -high - 1;
    if (value > high) return YW'(high);
    if (value < low) return YW'(low);
    return YW'(value);
  endfunction

  function automatic logic signed [FreqW-1:0] sat_freq(input logic signed [FreqW:0] value);
    logic signed [FreqW:0] high;
    logic signed [FreqW:0] low;
    high = (FreqW + 1)'(2 ** (FreqW - 1) - 1);
    low  = -high - 1;
    if (value > high) return FreqW'(high);
    if (value < low) return FreqW'(low);
    return FreqW'(value);
  endfunction

  // Issue side

  logic   [Cols-1:0] rd_en;
  addr_t  [Cols-1:0] rd_addr;
  phase_t [Cols-1:0] rd_data;

  logic   [Cols-1:0] valid_s1;
  logic   [Cols-1:0] valid_s2;
  logic   [Cols-1:0] valid_s3;
  logic   [Cols-1:0] valid_s4;
  logic   [Cols-1:0] valid_s5;
  logic              two_s1;
  logic              two_s2;
  logic              two_s3;

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      rd_en[c]   = issue.valid && issue.src[c].valid;
      rd_addr[c] = {issue.bank, issue.src[c].row[RowBits-1:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= '0;
      valid_s2 <= '0;
      valid_s3 <= '0;
      valid_s4 <= '0;
      valid_s5 <= '0;
      two_s1   <= 1'b0;
      two_s2   <= 1'b0;
      two_s3   <= 1'b0;
    end else begin
      valid_s1 <= rd_en;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      two_s1   <= issue.cfg.two_antennas;
      two_s2   <= two_s1;
      two_s3   <= two_s2;
    end
  end

  // Column memories, rotation and source delay line

  source_t [Cols-1:0] source_s6;
  phase_t  [Cols-1:0] state_s5;

  // Update side, carried per select lane
  typedef struct packed {
    logic               valid;
    logic               init;
    logic               bank;
    logic [RowBits-1:0] row;
  } lane_ctl_t;

  typedef struct packed {
    logic [GainW-1:0] g1;
    logic [GainW-1:0] g2;
  } gains_t;

  gains_t                  gains_s15;
  gains_t                  gains_s16;
  gains_t                  gains_s17;
  phase_t                  init_s15;
  phase_t                  init_s16;
  phase_t                  init_s17;
  phase_t                  init_s18;
  lane_ctl_t [   Cols-1:0] lane_s15;
  lane_ctl_t [   Cols-1:0] lane_s16;
  lane_ctl_t [   Cols-1:0] lane_s17;
  lane_ctl_t [   Cols-1:0] lane_s18;
  fm_cy_t    [   Cols-1:0] error_s15;
  fm_cy_t    [   Cols-1:0] error1_s15;
  source_t   [GMaxAll-1:0] win_state;
  logic      [   Cols-1:0] wr_en;
  addr_t     [   Cols-1:0] wr_addr;
  phase_t    [   Cols-1:0] wr_data;

  for (genvar c = 0; c < Cols; c++) begin : g_col
    phase_t                     state_s2;
    phase_t                     state_s3;
    phase_t                     state_s4;
    logic        [TrigIdxW-1:0] idx_s2;
    logic signed [   TrigW-1:0] cos_s2;
    logic signed [   TrigW-1:0] sin_s2;
    logic signed [   TrigW-1:0] cos_s3;
    logic signed [   TrigW-1:0] sin_s3;
    logic signed [   TrigW-1:0] cos_s4;
    logic signed [   TrigW-1:0] sin_s4;
    logic signed [   TrigW-1:0] cos_s5;
    logic signed [   TrigW-1:0] sin_s5;
    logic signed [   ProdW-1:0] re_cos_s4;
    logic signed [   ProdW-1:0] im_sin_s4;
    logic signed [   ProdW-1:0] im_cos_s4;
    logic signed [   ProdW-1:0] re_sin_s4;
    logic signed [     ProdW:0] rot_re;
    logic signed [     ProdW:0] rot_im;
    fm_sample_t                 sample_s3;
    fm_cy_t                     y_s5;
    logic signed [   ProdW-1:0] re1_cos_s4;
    logic signed [   ProdW-1:0] im1_sin_s4;
    logic signed [   ProdW-1:0] im1_cos_s4;
    logic signed [   ProdW-1:0] re1_sin_s4;
    logic signed [     ProdW:0] rot1_re;
    logic signed [     ProdW:0] rot1_im;
    fm_sample_t                 sample1_s3;
    fm_cy_t                     y1_s5;
    logic                       two_s4;
    logic                       two_s5;

    fm_ram_1r1w #(
        .Depth (Depth),
        .data_t(phase_t)
    ) u_mem (
        .clk    (clk),
        .rd_en  (rd_en[c]),
        .rd_addr(rd_addr[c]),
        .rd_data(rd_data[c]),
        .wr_en  (wr_en[c]),
        .wr_addr(wr_addr[c]),
        .wr_data(wr_data[c])
    );

    // Table index, rounded to the nearest entry
    always_ff @(posedge clk) begin
      idx_s2   <= rd_data[c].theta[PhaseW-1:IdxLow] + TrigIdxW'(rd_data[c].theta[IdxLow-1]);
      state_s2 <= rd_data[c];
    end

    fm_trig_table u_trig (
        .idx      (idx_s2),
        .cos_value(cos_s2),
        .sin_value(sin_s2)
    );

    always_ff @(posedge clk) begin
      cos_s3   <= cos_s2;
      sin_s3   <= sin_s2;
      state_s3 <= state_s2;
    end

    // Products, on the interpolated sample in timing mode
    assign sample_s3 = tim_rot_valid[c] ? tim_rot[c] : rot_in[c];

    // The second antenna reads as zero in a one-antenna context
    always_comb begin
      sample1_s3 = '0;
      if (two_s3) sample1_s3 = tim_rot_valid[c] ? tim_rot1[c] : rot_in1[c];
    end

    always_ff @(posedge clk) begin
      re_cos_s4 <= sample_s3.re * cos_s3;
      im_sin_s4 <= sample_s3.im * sin_s3;
      im_cos_s4 <= sample_s3.im * cos_s3;
      re_sin_s4 <= sample_s3.re * sin_s3;
      state_s4  <= state_s3;
      cos_s4    <= cos_s3;
      sin_s4    <= sin_s3;
    end

    always_ff @(posedge clk) begin
      re1_cos_s4 <= sample1_s3.re * cos_s3;
      im1_sin_s4 <= sample1_s3.im * sin_s3;
      im1_cos_s4 <= sample1_s3.im * cos_s3;
      re1_sin_s4 <= sample1_s3.re * sin_s3;
      two_s4     <= two_s3;
    end

    // Sums, rounded by 12 bits
    assign rot_re  = re_cos_s4 + im_sin_s4 + (ProdW + 1)'(2 ** (RotShift - 1));
    assign rot_im  = im_cos_s4 - re_sin_s4 + (ProdW + 1)'(2 ** (RotShift - 1));
    assign rot1_re = re1_cos_s4 + im1_sin_s4 + (ProdW + 1)'(2 ** (RotShift - 1));
    assign rot1_im = im1_cos_s4 - re1_sin_s4 + (ProdW + 1)'(2 ** (RotShift - 1));

    always_ff @(posedge clk) begin
      y_s5.re     <= YW'(rot_re >>> RotShift);
      y_s5.im     <= YW'(rot_im >>> RotShift);
      state_s5[c] <= state_s4;
      cos_s5      <= cos_s4;
      sin_s5      <= sin_s4;
      y1_s5.re    <= YW'(rot1_re >>> RotShift);
      y1_s5.im    <= YW'(rot1_im >>> RotShift);
      two_s5      <= two_s4;
    end

    always_ff @(posedge clk) begin
      source_s6[c].y_rot      <= y_s5;
      source_s6[c].loop       <= state_s5[c];
      source_s6[c].cos_value  <= cos_s5;
      source_s6[c].sin_value  <= sin_s5;
      source_s6[c].two        <= two_s5;
      source_s6[c].ant1_y_rot <= y1_s5;
    end

    assign fwd_y[c]  = source_s6[c].y_rot;
    assign fwd_y1[c] = source_s6[c].ant1_y_rot;
  end

  for (genvar c = Cols; c < GMaxAll; c++) begin : g_unused_col
    logic unused_rot_in;
    assign unused_rot_in = ^{rot_in[c], rot_in1[c], tim_rot_valid[c], tim_rot[c], tim_rot1[c]};
    assign fwd_y[c] = '0;
    assign fwd_y1[c] = '0;
    assign sel_eps[c] = '0;
    assign sel_eps1[c] = '0;
  end

  // Terminal survivor of a FINAL cycle
  phase_t final_select;
  phase_t final_value;

  always_comb begin
    final_select = '0;
    for (int c = 0; c < Cols; c++) begin
      final_select = final_select | (valid_s5[c] ? state_s5[c] : '0);
    end
  end

  always_ff @(posedge clk) begin
    final_value <= final_select;
  end

  assign final_phase = final_value.theta;
  assign final_freq  = final_value.omega;

  // Copy on select

  source_t [GMaxAll-1:0] src_state;

  always_comb begin
    src_state = '0;
    for (int c = 0; c < Cols; c++) begin
      src_state[c] = source_s6[c];
    end
  end

  fm_survivor_buf #(
      .CFG    (CFG),
      .state_t(source_t),
      .InStage(StFwd)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .src_state(src_state),
      .sel      (sel),
      .win_state(win_state)
  );

  if (Cols < GMaxAll) begin : g_unused_lanes
    logic unused_win;
    assign unused_win = ^win_state[GMaxAll-1:Cols];
  end

  // Select bus fields for the update
  logic sel_write;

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

  always_ff @(posedge clk) begin
    gains_s15.g1 <= sel.cfg.g1;
    gains_s15.g2 <= sel.cfg.g2;
    gains_s16    <= gains_s15;
    gains_s17    <= gains_s16;
    init_s15     <= {sel.init.phase, sel.init.freq};
    init_s16     <= init_s15;
    init_s17     <= init_s16;
    init_s18     <= init_s17;
    for (int c = 0; c < Cols; c++) begin
      error_s15[c]  <= sel.lane[c].e;
      error1_s15[c] <= sel.lane[c].ant1_e;
    end
  end

  // Loop update. The detector uses Im{y' conj(s_hat)} = y'.re e.im - y'.im e.re, which equals
  // the specification's form exactly and saves the subtraction stage for s_hat. The second
  // antenna's y' is zero in a one-antenna context, so its two products vanish there.
  for (genvar c = 0; c < Cols; c++) begin : g_update
    logic signed [ PhiProdW-1:0] cross_re_s16;
    logic signed [ PhiProdW-1:0] cross_im_s16;
    logic signed [ PhiProdW-1:0] cross1_re_s16;
    logic signed [ PhiProdW-1:0] cross1_im_s16;
    logic        [   PhaseW-1:0] base_s16;
    logic signed [    FreqW-1:0] omega_s16;
    logic signed [DetectorW-1:0] detector;
    logic signed [     PhiW-1:0] phi_s17;
    logic        [   PhaseW-1:0] base_s17;
    logic signed [    FreqW-1:0] omega_s17;
    logic signed [GainProdW-1:0] gain1_s18;
    logic signed [GainProdW-1:0] gain2_s18;
    logic        [   PhaseW-1:0] base_s18;
    logic signed [    FreqW-1:0] omega_s18;
    logic        [   PhaseW-1:0] theta_step;
    logic signed [      FreqW:0] omega_half;
    logic signed [      FreqW:0] omega_step;
    logic signed [      FreqW:0] omega_sum;
    phase_t                      next_value;

    // Detector products and theta + omega
    always_ff @(posedge clk) begin
      cross_re_s16  <= win_state[c].y_rot.re * error_s15[c].im;
      cross_im_s16  <= win_state[c].y_rot.im * error_s15[c].re;
      cross1_re_s16 <= win_state[c].ant1_y_rot.re * error1_s15[c].im;
      cross1_im_s16 <= win_state[c].ant1_y_rot.im * error1_s15[c].re;
      base_s16      <= win_state[c].loop.theta + PhaseW'(win_state[c].loop.omega);
      omega_s16     <= win_state[c].loop.omega;
    end

    // Phase error, both antennas summed in one carry-save tree ahead of the rounding
    assign detector = DetectorW'(cross_re_s16) - DetectorW'(cross_im_s16) +
        DetectorW'(cross1_re_s16) - DetectorW'(cross1_im_s16) + DetectorW'(2 ** (PhiShift - 1));

    always_ff @(posedge clk) begin
      phi_s17   <= sat_phi(detector >>> PhiShift);
      base_s17  <= base_s16;
      omega_s17 <= omega_s16;
    end

    // Loop gains
    always_ff @(posedge clk) begin
      gain1_s18 <= $signed({1'b0, gains_s17.g1}) * phi_s17;
      gain2_s18 <= $signed({1'b0, gains_s17.g2}) * phi_s17;
      base_s18  <= base_s17;
      omega_s18 <= omega_s17;
    end

    // Rounded steps as a shift plus the carry of the half LSB
    assign theta_step = PhaseW'(gain1_s18 >>> ThetaShift) + PhaseW'(gain1_s18[ThetaShift-1]);
    assign omega_half = {{FreqW{1'b0}}, gain2_s18[OmegaShift-1]};
    assign omega_step = (FreqW + 1)'(gain2_s18 >>> OmegaShift) + omega_half;
    assign omega_sum  = (FreqW + 1)'(omega_s18) + omega_step;

    always_comb begin
      if (lane_s18[c].init) begin
        next_value = init_s18;
      end else begin
        next_value.theta = base_s18 + theta_step;
        next_value.omega = sat_freq(omega_sum);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_en[c] <= 1'b0;
      end else begin
        wr_en[c] <= lane_s18[c].valid;
      end
    end

    always_ff @(posedge clk) begin
      wr_addr[c] <= {lane_s18[c].bank, lane_s18[c].row};
      wr_data[c] <= next_value;
    end
  end

  // Winning errors in the frame ahead of the rotator, e·(C + jS), for the front filter and the
  // timing loop
  for (genvar c = 0; c < Cols; c++) begin : g_eps
    logic signed [2*TrigW-1:0] e_cos_re_s16;
    logic signed [2*TrigW-1:0] e_sin_im_s16;
    logic signed [2*TrigW-1:0] e_cos_im_s16;
    logic signed [2*TrigW-1:0] e_sin_re_s16;
    logic signed [  2*TrigW:0] eps_re;
    logic signed [  2*TrigW:0] eps_im;
    logic signed [2*TrigW-1:0] e1_cos_re_s16;
    logic signed [2*TrigW-1:0] e1_sin_im_s16;
    logic signed [2*TrigW-1:0] e1_cos_im_s16;
    logic signed [2*TrigW-1:0] e1_sin_re_s16;
    logic signed [  2*TrigW:0] eps1_re;
    logic signed [  2*TrigW:0] eps1_im;
    logic                      two_s16;

    always_ff @(posedge clk) begin
      e_cos_re_s16 <= error_s15[c].re * win_state[c].cos_value;
      e_sin_im_s16 <= error_s15[c].im * win_state[c].sin_value;
      e_cos_im_s16 <= error_s15[c].im * win_state[c].cos_value;
      e_sin_re_s16 <= error_s15[c].re * win_state[c].sin_value;
    end

    always_ff @(posedge clk) begin
      e1_cos_re_s16 <= error1_s15[c].re * win_state[c].cos_value;
      e1_sin_im_s16 <= error1_s15[c].im * win_state[c].sin_value;
      e1_cos_im_s16 <= error1_s15[c].im * win_state[c].cos_value;
      e1_sin_re_s16 <= error1_s15[c].re * win_state[c].sin_value;
      two_s16       <= win_state[c].two;
    end

    assign eps_re  = e_cos_re_s16 - e_sin_im_s16 + (2 * TrigW + 1)'(2 ** (TrigFrac - 1));
    assign eps_im  = e_cos_im_s16 + e_sin_re_s16 + (2 * TrigW + 1)'(2 ** (TrigFrac - 1));
    assign eps1_re = e1_cos_re_s16 - e1_sin_im_s16 + (2 * TrigW + 1)'(2 ** (TrigFrac - 1));
    assign eps1_im = e1_cos_im_s16 + e1_sin_re_s16 + (2 * TrigW + 1)'(2 ** (TrigFrac - 1));

    always_ff @(posedge clk) begin
      sel_eps[c].re <= sat_eps(eps_re >>> TrigFrac);
      sel_eps[c].im <= sat_eps(eps_im >>> TrigFrac);
    end

    // The select bus does not carry the antenna count, so the source's own flag zeroes it
    always_ff @(posedge clk) begin
      sel_eps1[c].re <= two_s16 ? sat_eps(eps1_re >>> TrigFrac) : '0;
      sel_eps1[c].im <= two_s16 ? sat_eps(eps1_im >>> TrigFrac) : '0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic issue_final_s5;
  logic [4:0] issue_final_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_final_pipe <= '0;
    end else begin
      issue_final_pipe <= {issue_final_pipe[3:0], issue.valid && issue.step == StepFinal};
    end
  end

  assign issue_final_s5 = issue_final_pipe[4];

  a_final_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) issue_final_s5 |-> $onehot(valid_s5));

  a_final_cycle_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue.valid && issue.step == StepFinal |-> $onehot(
      rd_en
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
    end else begin : g_unused
      a_no_issue_beyond_build :
      assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> !issue.src[c].valid);

      a_no_select_beyond_build :
      assert property (@(posedge clk) disable iff (!rst_n) sel.valid |-> !sel.lane[c].valid);
    end
  end

  // Antenna 1 of a one-antenna context
  a_one_antenna_forward_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue.valid && !issue.cfg.two_antennas |-> ##StFwd fwd_y1 == '0);

  // INIT has no winner, so its error is left out
  for (genvar c = 0; c < Cols; c++) begin : g_sva_eps1
    a_one_antenna_eps_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel.valid && sel.step != StepInit && sel.step != StepFinal && sel.lane[c].valid &&
        !sel.cfg.two_antennas |-> ##(StEps - StSel) sel_eps1[c] == '0);
  end
`endif

endmodule
