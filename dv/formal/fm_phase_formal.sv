// Slot ownership of the fm_phase phase and frequency memories
module fm_phase_formal
  import fm_pkg::*;
#(
    parameter int unsigned Contexts = 2,
    parameter int unsigned Slots = 16,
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

  // Small build with a short slot pool
  localparam fm_cfg_t CFG = '{
      states: FM_CFG_SMALL.states,
      m_max: FM_CFG_SMALL.m_max,
      taps: FM_CFG_SMALL.taps,
      ff_taps: FM_CFG_SMALL.ff_taps,
      contexts: FM_CFG_SMALL.contexts,
      lanes: FM_CFG_SMALL.lanes,
      g_max: FM_CFG_SMALL.g_max,
      rls: FM_CFG_SMALL.rls,
      slots: 13'(Slots),
      rls_slots: FM_CFG_SMALL.rls_slots,
      ff_slots: FM_CFG_SMALL.ff_slots,
      ring_rows: FM_CFG_SMALL.ring_rows,
      queue_depth: FM_CFG_SMALL.queue_depth
  };
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned RowBits = $clog2(Slots / Columns);
  localparam int unsigned WriteLag = 5;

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
      .NMax    (NMax)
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

  // Samples at the rotator, as the bypassed front filter hands them over at stage 3
  fm_sample_t [2:0] sample_q;
  fm_sample_t [2:0] sample1_q;
  fm_sample_t [GMaxAll-1:0] rot_in;
  fm_sample_t [GMaxAll-1:0] rot_in1;

  always_ff @(posedge clk) begin
    sample_q  <= {sample_q[1:0], issue.sample};
    sample1_q <= {sample1_q[1:0], issue.ant1_sample};
  end

  assign rot_in  = {GMaxAll{sample_q[2]}};
  assign rot_in1 = {GMaxAll{sample1_q[2]}};

  // Design under proof
  fm_cy_t      [GMaxAll-1:0] fwd_y;
  fm_cy_t      [GMaxAll-1:0] fwd_y1;
  fm_cy_t      [GMaxAll-1:0] sel_eps;
  fm_cy_t      [GMaxAll-1:0] sel_eps1;
  logic        [ PhaseW-1:0] final_phase;
  logic signed [  FreqW-1:0] final_freq;

  fm_phase #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .sel          (sel),
      .rot_in       (rot_in),
      .rot_in1      (rot_in1),
      .tim_rot_valid('0),
      .tim_rot      ('0),
      .tim_rot1     ('0),
      .fwd_y        (fwd_y),
      .fwd_y1       (fwd_y1),
      .sel_eps      (sel_eps),
      .sel_eps1     (sel_eps1),
      .final_phase  (final_phase),
      .final_freq   (final_freq)
  );

  // Phase memory writes as the memories see them
  logic [Columns-1:0]              phase_wr_en;
  logic [Columns-1:0][RowBits-1:0] phase_wr_row;
  logic [Columns-1:0]              phase_wr_bank;

  for (genvar c = 0; c < Columns; c++) begin : g_phase
    assign phase_wr_en[c]   = dut.g_col[c].u_mem.wr_en;
    assign phase_wr_row[c]  = dut.g_col[c].u_mem.wr_addr[RowBits-1:0];
    assign phase_wr_bank[c] = dut.g_col[c].u_mem.wr_addr[RowBits];
  end

  fm_formal_owner #(
      .Contexts(Contexts),
      .Columns (Columns),
      .Lag     (WriteLag),
      .RowBits (RowBits),
      .TagW    (1),
      .BaseW   (RowW)
  ) u_phase_owner (
      .clk         (clk),
      .rst_n       (rst_n),
      .owner_valid (owner_valid),
      .owner_ctx   (owner_ctx),
      .owner_tag   (owner_bank),
      .owner_writes(1'b1),
      .range_base  (range_base),
      .range_size  (range_size),
      .wr_en       (phase_wr_en),
      .wr_row      (phase_wr_row),
      .wr_tag      (phase_wr_bank)
  );

endmodule
