// Stored metric spread and slot ownership of the fm_acs metric memories
module fm_acs_formal
  import fm_pkg::*;
#(
    parameter int unsigned Contexts = 2,
    parameter int unsigned Slots = 16,
    parameter int unsigned GMax = 1,
    parameter int unsigned NMax = 4,
    parameter int unsigned MMax = FM_CFG_SMALL.m_max,
    parameter bit Uncoded = 1'b0,
    parameter bit FreeStart = 1'b0,
    parameter bit SingleStep = 1'b0,
    parameter bit FreeBank = 1'b0,
    parameter bit FullState = 1'b0,
    parameter bit CodedTrain = 1'b1,
    parameter bit TrainEqual = 1'b0,
    parameter bit CheckSpread = 1'b1,
    parameter bit CheckUpdate = 1'b1,
    parameter bit CheckOwner = 1'b1,
    parameter int unsigned ChoiceW = 4096,
    localparam int unsigned CtxIdW = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  fm_ctx_cfg_t                cfg_in      [Contexts],
    input  logic        [Contexts-1:0] enable_in,
    output logic                       config_legal,
    input  logic        [ ChoiceW-1:0] choice
);

  // Small build with a short slot pool, with two columns or a smaller M where a task asks
  localparam fm_cfg_t CFG = '{
      states: FM_CFG_SMALL.states,
      m_max: 5'(MMax),
      taps: FM_CFG_SMALL.taps,
      ff_taps: FM_CFG_SMALL.ff_taps,
      contexts: FM_CFG_SMALL.contexts,
      lanes: FM_CFG_SMALL.lanes,
      g_max: 4'(GMax),
      rls: FM_CFG_SMALL.rls,
      slots: 13'(Slots),
      rls_slots: FM_CFG_SMALL.rls_slots,
      ff_slots: FM_CFG_SMALL.ff_slots,
      ring_rows: FM_CFG_SMALL.ring_rows,
      queue_depth: FM_CFG_SMALL.queue_depth
  };
  localparam int unsigned Columns = GMax;
  localparam int unsigned Rows = Slots / Columns;
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned Lanes = int'(CFG.lanes);

  typedef struct packed {
    logic                              start;
    logic [CtxIdW-1:0]                 ctx;
    logic [2:0]                        step;
    logic [LabelW-1:0]                 known;
    logic [RingRowW-1:0]               ring_row;
    logic [CodeRowLen-1:0][LabelW-1:0] code_table;
    logic [StateW-1:0]                 final_state;
    fm_sample_t sample;
    fm_init_t                          init;
    fm_sel_lane_t [GMaxAll-1:0]        lane;
    fm_bm_t [Lanes-1:0]                bm;
    logic [Lanes-1:0][1:0]             bm_extreme;
  } choice_t;

  choice_t pick;

  assign pick = choice_t'(choice[$bits(choice_t)-1:0]);

  // Reset in the first cycle, and a legal configuration at every edge in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (first_q) assume (!rst_n);
    if (!rst_n) assume (config_legal);
  end

  // With SingleStep the first step issues in cycle 2, the earliest the traffic model allows,
  // and reset stays off. A later step would meet the same empty pipeline and free memory, so
  // this drops only copies of one step shifted in time and the ring pointer phases they meet.
  logic [1:0] since_reset_q = 2'd0;

  always_ff @(posedge clk) begin
    if (since_reset_q != 2'd3) since_reset_q <= since_reset_q + 1'b1;
  end

  // Traffic. The select bus of the traffic model is not used, the ACS drives its own.
  fm_ctx_cfg_t                cfg            [Contexts];
  logic        [Contexts-1:0] enabled;
  logic        [    RowW-1:0] range_base     [Contexts];
  logic        [    RowW-1:0] range_size     [Contexts];
  logic        [         3:0] span_steps     [Contexts];
  fm_issue_t                  issue;
  logic                       owner_valid;
  logic        [  CtxIdW-1:0] owner_ctx;
  fm_step_e                   owner_step;
  logic                       owner_bank;
  logic        [RingRowW-1:0] owner_ring_row;
  logic        [         1:0] owner_tag;
  fm_sel_t                    traffic_sel;

  fm_formal_traffic #(
      .CFG           (CFG),
      .Contexts      (Contexts),
      .NMax          (NMax),
      .Uncoded       (Uncoded),
      .FullState     (FullState),
      .FreeStart     (FreeStart),
      .CodedTrain    (CodedTrain),
      .TrainAfterInit(TrainEqual),
      .FreeBank      (FreeBank)
  ) u_traffic (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_in         (cfg_in),
      .enable_in      (enable_in),
      .table_in       (pick.code_table),
      .config_legal   (config_legal),
      .start_choice   (pick.start),
      .ctx_choice     (pick.ctx),
      .step_choice    (pick.step),
      .known_choice   (pick.known),
      .ring_row_choice(pick.ring_row),
      .final_choice   (pick.final_state),
      .sample_choice  (pick.sample),
      .init_choice    (pick.init),
      .lane_choice    (pick.lane),
      .cfg            (cfg),
      .enabled        (enabled),
      .range_base     (range_base),
      .range_size     (range_size),
      .span_steps     (span_steps),
      .issue          (issue),
      .owner_valid    (owner_valid),
      .owner_ctx      (owner_ctx),
      .owner_step     (owner_step),
      .owner_bank     (owner_bank),
      .owner_ring_row (owner_ring_row),
      .owner_tag      (owner_tag),
      .sel            (traffic_sel)
  );

  if (SingleStep) begin : g_single_step
    always_ff @(posedge clk) begin
      if (!first_q) assume (rst_n);
      if (since_reset_q == 2'd2) assume (issue.valid);
    end
  end

  // Branch results at StBm: free metrics, allowed as the branch lanes rule it. A TRAIN step
  // allows a branch whose subset holds the known symbol and a TAIL step the known label x. The
  // subset is x for an uncoded context and the code table entry of the source's code state
  // otherwise. The extreme choice only steers random runs towards 0 and 4095, a solver
  // reaches every value. With TrainEqual every allowed branch of a TRAIN step gets the same
  // metric, because all valid survivors hold the same state between INIT and the first DATA
  // step and so see the same branch metrics for the known symbol.
  typedef struct packed {
    fm_step_e                          step;
    logic                              first;
    logic [LabelW-1:0]                 known;
    logic [LabelW-1:0]                 x_base;
    logic [2:0]                        xc_log;
    logic [2:0]                        k;
    logic [2:0]                        z;
    logic [3:0]                        nu;
    logic                              two_antennas;
    logic [GMaxAll-1:0][StateW-1:0]    source;
    logic [CodeRowLen-1:0][LabelW-1:0] code_table;
  } branch_rule_t;

  branch_rule_t [StBm-1:0] rule_q;
  fm_bm_t [LanesAll-1:0] bm;
  logic [BmW-1:0] train_bm;
  logic [BmW-1:0] train_bm_q;

  assign train_bm = rule_q[StBm-1].first ? pick.bm[0].bm : train_bm_q;

  always_ff @(posedge clk) begin
    train_bm_q <= train_bm;
  end

  always_ff @(posedge clk) begin
    rule_q[0].step <= issue.step;
    rule_q[0].first <= issue.step_first;
    rule_q[0].known <= issue.known;
    rule_q[0].x_base <= issue.x_base;
    rule_q[0].xc_log <= issue.geom.xc_log;
    rule_q[0].k <= issue.cfg.k;
    rule_q[0].z <= issue.cfg.z;
    rule_q[0].nu <= issue.cfg.nu;
    rule_q[0].two_antennas <= issue.cfg.two_antennas;
    for (int c = 0; c < GMaxAll; c++) begin
      rule_q[0].source[c] <= issue.src[c].state;
    end
    rule_q[0].code_table <= Uncoded ? '0 : issue.code_row[0];
    for (int s = 1; s < StBm; s++) begin
      rule_q[s] <= rule_q[s-1];
    end
  end

  always_comb begin
    branch_rule_t rule;
    rule = rule_q[StBm-1];
    bm   = '0;
    for (int i = 0; i < Lanes; i++) begin
      logic [LabelW-1:0] x;
      logic [LabelW-1:0] subset;
      logic [StateW-1:0] source;
      logic [StateW-1:0] code_state;
      x = rule.x_base + (LabelW'(i) & ((LabelW'(1) << rule.xc_log) - 1'b1));
      source = rule.source[i>>rule.xc_log];
      code_state = source & ((StateW'(1) << rule.nu) - 1'b1);
      if (Uncoded || rule.nu == '0) begin
        subset = x;
      end else begin
        subset = rule.code_table[4'((32'(code_state)<<rule.k)+32'(x))];
      end
      bm[i] = pick.bm[i];
      if (pick.bm_extreme[i] == 2'd1) bm[i].bm = BmMax;
      if (pick.bm_extreme[i] == 2'd2) bm[i].bm = '0;
      if (TrainEqual && rule.step == StepTrain) bm[i].bm = train_bm;
      case (rule.step)
        StepTrain: bm[i].allowed = (rule.known & ((LabelW'(1) << rule.z) - 1'b1)) == subset;
        StepTail:  bm[i].allowed = rule.known == x;
        default:   bm[i].allowed = 1'b1;
      endcase
      // Antenna 1 gives a one-antenna step no error, as fm_branch gives it
      if (!rule.two_antennas) bm[i].ant1_e = '0;
      // A parallel symbol never beats its subset minimum, as fm_branch gives it
      for (int t = 0; t < 3; t++) begin
        if (bm[i].flip_bm[t] < bm[i].bm) bm[i].flip_bm[t] = bm[i].bm;
      end
    end
  end

  // Design under proof
  fm_sel_t                 sel;
  fm_done_t                done;
  logic                    final_valid;
  logic         [CtxW-1:0] final_ctx;
  logic         [MetW-1:0] final_metric;
  fm_sova_sel_t            sova;

  fm_acs #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .bm          (bm),
      .sel         (sel),
      .done        (done),
      .final_valid (final_valid),
      .final_ctx   (final_ctx),
      .final_metric(final_metric),
      .sova        (sova)
  );

  // Metric memory ports as the memories see them
  logic [Columns-1:0]              metric_wr_en;
  logic [Columns-1:0][RowBits-1:0] metric_wr_row;
  logic [Columns-1:0]              metric_wr_bank;
  logic [Columns-1:0][   MetW-1:0] metric_wr_value;
  logic [Columns-1:0]              metric_wr_sv;
  logic [Columns-1:0]              metric_rd_en;
  logic [Columns-1:0][RowBits-1:0] metric_rd_row;
  logic [Columns-1:0]              metric_rd_bank;
  logic [Columns-1:0][   MetW-1:0] metric_rd_value;
  logic [Columns-1:0]              metric_rd_sv;

  for (genvar c = 0; c < Columns; c++) begin : g_metric
    assign metric_wr_en[c]    = dut.g_column[c].u_metric_ram.wr_en;
    assign metric_wr_row[c]   = dut.g_column[c].u_metric_ram.wr_addr[RowBits-1:0];
    assign metric_wr_bank[c]  = dut.g_column[c].u_metric_ram.wr_addr[RowBits];
    assign metric_wr_value[c] = dut.g_column[c].u_metric_ram.wr_data.metric;
    assign metric_wr_sv[c]    = dut.g_column[c].u_metric_ram.wr_data.sv;
    assign metric_rd_en[c]    = dut.g_column[c].u_metric_ram.rd_en;
    assign metric_rd_row[c]   = dut.g_column[c].u_metric_ram.rd_addr[RowBits-1:0];
    assign metric_rd_bank[c]  = dut.g_column[c].u_metric_ram.rd_addr[RowBits];
    assign metric_rd_value[c] = dut.g_column[c].u_metric_ram.rd_data.metric;
    assign metric_rd_sv[c]    = dut.g_column[c].u_metric_ram.rd_data.sv;
  end

  if (CheckOwner) begin : g_owner
    fm_formal_owner #(
        .Contexts(Contexts),
        .Columns (Columns),
        .Lag     (0),
        .RowBits (RowBits),
        .TagW    (1),
        .BaseW   (RowW)
    ) u_metric_owner (
        .clk         (clk),
        .rst_n       (rst_n),
        .owner_valid (owner_valid),
        .owner_ctx   (owner_ctx),
        .owner_tag   (owner_bank),
        .owner_writes(1'b1),
        .range_base  (range_base),
        .range_size  (range_size),
        .wr_en       (metric_wr_en),
        .wr_row      (metric_wr_row),
        .wr_tag      (metric_wr_bank)
    );
  end

  // Spread of the valid metrics that one step of a context has stored. Every stored entry keeps
  // the step tag of its writer, so entries of the same step compare and stale ones are skipped.
  //
  // With one column a row is a state, and we check the bound by level. Two valid states that
  // agree in all but their newest j digits share every ancestor j steps back, so their metrics
  // differ by at most j·4095, and every pair is within D·4095. The levels carry over from one
  // step to the next because the valid states are closed under mixing: a state with the
  // oldest j digits of one valid state and the newer bits of another is valid too, which holds
  // while the allowed branches depend on the label x alone (every DATA and TAIL step, and TRAIN
  // steps of uncoded contexts). With several columns only the D·4095 bound is checked.
  if (CheckSpread) begin : g_spread
    localparam bit Levels = Columns == 1;

    typedef struct packed {
      logic            sv;
      logic [1:0]      tag;
      logic [MetW-1:0] metric;
    } shadow_t;

    shadow_t shadow_q[Columns][Rows];
    logic    spread_ok;
    logic    closure_ok;

    function automatic logic near(input logic [MetW-1:0] first, input logic [MetW-1:0] second,
                                  input logic [3:0] span);
      logic [MetW-1:0] difference;
      logic [MetW-1:0] distance;
      difference = first - second;
      distance   = difference[MetW-1] ? -difference : difference;
      // span times 4095, without a multiplier
      return 32'(distance) <= (32'(span) << BmW) - 32'(span);
    endfunction

    // Newest digits in which two states differ, at most D
    function automatic logic [3:0] level(input logic [StateW-1:0] first,
                                         input logic [StateW-1:0] second, input logic [2:0] k);
      logic [3:0] result;
      result = 4'd8;
      for (int j = 8; j >= 0; j--) begin
        if ((32'(first) >> (j * int'(k))) == (32'(second) >> (j * int'(k)))) result = 4'(j);
      end
      return result;
    endfunction

    // Oldest j digits of one state, newer bits of the other
    function automatic logic [StateW-1:0] mix(input logic [StateW-1:0] oldest,
                                              input logic [StateW-1:0] newer, input int j,
                                              input logic [3:0] n, input logic [2:0] k);
      logic [31:0] keep;
      keep = (32'(1) << (int'(n) - j * int'(k))) - 1;
      return StateW'((32'(oldest) & ~keep) | (32'(newer) & keep));
    endfunction

    // A coded TRAIN step can leave a valid set that is not closed under mixing, so closure is
    // not checked from then until the context's next INIT. The levels still hold, because every
    // valid metric was equal when the TRAIN steps ended.
    logic [Contexts-1:0] open_set_q;
    logic                open_set;

    assign open_set = open_set_q[owner_ctx] || (owner_step == StepTrain && cfg[owner_ctx].nu != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_set_q <= '0;
      end else if (owner_valid && owner_step == StepInit) begin
        open_set_q[owner_ctx] <= 1'b0;
      end else if (owner_valid && open_set) begin
        open_set_q[owner_ctx] <= 1'b1;
      end
    end

    // Entries of the current step, this cycle's writes included
    logic [Rows-1:0] step_present;
    logic [Rows-1:0] step_sv;
    logic [MetW-1:0] step_metric  [Rows];

    always_comb begin
      logic [RowW:0] base;
      logic [RowW:0] limit;
      base  = {1'b0, range_base[owner_ctx]};
      limit = base + {1'b0, range_size[owner_ctx]};
      for (int r = 0; r < Rows; r++) begin
        step_present[r] = (RowW + 1)'(r) >= base && (RowW + 1)'(r) < limit &&
            shadow_q[0][r].tag == owner_tag;
        step_sv[r] = shadow_q[0][r].sv;
        step_metric[r] = shadow_q[0][r].metric;
        if (metric_wr_en[0] && 32'(metric_wr_row[0]) == r) begin
          step_present[r] = 1'b1;
          step_sv[r] = metric_wr_sv[0];
          step_metric[r] = metric_wr_value[0];
        end
      end
    end

    always_comb begin
      logic [RowW:0] base;
      logic [RowW:0] limit;
      fm_ctx_cfg_t record;
      base = {1'b0, range_base[owner_ctx]};
      limit = base + {1'b0, range_size[owner_ctx]};
      record = cfg[owner_ctx];
      spread_ok = 1'b1;
      closure_ok = 1'b1;
      for (int c = 0; c < Columns; c++) begin
        if (metric_wr_en[c] && metric_wr_sv[c]) begin
          for (int d = 0; d < Columns; d++) begin
            for (int r = 0; r < Rows; r++) begin
              if ((RowW + 1)'(r) >= base && (RowW + 1)'(r) < limit && shadow_q[d][r].sv &&
                  shadow_q[d][r].tag == owner_tag) begin
                if (Levels) begin
                  spread_ok &= near(
                      metric_wr_value[c],
                      shadow_q[d][r].metric,
                      level(
                          StateW'(32'(metric_wr_row[c]) - 32'(base)),
                          StateW'(32'(r) - 32'(base)),
                          record.k)
                  );
                end else begin
                  spread_ok &=
                      near(metric_wr_value[c], shadow_q[d][r].metric, span_steps[owner_ctx]);
                end
              end
            end
            if (d != c && metric_wr_en[d] && metric_wr_sv[d]) begin
              spread_ok &= near(metric_wr_value[c], metric_wr_value[d], span_steps[owner_ctx]);
            end
          end
        end
      end
      if (Levels && metric_wr_en[0] && !open_set) begin
        for (int u = 0; u < Rows; u++) begin
          for (int v = 0; v < Rows; v++) begin
            for (int j = 1; j < 8; j++) begin
              if (j < int'(span_steps[owner_ctx]) && step_present[u] && step_sv[u] &&
                  step_present[v] && step_sv[v]) begin
                logic [StateW-1:0] mixed;
                logic [RowW:0] mixed_row;
                mixed = mix(StateW'(32'(u) - 32'(base)), StateW'(32'(v) - 32'(base)), j, record.n,
                            record.k);
                mixed_row = base + (RowW + 1)'(mixed);
                if (32'(mixed_row) < Rows && step_present[mixed_row]) begin
                  closure_ok &= step_sv[mixed_row];
                end
              end
            end
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int c = 0; c < Columns; c++) begin
          for (int r = 0; r < Rows; r++) begin
            shadow_q[c][r] <= '0;
          end
        end
      end else begin
        for (int c = 0; c < Columns; c++) begin
          if (metric_wr_en[c]) begin
            shadow_q[c][metric_wr_row[c]] <= '{
                sv: metric_wr_sv[c],
                tag: owner_tag,
                metric: metric_wr_value[c]
            };
          end
        end
      end
    end

    // Induction step: with FreeStart the first step of a context reads memory that nothing
    // wrote since reset. Those entries are assumed to keep the levels and the closure, which
    // every later step then keeps by itself.
    if (FreeStart && Columns == 1) begin : g_free_start
      logic [1:0][Rows-1:0] written_q;
      logic read_q;
      logic [RowBits-1:0] read_row_q;
      logic read_bank_q;
      logic [CtxIdW-1:0] read_ctx_q;
      fm_step_e read_step_q;
      logic [Rows-1:0] first_seen_q;
      logic [Rows-1:0] first_sv_q;
      logic [MetW-1:0] first_metric_q[Rows];
      logic first_read;
      logic [Rows-1:0] first_present;
      logic [Rows-1:0] first_sv;
      logic [MetW-1:0] first_metric[Rows];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          written_q <= '0;
          read_q <= 1'b0;
          read_row_q <= '0;
          read_bank_q <= 1'b0;
          read_ctx_q <= '0;
          read_step_q <= StepInit;
          first_seen_q <= '0;
          first_sv_q <= '0;
        end else begin
          if (metric_wr_en[0]) written_q[metric_wr_bank[0]][metric_wr_row[0]] <= 1'b1;
          read_q <= metric_rd_en[0];
          read_row_q <= metric_rd_row[0];
          read_bank_q <= metric_rd_bank[0];
          read_ctx_q <= CtxIdW'(issue.ctx);
          read_step_q <= issue.step;
          if (first_read) begin
            first_seen_q[read_row_q] <= 1'b1;
            first_sv_q[read_row_q]   <= metric_rd_sv[0];
          end
        end
      end

      always_ff @(posedge clk) begin
        if (first_read) first_metric_q[read_row_q] <= metric_rd_value[0];
      end

      assign first_read = rst_n && read_q && !written_q[read_bank_q][read_row_q];

      always_comb begin
        for (int r = 0; r < Rows; r++) begin
          first_present[r] = first_seen_q[r];
          first_sv[r] = first_sv_q[r];
          first_metric[r] = first_metric_q[r];
          if (first_read && 32'(read_row_q) == r) begin
            first_present[r] = 1'b1;
            first_sv[r] = metric_rd_sv[0];
            first_metric[r] = metric_rd_value[0];
          end
        end
      end

      always_comb begin
        logic [RowW:0] base;
        fm_ctx_cfg_t record;
        base   = {1'b0, range_base[read_ctx_q]};
        record = cfg[read_ctx_q];
        if (first_read) begin
          for (int u = 0; u < Rows; u++) begin
            for (int v = 0; v < Rows; v++) begin
              if (TrainEqual && read_step_q == StepTrain && first_present[u] && first_sv[u] &&
                  first_present[v] && first_sv[v]) begin
                // A TRAIN step follows INIT or TRAIN, which leave every valid metric equal
                assume (first_metric[u] == first_metric[v]);
              end else if (first_present[u] && first_sv[u] && first_present[v] && first_sv[v]) begin
                assume (near(
                    first_metric[u],
                    first_metric[v],
                    level(
                        StateW'(32'(u) - 32'(base)), StateW'(32'(v) - 32'(base)), record.k)
                ));
                for (int j = 1; j < 8; j++) begin
                  if (j < int'(span_steps[read_ctx_q])) begin
                    logic [StateW-1:0] mixed;
                    logic [RowW:0] mixed_row;
                    mixed = mix(
                      StateW'(32'(u) - 32'(base)),
                      StateW'(32'(v) - 32'(base)),
                      j,
                      record.n,
                      record.k
                    );
                    mixed_row = base + (RowW + 1)'(mixed);
                    if (32'(mixed_row) < Rows && first_present[mixed_row]) begin
                      assume (first_sv[mixed_row]);
                    end
                  end
                end
              end
            end
          end
        end
      end
    end

    // Metric update: with one column, every stored metric must be the least sum of a valid
    // source metric, as read for the step, and an allowed branch metric into its state. This
    // is the step the spread levels rest on, and it catches metric faults that keep the
    // spread, such as a select that stores the runner-up.
    logic update_ok;

    if (CheckUpdate && Columns == 1) begin : g_update
      typedef struct packed {
        logic              valid;
        logic              first;
        logic              src_sv;
        logic [MetW-1:0]   src_metric;
        logic [StateW-1:0] source;
        logic [3:0]        n;
        logic [2:0]        k;
        logic [RowW-1:0]   slot_base;
        logic [LabelW-1:0] x_base;
        logic [2:0]        xc_log;
      } update_t;

      typedef struct packed {
        logic            valid;
        logic [MetW-1:0] metric;
      } best_t;

      update_t [StBm-1:0] update_q;
      best_t best_q[Rows];
      best_t best_next[Rows];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          update_q <= '0;
        end else begin
          update_q[0] <= '{
              valid: issue.valid && issue.step != StepInit && issue.step != StepFinal,
              first: issue.step_first,
              src_sv: 1'b0,
              src_metric: '0,
              source: issue.src[0].state,
              n: issue.cfg.n,
              k: issue.cfg.k,
              slot_base: issue.cfg.slot_base,
              x_base: issue.x_base,
              xc_log: issue.geom.xc_log
          };
          // The source entry is read in the cycle after issue
          update_q[1] <= update_q[0];
          update_q[1].src_sv <= update_q[0].valid && metric_rd_sv[0];
          update_q[1].src_metric <= metric_rd_value[0];
          for (int s = 2; s < StBm; s++) begin
            update_q[s] <= update_q[s-1];
          end
        end
      end

      always_comb begin
        update_t line;
        line = update_q[StBm-1];
        for (int r = 0; r < Rows; r++) begin
          best_next[r] = best_q[r];
          if (line.valid && line.first && 32'(r) >= 32'(line.slot_base) &&
              32'(r) < 32'(line.slot_base) + (32'(1) << line.n)) begin
            best_next[r] = '0;
          end
        end
        for (int i = 0; i < Lanes; i++) begin
          logic [LabelW-1:0] x;
          logic [StateW-1:0] dest;
          logic [  RowW-1:0] row;
          logic [  MetW-1:0] sum;
          x = line.x_base + (LabelW'(i) & ((LabelW'(1) << line.xc_log) - 1'b1));
          dest = StateW'(((32'(line.source) << line.k) | 32'(x)) & ((32'(1) << line.n) - 1));
          row = line.slot_base + RowW'(dest);
          sum = line.src_metric + MetW'(bm[i].bm);
          if (line.valid && line.src_sv && (i >> line.xc_log) == 0 && bm[i].allowed &&
              32'(row) < Rows) begin
            logic [MetW-1:0] difference;
            difference = sum - best_next[row].metric;
            if (!best_next[row].valid || difference[MetW-1]) begin
              best_next[row] = '{valid: 1'b1, metric: sum};
            end
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int r = 0; r < Rows; r++) begin
            best_q[r] <= '0;
          end
        end else begin
          for (int r = 0; r < Rows; r++) begin
            best_q[r] <= best_next[r];
          end
        end
      end

      always_comb begin
        fm_ctx_cfg_t record;
        logic [StateW-1:0] state;
        record = cfg[owner_ctx];
        state = StateW'(32'(metric_wr_row[0]) - 32'(record.slot_base));
        update_ok = 1'b1;
        if (metric_wr_en[0]) begin
          if (owner_step == StepInit) begin
            update_ok = metric_wr_value[0] == '0 &&
                metric_wr_sv[0] == (record.blind || state == record.init_state);
          end else begin
            update_ok = metric_wr_sv[0] == best_q[metric_wr_row[0]].valid &&
                (!metric_wr_sv[0] || metric_wr_value[0] == best_q[metric_wr_row[0]].metric);
          end
        end
      end
    end else begin : g_no_update
      assign update_ok = 1'b1;
    end

    // Every valid metric that a TRAIN step stores equals the others of the step
    logic train_ok;

    always_comb begin
      train_ok = 1'b1;
      if (TrainEqual && Levels && metric_wr_en[0] && metric_wr_sv[0] && owner_step == StepTrain)
      begin
        for (int r = 0; r < Rows; r++) begin
          if (step_present[r] && step_sv[r]) train_ok &= step_metric[r] == metric_wr_value[0];
        end
      end
    end

`ifdef FORMAL
    a_train_equal :
    assert property (@(posedge clk) !rst_n || train_ok);

    a_metric_spread :
    assert property (@(posedge clk) !rst_n || spread_ok);

    a_valid_closure :
    assert property (@(posedge clk) !rst_n || closure_ok);

    a_metric_update :
    assert property (@(posedge clk) !rst_n || update_ok);
`else
    a_train_equal :
    assert property (@(posedge clk) disable iff (!rst_n) train_ok);

    a_metric_spread :
    assert property (@(posedge clk) disable iff (!rst_n) spread_ok);

    a_valid_closure :
    assert property (@(posedge clk) disable iff (!rst_n) closure_ok);

    a_metric_update :
    assert property (@(posedge clk) disable iff (!rst_n) update_ok);
`endif
  end

endmodule
