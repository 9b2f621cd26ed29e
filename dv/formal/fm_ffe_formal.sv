// Ownership of the fm_ffe filter slots, sample histories and shared filter records
module fm_ffe_formal
  import fm_pkg::*;
#(
    parameter int unsigned Contexts = 2,
    parameter int unsigned Slots = 16,
    parameter int unsigned GMax = 1,
    parameter int unsigned FfSlots = 32,
    parameter int unsigned NMax = 4,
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

  // Small build with short slot and filter pools, with one column or several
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
      ff_slots: 9'(FfSlots),
      ring_rows: FM_CFG_SMALL.ring_rows,
      queue_depth: FM_CFG_SMALL.queue_depth
  };
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned SlotBits = $clog2(FfSlots);
  localparam int unsigned CfgCtxW = $clog2(int'(CFG.contexts));
  localparam int unsigned SlotLag = StWriteFf - StSel;
  localparam int unsigned HistoryLag = 2;
  localparam int unsigned RecordLag = 11;
  localparam int unsigned ErrorLag = StEps - StSel + 2;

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
    fm_cy_t [GMaxAll-1:0]              eps;
    fm_cy_t [GMaxAll-1:0]              eps1;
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

  // Traffic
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
  fm_sel_t                    sel;

  fm_formal_traffic #(
      .CFG     (CFG),
      .Contexts(Contexts),
      .NMax    (NMax),
      .Filter  (1'b1)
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
      .sel            (sel)
  );

  // Design under proof
  fm_sample_t  [          GMaxAll-1:0] rot_in;
  fm_sample_t  [          GMaxAll-1:0] rot_in1;
  fm_ff_taps_t                         final_ff_taps;
  fm_sample_t  [          BehindW-1:0] tim_behind;
  fm_sample_t  [          BehindW-1:0] tim_behind1;
  logic                                sat_valid;
  logic        [             CtxW-1:0] sat_ctx;
  logic        [$clog2(GMaxAll+1)-1:0] sat_count;

  fm_ffe #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .sel          (sel),
      .sel_eps      (pick.eps),
      .sel_eps1     (pick.eps1),
      .rot_in       (rot_in),
      .rot_in1      (rot_in1),
      .tim_behind   (tim_behind),
      .tim_behind1  (tim_behind1),
      .final_ff_taps(final_ff_taps),
      .est_sat_valid(1'b0),
      .est_sat_ctx  ('0),
      .est_sat_count('0),
      .sat_valid    (sat_valid),
      .sat_ctx      (sat_ctx),
      .sat_count    (sat_count)
  );

  // Memory writes as the memories see them
  logic                slot_wr_en;
  logic [SlotBits-1:0] slot_wr_row;
  logic                slot_wr_bank;
  logic                history_wr_en;
  logic [ CfgCtxW-1:0] history_wr_ctx;
  logic                history_sel_wr_en;
  logic [ CfgCtxW-1:0] history_sel_wr_ctx;
  logic                record_wr_en;
  logic [ CfgCtxW-1:0] record_wr_ctx;
  logic                error_wr_en;
  logic [ CfgCtxW-1:0] error_wr_ctx;

  assign slot_wr_en = dut.u_slots.wr_en;
  assign slot_wr_row = dut.u_slots.wr_addr[SlotBits-1:0];
  assign slot_wr_bank = dut.u_slots.wr_addr[SlotBits];
  assign history_wr_en = dut.u_history.wr_en;
  assign history_wr_ctx = dut.u_history.wr_addr;
  assign history_sel_wr_en = dut.u_history_sel.wr_en;
  assign history_sel_wr_ctx = dut.u_history_sel.wr_addr;
  assign record_wr_en = dut.u_shared.u_record.wr_en;
  assign record_wr_ctx = dut.u_shared.u_record.wr_addr;
  assign error_wr_en = dut.u_shared.u_best_error.wr_en;
  assign error_wr_ctx = dut.u_shared.u_best_error.wr_addr;

  // Ranges. A per-survivor context owns the first S slots of its block, and a filter context
  // owns its own row of the per-context memories.
  logic [SlotBits:0] slot_base   [Contexts];
  logic [SlotBits:0] slot_size   [Contexts];
  logic [ CfgCtxW:0] ctx_base    [Contexts];
  logic [ CfgCtxW:0] history_size[Contexts];
  logic [ CfgCtxW:0] shared_size [Contexts];

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      slot_base[c] = (SlotBits + 1)'(cfg[c].ff_base) << FfBlockW;
      slot_size[c] = (cfg[c].ff_mode == FfSurvivor) ? (SlotBits + 1)'(1) << cfg[c].n : '0;
      ctx_base[c] = (CfgCtxW + 1)'(c);
      history_size[c] = (CfgCtxW + 1)'(cfg[c].ff_mode != FfBypass || cfg[c].tim_on);
      shared_size[c] = (CfgCtxW + 1)'(cfg[c].ff_mode == FfShared);
    end
  end

  // Owner of the issue cycle, for the memories written from the issue side
  logic              issue_owner_valid;
  logic [CtxIdW-1:0] issue_owner_ctx;

  assign issue_owner_valid = issue.valid;
  assign issue_owner_ctx   = CtxIdW'(issue.ctx);

  fm_formal_owner #(
      .Contexts(Contexts),
      .Columns (1),
      .Lag     (SlotLag),
      .RowBits (SlotBits),
      .TagW    (1),
      .BaseW   (SlotBits + 1)
  ) u_slot_owner (
      .clk         (clk),
      .rst_n       (rst_n),
      .owner_valid (owner_valid),
      .owner_ctx   (owner_ctx),
      .owner_tag   (owner_bank),
      .owner_writes(1'b1),
      .range_base  (slot_base),
      .range_size  (slot_size),
      .wr_en       (slot_wr_en),
      .wr_row      (slot_wr_row),
      .wr_tag      (slot_wr_bank)
  );

  fm_formal_owner #(
      .Contexts(Contexts),
      .Columns (2),
      .Lag     (HistoryLag),
      .RowBits (CfgCtxW),
      .TagW    (1),
      .BaseW   (CfgCtxW + 1)
  ) u_history_owner (
      .clk         (clk),
      .rst_n       (rst_n),
      .owner_valid (issue_owner_valid),
      .owner_ctx   (issue_owner_ctx),
      .owner_tag   (1'b0),
      .owner_writes(1'b1),
      .range_base  (ctx_base),
      .range_size  (history_size),
      .wr_en       ({history_sel_wr_en, history_wr_en}),
      .wr_row      ({history_sel_wr_ctx, history_wr_ctx}),
      .wr_tag      ('0)
  );

  fm_formal_owner #(
      .Contexts(Contexts),
      .Columns (1),
      .Lag     (RecordLag),
      .RowBits (CfgCtxW),
      .TagW    (1),
      .BaseW   (CfgCtxW + 1)
  ) u_record_owner (
      .clk         (clk),
      .rst_n       (rst_n),
      .owner_valid (issue_owner_valid),
      .owner_ctx   (issue_owner_ctx),
      .owner_tag   (1'b0),
      .owner_writes(1'b1),
      .range_base  (ctx_base),
      .range_size  (shared_size),
      .wr_en       (record_wr_en),
      .wr_row      (record_wr_ctx),
      .wr_tag      (1'b0)
  );

  fm_formal_owner #(
      .Contexts(Contexts),
      .Columns (1),
      .Lag     (ErrorLag),
      .RowBits (CfgCtxW),
      .TagW    (1),
      .BaseW   (CfgCtxW + 1)
  ) u_error_owner (
      .clk         (clk),
      .rst_n       (rst_n),
      .owner_valid (owner_valid),
      .owner_ctx   (owner_ctx),
      .owner_tag   (1'b0),
      .owner_writes(1'b1),
      .range_base  (ctx_base),
      .range_size  (shared_size),
      .wr_en       (error_wr_en),
      .wr_row      (error_wr_ctx),
      .wr_tag      (1'b0)
  );

endmodule
