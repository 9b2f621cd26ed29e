// Decision ring at the small build's size and entry width, as fm_smu instantiates it
module fm_smu_ring_small
  import fm_pkg::*;
#(
    localparam fm_cfg_t CFG = FM_CFG_SMALL,
    localparam int unsigned Cols = int'(CFG.g_max),
    localparam int unsigned RowBits = $clog2(int'(CFG.slots) / Cols),
    localparam int unsigned RingAddrW = RowBits + RingRowW,
    localparam int unsigned BankAddrW = RingAddrW - 1,
    localparam int unsigned DigitW = $clog2(int'(CFG.m_max)),
    localparam int unsigned EntryW = 2 * DigitW + DigitW * RelW
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic [     Cols-1:0]                            wr_en,
    input  logic [     Cols-1:0][RingAddrW-1:0]             wr_addr,
    input  logic [     Cols-1:0][   EntryW-1:0]             wr_entry,
    input  logic [RingBanks-1:0]                            rd_valid,
    input  logic [RingBanks-1:0][     ColW-1:0]             rd_col,
    input  logic [RingBanks-1:0][BankAddrW-1:0]             rd_addr,
    output logic [RingBanks-1:0][     Cols-1:0][EntryW-1:0] rd_entry
);

  typedef logic [EntryW-1:0] entry_t;

  fm_smu_ring #(
      .CFG    (CFG),
      .entry_t(entry_t)
  ) u_ring (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_entry(wr_entry),
      .rd_valid(rd_valid),
      .rd_col  (rd_col),
      .rd_addr (rd_addr),
      .rd_entry(rd_entry)
  );

endmodule
