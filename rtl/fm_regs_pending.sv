// Pending configuration store of the register block
//
// Each context has one row in each of four RAMs: the record registers with the initial phase,
// frequency, epoch and drift, the initial taps, the known symbols and the whole code table. A
// take reads all four rows of a context in one cycle, the check engine reads the record row,
// and software accesses read a row and write it back with one word merged. Words never written
// since reset read as zero through valid flags per row (per group of four words for the code
// table), because reset does not clear the RAMs.
module fm_regs_pending
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned CW = $clog2(CFG.contexts),
    localparam int unsigned RecordWords = 14,
    localparam int unsigned KnownWords = 10,
    localparam int unsigned SubsetWords = fm_table_entries(CFG) / 8,
    localparam int unsigned TapRowWords = TapsAll + FfTapsAll
) (
    input logic clk,
    input logic rst_n,

    // Take of every row of one context, first in line
    input logic          take_read,
    input logic [CW-1:0] take_ctx,

    // Record read by the check engine
    input  logic          record_rd_req,
    input  logic [CW-1:0] record_rd_ctx,
    output logic          record_rd_grant,

    // One word for software, read and then written back the cycle after the grant
    input  logic          core_req,
    input  logic [   1:0] core_group,
    input  logic [CW-1:0] core_ctx,
    input  logic [   7:0] core_word,
    output logic          core_grant,
    input  logic          core_write,
    input  logic [  31:0] core_wdata,
    input  logic [   3:0] core_wstrb,
    output logic [  31:0] core_rdata,

    // Rows read the cycle before
    output logic [RecordWords-1:0][31:0] record_row,
    output logic [TapRowWords-1:0][31:0] taps_row,
    output logic [ KnownWords-1:0][31:0] known_row,
    output logic [SubsetWords-1:0][31:0] subset_row
);

  localparam int unsigned Contexts = int'(CFG.contexts);
  localparam int unsigned ChunkLog = 2;
  localparam int unsigned Chunks = SubsetWords >> ChunkLog;
  localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int unsigned SubsetW = $clog2(SubsetWords);
  localparam int unsigned WordW = (SubsetW > 5) ? SubsetW : 5;

  // Word groups
  localparam logic [1:0] GroupRecord = 2'd0;
  localparam logic [1:0] GroupTaps = 2'd1;
  localparam logic [1:0] GroupKnown = 2'd2;
  localparam logic [1:0] GroupSubset = 2'd3;

  typedef logic [RecordWords-1:0][31:0] record_row_t;
  typedef logic [TapRowWords-1:0][31:0] taps_row_t;
  typedef logic [KnownWords-1:0][31:0] known_row_t;
  typedef logic [SubsetWords-1:0][31:0] subset_row_t;

  // Bits kept by each record register
  function automatic logic [31:0] record_mask(logic [3:0] index);
    unique case (index)
      4'd0: return 32'hFF7F_77F7;  // TRELLIS
      4'd1: return 32'hFFFF_07F3;  // EST
      4'd2: return 32'hFFFF_FFFF;  // MU
      4'd3: return 32'hFFFF_FFFF;  // PHASE
      4'd4: return 32'h013F_01F3;  // FF
      4'd5: return 32'h7F7F_1F7F;  // BURST
      4'd6: return 32'h0007_0FFF;  // OUTPUT
      4'd7: return 32'h00FF_01FF;  // POOL
      4'd8: return 32'h00FF_FFFF;  // INIT_PHASE
      4'd9: return 32'h00FF_FFFF;  // INIT_FREQ
      4'd10: return 32'h0000_0001;  // TIMING
      4'd11: return 32'hFFFF_FFFF;  // TIMING_GAIN
      4'd12: return 32'h00FF_FFFF;  // INIT_EPOCH
      4'd13: return 32'h00FF_FFFF;  // INIT_DRIFT
      default: return 32'h0;
    endcase
  endfunction

  logic [Contexts-1:0] record_valid_q;
  logic [Contexts-1:0] taps_valid_q;
  logic [Contexts-1:0] known_valid_q;
  logic [Contexts-1:0][Chunks-1:0] subset_valid_q;

  logic rd_record;
  logic rd_taps;
  logic rd_known;
  logic rd_subset;
  logic [CW-1:0] rd_ctx;
  logic record_valid_rd_q;
  logic taps_valid_rd_q;
  logic known_valid_rd_q;
  logic [Chunks-1:0] subset_valid_rd_q;
  record_row_t record_raw;
  taps_row_t taps_raw;
  known_row_t known_raw;
  subset_row_t subset_raw;

  logic [1:0] group_q;
  logic [WordW-1:0] word_q;
  logic [31:0] byte_mask;
  logic [31:0] word_mask;
  logic [31:0] merged;
  logic record_wr;
  logic taps_wr;
  logic known_wr;
  logic subset_wr;
  record_row_t record_wr_row;
  taps_row_t taps_wr_row;
  known_row_t known_wr_row;
  subset_row_t subset_wr_row;

  // Read slots: take first, then the check engine, then software
  assign record_rd_grant = record_rd_req && !take_read;
  assign core_grant = core_req && !take_read && !record_rd_req;

  always_comb begin
    rd_record = take_read || record_rd_grant;
    rd_taps = take_read;
    rd_known = take_read;
    rd_subset = take_read;
    rd_ctx = take_read ? take_ctx : record_rd_grant ? record_rd_ctx : core_ctx;
    if (core_grant) begin
      rd_record = core_group == GroupRecord;
      rd_taps   = core_group == GroupTaps;
      rd_known  = core_group == GroupKnown;
      rd_subset = core_group == GroupSubset;
    end
  end

  // Valid flags are sampled with the read
  always_ff @(posedge clk) begin
    record_valid_rd_q <= record_valid_q[rd_ctx];
    taps_valid_rd_q   <= taps_valid_q[rd_ctx];
    known_valid_rd_q  <= known_valid_q[rd_ctx];
    subset_valid_rd_q <= subset_valid_q[rd_ctx];
    if (core_grant) begin
      group_q <= core_group;
      word_q  <= WordW'(core_word);
    end
  end

  assign record_row = record_valid_rd_q ? record_raw : '0;
  assign taps_row   = taps_valid_rd_q ? taps_raw : '0;
  assign known_row  = known_valid_rd_q ? known_raw : '0;
  always_comb begin
    for (int unsigned word = 0; word < SubsetWords; word++) begin
      subset_row[word] = subset_valid_rd_q[word>>ChunkLog] ? subset_raw[word] : '0;
    end
  end

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(record_row_t)
  ) u_record (
      .clk    (clk),
      .rd_en  (rd_record),
      .rd_addr(rd_ctx),
      .rd_data(record_raw),
      .wr_en  (record_wr),
      .wr_addr(core_ctx),
      .wr_data(record_wr_row)
  );

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(taps_row_t)
  ) u_taps (
      .clk    (clk),
      .rd_en  (rd_taps),
      .rd_addr(rd_ctx),
      .rd_data(taps_raw),
      .wr_en  (taps_wr),
      .wr_addr(core_ctx),
      .wr_data(taps_wr_row)
  );

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(known_row_t)
  ) u_known (
      .clk    (clk),
      .rd_en  (rd_known),
      .rd_addr(rd_ctx),
      .rd_data(known_raw),
      .wr_en  (known_wr),
      .wr_addr(core_ctx),
      .wr_data(known_wr_row)
  );

  fm_ram_1r1w #(
      .Depth (Contexts),
      .data_t(subset_row_t)
  ) u_subset (
      .clk    (clk),
      .rd_en  (rd_subset),
      .rd_addr(rd_ctx),
      .rd_data(subset_raw),
      .wr_en  (subset_wr),
      .wr_addr(core_ctx),
      .wr_data(subset_wr_row)
  );

  // Addressed word and its merge
  assign byte_mask = {
    {8{core_wstrb[3]}}, {8{core_wstrb[2]}}, {8{core_wstrb[1]}}, {8{core_wstrb[0]}}
  };

  always_comb begin
    unique case (group_q)
      GroupRecord: begin
        core_rdata = record_row[word_q[3:0]];
        word_mask  = record_mask(word_q[3:0]);
      end
      GroupTaps: begin
        core_rdata = taps_row[word_q];
        word_mask  = '1;
      end
      GroupKnown: begin
        core_rdata = known_row[word_q[3:0]];
        word_mask  = '1;
      end
      default: begin
        core_rdata = subset_row[word_q[SubsetW-1:0]];
        word_mask  = '1;
      end
    endcase
    merged = ((core_rdata & ~byte_mask) | (core_wdata & byte_mask)) & word_mask;
  end

  always_comb begin
    record_wr_row = record_row;
    record_wr_row[word_q[3:0]] = merged;
    taps_wr_row = taps_row;
    taps_wr_row[word_q] = merged;
    known_wr_row = known_row;
    known_wr_row[word_q[3:0]] = merged;
    subset_wr_row = subset_row;
    subset_wr_row[word_q[SubsetW-1:0]] = merged;
    record_wr = core_write && group_q == GroupRecord;
    taps_wr = core_write && group_q == GroupTaps;
    known_wr = core_write && group_q == GroupKnown;
    subset_wr = core_write && group_q == GroupSubset;
  end

  // Row valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= '0;
      taps_valid_q   <= '0;
      known_valid_q  <= '0;
      subset_valid_q <= '0;
    end else begin
      if (record_wr) begin
        record_valid_q[core_ctx] <= 1'b1;
      end
      if (taps_wr) begin
        taps_valid_q[core_ctx] <= 1'b1;
      end
      if (known_wr) begin
        known_valid_q[core_ctx] <= 1'b1;
      end
      if (subset_wr) begin
        subset_valid_q[core_ctx][ChunkW'(word_q>>ChunkLog)] <= 1'b1;
      end
    end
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

  a_read_slot_unique :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(
      {take_read, record_rd_grant, core_grant}
  ));

  a_write_follows_grant :
  assert property (@(posedge clk) disable iff (!checks_on) core_write |-> $past(core_grant));

  a_write_not_taken_row :
  assert property (@(posedge clk) disable iff (!checks_on)
    core_write && take_read |-> take_ctx != core_ctx);

  a_write_not_checked_row :
  assert property (@(posedge clk) disable iff (!checks_on)
    core_write && record_rd_grant |-> record_rd_ctx != core_ctx);

  a_core_word_range :
  assert property (@(posedge clk) disable iff (!checks_on)
    core_req |-> (core_group == GroupRecord && 32'(core_word) < RecordWords)
        || (core_group == GroupTaps && 32'(core_word) < TapRowWords)
        || (core_group == GroupKnown && 32'(core_word) < KnownWords)
        || (core_group == GroupSubset && 32'(core_word) < SubsetWords));
`endif

endmodule
