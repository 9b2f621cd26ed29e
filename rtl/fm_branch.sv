// Branch lanes: candidate errors, branch metrics and subset minimum
//
// Every lane takes one candidate (source column c, branch label x_base + j, parallel index p)
// of an issue cycle, forms its error against the forward bus of column c and the squared
// distance, and a compare tree keeps the best candidate of each subset and, per parallel-index
// bit, the best allowed symbol on the other side of that bit. Each lane's subset label
// is taken from its column's code row right after issue, and it travels with the other issue
// fields so that the lane labels are ready when the forward bus arrives at StFwd. In a
// two-antenna context a lane forms the second antenna's error as well, and the metric comes from
// the sum of both squared distances. The results leave at StBm indexed by c * 2^xc + j.
module fm_branch
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  fm_issue_t                issue,
    input  fm_fwd_t   [ GMaxAll-1:0] fwd,
    output fm_bm_t    [LanesAll-1:0] bm
);

  localparam int unsigned Lanes = int'(CFG.lanes);
  localparam int unsigned LanesLog = $clog2(Lanes);
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned MLogMax = $clog2(int'(CFG.m_max));
  localparam int unsigned PLogMax = (MLogMax < LanesLog) ? MLogMax : LanesLog;
  localparam int unsigned EarlyLevels = (PLogMax < 2) ? PLogMax : 2;
  localparam int unsigned LateLevels = PLogMax - EarlyLevels;
  localparam int unsigned EarlyW = $clog2(EarlyLevels + 1);
  localparam int unsigned LateW = (LateLevels > 0) ? $clog2(LateLevels + 1) : 1;
  localparam int unsigned ControlDelay = StFwd - 1;
  localparam int unsigned TableEntries = fm_table_entries(CFG);
  localparam int unsigned XcLogMax = 4;
  localparam int unsigned SumW = 29;
  localparam int unsigned ErrorShift = 11;
  localparam int unsigned SquareW = 2 * YW;
  localparam int unsigned DistanceW = SquareW + 1;

  localparam logic signed [YW-1:0] ErrorMax = {1'b0, {(YW - 1) {1'b1}}};
  localparam logic signed [YW-1:0] ErrorMin = {1'b1, {(YW - 1) {1'b0}}};

  // Point component as shift-and-add selects (magnitudes 0, 8, 17 and 24 only)
  typedef struct packed {
    logic negative;
    logic sixteen;
    logic eight;
    logic one;
  } factor_t;

  typedef struct packed {
    fm_step_e                     step;
    logic [LabelW-1:0]            known;
    logic [LabelW-1:0]            x_base;
    logic [2:0]                   m_log;
    logic [3:0]                   nu;
    logic [2:0]                   z;
    logic [3:0]                   bm_shift;
    logic                         two_antennas;
    logic [2:0]                   g_log;
    logic [2:0]                   xc_log;
    logic [2:0]                   p_log;
    logic [Lanes-1:0][LabelW-1:0] subset;
    logic [GMaxAll-1:0]           src_valid;
  } control_t;

  typedef struct packed {
    logic [3:0] bm_shift;
    logic       two_antennas;
    logic [2:0] p_log;
  } late_t;

  typedef struct packed {
    logic              allowed;
    logic [ColW-1:0]   column;
    logic [LabelW-1:0] p;
    logic [LabelW-1:0] label;
    factor_t           re_factor;
    factor_t           im_factor;
  } lane_t;

  typedef struct packed {
    logic [LabelW-1:0] p;
    logic [LabelW-1:0] label;
    fm_cy_t            e;
    fm_cy_t            ant1_e;
  } error_t;

  typedef struct packed {
    error_t             error;
    logic [SquareW-1:0] re_square;
    logic [SquareW-1:0] im_square;
    logic [SquareW-1:0] ant1_re_square;
    logic [SquareW-1:0] ant1_im_square;
  } square_t;

  typedef struct packed {
    logic [BmW-1:0] bm;
    error_t         error;
  } leaf_t;

  typedef fm_bm_t node_t;

  typedef struct packed {
    logic       allowed;
    logic [2:0] flip_valid;
  } flags_t;

  function automatic factor_t point_factor(input logic signed [PointW-1:0] component);
    case (component)
      6'sd8:   return '{negative: 1'b0, sixteen: 1'b0, eight: 1'b1, one: 1'b0};
      6'sd17:  return '{negative: 1'b0, sixteen: 1'b1, eight: 1'b0, one: 1'b1};
      6'sd24:  return '{negative: 1'b0, sixteen: 1'b1, eight: 1'b1, one: 1'b0};
      -6'sd8:  return '{negative: 1'b1, sixteen: 1'b0, eight: 1'b1, one: 1'b0};
      -6'sd17: return '{negative: 1'b1, sixteen: 1'b1, eight: 1'b0, one: 1'b1};
      -6'sd24: return '{negative: 1'b1, sixteen: 1'b1, eight: 1'b1, one: 1'b0};
      default: return '0;
    endcase
  endfunction

  function automatic logic signed [SumW-1:0] scaled(input logic signed [TapW-1:0] tap,
                                                    input factor_t factor);
    logic signed [SumW-1:0] wide;
    logic signed [SumW-1:0] high;
    logic signed [SumW-1:0] low;
    wide = SumW'(tap);
    high = factor.sixteen ? wide <<< 4 : '0;
    low  = factor.eight ? wide <<< 3 : (factor.one ? wide : '0);
    return factor.negative ? -(high + low) : high + low;
  endfunction

  function automatic logic signed [YW-1:0] saturate(input logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] shifted;
    shifted = value >>> ErrorShift;
    if (shifted > SumW'(ErrorMax)) return ErrorMax;
    if (shifted < SumW'(ErrorMin)) return ErrorMin;
    return YW'(shifted);
  endfunction

  // Candidate error of one antenna
  // The y' term, the ISI and the four shift-and-add partial products form one carry-save sum.
  // Adding half an LSB is an OR because the low bits of y' * 2^11 are zero.
  function automatic fm_cy_t candidate_error(input fm_cy_t y_rot, input fm_isi_t isi,
                                             input fm_tap_t f0, input factor_t re_factor,
                                             input factor_t im_factor);
    logic signed [SumW-1:0] re_sum;
    logic signed [SumW-1:0] im_sum;
    fm_cy_t error;
    re_sum = SumW'($signed({y_rot.re, 1'b1, (ErrorShift - 1)'(0)})) - SumW'(isi.re) -
        scaled(f0.re, re_factor) + scaled(f0.im, im_factor);
    im_sum = SumW'($signed({y_rot.im, 1'b1, (ErrorShift - 1)'(0)})) - SumW'(isi.im) -
        scaled(f0.re, im_factor) - scaled(f0.im, re_factor);
    error.re = saturate(re_sum);
    error.im = saturate(im_sum);
    return error;
  endfunction

  function automatic node_t with_flags(input node_t node, input flags_t flags);
    node_t result;
    result = node;
    result.allowed = flags.allowed;
    result.flip_valid = flags.flip_valid;
    return result;
  endfunction

  // Order (allowed first, bm, p) with the lower p on the left
  function automatic logic flip_upper_first(input logic lower_valid, input logic [BmW-1:0] lower_bm,
                                            input logic upper_valid,
                                            input logic [BmW-1:0] upper_bm);
    return upper_valid && (!lower_valid || upper_bm < lower_bm);
  endfunction

  // Lower and upper differ in parallel-index bit level. That bit's flip is the other half's
  // minimum. A lower bit's flip is the better of the winning half's own flip and the best
  // symbol of the other half on the far side of that bit, and we form both outcomes ahead of
  // the main compare to keep it off the path.
  function automatic node_t subset_merge(input node_t lower, input node_t upper,
                                         input int unsigned level);
    logic  upper_first;
    node_t result;
    upper_first = (upper.allowed && !lower.allowed) ||
        (upper.allowed == lower.allowed && upper.bm < lower.bm);
    result = upper_first ? upper : lower;
    for (int unsigned t = 0; t < 3; t++) begin
      logic far_valid;
      logic [BmW-1:0] far_bm;
      logic [LabelW-1:0] far_label;
      logic keep_valid;
      logic [BmW-1:0] keep_bm;
      logic [LabelW-1:0] keep_label;
      if (t == level) begin
        result.flip_valid[t] = upper_first ? lower.allowed : upper.allowed;
        result.flip_bm[t]    = upper_first ? lower.bm : upper.bm;
        result.flip_label[t] = upper_first ? lower.label : upper.label;
      end else if (t < level) begin
        if (upper_first) begin
          far_valid  = (lower.p[t] != upper.p[t]) ? lower.allowed : lower.flip_valid[t];
          far_bm     = (lower.p[t] != upper.p[t]) ? lower.bm : lower.flip_bm[t];
          far_label  = (lower.p[t] != upper.p[t]) ? lower.label : lower.flip_label[t];
          keep_valid = upper.flip_valid[t];
          keep_bm    = upper.flip_bm[t];
          keep_label = upper.flip_label[t];
          if (flip_upper_first(far_valid, far_bm, keep_valid, keep_bm)) begin
            result.flip_valid[t] = keep_valid;
            result.flip_bm[t]    = keep_bm;
            result.flip_label[t] = keep_label;
          end else begin
            result.flip_valid[t] = far_valid;
            result.flip_bm[t]    = far_bm;
            result.flip_label[t] = far_label;
          end
        end else begin
          far_valid  = (upper.p[t] != lower.p[t]) ? upper.allowed : upper.flip_valid[t];
          far_bm     = (upper.p[t] != lower.p[t]) ? upper.bm : upper.flip_bm[t];
          far_label  = (upper.p[t] != lower.p[t]) ? upper.label : upper.flip_label[t];
          keep_valid = lower.flip_valid[t];
          keep_bm    = lower.flip_bm[t];
          keep_label = lower.flip_label[t];
          if (flip_upper_first(keep_valid, keep_bm, far_valid, far_bm)) begin
            result.flip_valid[t] = far_valid;
            result.flip_bm[t]    = far_bm;
            result.flip_label[t] = far_label;
          end else begin
            result.flip_valid[t] = keep_valid;
            result.flip_bm[t]    = keep_bm;
            result.flip_label[t] = keep_label;
          end
        end
      end
    end
    return result;
  endfunction

  // Subset label lookup
  // A column's entries start at (c*U + x_base) mod 16 in its code row and never wrap. For each
  // pair of p_log and xc_log a lane reads one fixed entry, which keeps the lookup a small AND-OR.
  fm_code_row_t [Columns-1:0] column_entries;
  logic [Lanes-1:0][LabelW-1:0] lane_subset;

  always_comb begin
    for (int unsigned column = 0; column < Columns; column++) begin
      logic [StateW-1:0] code_state;
      logic [3:0] offset;
      code_state = issue.src[column].state & ((StateW'(1) << issue.cfg.nu) - StateW'(1));
      offset = 4'(code_state << issue.cfg.k) | issue.x_base;
      column_entries[column] = issue.code_row[column] >> (LabelW * offset);
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_subset[lane] = '0;
      for (int unsigned p_log = 0; p_log <= PLogMax; p_log++) begin
        for (int unsigned xc_log = 0; xc_log <= XcLogMax; xc_log++) begin
          if (p_log + xc_log <= LanesLog && (lane >> (p_log + xc_log)) < Columns &&
              issue.geom.p_log == 3'(p_log) && issue.geom.xc_log == 3'(xc_log)) begin
            lane_subset[lane] = column_entries[lane>>(p_log+xc_log)][(lane>>p_log)&((1<<xc_log)-1)];
          end
        end
      end
    end
  end

  // Issue fields delayed to one stage ahead of the forward bus
  control_t control_in;
  control_t control_q[ControlDelay];
  logic [ControlDelay-1:0] valid_q;

  always_comb begin
    control_in = '0;
    control_in.step = issue.step;
    control_in.known = issue.known;
    control_in.x_base = issue.x_base;
    control_in.m_log = issue.cfg.m_log;
    control_in.nu = issue.cfg.nu;
    control_in.z = issue.cfg.z;
    control_in.bm_shift = issue.cfg.bm_shift;
    control_in.two_antennas = issue.cfg.two_antennas;
    control_in.g_log = issue.geom.g_log;
    control_in.xc_log = issue.geom.xc_log;
    control_in.p_log = issue.geom.p_log;
    for (int unsigned column = 0; column < Columns; column++) begin
      control_in.src_valid[column] = issue.src[column].valid;
    end
    control_in.subset = lane_subset;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ControlDelay-2:0], issue.valid && issue.step != StepFinal};
    end
  end

  // The control fields are reset with the valids because they select the subset-minimum
  // level, and gates give X for an unknown select even where every candidate is 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < ControlDelay; stage++) begin
        control_q[stage] <= '0;
      end
    end else begin
      control_q[0] <= control_in;
      for (int unsigned stage = 1; stage < ControlDelay; stage++) begin
        control_q[stage] <= control_q[stage-1];
      end
    end
  end

  // Lane labels and step rule
  control_t control;
  lane_t lane_d[Lanes];
  lane_t lane_q[Lanes];
  late_t late_q[5];

  assign control = control_q[ControlDelay-1];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [LabelW-1:0] p;
      logic [LabelW-1:0] j;
      logic [7:0] column;
      logic present;
      logic [LabelW-1:0] x;
      logic [LabelW-1:0] subset;
      logic [LabelW-1:0] label;
      logic rule;
      fm_point_t point;

      p = LabelW'(lane) & ((LabelW'(1) << control.p_log) - LabelW'(1));
      j = LabelW'(lane >> control.p_log) & ((LabelW'(1) << control.xc_log) - LabelW'(1));
      column = 8'(lane >> (control.p_log + control.xc_log));
      present = column < (8'(1) << control.g_log) && column < 8'(Columns) &&
          control.src_valid[column[ColW-1:0]];
      x = control.x_base + j;

      subset = (control.nu == '0) ? x : control.subset[lane];
      label = subset | LabelW'(p << control.z);

      case (control.step)
        StepTrain: rule = (label == control.known);
        StepTail:  rule = (x == control.known);
        default:   rule = 1'b1;
      endcase

      point = fm_point(control.m_log, label);
      lane_d[lane].allowed = valid_q[ControlDelay-1] && present && rule;
      lane_d[lane].column = column[ColW-1:0];
      lane_d[lane].p = p;
      lane_d[lane].label = label;
      lane_d[lane].re_factor = point_factor(point.re);
      lane_d[lane].im_factor = point_factor(point.im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        lane_q[lane] <= '0;
      end
      for (int unsigned stage = 0; stage < 5; stage++) begin
        late_q[stage] <= '0;
      end
    end else begin
      lane_q <= lane_d;
      late_q[0] <= '{
          bm_shift: control.bm_shift,
          two_antennas: control.two_antennas,
          p_log: control.p_log
      };
      for (int unsigned stage = 1; stage < 5; stage++) begin
        late_q[stage] <= late_q[stage-1];
      end
    end
  end

  // Lane flags up to the leaves
  logic [Lanes-1:0] error_allowed_q;
  logic [Lanes-1:0] square_allowed_q;
  logic [Lanes-1:0] leaf_allowed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_allowed_q  <= '0;
      square_allowed_q <= '0;
      leaf_allowed_q   <= '0;
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        error_allowed_q[lane] <= lane_q[lane].allowed;
      end
      square_allowed_q <= error_allowed_q;
      leaf_allowed_q   <= square_allowed_q;
    end
  end

  // Candidate errors of both antennas
  // The lane registers below are packed arrays. As unpacked arrays Yosys infers memories from
  // them, and in the large build two of those exceed the flow's limit of 4,096 bits.
  error_t [Lanes-1:0] error_q;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      fm_fwd_t source;
      source = fwd[lane_q[lane].column];
      error_q[lane].p <= lane_q[lane].p;
      error_q[lane].label <= lane_q[lane].label;
      error_q[lane].e <= candidate_error(
          source.y_rot, source.isi, source.f0, lane_q[lane].re_factor, lane_q[lane].im_factor
      );
      error_q[lane].ant1_e <= candidate_error(
          source.ant1_y_rot,
          source.ant1_isi,
          source.ant1_f0,
          lane_q[lane].re_factor,
          lane_q[lane].im_factor
      );
    end
  end

  // Squares
  // A one-antenna context zeroes the second error here rather than in the error stage, which
  // holds the unit's longest path, so its square, its bm share and ant1_e are all zero.
  square_t [Lanes-1:0] square_q;

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      fm_cy_t ant1_e;
      ant1_e = late_q[1].two_antennas ? error_q[lane].ant1_e : '0;
      square_q[lane].error.p <= error_q[lane].p;
      square_q[lane].error.label <= error_q[lane].label;
      square_q[lane].error.e <= error_q[lane].e;
      square_q[lane].error.ant1_e <= ant1_e;
      square_q[lane].re_square <= SquareW'(error_q[lane].e.re * error_q[lane].e.re);
      square_q[lane].im_square <= SquareW'(error_q[lane].e.im * error_q[lane].e.im);
      square_q[lane].ant1_re_square <= SquareW'(ant1_e.re * ant1_e.re);
      square_q[lane].ant1_im_square <= SquareW'(ant1_e.im * ant1_e.im);
    end
  end

  // Branch metric
  // The four squares form one carry-save sum with a single carry-propagate add, one bit wider
  // than a square because four full-scale errors reach 2^32. The saturation test masks the
  // unshifted sum at bit 12 + bm_shift, so it runs beside the shift instead of after it.
  leaf_t [Lanes-1:0] leaf_q;
  node_t leaf[Lanes];
  logic [DistanceW-1:0] saturation_mask;

  assign saturation_mask = ~((DistanceW'(1) << (BmW + 32'(late_q[2].bm_shift))) - DistanceW'(1));

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [DistanceW-1:0] distance;
      logic [BmW-1:0] shifted;
      distance = DistanceW'(square_q[lane].re_square) + DistanceW'(square_q[lane].im_square) +
          DistanceW'(square_q[lane].ant1_re_square) + DistanceW'(square_q[lane].ant1_im_square);
      shifted = BmW'(distance >> late_q[2].bm_shift);
      leaf_q[lane].bm <= (|(distance & saturation_mask)) ? BmMax : shifted;
      leaf_q[lane].error <= square_q[lane].error;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      leaf[lane] = '0;
      leaf[lane].allowed = leaf_allowed_q[lane];
      leaf[lane].bm = leaf_q[lane].bm;
      leaf[lane].p = leaf_q[lane].error.p;
      leaf[lane].label = leaf_q[lane].error.label;
      leaf[lane].e = leaf_q[lane].error.e;
      leaf[lane].ant1_e = leaf_q[lane].error.ant1_e;
    end
  end

  // Subset minimum, first levels
  // Only the flags of a node register are reset, and with_flags joins them to the data again.
  node_t early_level[EarlyLevels+1][Lanes];
  node_t [Lanes-1:0] early_q;
  flags_t early_flags_q[Lanes];
  node_t early[Lanes];
  logic [EarlyW-1:0] early_select;

  assign early_select = (late_q[3].p_log > 3'(EarlyLevels)) ? EarlyW'(EarlyLevels) :
      EarlyW'(late_q[3].p_log);

  always_comb begin
    early_level[0] = leaf;
    for (int unsigned level = 1; level <= EarlyLevels; level++) begin
      for (int unsigned index = 0; index < Lanes; index++) begin
        if (index < (Lanes >> level)) begin
          early_level[level][index] = subset_merge(early_level[level-1][2*index],
                                                   early_level[level-1][2*index+1], level - 1);
        end else begin
          early_level[level][index] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < Lanes; index++) begin
      early_q[index] <= early_level[early_select][index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < Lanes; index++) begin
        early_flags_q[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < Lanes; index++) begin
        early_flags_q[index].allowed <= early_level[early_select][index].allowed;
        early_flags_q[index].flip_valid <= early_level[early_select][index].flip_valid;
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < Lanes; index++) begin
      early[index] = with_flags(early_q[index], early_flags_q[index]);
    end
  end

  // Subset minimum, last levels and result
  node_t result[Lanes];

  if (LateLevels == 0) begin : g_no_late
    assign result = early;
  end else begin : g_late
    node_t late_level[LateLevels+1][Lanes];

    always_comb begin
      late_level[0] = early;
      for (int unsigned level = 1; level <= LateLevels; level++) begin
        for (int unsigned index = 0; index < Lanes; index++) begin
          if (index < (Lanes >> (EarlyLevels + level))) begin
            late_level[level][index] = subset_merge(late_level[level-1][2*index], late_level[
                                                    level-1][2*index+1], EarlyLevels + level - 1);
          end else begin
            late_level[level][index] = '0;
          end
        end
      end
      for (int unsigned index = 0; index < Lanes; index++) begin
        if (late_q[4].p_log > 3'(EarlyLevels)) begin
          result[index] = late_level[LateW'(late_q[4].p_log-3'(EarlyLevels))][index];
        end else begin
          result[index] = early[index];
        end
      end
    end
  end

  fm_bm_t [LanesAll-1:0] bm_q;
  flags_t [   Lanes-1:0] bm_flags_q;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < LanesAll; index++) begin
      bm_q[index] <= (index < Lanes) ? result[index] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bm_flags_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Lanes; index++) begin
        bm_flags_q[index].allowed <= result[index].allowed;
        bm_flags_q[index].flip_valid <= result[index].flip_valid;
      end
    end
  end

  always_comb begin
    bm = bm_q;
    for (int unsigned index = 0; index < Lanes; index++) begin
      bm[index] = with_flags(bm_q[index], bm_flags_q[index]);
    end
  end

  // Unused issue fields
  logic unused_issue;
  assign unused_issue = ^{issue.ctx, issue.step_first, issue.step_last, issue.grp_first,
                          issue.grp_last, issue.cycle, issue.bank, issue.ring_row, issue.cfg,
                          issue.geom, issue.sample, issue.ahead, issue.ahead2, issue.ant1_sample,
                          issue.ant1_ahead, issue.ant1_ahead2, issue.init, issue.src, fwd,
                          late_q[4]};

  // Assertions
