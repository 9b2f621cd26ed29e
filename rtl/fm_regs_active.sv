// Active tables and saved state of the register block
//
// A take writes a context's known symbols, whole code table and initial values into their
// active RAMs in one cycle. Burst control reads each of them with one cycle of latency. The
// saved state written at FINAL replaces the initial values when the active record asks for
// it, and software reads it back through the port left free by burst control.
module fm_regs_active
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned CW = $clog2(CFG.contexts),
    localparam int unsigned KnownWords = 10,
    localparam int unsigned TableEntries = fm_table_entries(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Copy of a taken context
    input logic                                    take_copy,
    input logic     [          CW-1:0]             take_ctx,
    input logic     [  KnownWords-1:0][      31:0] take_known,
    input logic     [TableEntries-1:0][LabelW-1:0] take_table,
    input fm_init_t                                take_init,

    // Reads by burst control
    input  logic                                    known_rd_en,
    input  logic     [          CW-1:0]             known_rd_ctx,
    input  logic     [             6:0]             known_rd_index,
    output logic     [      LabelW-1:0]             known_rd_label,
    input  logic                                    table_rd_en,
    input  logic     [          CW-1:0]             table_rd_ctx,
    output logic     [    TableAll-1:0][LabelW-1:0] table_rd_data,
    input  logic                                    init_rd_en,
    input  logic     [          CW-1:0]             init_rd_ctx,
    output fm_init_t                                init_rd_data,
    input  logic     [CFG.contexts-1:0]             use_saved,
    input  logic     [CFG.contexts-1:0]             saved_match,

    // Saved state
    input  logic              saved_wr_en,
    input  logic     [CW-1:0] saved_wr_ctx,
    input  fm_init_t          saved_wr_data,
    input  logic              core_saved_req,
    input  logic     [CW-1:0] core_ctx,
    output logic              core_saved_grant,
    output fm_init_t          saved_data
);

  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned KnownEntries = 80;

  typedef logic [KnownWords-1:0][7:0][LabelW-1:0] known_row_t;
  typedef logic [TableEntries-1:0][LabelW-1:0] table_row_t;

  known_row_t known_row;
  table_row_t table_row;
  logic [6:0] known_index_q;
  fm_init_t active_init;
  logic init_saved_q;
  logic init_match_q;

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(known_row_t)
  ) u_known (
      .clk    (clk),
      .rd_en  (known_rd_en),
      .rd_addr(known_rd_ctx),
      .rd_data(known_row),
      .wr_en  (take_copy),
      .wr_addr(take_ctx),
      .wr_data(known_row_t'(take_known))
  );

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(table_row_t)
  ) u_table (
      .clk    (clk),
      .rd_en  (table_rd_en),
      .rd_addr(table_rd_ctx),
      .rd_data(table_row),
      .wr_en  (take_copy),
      .wr_addr(take_ctx),
      .wr_data(take_table)
  );

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(fm_init_t)
  ) u_init (
      .clk    (clk),
      .rd_en  (init_rd_en),
      .rd_addr(init_rd_ctx),
      .rd_data(active_init),
      .wr_en  (take_copy),
      .wr_addr(take_ctx),
      .wr_data(take_init)
  );

  // Burst control has the saved-state read port whenever it asks
  assign core_saved_grant = core_saved_req && !init_rd_en
      && !(saved_wr_en && saved_wr_ctx == core_ctx);

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(fm_init_t)
  ) u_saved (
      .clk    (clk),
      .rd_en  (init_rd_en || core_saved_grant),
      .rd_addr(init_rd_en ? init_rd_ctx : core_ctx),
      .rd_data(saved_data),
      .wr_en  (saved_wr_en),
      .wr_addr(saved_wr_ctx),
      .wr_data(saved_wr_data)
  );

  always_ff @(posedge clk) begin
    if (known_rd_en) begin
      known_index_q <= known_rd_index;
    end
    if (init_rd_en) begin
      init_saved_q <= use_saved[init_rd_ctx];
      init_match_q <= saved_match[init_rd_ctx];
    end
  end

  assign known_rd_label = (32'(known_index_q) < KnownEntries)
      ? known_row[known_index_q[6:3]][known_index_q[2:0]] : '0;
  // A saved state from a burst in bypass holds no filter, and one from a burst without the
  // timing epoch holds no epoch, so those start as configured. Taps saved with another antenna
  // count than the context's would land on the wrong antenna, so both tap sets start as
  // configured then, while θ, ω, τ and δ still come from the saved state.
  always_comb begin
    init_rd_data = init_saved_q ? saved_data : active_init;
    init_rd_data.taps_saved = init_saved_q && init_match_q;
    init_rd_data.two_antennas = 1'b0;
    if (init_saved_q && !init_match_q) begin
      init_rd_data.taps = active_init.taps;
      init_rd_data.ff_taps = active_init.ff_taps;
    end
    if (init_saved_q && !saved_data.ff_saved) begin
      init_rd_data.ff_taps = active_init.ff_taps;
    end
    if (init_saved_q && !saved_data.tim_saved) begin
      init_rd_data.epoch = active_init.epoch;
      init_rd_data.drift = active_init.drift;
    end
  end

  always_comb begin
    table_rd_data = '0;
    table_rd_data[TableEntries-1:0] = table_row;
  end

  // Assertions
`ifndef SYNTHESIS
  // Checks start one cycle after reset, so disable iff never samples rst_n itself.
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_known_index_range :
  assert property (@(posedge clk) disable iff (!checks_on)
    known_rd_en |-> 32'(known_rd_index) < KnownEntries);

  a_no_read_of_context_being_taken :
  assert property (@(posedge clk) disable iff (!checks_on)
    take_copy |-> !(known_rd_en && known_rd_ctx == take_ctx)
        && !(table_rd_en && table_rd_ctx == take_ctx) && !(init_rd_en && init_rd_ctx == take_ctx));

  a_init_read_not_saved_write :
  assert property (@(posedge clk) disable iff (!checks_on)
    init_rd_en && saved_wr_en |-> init_rd_ctx != saved_wr_ctx);

  a_saved_grant_on_request :
  assert property (@(posedge clk) disable iff (!checks_on) core_saved_grant |-> core_saved_req);
`endif

endmodule
