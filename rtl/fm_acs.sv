// Add-compare-select with modulo path metrics and per-survivor valid flags
//
// We read the sources' metrics when a cycle issues and carry them, with the header of the
// cycle and the route that fm_acs_route computes, through delay rings to the branch results.
// fm_acs_compare adds and compares the candidates of every destination and accumulates them
// over a butterfly group, fm_acs_select drives the select bus and the SOVA competitors, and
// the metrics of the select bus are written to the other bank. fm_acs_best reduces the best
// state of the step over its select cycles.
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
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned Rows = int'(CFG.slots) / Columns;
  localparam int unsigned RowAW = $clog2(Rows);
  localparam int unsigned Positions = UAll;
  localparam int unsigned Slots = (Lanes > Positions) ? Lanes : Positions;
  localparam int unsigned ResultW = $clog2(Lanes);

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
    logic                two_antennas;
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

  // Best counted candidate whose key has bit b equal to v, kept as rival[b][v]
  typedef struct packed {
    logic              valid;
    logic [MetW-1:0]   metric;
    logic [LabelW-1:0] pos;
    logic [LabelW-1:0] label;
  } rival_t;

  typedef rival_t [3:0][1:0] rivals_t;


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
    header_in.cfg.two_antennas = issue.cfg.two_antennas;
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

  // Add, compare and group accumulation
  flags_t flags_select;
  tail_shape_t select_shape;
  fm_sel_lane_t finished[Positions];
  rivals_t finished_rival[Positions];

  assign flags_select = flags_q[StSel-1];

  fm_acs_compare #(
      .CFG          (CFG),
      .metric_line_t(metric_line_t),
      .source_t     (source_t),
      .route_t      (route_t),
      .shape_t      (tail_shape_t),
      .position_t   (position_t),
      .rival_t      (rival_t),
      .rivals_t     (rivals_t)
  ) u_compare (
      .clk             (clk),
      .rst_n           (rst_n),
      .bm              (bm),
      .metric          (metric_out),
      .route           (route_out),
      .bm_init         (flags_q[StBm].init),
      .gather_valid    (flags_q[StGather].valid),
      .select_valid    (flags_select.valid),
      .select_init     (flags_select.init),
      .select_grp_first(flags_select.grp_first),
      .shape           (select_shape),
      .finished        (finished),
      .finished_rival  (finished_rival)
  );

  // Select bus and SOVA competitors
  logic select_first;

  fm_acs_select #(
      .CFG     (CFG),
      .header_t(header_t),
      .shape_t (tail_shape_t),
      .rivals_t(rivals_t)
  ) u_select (
      .clk              (clk),
      .rst_n            (rst_n),
      .select_valid     (flags_select.valid),
      .select_grp_first (flags_select.grp_first),
      .select_grp_last  (flags_select.grp_last),
      .select_step_first(flags_select.step_first),
      .select_step_last (flags_select.step_last),
      .shape            (select_shape),
      .header           (header_out),
      .finished         (finished),
      .finished_rival   (finished_rival),
      .sel              (sel),
      .select_first     (select_first),
      .sova             (sova)
  );

  // Metric write to the other bank
  for (genvar column = 0; column < Columns; column++) begin : g_write
    assign write_enable[column] = sel.valid && sel.lane[column].valid;
    assign write_address[column] = {sel.bank, sel.lane[column].row[RowAW-1:0]};
    assign write_data[column] = '{sv: sel.lane[column].sv, metric: sel.lane[column].metric};
  end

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
  assign unused_inputs = ^{issue, read_enable};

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
