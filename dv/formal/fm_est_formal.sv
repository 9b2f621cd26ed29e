// Slot ownership of the fm_est tap memories
module fm_est_formal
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
  localparam int unsigned WriteLag = 3;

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

  // Source tails as fm_smu reads them at stage 2. A source that spans several issue cycles
  // must see the same tail in each, so the tail is a function of the source slot.
  fm_tail_t [GMaxAll-1:0] tail_q[2];

  always_ff @(posedge clk) begin
    for (int c = 0; c < GMaxAll; c++) begin
      tail_q[0][c] <= fm_tail_t'({issue.src[c].state, issue.src[c].row});
    end
    tail_q[1] <= tail_q[0];
  end

  // Design under proof
  fm_isi_t  [          GMaxAll-1:0] fwd_isi;
  fm_tap_t  [          GMaxAll-1:0] fwd_f0;
  fm_isi_t  [          GMaxAll-1:0] fwd_ant1_isi;
  fm_tap_t  [          GMaxAll-1:0] fwd_ant1_f0;
  fm_taps_t                         final_taps;
  logic                             sat_valid;
  logic     [             CtxW-1:0] sat_ctx;
  logic     [$clog2(GMaxAll+1)-1:0] sat_count;

  fm_est #(
      .CFG(CFG)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .tail        (tail_q[1]),
      .sel         (sel),
      .fwd_isi     (fwd_isi),
      .fwd_f0      (fwd_f0),
      .fwd_ant1_isi(fwd_ant1_isi),
      .fwd_ant1_f0 (fwd_ant1_f0),
      .final_taps  (final_taps),
      .sat_valid   (sat_valid),
      .sat_ctx     (sat_ctx),
      .sat_count   (sat_count)
  );

  // Tap memory writes as the memories see them
  logic [Columns-1:0]              taps_wr_en;
  logic [Columns-1:0][RowBits-1:0] taps_wr_row;
  logic [Columns-1:0]              taps_wr_bank;

  for (genvar c = 0; c < Columns; c++) begin : g_taps
    assign taps_wr_en[c]   = dut.g_memory[c].g_used.u_taps.wr_en;
    assign taps_wr_row[c]  = dut.g_memory[c].g_used.u_taps.wr_addr[RowBits-1:0];
    assign taps_wr_bank[c] = dut.g_memory[c].g_used.u_taps.wr_addr[RowBits];
  end

  fm_formal_owner #(
      .Contexts(Contexts),
      .Columns (Columns),
      .Lag     (WriteLag),
      .RowBits (RowBits),
      .TagW    (1),
      .BaseW   (RowW)
  ) u_taps_owner (
      .clk         (clk),
      .rst_n       (rst_n),
      .owner_valid (owner_valid),
      .owner_ctx   (owner_ctx),
      .owner_tag   (owner_bank),
      .owner_writes(1'b1),
      .range_base  (range_base),
      .range_size  (range_size),
      .wr_en       (taps_wr_en),
      .wr_row      (taps_wr_row),
      .wr_tag      (taps_wr_bank)
  );

endmodule
