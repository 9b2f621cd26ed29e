// Add-compare-select with modulo path metrics and per-survivor valid flags
//
// We read the sources' metrics when a cycle issues and add them to the branch results at
// StBm. A crossbar, steered by fm_acs_route, gathers the candidates of every destination
// into slots, a small compare tree keeps the winner of each destination and, per label bit
// and bit value, the best candidate for the SOVA competitors, and an accumulator per
// destination carries them across the issue cycles of a butterfly group. A finished group
// leaves on the select bus G destinations per cycle, its metrics are written to the other
// bank, fm_sova_select turns the rivals into competitors two cycles later, and fm_acs_best
// reduces the best state of the step over its select cycles.
module fm_acs
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  fm_issue_t                   issue,
    input  fm_bm_t       [LanesAll-1:0] bm,
    output fm_sel_t                     sel,
    output fm_done_t                    done,
    output logic                        final_valid,
    output logic         [    CtxW-1:0] final_ctx,
    output logic         [    MetW-1:0] final_metric,
    output fm_sova_sel_t                sova
);

  localparam int unsigned Lanes = int'(CFG.lanes);
  localparam int unsigned LanesLog = $clog2(Lanes);
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned ColumnLog = $clog2(Columns);
  localparam int unsigned Rows = int'(CFG.slots) / Columns;
  localparam int unsigned RowAW = $clog2(Rows);
  localparam int unsigned Positions = UAll;
  localparam int unsigned WLogMax = (ColumnLog < LanesLog / 2) ? ColumnLog : LanesLog / 2;
  localparam int unsigned Slots = (Lanes > Positions) ? Lanes : Positions;
  localparam int unsigned ResultW = $clog2(Lanes);
  localparam int unsigned StateMaxLog = $clog2(int'(CFG.states));
  localparam int unsigned SpreadMax = (StateMaxLog + 1) * int'(BmMax);

  // Delay rings written at one stage and read so that the data lands at another
  localparam int unsigned RingDepth = 16;
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned StMetricIn = StRead;
  localparam int unsigned StRouteIn = 3;
  localparam int unsigned StHeaderOut = StSel - 1;
  localparam int unsigned StGather = StBm + 1;
  localparam int unsigned FlagStages = StSel;

  // Metric memory entry
  typedef struct packed {
    logic            sv;
    logic [MetW-1:0] metric;
  } stored_t;

  // Cycle flags, reset
  typedef struct packed {
    logic valid;
    logic init;
    logic grp_first;
    logic grp_last;
    logic step_first;
    logic step_last;
  } flags_t;

  // Route of one cycle, from fm_acs_route
  typedef struct packed {
    logic               present;
    logic [ResultW-1:0] result;
    logic [LabelW-1:0]  y;
    logic [LabelW-1:0]  pos;
  } slot_route_t;

  typedef struct packed {
    logic              active;
    logic [StateW-1:0] state;
    logic [RowW-1:0]   row;
  } position_t;

  typedef struct packed {
    logic [2:0]        g_log;
    logic [1:0]        w_log;
    logic [4:0]        out_log;
    logic              blind;
    logic [StateW-1:0] init_state;
    logic [2:0]        z;
    logic              coded;
  } tail_shape_t;

  typedef struct packed {
    tail_shape_t               shape;
    slot_route_t [Slots-1:0]   slot;
    position_t [Positions-1:0] position;
  } route_t;

  typedef struct packed {
    logic            src_valid;
    logic            sv;
    logic [MetW-1:0] metric;
  } source_t;

  typedef struct packed {
    logic [2:0]            xc_log;
    source_t [Columns-1:0] source;
  } metric_line_t;

  // Header ring entry. It holds only the record fields that a unit reads from the select bus,
  // and the select bus drives the other fields of cfg and init as zero.
  localparam int unsigned Taps = int'(CFG.taps);
  localparam int unsigned ForgetW = CFG.rls ? GainW : 1;
  localparam int unsigned RlsBaseW = CFG.rls ? 8 : 1;

  typedef struct packed {
    logic [2:0]          m_log;
    logic [2:0]          z;
    logic [3:0]          nu;
    logic [2:0]          l;
    fm_est_e             est;
    logic [GainW-1:0]    mu;
    logic [ForgetW-1:0]  forget;
    logic [GainW-1:0]    g1;
    logic [GainW-1:0]    g2;
    fm_ff_e              ff_mode;
    logic [4:0]          ff_len;
    logic [GainW-1:0]    ff_mu;
    logic                from_saved;
    logic [6:0]          sova_win;
    logic [RowW-1:0]     slot_base;
    logic [RlsBaseW-1:0] rls_base;
    logic [5:0]          ff_base;
    logic [2:0]          llr_shift;
  } header_cfg_t;

  typedef struct packed {
    fm_tap_t [Taps-1:0]      taps;
    logic [PhaseW-1:0]       phase;
    logic signed [FreqW-1:0] freq;
  } header_init_t;

  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    fm_step_e            step;
    logic                bank;
    logic [RingRowW-1:0] ring_row;
    header_cfg_t         cfg;
    header_init_t        init;
  } header_t;

  // Candidate of one (source, branch) pair
  typedef struct packed {
    logic                   valid;
    logic [MetW-1:0]        metric;
    logic [LabelW-1:0]      p;
    logic [LabelW-1:0]      label;
    fm_cy_t                 e;
    logic [2:0]             flip_valid;
    logic [2:0][MetW-1:0]   flip_metric;
    logic [2:0][LabelW-1:0] flip_label;
  } result_t;

  typedef struct packed {
    logic              present;
    logic [LabelW-1:0] y;
    logic [LabelW-1:0] pos;
    result_t           result;
  } candidate_t;

  // Best counted candidate whose key has bit b equal to v, kept as rival[b][v]
  typedef struct packed {
    logic              valid;
    logic [MetW-1:0]   metric;
    logic [LabelW-1:0] pos;
    logic [LabelW-1:0] label;
  } rival_t;

  typedef rival_t [3:0][1:0] rivals_t;

  // Winner and rivals of a destination
  typedef struct packed {
    candidate_t win;
    rivals_t    rival;
  } pair_t;


  // Later candidate (higher y) comes first: valid before invalid, then modulo metric
  function automatic logic later_first(input logic later_present, input logic later_valid,
                                       input logic [MetW-1:0] later_metric,
                                       input logic earlier_present, input logic earlier_valid,
                                       input logic [MetW-1:0] earlier_metric);
    logic [MetW-1:0] difference;
    difference = later_metric - earlier_metric;
    if (!later_present) return 1'b0;
    if (!earlier_present) return 1'b1;
    if (later_valid != earlier_valid) return later_valid;
    return later_valid && difference[MetW-1];
  endfunction

  // Rivals keep the lower y on a tie, as the winner does
  function automatic rivals_t rival_merge(input rivals_t lower, input rivals_t upper);
    rivals_t result;
    for (int unsigned b = 0; b < 4; b++) begin
      for (int unsigned v = 0; v < 2; v++) begin
        result[b][v] = later_first(upper[b][v].valid, 1'b1, upper[b][v].metric, lower[b][v].valid,
                                   1'b1, lower[b][v].metric) ? upper[b][v] : lower[b][v];
      end
    end
    return result;
  endfunction

  // Rivals of one candidate. The key is the label, except below z in an uncoded context,
  // where it is the digit y. Only a parallel-index bit offers a second symbol.
  function automatic rivals_t leaf_rivals(input candidate_t candidate, input logic [2:0] z,
                                          input logic coded);
    rivals_t result;
    result = '0;
    for (int unsigned b = 0; b < 4; b++) begin
      logic key;
      logic [2:0] t;
      rival_t own;
      rival_t flip;
      key = (!coded && 3'(b) < z) ? candidate.y[b] : candidate.result.label[b];
      t = 3'(b) - z;
      own = '{
          valid: candidate.present && candidate.result.valid,
          metric: candidate.result.metric,
          pos: candidate.pos,
          label: candidate.result.label
      };
      flip = '0;
      if (3'(b) >= z && t < 3'd3) begin
        flip = '{
            valid: own.valid && candidate.result.flip_valid[t[1:0]],
            metric: candidate.result.flip_metric[t[1:0]],
            pos: candidate.pos,
            label: candidate.result.flip_label[t[1:0]]
        };
      end
      result[b][key]  = own;
      result[b][!key] = flip;
    end
    return result;
  endfunction

  function automatic pair_t as_pair(input candidate_t candidate, input logic [2:0] z,
                                    input logic coded);
    pair_t pair;
    pair = '0;
    pair.win = candidate;
    pair.rival = leaf_rivals(candidate, z, coded);
    return pair;
  endfunction


  // Merge of two pairs, every candidate of lower has a lower y than those of upper
  function automatic pair_t pair_merge(input pair_t lower, input pair_t upper);
    logic  upper_wins;
    pair_t result;
    upper_wins = later_first(
        upper.win.present,
        upper.win.result.valid,
        upper.win.result.metric,
        lower.win.present,
        lower.win.result.valid,
        lower.win.result.metric
    );
    result.win = upper_wins ? upper.win : lower.win;
    result.rival = rival_merge(lower.rival, upper.rival);
    return result;
  endfunction


  // Stage flags
  flags_t flags_in;
  flags_t flags_q  [1:FlagStages-1];

  assign flags_in = '{
          valid: issue.valid && issue.step != StepFinal,
          init: issue.step == StepInit,
          grp_first: issue.grp_first,
          grp_last: issue.grp_last,
          step_first: issue.step_first,
          step_last: issue.step_last
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 1; stage < FlagStages; stage++) begin
        flags_q[stage] <= '0;
      end
    end else begin
      flags_q[1] <= flags_in;
      for (int unsigned stage = 2; stage < FlagStages; stage++) begin
        flags_q[stage] <= flags_q[stage-1];
      end
    end
  end

  // Ring pointers
  // Every ring has its own write and read pointer registers, so each copy drives the address
  // pins of one ring only. The rings start at different bases, so no two copies ever hold
  // the same value and synthesis cannot merge them back into one.
  localparam logic [RingW-1:0] HeaderBase = RingW'(0);
  localparam logic [RingW-1:0] MetricBase = RingW'(1);
  localparam logic [RingW-1:0] RouteBase = RingW'(2);
  localparam logic [RingW-1:0] HeaderDelay = RingW'(StHeaderOut - 1);
  localparam logic [RingW-1:0] MetricDelay = RingW'(StBm - StMetricIn - 1);
  localparam logic [RingW-1:0] RouteDelay = RingW'(StGather - StRouteIn - 1);

  logic [RingW-1:0] header_wr_ptr_q;
  logic [RingW-1:0] header_rd_ptr_q;
  logic [RingW-1:0] metric_wr_ptr_q;
  logic [RingW-1:0] metric_rd_ptr_q;
  logic [RingW-1:0] route_wr_ptr_q;
  logic [RingW-1:0] route_rd_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_wr_ptr_q <= HeaderBase;
      header_rd_ptr_q <= HeaderBase - HeaderDelay;
      metric_wr_ptr_q <= MetricBase;
      metric_rd_ptr_q <= MetricBase - MetricDelay;
      route_wr_ptr_q  <= RouteBase;
      route_rd_ptr_q  <= RouteBase - RouteDelay;
    end else begin
      header_wr_ptr_q <= header_wr_ptr_q + RingW'(1);
      header_rd_ptr_q <= header_rd_ptr_q + RingW'(1);
      metric_wr_ptr_q <= metric_wr_ptr_q + RingW'(1);
      metric_rd_ptr_q <= metric_rd_ptr_q + RingW'(1);
      route_wr_ptr_q  <= route_wr_ptr_q + RingW'(1);
      route_rd_ptr_q  <= route_rd_ptr_q + RingW'(1);
    end
  end

  // Metric and valid memories, one per column
  logic    [GMaxAll-1:0]          read_enable;
  stored_t [GMaxAll-1:0]          read_data;
  logic    [Columns-1:0]          write_enable;
  logic    [Columns-1:0][RowAW:0] write_address;
  stored_t [Columns-1:0]          write_data;

  for (genvar column = 0; column < Columns; column++) begin : g_column
    logic [RowAW:0] read_address;

    assign read_enable[column] = issue.valid && issue.step != StepInit && issue.src[column].valid;
    assign read_address = {issue.bank, issue.src[column].row[RowAW-1:0]};

    fm_ram_1r1w #(
        .Depth (2 * Rows),
        .data_t(stored_t)
    ) u_metric_ram (
        .clk    (clk),
        .rd_en  (read_enable[column]),
        .rd_addr(read_address),
        .rd_data(read_data[column]),
        .wr_en  (write_enable[column]),
        .wr_addr(write_address[column]),
        .wr_data(write_data[column])
    );
  end

  for (genvar column = Columns; column < GMaxAll; column++) begin : g_no_column
    assign read_enable[column] = 1'b0;
    assign read_data[column]   = '0;
  end

  // Source flags at the read stage
  logic [GMaxAll-1:0] src_valid_q;
  logic final_q[StRead:StFinal];
  logic [CtxW-1:0] final_ctx_q[StRead:StFinal];
  logic [MetW-1:0] final_metric_q[StRead+1:StFinal];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = StRead; stage <= StFinal; stage++) begin
        final_q[stage] <= 1'b0;
      end
    end else begin
      final_q[StRead] <= issue.valid && issue.step == StepFinal;
      for (int unsigned stage = StRead + 1; stage <= StFinal; stage++) begin
        final_q[stage] <= final_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned column = 0; column < GMaxAll; column++) begin
      src_valid_q[column] <= issue.src[column].valid;
    end
    final_ctx_q[StRead] <= issue.ctx;
    for (int unsigned stage = StRead + 1; stage <= StFinal; stage++) begin
      final_ctx_q[stage] <= final_ctx_q[stage-1];
    end
  end

  // Terminal survivor metric of a FINAL step
  logic [MetW-1:0] final_read;

  always_comb begin
    final_read = '0;
    for (int unsigned column = 0; column < Columns; column++) begin
      if (src_valid_q[column]) final_read = read_data[column].metric;
    end
  end

  always_ff @(posedge clk) begin
    final_metric_q[StRead+1] <= final_read;
    for (int unsigned stage = StRead + 2; stage <= StFinal; stage++) begin
      final_metric_q[stage] <= final_metric_q[stage-1];
    end
  end

  assign final_valid = final_q[StFinal];
  assign final_ctx = final_ctx_q[StFinal];
  assign final_metric = final_metric_q[StFinal];

  // Header ring, issue to select
  header_t header_in;
  header_t header_out;

  always_comb begin
    header_in = '0;
    header_in.ctx = issue.ctx;
    header_in.step = issue.step;
    header_in.bank = !issue.bank;
    header_in.ring_row = issue.ring_row;
    header_in.cfg.m_log = issue.cfg.m_log;
    header_in.cfg.z = issue.cfg.z;
    header_in.cfg.nu = issue.cfg.nu;
    header_in.cfg.l = issue.cfg.l;
    header_in.cfg.est = issue.cfg.est;
    header_in.cfg.mu = issue.cfg.mu;
    header_in.cfg.forget = CFG.rls ? ForgetW'(issue.cfg.forget) : '0;
    header_in.cfg.g1 = issue.cfg.g1;
    header_in.cfg.g2 = issue.cfg.g2;
    header_in.cfg.ff_mode = issue.cfg.ff_mode;
    header_in.cfg.ff_len = issue.cfg.ff_len;
    header_in.cfg.ff_mu = issue.cfg.ff_mu;
    header_in.cfg.from_saved = issue.cfg.from_saved;
    header_in.cfg.sova_win = issue.cfg.sova_win;
    header_in.cfg.slot_base = issue.cfg.slot_base;
    header_in.cfg.rls_base = CFG.rls ? RlsBaseW'(issue.cfg.rls_base) : '0;
    header_in.cfg.ff_base = issue.cfg.ff_base;
    header_in.cfg.llr_shift = issue.cfg.llr_shift;
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      header_in.init.taps[tap] = issue.init.taps[tap];
    end
    header_in.init.phase = issue.init.phase;
    header_in.init.freq  = issue.init.freq;
  end

  fm_ram_1r1w #(
      .Depth (RingDepth),
      .data_t(header_t)
  ) u_header_ring (
      .clk    (clk),
      .rd_en  (flags_q[StHeaderOut-1].valid && flags_q[StHeaderOut-1].grp_last),
      .rd_addr(header_rd_ptr_q),
      .rd_data(header_out),
      .wr_en  (flags_in.valid),
      .wr_addr(header_wr_ptr_q),
      .wr_data(header_in)
  );

  // Metric ring, read stage to branch stage
  metric_line_t metric_in;
  metric_line_t metric_out;
  logic [2:0] xc_log_q;

  always_comb begin
    metric_in.xc_log = xc_log_q;
    for (int unsigned column = 0; column < Columns; column++) begin
      metric_in.source[column].src_valid = src_valid_q[column];
      metric_in.source[column].sv = read_data[column].sv;
      metric_in.source[column].metric = read_data[column].metric;
    end
  end

  always_ff @(posedge clk) begin
    xc_log_q <= issue.geom.xc_log;
  end

  fm_ram_1r1w #(
      .Depth (RingDepth),
      .data_t(metric_line_t)
  ) u_metric_ring (
      .clk    (clk),
      .rd_en  (flags_q[StBm-1].valid),
      .rd_addr(metric_rd_ptr_q),
      .rd_data(metric_out),
      .wr_en  (flags_q[StMetricIn].valid),
      .wr_addr(metric_wr_ptr_q),
      .wr_data(metric_in)
  );

  // Source routing, stages 0 to 3
  route_t route_in;
  route_t route_out;

  fm_acs_route #(
      .CFG    (CFG),
      .route_t(route_t)
  ) u_route (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue         (issue),
      .position_valid(flags_q[StRouteIn-1].valid),
      .route_valid   (flags_q[StRouteIn].valid),
      .route         (route_in)
  );

  // Route ring, stage 3 to gather
  // A route wider than 16 columns of the 46-bit register-file macro (the large build's) is
  // split into a slot ring and a position ring, each with its own pointers, so that no pointer
  // copy drives more than 16 macro columns. A narrower one stays whole, because its slot half
  // alone would fall under the flow's 4,096-bit limit and go to flops.
  localparam int unsigned RouteSplitW = 16 * 46;

  if ($bits(route_t) > RouteSplitW) begin : g_route_split
    localparam logic [RingW-1:0] PositionBase = RingW'(3);

    typedef slot_route_t [Slots-1:0] slot_line_t;

    typedef struct packed {
      tail_shape_t               shape;
      position_t [Positions-1:0] position;
    } position_line_t;

    logic           [RingW-1:0] position_wr_ptr_q;
    logic           [RingW-1:0] position_rd_ptr_q;
    slot_line_t                 slot_line_out;
    position_line_t             position_line_in;
    position_line_t             position_line_out;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        position_wr_ptr_q <= PositionBase;
        position_rd_ptr_q <= PositionBase - RouteDelay;
      end else begin
        position_wr_ptr_q <= position_wr_ptr_q + RingW'(1);
        position_rd_ptr_q <= position_rd_ptr_q + RingW'(1);
      end
    end

    assign position_line_in = '{shape: route_in.shape, position: route_in.position};

    fm_ram_1r1w #(
        .Depth (RingDepth),
        .data_t(slot_line_t)
    ) u_route_ring (
        .clk    (clk),
        .rd_en  (flags_q[StGather-1].valid),
        .rd_addr(route_rd_ptr_q),
        .rd_data(slot_line_out),
        .wr_en  (flags_q[StRouteIn].valid),
        .wr_addr(route_wr_ptr_q),
        .wr_data(route_in.slot)
    );

    fm_ram_1r1w #(
        .Depth (RingDepth),
        .data_t(position_line_t)
    ) u_position_ring (
        .clk    (clk),
        .rd_en  (flags_q[StGather-1].valid),
        .rd_addr(position_rd_ptr_q),
        .rd_data(position_line_out),
        .wr_en  (flags_q[StRouteIn].valid),
        .wr_addr(position_wr_ptr_q),
        .wr_data(position_line_in)
    );

    always_comb begin
      route_out.slot = slot_line_out;
      route_out.shape = position_line_out.shape;
      route_out.position = position_line_out.position;
    end
  end else begin : g_route_whole
    fm_ram_1r1w #(
        .Depth (RingDepth),
        .data_t(route_t)
    ) u_route_ring (
        .clk    (clk),
        .rd_en  (flags_q[StGather-1].valid),
        .rd_addr(route_rd_ptr_q),
        .rd_data(route_out),
        .wr_en  (flags_q[StRouteIn].valid),
        .wr_addr(route_wr_ptr_q),
        .wr_data(route_in)
    );
  end

  // Add: source metric plus branch metric per result
  // The add and compare registers are packed arrays, because Yosys infers unpacked ones as
  // memories and three of them exceed the flow's 4,096-bit limit.
  result_t [Lanes-1:0] result_q;

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < Lanes; index++) begin
      int unsigned column;
      source_t source;
      column = index >> metric_out.xc_log;
      source = (column < Columns) ? metric_out.source[column] : '0;
      result_q[index].valid <= source.src_valid && source.sv && bm[index].allowed &&
          !flags_q[StBm].init;
      result_q[index].metric <= source.metric + MetW'(bm[index].bm);
      result_q[index].p <= bm[index].p;
      result_q[index].label <= bm[index].label;
      result_q[index].e <= bm[index].e;
      for (int unsigned t = 0; t < 3; t++) begin
        result_q[index].flip_valid[t]  <= bm[index].flip_valid[t];
        result_q[index].flip_metric[t] <= source.metric + MetW'(bm[index].flip_bm[t]);
        result_q[index].flip_label[t]  <= bm[index].flip_label[t];
      end
    end
  end

  // Gather into slots and first compare level
  pair_t leaf[Slots];
  pair_t [Positions-1:0] leaf_q;
  pair_t [Slots/2-1:0] level1_q;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      candidate_t candidate;
      candidate.present = route_out.slot[slot].present;
      candidate.y = route_out.slot[slot].y;
      candidate.pos = route_out.slot[slot].pos;
      candidate.result = result_q[route_out.slot[slot].result];
      leaf[slot] = as_pair(candidate, route_out.shape.z, route_out.shape.coded);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned position = 0; position < Positions; position++) begin
      leaf_q[position] <= leaf[position];
    end
    for (int unsigned node = 0; node < Slots / 2; node++) begin
      level1_q[node] <= pair_merge(leaf[2*node], leaf[2*node+1]);
    end
  end

  // Per-position data for the select stage
  tail_shape_t shape_q;
  position_t [Positions-1:0] position_q;

  always_ff @(posedge clk) begin
    shape_q <= route_out.shape;
    position_q <= route_out.position;
  end

  // Second compare level and accumulation over the group
  pair_t level2[Slots/4];
  pair_t fresh[Positions];
  pair_t merged[Positions];
  pair_t [Positions-1:0] accumulator_q;
  fm_sel_lane_t finished[Positions];
  rivals_t finished_rival[Positions];
  flags_t flags_select;

  assign flags_select = flags_q[StSel-1];

  always_comb begin
    for (int unsigned node = 0; node < Slots / 4; node++) begin
      level2[node] = pair_merge(level1_q[2*node], level1_q[2*node+1]);
    end
    for (int unsigned position = 0; position < Positions; position++) begin
      if (WLogMax >= 2 && shape_q.w_log == 2'd2) begin
        fresh[position] = (position < Slots / 4) ? level2[position] : '0;
      end else if (WLogMax >= 1 && shape_q.w_log == 2'd1) begin
        fresh[position] = level1_q[position];
      end else begin
        fresh[position] = leaf_q[position];
      end
      merged[position] = flags_select.grp_first ? fresh[position] :
          pair_merge(accumulator_q[position], fresh[position]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned position = 0; position < Positions; position++) begin
      if (flags_select.valid && position_q[position].active) begin
        accumulator_q[position] <= merged[position];
      end
    end
  end

  // Select lane records
  always_comb begin
    for (int unsigned position = 0; position < Positions; position++) begin
      pair_t pair;
      fm_sel_lane_t lane;
      pair = merged[position];
      lane = '0;
      lane.valid = position_q[position].active;
      lane.state = position_q[position].state;
      lane.row = position_q[position].row;
      if (flags_select.init) begin
        lane.sv = shape_q.blind || position_q[position].state == shape_q.init_state;
      end else begin
        lane.win_pos = pair.win.pos;
        lane.y = pair.win.y;
        lane.p = pair.win.result.p;
        lane.label = pair.win.result.label;
        lane.e = pair.win.result.e;
        lane.metric = pair.win.result.metric;
        lane.sv = pair.win.result.valid;
      end
      finished[position] = lane;
      finished_rival[position] = flags_select.init ? '0 : pair.rival;
    end
  end

  // Select bus and drain of groups that span several select cycles
  logic start;
  logic draining_q;
  logic [3:0] drain_block_q;
  logic [4:0] drain_out_log_q;
  logic [2:0] drain_g_log_q;
  logic drain_step_last_q;
  logic group_step_first_q;
  logic group_step_first;
  logic select_first;
  logic select_first_q;
  fm_sel_lane_t drain_q[Positions];
  rivals_t drain_rival_q[Positions];
  logic drain_last;

  assign start = flags_select.valid && flags_select.grp_last;
  assign group_step_first = flags_select.grp_first ? flags_select.step_first : group_step_first_q;
  assign drain_last = drain_block_q == 4'((5'd1 << drain_out_log_q) - 5'd1);

  logic [GMaxAll-1:0][3:0] drain_index;
  logic select_valid_q;
  logic select_step_last_q;
  logic [GMaxAll-1:0] lane_valid_q;
  fm_sel_lane_t [GMaxAll-1:0] lane_q;
  rivals_t [GMaxAll-1:0] lane_rival_q;
  header_t select_header_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
      drain_block_q <= '0;
      drain_out_log_q <= '0;
      drain_g_log_q <= '0;
      drain_step_last_q <= 1'b0;
      group_step_first_q <= 1'b0;
      select_valid_q <= 1'b0;
      select_step_last_q <= 1'b0;
      select_first_q <= 1'b0;
      lane_valid_q <= '0;
    end else begin
      if (flags_select.valid && flags_select.grp_first) begin
        group_step_first_q <= flags_select.step_first;
      end
      select_valid_q <= start || draining_q;
      select_first_q <= start && group_step_first;
      if (start) begin
        select_step_last_q <= flags_select.step_last && shape_q.out_log == '0;
        draining_q <= shape_q.out_log != '0;
        drain_block_q <= 4'd1;
        drain_out_log_q <= shape_q.out_log;
        drain_g_log_q <= shape_q.g_log;
        drain_step_last_q <= flags_select.step_last;
      end else if (draining_q) begin
        select_step_last_q <= drain_last && drain_step_last_q;
        draining_q <= !drain_last;
        drain_block_q <= drain_block_q + 4'd1;
      end else begin
        select_step_last_q <= 1'b0;
      end
      for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
        if (lane >= Columns) begin
          lane_valid_q[lane] <= 1'b0;
        end else if (start) begin
          lane_valid_q[lane] <= finished[lane].valid && lane < (1 << shape_q.g_log);
        end else if (draining_q) begin
          lane_valid_q[lane] <= drain_q[drain_index[lane]].valid && lane < (1 << drain_g_log_q);
        end else begin
          lane_valid_q[lane] <= 1'b0;
        end
      end
    end
  end

  assign select_first = select_first_q;

  always_comb begin
    for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
      drain_index[lane] = 4'((32'(drain_block_q) << drain_g_log_q) | lane);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      drain_q <= finished;
      drain_rival_q <= finished_rival;
      select_header_q <= header_out;
    end
    for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
      if (lane >= Columns) begin
        lane_q[lane] <= '0;
        lane_rival_q[lane] <= '0;
      end else if (start) begin
        lane_q[lane] <= finished[lane];
        lane_rival_q[lane] <= finished_rival[lane];
      end else if (draining_q) begin
        lane_q[lane] <= drain_q[drain_index[lane]];
        lane_rival_q[lane] <= drain_rival_q[drain_index[lane]];
      end
    end
  end

  always_comb begin
    sel.valid = select_valid_q;
    sel.ctx = select_header_q.ctx;
    sel.step = select_header_q.step;
    sel.step_last = select_step_last_q;
    sel.bank = select_header_q.bank;
    sel.ring_row = select_header_q.ring_row;
    sel.cfg = '0;
    sel.cfg.m_log = select_header_q.cfg.m_log;
    sel.cfg.z = select_header_q.cfg.z;
    sel.cfg.nu = select_header_q.cfg.nu;
    sel.cfg.l = select_header_q.cfg.l;
    sel.cfg.est = select_header_q.cfg.est;
    sel.cfg.mu = select_header_q.cfg.mu;
    sel.cfg.forget = CFG.rls ? GainW'(select_header_q.cfg.forget) : '0;
    sel.cfg.g1 = select_header_q.cfg.g1;
    sel.cfg.g2 = select_header_q.cfg.g2;
    sel.cfg.ff_mode = select_header_q.cfg.ff_mode;
    sel.cfg.ff_len = select_header_q.cfg.ff_len;
    sel.cfg.ff_mu = select_header_q.cfg.ff_mu;
    sel.cfg.from_saved = select_header_q.cfg.from_saved;
    sel.cfg.sova_win = select_header_q.cfg.sova_win;
    sel.cfg.slot_base = select_header_q.cfg.slot_base;
    sel.cfg.rls_base = CFG.rls ? 8'(select_header_q.cfg.rls_base) : '0;
    sel.cfg.ff_base = select_header_q.cfg.ff_base;
    sel.cfg.llr_shift = select_header_q.cfg.llr_shift;
    sel.init = '0;
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      sel.init.taps[tap] = select_header_q.init.taps[tap];
    end
    sel.init.phase = select_header_q.init.phase;
    sel.init.freq  = select_header_q.init.freq;
    for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
      sel.lane[lane] = lane_q[lane];
      sel.lane[lane].valid = lane_valid_q[lane];
    end
  end

  // Metric write to the other bank
  for (genvar column = 0; column < Columns; column++) begin : g_write
    assign write_enable[column] = sel.valid && sel.lane[column].valid;
    assign write_address[column] = {sel.bank, sel.lane[column].row[RowAW-1:0]};
    assign write_data[column] = '{sv: sel.lane[column].sv, metric: sel.lane[column].metric};
  end

  // SOVA competitors, two stages after the select bus
  logic [GMaxAll-1:0] sova_valid;

  for (genvar lane = 0; lane < GMaxAll; lane++) begin : g_sova
    if (lane < Columns) begin : g_lane
      logic [3:0][1:0] rival_valid;
      logic [3:0][1:0][MetW-1:0] rival_metric;
      logic [3:0][1:0][LabelW-1:0] rival_pos;
      logic [3:0][1:0][LabelW-1:0] rival_label;

      always_comb begin
        for (int unsigned b = 0; b < 4; b++) begin
          for (int unsigned v = 0; v < 2; v++) begin
            rival_valid[b][v]  = lane_rival_q[lane][b][v].valid;
            rival_metric[b][v] = lane_rival_q[lane][b][v].metric;
            rival_pos[b][v]    = lane_rival_q[lane][b][v].pos;
            rival_label[b][v]  = lane_rival_q[lane][b][v].label;
          end
        end
      end

      fm_sova_select u_sova_select (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (sel.valid && sel.lane[lane].valid),
          .m_log       (sel.cfg.m_log),
          .z           (sel.cfg.z),
          .coded       (sel.cfg.nu != '0),
          .llr_shift   (sel.cfg.llr_shift),
          .win_y       (sel.lane[lane].y),
          .win_label   (sel.lane[lane].label),
          .win_metric  (sel.lane[lane].metric),
          .rival_valid (rival_valid),
          .rival_metric(rival_metric),
          .rival_pos   (rival_pos),
          .rival_label (rival_label),
          .out_valid   (sova_valid[lane]),
          .pos         (sova.lane[lane].pos),
          .label       (sova.lane[lane].label),
          .d           (sova.lane[lane].d)
      );
    end else begin : g_none
      assign sova_valid[lane] = 1'b0;
      assign sova.lane[lane]  = '0;
    end
  end

  logic [1:0] sova_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sova_valid_q <= '0;
    end else begin
      sova_valid_q <= {sova_valid_q[0], sel.valid};
    end
  end

  assign sova.valid = sova_valid_q[1];

  // Best state of the step
  fm_acs_best #(
      .CFG(CFG)
  ) u_best (
      .clk         (clk),
      .rst_n       (rst_n),
      .sel         (sel),
      .select_first(select_first),
      .done        (done)
  );

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{issue, bm, read_enable, shape_q, route_out, header_out, metric_out,
                           sova_valid, lane_rival_q};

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

  function automatic logic near(input logic first_valid, input logic [MetW-1:0] first_metric,
                                input logic second_valid, input logic [MetW-1:0] second_metric);
    logic [MetW-1:0] difference;
    logic [MetW-1:0] distance;
    difference = first_metric - second_metric;
    distance   = difference[MetW-1] ? -difference : difference;
    return !(first_valid && second_valid) || 32'(distance) <= SpreadMax;
  endfunction

  function automatic logic pair_near(input pair_t lower, input pair_t upper);
    logic result;
    result = near(
        lower.win.present && lower.win.result.valid,
        lower.win.result.metric,
        upper.win.present && upper.win.result.valid,
        upper.win.result.metric
    );
    // A rival may carry a parallel symbol, one branch metric above its subset minimum
    for (int unsigned b = 0; b < 4; b++) begin
      for (int unsigned v = 0; v < 2; v++) begin
        logic [MetW-1:0] difference;
        logic [MetW-1:0] distance;
        difference = lower.rival[b][v].metric - upper.rival[b][v].metric;
        distance   = difference[MetW-1] ? -difference : difference;
        if (lower.rival[b][v].valid && upper.rival[b][v].valid &&
            32'(distance) > SpreadMax + int'(BmMax)) begin
          result = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // Compared valid candidates stay inside the spread bound, far below the modulo range
  logic [  Slots/2-1:0] level1_near;
  logic [  Slots/4-1:0] level2_near;
  logic [Positions-1:0] merge_near;

  always_comb begin
    for (int unsigned node = 0; node < Slots / 2; node++) begin
      level1_near[node] = pair_near(leaf[2*node], leaf[2*node+1]);
    end
    for (int unsigned node = 0; node < Slots / 4; node++) begin
      level2_near[node] = pair_near(level1_q[2*node], level1_q[2*node+1]);
    end
    for (int unsigned position = 0; position < Positions; position++) begin
      merge_near[position] = flags_select.grp_first ||
          pair_near(accumulator_q[position], fresh[position]);
    end
  end

  a_spread_level1 :
  assert property (@(posedge clk) disable iff (!sva_armed)
      flags_q[StGather].valid |-> &level1_near);

  a_spread_level2 :
  assert property (@(posedge clk) disable iff (!sva_armed)
      flags_select.valid && shape_q.w_log == 2'd2 |-> &level2_near);

  logic [Positions-1:0] position_active;

  always_comb begin
    for (int unsigned position = 0; position < Positions; position++) begin
      position_active[position] = position_q[position].active;
    end
  end

  a_spread_group :
  assert property (@(posedge clk) disable iff (!sva_armed)
      flags_select.valid |-> &(merge_near | ~position_active));


  // Ring pointer copies stay in step
  a_ring_pointers :
  assert property (@(posedge clk) disable iff (!sva_armed)
      header_wr_ptr_q - header_rd_ptr_q == HeaderDelay &&
      metric_wr_ptr_q - metric_rd_ptr_q == MetricDelay &&
      route_wr_ptr_q - route_rd_ptr_q == RouteDelay &&
      metric_wr_ptr_q - header_wr_ptr_q == MetricBase - HeaderBase &&
      route_wr_ptr_q - header_wr_ptr_q == RouteBase - HeaderBase);

  if ($bits(route_t) > RouteSplitW) begin : g_position_check
    a_position_pointers :
    assert property (@(posedge clk) disable iff (!sva_armed)
        g_route_split.position_wr_ptr_q - g_route_split.position_rd_ptr_q == RouteDelay &&
        g_route_split.position_wr_ptr_q - route_wr_ptr_q ==
        g_route_split.PositionBase - RouteBase);
  end

  // One select stream at a time
  a_select_free :
  assert property (@(posedge clk) disable iff (!sva_armed) start |-> !draining_q);

  // Select lanes only for issued groups
  int outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding +
          ((flags_in.valid && issue.grp_last) ? (1 << issue.geom.out_log) : 0) -
          (sel.valid ? 1 : 0);
    end
  end

  a_select_issued :
  assert property (@(posedge clk) disable iff (!sva_armed) sel.valid |-> outstanding > 0);

  for (genvar lane = 0; lane < GMaxAll; lane++) begin : g_lane_check
    a_select_lane_valid :
    assert property (@(posedge clk) disable iff (!sva_armed)
        sel.lane[lane].valid |-> sel.valid && lane < Columns);
  end


  logic [Columns-1:0] issue_src_valid;

  always_comb begin
    for (int unsigned column = 0; column < Columns; column++) begin
      issue_src_valid[column] = issue.src[column].valid;
    end
  end

  a_final_one_source :
  assert property (@(posedge clk) disable iff (!sva_armed)
      issue.valid && issue.step == StepFinal |-> $onehot(
      issue_src_valid
  ));

  a_whole_groups :
  assert property (@(posedge clk) disable iff (!sva_armed)
      flags_in.valid && issue.geom.g_log >= issue.cfg.k |-> issue.grp_first && issue.grp_last);
`endif

endmodule
