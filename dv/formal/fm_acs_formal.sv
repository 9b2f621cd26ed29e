// Stored metric spread and slot ownership of the fm_acs metric memories
module fm_acs_formal
  import fm_pkg::*;
#(
    parameter int unsigned Contexts = 2,
    parameter int unsigned Slots = 16,
    parameter int unsigned GMax = 1,
    parameter int unsigned NMax = 4,
    parameter bit Uncoded = 1'b0,
    parameter bit FreeStart = 1'b0,
    parameter bit CheckSpread = 1'b1,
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

  // Small build with a short slot pool, or the same with two columns
  localparam fm_cfg_t CFG = '{
      states: FM_CFG_SMALL.states,
      m_max: FM_CFG_SMALL.m_max,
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
      .CFG      (CFG),
      .Contexts (Contexts),
      .NMax     (NMax),
      .Uncoded  (Uncoded),
      .FullState(FreeStart),
      .FreeStart(FreeStart)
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

  // Branch results at StBm: free metrics, allowed as the branch lanes rule it. A TRAIN step
  // allows a branch whose subset holds the known symbol and a TAIL step the known label x. The
  // subset is x for an uncoded context and the code table entry of the source's code state
  // otherwise. The extreme choice only steers random runs towards 0 and 4095, a solver
  // reaches every value.
  typedef struct packed {
    fm_step_e                          step;
    logic [LabelW-1:0]                 known;
    logic [LabelW-1:0]                 x_base;
    logic [2:0]                        xc_log;
    logic [2:0]                        k;
    logic [2:0]                        z;
    logic [3:0]                        nu;
    logic [GMaxAll-1:0][StateW-1:0]    source;
    logic [CodeRowLen-1:0][LabelW-1:0] code_table;
  } branch_rule_t;

  branch_rule_t [StBm-1:0] rule_q;
  fm_bm_t [LanesAll-1:0] bm;

  always_ff @(posedge clk) begin
    rule_q[0].step <= issue.step;
    rule_q[0].known <= issue.known;
    rule_q[0].x_base <= issue.x_base;
    rule_q[0].xc_log <= issue.geom.xc_log;
    rule_q[0].k <= issue.cfg.k;
    rule_q[0].z <= issue.cfg.z;
    rule_q[0].nu <= issue.cfg.nu;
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
      case (rule.step)
        StepTrain: bm[i].allowed = (rule.known & ((LabelW'(1) << rule.z) - 1'b1)) == subset;
        StepTail:  bm[i].allowed = rule.known == x;
        default:   bm[i].allowed = 1'b1;
      endcase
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

  // Spread of the valid metrics one step of one context has stored. Every stored entry keeps
  // the step tag of its writer, so entries of the same step compare and stale ones are skipped.
  if (CheckSpread) begin : g_spread
    typedef struct packed {
      logic            sv;
      logic [1:0]      tag;
      logic [MetW-1:0] metric;
    } shadow_t;

    shadow_t shadow_q[Columns][Rows];
    logic    spread_ok;

    function automatic logic near(input logic [MetW-1:0] first, input logic [MetW-1:0] second,
                                  input logic [3:0] span);
      logic [MetW-1:0] difference;
      logic [MetW-1:0] distance;
      difference = first - second;
      distance   = difference[MetW-1] ? -difference : difference;
      // D times 4095, without a multiplier
      return 32'(distance) <= (32'(span) << BmW) - 32'(span);
    endfunction

    always_comb begin
      logic [RowW:0] base;
      logic [RowW:0] limit;
      base = {1'b0, range_base[owner_ctx]};
      limit = base + {1'b0, range_size[owner_ctx]};
      spread_ok = 1'b1;
      for (int c = 0; c < Columns; c++) begin
        if (metric_wr_en[c] && metric_wr_sv[c]) begin
          for (int d = 0; d < Columns; d++) begin
            for (int r = 0; r < Rows; r++) begin
              if ((RowW + 1)'(r) >= base && (RowW + 1)'(r) < limit && shadow_q[d][r].sv &&
                  shadow_q[d][r].tag == owner_tag) begin
                spread_ok &= near(metric_wr_value[c], shadow_q[d][r].metric, span_steps[owner_ctx]);
              end
            end
            if (d != c && metric_wr_en[d] && metric_wr_sv[d]) begin
              spread_ok &= near(metric_wr_value[c], metric_wr_value[d], span_steps[owner_ctx]);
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
    // wrote since reset. Those metrics are assumed to satisfy the bound, which for a full-state
    // trellis (D = 1) is enough for every later step.
    if (FreeStart) begin : g_free_start
      logic [1:0][Rows-1:0] written_q;
      logic [Columns-1:0] read_q;
      logic [Columns-1:0][RowBits-1:0] read_row_q;
      logic [Columns-1:0] read_bank_q;
      logic [CtxIdW-1:0] read_ctx_q;
      logic [MetW-1:0] first_metric_q[Columns][Rows];
      logic first_sv_q[Columns][Rows];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          written_q <= '0;
          read_q <= '0;
          for (int c = 0; c < Columns; c++) begin
            for (int r = 0; r < Rows; r++) begin
              first_sv_q[c][r] <= 1'b0;
            end
          end
        end else begin
          for (int c = 0; c < Columns; c++) begin
            if (metric_wr_en[c]) written_q[metric_wr_bank[c]][metric_wr_row[c]] <= 1'b1;
            read_q[c] <= metric_rd_en[c];
            read_row_q[c] <= metric_rd_row[c];
            read_bank_q[c] <= metric_rd_bank[c];
            if (read_q[c] && !written_q[read_bank_q[c]][read_row_q[c]]) begin
              first_sv_q[c][read_row_q[c]] <= metric_rd_sv[c];
              first_metric_q[c][read_row_q[c]] <= metric_rd_value[c];
            end
          end
          read_ctx_q <= CtxIdW'(issue.ctx);
        end
      end

      always_comb begin
        logic [RowW:0] base;
        logic [RowW:0] limit;
        base  = {1'b0, range_base[read_ctx_q]};
        limit = base + {1'b0, range_size[read_ctx_q]};
        for (int c = 0; c < Columns; c++) begin
          if (rst_n && read_q[c] && !written_q[read_bank_q[c]][read_row_q[c]] &&
              metric_rd_sv[c]) begin
            for (int d = 0; d < Columns; d++) begin
              for (int r = 0; r < Rows; r++) begin
                if ((RowW + 1)'(r) >= base && (RowW + 1)'(r) < limit && first_sv_q[d][r]) begin
                  assume (near(metric_rd_value[c], first_metric_q[d][r], span_steps[read_ctx_q]));
                end
              end
              if (d != c && read_q[d] && !written_q[read_bank_q[d]][read_row_q[d]] &&
                  metric_rd_sv[d]) begin
                assume (near(metric_rd_value[c], metric_rd_value[d], span_steps[read_ctx_q]));
              end
            end
          end
        end
      end
    end

`ifdef FORMAL
    a_metric_spread :
    assert property (@(posedge clk) !rst_n || spread_ok);
`else
    a_metric_spread :
    assert property (@(posedge clk) disable iff (!rst_n) spread_ok);
`endif
  end

endmodule