`ifndef SYNTHESIS
  // Assertions are armed one cycle after reset, so rst_n stays a pure asynchronous reset.
  logic sva_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_armed <= 1'b0;
    end else begin
      sva_armed <= 1'b1;
    end
  end

  // Shift-and-add products cover exactly these magnitudes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_check
    a_point_magnitude :
    assert property (@(posedge clk) disable iff (!sva_armed) lane_d[lane].allowed |->
        (lane_d[lane].re_factor != '0 || fm_point(
        control.m_log, lane_d[lane].label
    ).re == '0) && (lane_d[lane].im_factor != '0 || fm_point(
        control.m_log, lane_d[lane].label
    ).im == '0));
  end

  a_issue_known :
  assert property (@(posedge clk) disable iff (!sva_armed) issue.valid |-> !$isunknown(
      {issue.step, issue.geom, issue.cfg.m_log, issue.cfg.k, issue.cfg.z, issue.cfg.nu}
  ));

  a_lanes_fit :
  assert property (@(posedge clk) disable iff (!sva_armed)
      issue.valid && issue.step != StepFinal |->
      (32'(1) << (issue.geom.g_log + issue.geom.xc_log + issue.geom.p_log)) <= Lanes &&
      issue.geom.p_log <= 3'(PLogMax) && (issue.geom.g_log == 0 || issue.geom.r_log == 0));

  a_code_index :
  assert property (@(posedge clk) disable iff (!sva_armed)
      issue.valid && issue.step != StepFinal && issue.cfg.nu != 0 |->
      (32'(1) << (issue.cfg.nu + 4'(issue.cfg.k))) <= TableEntries);

  a_x_range :
  assert property (@(posedge clk) disable iff (!sva_armed)
      issue.valid && issue.step != StepFinal |->
      32'(issue.x_base) + (32'(1) << issue.geom.xc_log) <= (32'(1) << issue.cfg.k));

  // Antenna 1 of a one-antenna context
  for (genvar lane = 0; lane < LanesAll; lane++) begin : g_lane_one_antenna
    a_one_antenna_error_zero :
    assert property (@(posedge clk) disable iff (!sva_armed)
        issue.valid && issue.step != StepFinal && !issue.cfg.two_antennas |->
        ##StBm bm[lane].ant1_e == '0);
  end
`endif

endmodule
