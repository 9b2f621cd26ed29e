// Decision ring, two entries to a RAM word, banked by step parity and split into groups.
// The ASAP7 register files have no write mask, so a word only holds entries whose write comes in
// one cycle. With several columns the lanes 2p and 2p + 1 of a select cycle share a word. With
// one column the even and odd ring row of a word come in different steps, so the even entry waits
// in a hold memory, goes into the word with the odd one, and is read from the hold until then.
module fm_smu_ring
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    parameter type entry_t = logic [27:0],
    localparam int unsigned Cols = int'(CFG.g_max),
    localparam int unsigned RowBits = $clog2(int'(CFG.slots) / Cols),
    localparam int unsigned RingAddrW = RowBits + RingRowW,
    localparam int unsigned BankAddrW = RingAddrW - 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic   [     Cols-1:0]                wr_en,
    input  logic   [     Cols-1:0][RingAddrW-1:0] wr_addr,
    input  entry_t [     Cols-1:0]                wr_entry,
    input  logic   [RingBanks-1:0]                rd_valid,
    input  logic   [RingBanks-1:0][     ColW-1:0] rd_col,
    input  logic   [RingBanks-1:0][BankAddrW-1:0] rd_addr,
    output entry_t [RingBanks-1:0][     Cols-1:0] rd_entry
);

  localparam bit ColumnPairs = Cols > 1;
  localparam int unsigned Shares = 2;
  localparam int unsigned Rams = ColumnPairs ? Cols / Shares : 1;
  localparam int unsigned IndexW = RingRowW - 1;  // ring row inside a bank
  localparam int unsigned WordAddrW = ColumnPairs ? BankAddrW : BankAddrW - 1;
  localparam int unsigned WordDepth = 1 << WordAddrW;
  localparam int unsigned GroupDepth = (WordDepth < RingGroupDepth) ? WordDepth : RingGroupDepth;
  localparam int unsigned GroupAddrW = $clog2(GroupDepth);
  localparam int unsigned Groups = WordDepth / GroupDepth;
  localparam int unsigned GroupSelW = (Groups > 1) ? $clog2(Groups) : 1;

  typedef entry_t [Shares-1:0] word_t;
  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [GroupAddrW-1:0] group_addr_t;
  typedef logic [GroupSelW-1:0] group_sel_t;

  // Word writes, one per RAM, and word reads, one per bank
  logic        [     Rams-1:0]                       word_wr_en;
  logic        [     Rams-1:0]                       word_wr_bank;
  word_addr_t  [     Rams-1:0]                       word_wr_addr;
  word_t       [     Rams-1:0]                       word_wr_data;
  word_addr_t  [RingBanks-1:0]                       word_rd_addr;
  logic        [RingBanks-1:0][Rams-1:0]             word_rd_ram;

  // Every group has its own registered copy of both ports, loaded only when that group is
  // accessed, so that synthesis keeps the copies apart and no address or data net drives more
  // than one group's tiles.
  logic        [RingBanks-1:0][Rams-1:0][Groups-1:0] group_rd_hit;
  logic        [RingBanks-1:0][Rams-1:0][Groups-1:0] group_wr_hit;
  logic        [RingBanks-1:0][Rams-1:0][Groups-1:0] group_rd_en_q;
  group_addr_t [RingBanks-1:0][Rams-1:0][Groups-1:0] group_rd_addr_q;
  logic        [RingBanks-1:0][Rams-1:0][Groups-1:0] group_wr_en_q;
  group_addr_t [RingBanks-1:0][Rams-1:0][Groups-1:0] group_wr_addr_q;
  word_t       [RingBanks-1:0][Rams-1:0][Groups-1:0] group_wr_data_q;
  logic        [RingBanks-1:0][Rams-1:0][Groups-1:0] pin_rd_en;
  word_t       [RingBanks-1:0][Rams-1:0][Groups-1:0] pin_wr_data;
  word_t       [RingBanks-1:0][Rams-1:0][Groups-1:0] group_rd_data;
  group_sel_t  [RingBanks-1:0]                       read_group_q;
  group_sel_t  [RingBanks-1:0]                       data_group_q;
  word_t       [RingBanks-1:0][Rams-1:0]             ram_word;

  always_comb begin
    for (int b = 0; b < RingBanks; b++) begin
      for (int r = 0; r < Rams; r++) begin
        for (int g = 0; g < Groups; g++) begin
          group_rd_hit[b][r][g] = word_rd_ram[b][r] &&
              (Groups == 1 || GroupSelW'(word_rd_addr[b] >> GroupAddrW) == GroupSelW'(g));
          group_wr_hit[b][r][g] = word_wr_en[r] && word_wr_bank[r] == 1'(b) &&
              (Groups == 1 || GroupSelW'(word_wr_addr[r] >> GroupAddrW) == GroupSelW'(g));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_rd_en_q <= '0;
      group_wr_en_q <= '0;
    end else begin
      group_rd_en_q <= group_rd_hit;
      group_wr_en_q <= group_wr_hit;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < RingBanks; b++) begin
      read_group_q[b] <= GroupSelW'(word_rd_addr[b] >> GroupAddrW);
      data_group_q[b] <= read_group_q[b];
      for (int r = 0; r < Rams; r++) begin
        for (int g = 0; g < Groups; g++) begin
          if (group_rd_hit[b][r][g]) begin
            group_rd_addr_q[b][r][g] <= GroupAddrW'(word_rd_addr[b]);
          end
          if (group_wr_hit[b][r][g]) begin
            group_wr_addr_q[b][r][g] <= GroupAddrW'(word_wr_addr[r]);
            group_wr_data_q[b][r][g] <= word_wr_data[r];
          end
        end
      end
    end
  end

  // Word of the group read in each bank and RAM
  always_comb begin
    ram_word = '0;
    for (int b = 0; b < RingBanks; b++) begin
      for (int r = 0; r < Rams; r++) begin
        for (int g = 0; g < Groups; g++) begin
          if (Groups == 1 || data_group_q[b] == GroupSelW'(g)) begin
            ram_word[b][r] = group_rd_data[b][r][g];
          end
        end
      end
    end
  end

  for (genvar r = 0; r < Rams; r++) begin : g_ram
    for (genvar b = 0; b < RingBanks; b++) begin : g_bank
      for (genvar g = 0; g < Groups; g++) begin : g_group
        fm_ram_1r1w #(
            .Depth (GroupDepth),
            .data_t(word_t)
        ) u_ring (
            .clk    (clk),
            .rd_en  (pin_rd_en[b][r][g]),
            .rd_addr(group_rd_addr_q[b][r][g]),
            .rd_data(group_rd_data[b][r][g]),
            .wr_en  (group_wr_en_q[b][r][g]),
            .wr_addr(group_wr_addr_q[b][r][g]),
            .wr_data(pin_wr_data[b][r][g])
        );
      end
    end
  end

  if (ColumnPairs) begin : g_column_pairs

    // Both lanes of a pair carry one row, and a lane without a survivor writes a zero half
    always_comb begin
      for (int r = 0; r < Rams; r++) begin
        word_wr_en[r]   = 1'b0;
        word_wr_bank[r] = wr_addr[r*Shares][0];
        word_wr_addr[r] = WordAddrW'(wr_addr[r*Shares] >> 1);
        for (int i = 0; i < Shares; i++) begin
          word_wr_en[r]      = word_wr_en[r] || wr_en[r*Shares+i];
          word_wr_data[r][i] = wr_en[r*Shares+i] ? wr_entry[r*Shares+i] : '0;
        end
      end
    end

    always_comb begin
      for (int b = 0; b < RingBanks; b++) begin
        word_rd_addr[b] = rd_addr[b];
        for (int r = 0; r < Rams; r++) begin
          word_rd_ram[b][r] = rd_valid[b] && 32'(rd_col[b] >> 1) == r;
        end
      end
    end

    assign pin_rd_en   = group_rd_en_q;
    assign pin_wr_data = group_wr_data_q;

    // Each column reads its half of the pair word
    always_comb begin
      for (int b = 0; b < RingBanks; b++) begin
        for (int c = 0; c < Cols; c++) begin
          rd_entry[b][c] = ram_word[b][c/Shares][c%Shares];
        end
      end
    end

  end else begin : g_row_pairs

    localparam int unsigned RowsPerBank = 1 << RowBits;
    localparam int unsigned TagW = IndexW - 1;

    typedef struct packed {
      logic [TagW-1:0] tag;
      entry_t          entry;
    } hold_t;

    logic [RowBits-1:0] write_row;
    logic [ IndexW-1:0] write_index;
    logic               write_bank;
    logic               write_odd;

    assign write_row   = wr_addr[0][RingAddrW-1:RingRowW];
    assign write_index = wr_addr[0][RingRowW-1:1];
    assign write_bank  = wr_addr[0][0];
    assign write_odd   = write_index[0];

    // One column, so every read is of column 0
    logic unused_col;
    assign unused_col = ^rd_col;

    // The odd ring row writes the word, the even one only the hold
    always_comb begin
      word_wr_en[0]      = wr_en[0] && write_odd;
      word_wr_bank[0]    = write_bank;
      word_wr_addr[0]    = {write_row, write_index[IndexW-1:1]};
      word_wr_data[0][1] = wr_entry[0];
      word_wr_data[0][0] = '0;
      for (int b = 0; b < RingBanks; b++) begin
        word_rd_addr[b]   = WordAddrW'(rd_addr[b] >> 1);
        word_rd_ram[b][0] = rd_valid[b];
      end
    end

    // Hold copy for the writes: read with the odd write, so that its data reaches the RAM pins
    // with the group registers. One write comes per cycle, so it never meets its own hold write.
    logic   [RingBanks-1:0] fetch_en;
    logic   [RingBanks-1:0] hold_wr_en;
    entry_t [RingBanks-1:0] fetch_data;

    always_comb begin
      for (int b = 0; b < RingBanks; b++) begin
        fetch_en[b]   = wr_en[0] && write_odd && write_bank == 1'(b);
        hold_wr_en[b] = wr_en[0] && !write_odd && write_bank == 1'(b);
      end
    end

    always_comb begin
      for (int b = 0; b < RingBanks; b++) begin
        for (int g = 0; g < Groups; g++) begin
          pin_wr_data[b][0][g][1] = group_wr_data_q[b][0][g][1];
          pin_wr_data[b][0][g][0] = fetch_data[b];
        end
      end
    end

    // Hold copy for the walkers, written with the RAM words one cycle later, and read at the
    // RAM pins. Where a read meets a hold write of its row, the word of the old hold entry is
    // already complete in the RAM, and where it meets a RAM write of its word, the hold still
    // has the even entry, so each collision skips one side and takes the other.
    logic  [RingBanks-1:0]              look_wr_en_q;
    logic  [  RowBits-1:0]              look_wr_row_q;
    hold_t                              look_wr_data_q;
    logic  [RingBanks-1:0]              look_en_q;
    logic  [RingBanks-1:0][RowBits-1:0] look_row_q;
    logic  [RingBanks-1:0][ IndexW-1:0] look_index_q;
    logic  [RingBanks-1:0]              look_rd_en;
    hold_t [RingBanks-1:0]              look_data;
    logic  [RingBanks-1:0]              look_taken_q;
    logic  [RingBanks-1:0][ IndexW-1:0] data_index_q;
    logic  [RingBanks-1:0]              ram_skipped_q;
    logic  [RingBanks-1:0]              hold_hit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        look_wr_en_q <= '0;
        look_en_q    <= '0;
      end else begin
        look_wr_en_q <= hold_wr_en;
        look_en_q    <= rd_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (|hold_wr_en) begin
        look_wr_row_q        <= write_row;
        look_wr_data_q.tag   <= write_index[IndexW-1:1];
        look_wr_data_q.entry <= wr_entry[0];
      end
      for (int b = 0; b < RingBanks; b++) begin
        if (rd_valid[b]) begin
          look_row_q[b]   <= rd_addr[b][BankAddrW-1:IndexW];
          look_index_q[b] <= rd_addr[b][IndexW-1:0];
        end
      end
    end

    always_comb begin
      for (int b = 0; b < RingBanks; b++) begin
        look_rd_en[b] = look_en_q[b] && !(look_wr_en_q[b] && look_wr_row_q == look_row_q[b]);
        for (int g = 0; g < Groups; g++) begin
          pin_rd_en[b][0][g] = group_rd_en_q[b][0][g] &&
              !(group_wr_en_q[b][0][g] && group_wr_addr_q[b][0][g] == group_rd_addr_q[b][0][g]);
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int b = 0; b < RingBanks; b++) begin
        if (look_en_q[b]) begin
          look_taken_q[b]  <= look_rd_en[b];
          data_index_q[b]  <= look_index_q[b];
          ram_skipped_q[b] <= |(group_rd_en_q[b][0] & ~pin_rd_en[b][0]);
        end
      end
    end

    for (genvar b = 0; b < RingBanks; b++) begin : g_hold
      fm_ram_1r1w #(
          .Depth (RowsPerBank),
          .data_t(entry_t)
      ) u_hold_fetch (
          .clk    (clk),
          .rd_en  (fetch_en[b]),
          .rd_addr(write_row),
          .rd_data(fetch_data[b]),
          .wr_en  (hold_wr_en[b]),
          .wr_addr(write_row),
          .wr_data(wr_entry[0])
      );

      fm_ram_1r1w #(
          .Depth (RowsPerBank),
          .data_t(hold_t)
      ) u_hold_look (
          .clk    (clk),
          .rd_en  (look_rd_en[b]),
          .rd_addr(look_row_q[b]),
          .rd_data(look_data[b]),
          .wr_en  (look_wr_en_q[b]),
          .wr_addr(look_wr_row_q),
          .wr_data(look_wr_data_q)
      );
    end

    // The hold answers for the even row of a word that still waits for its odd row
    always_comb begin
      for (int b = 0; b < RingBanks; b++) begin
        hold_hit[b] = look_taken_q[b] && !data_index_q[b][0] &&
            look_data[b].tag == data_index_q[b][IndexW-1:1];
        rd_entry[b][0] = hold_hit[b] ? look_data[b].entry : ram_word[b][0][data_index_q[b][0]];
      end
    end

`ifndef SYNTHESIS
    logic [RingBanks-1:0] data_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_valid_q <= '0;
      end else begin
        data_valid_q <= look_en_q;
      end
    end

    // A read that gave way to a RAM write takes the hold
    for (genvar b = 0; b < RingBanks; b++) begin : g_sva_hold
      a_skipped_read_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          data_valid_q[b] && ram_skipped_q[b] |-> hold_hit[b]);
    end
`endif

  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar b = 0; b < RingBanks; b++) begin : g_sva_bank
    a_one_group_read :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_rd_en_q[b]));
  end
`endif

endmodule
