// Slot ownership of the fm_smu tail memories and decision ring
module fm_smu_formal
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
  localparam int unsigned TailLag = 2;
  localparam int unsigned RingLag = StRel - StSel;  // decisions wait for the reliabilities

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

  // Design under proof. No traceback job is sent, because the walk only reads the ring.
  fm_tail_t [GMaxAll-1:0] tail;
  logic                   tb_ready;
  logic                   tb_done_valid;
  logic     [   CtxW-1:0] tb_done_ctx;
  logic                   sym_valid;
  fm_sym_t                sym;

  fm_smu #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .tail         (tail),
      .sel          (sel),
      .rel          ('0),
      .sova_final   ('0),
      .tb_valid     (1'b0),
      .tb_ready     (tb_ready),
      .tb_req       ('0),
      .tb_done_valid(tb_done_valid),
      .tb_done_ctx  (tb_done_ctx),
      .sym_valid    (sym_valid),
      .sym_ready    (1'b1),
      .sym          (sym)
  );

  // Tail writes as the memory sees them, and the ring's logical write address {row, ring row}.
  // The ring's group registers follow that address one cycle later and only split it by step
  // parity and group, so the check is made on the logical address.
  logic [Columns-1:0]               tail_wr_en;
  logic [Columns-1:0][ RowBits-1:0] tail_wr_row;
  logic [Columns-1:0]               tail_wr_bank;
  logic [Columns-1:0]               ring_wr_en;
  logic [Columns-1:0][ RowBits-1:0] ring_wr_row;
  logic [Columns-1:0][RingRowW-1:0] ring_wr_step;
  logic                             owner_decides;

  for (genvar c = 0; c < Columns; c++) begin : g_write
    assign tail_wr_en[c]   = dut.g_col[c].u_tail.wr_en;
    assign tail_wr_row[c]  = dut.g_col[c].u_tail.wr_addr[RowBits-1:0];
    assign tail_wr_bank[c] = dut.g_col[c].u_tail.wr_addr[RowBits];
    assign ring_wr_en[c]   = dut.ring_wr_en[c];
    assign ring_wr_row[c]  = dut.ring_wr_addr[c][RingRowW+:RowBits];
    assign ring_wr_step[c] = dut.ring_wr_addr[c][RingRowW-1:0];
  end

  assign owner_decides = owner_step == StepTrain || owner_step == StepData ||
      owner_step == StepTail;

  fm_formal_owner #(
      .Contexts(Contexts),
      .Columns (Columns),
      .Lag     (TailLag),
      .RowBits (RowBits),
      .TagW    (1),
      .BaseW   (RowW)
  ) u_tail_owner (
      .clk         (clk),
      .rst_n       (rst_n),
      .owner_valid (owner_valid),
      .owner_ctx   (owner_ctx),
      .owner_tag   (owner_bank),
      .owner_writes(1'b1),
      .range_base  (range_base),
      .range_size  (range_size),
      .wr_en       (tail_wr_en),
      .wr_row      (tail_wr_row),
      .wr_tag      (tail_wr_bank)
  );

  // Only TRAIN, DATA and TAIL steps store decisions
  fm_formal_owner #(
      .Contexts(Contexts),
      .Columns (Columns),
      .Lag     (RingLag),
      .RowBits (RowBits),
      .TagW    (RingRowW),
      .BaseW   (RowW)
  ) u_ring_owner (
      .clk         (clk),
      .rst_n       (rst_n),
      .owner_valid (owner_valid),
      .owner_ctx   (owner_ctx),
      .owner_tag   (owner_ring_row),
      .owner_writes(owner_decides),
      .range_base  (range_base),
      .range_size  (range_size),
      .wr_en       (ring_wr_en),
      .wr_row      (ring_wr_row),
      .wr_tag      (ring_wr_step)
  );

endmodule
