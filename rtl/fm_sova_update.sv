// Register-exchange reliability update of one SOVA window at the select stage.
// A destination takes its winner's window of labels and reliabilities, shifts in its new symbol
// with the reliabilities its own step's competitors give it, and lowers every bit of every older symbol in which a competitor's window differs by that
// competitor's scaled difference. The competitors are first sorted by difference, so each bit
// takes the first differing competitor instead of a minimum over all of them. The symbol at age
// W - 1 leaves the window with its final reliabilities.
module fm_sova_update
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Bits = $clog2(int'(CFG.m_max)),
    localparam int unsigned Ages = SovaAges
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic [Ages-1:0][Bits-1:0]           win_label,
    input  logic [Ages-1:0][Bits-1:0][RelW-1:0] win_rel,
    input  logic [Bits-1:0][Ages-1:0][Bits-1:0] competitor_label,
    input  logic [Bits-1:0][RelW-1:0]           competitor_d,
    input  logic [Bits-1:0][RelW-1:0]           new_rel,
    input  logic [Bits-1:0]                     new_label,
    input  logic [     6:0]                     sova_win,
    output logic                                out_valid,
    output logic [Ages-1:0][Bits-1:0]           out_label,
    output logic [Ages-1:0][Bits-1:0][RelW-1:0] out_rel,
    output logic [Bits-1:0][RelW-1:0]           out_leave
);

  localparam int unsigned RankW = $clog2(Bits);
  localparam logic [RelW-1:0] RelMax = '1;

  typedef logic [RankW-1:0] rank_t;

  // Stage 1: competitor order and the bits in which each competitor differs

  logic                                 valid_s1;
  logic  [Ages-1:0][Bits-1:0]           label_s1;
  logic  [Ages-1:0][Bits-1:0][RelW-1:0] rel_s1;
  logic  [Bits-1:0][Ages-1:0][Bits-1:0] diff_s1;
  logic  [Bits-1:0][RelW-1:0]           sorted_d_s1;
  rank_t [Bits-1:0]                     order_s1;
  logic  [Bits-1:0]                     new_label_s1;
  logic  [Bits-1:0][RelW-1:0]           new_rel_s1;
  logic  [     6:0]                     sova_win_s1;

  rank_t [Bits-1:0]                     rank;
  rank_t [Bits-1:0]                     order;

  // Rank of a competitor: the number that come before it, ties to the lower bit
  always_comb begin
    for (int b = 0; b < Bits; b++) begin
      rank[b] = '0;
      for (int o = 0; o < Bits; o++) begin
        if (competitor_d[o] < competitor_d[b] || (competitor_d[o] == competitor_d[b] && o < b)) begin
          rank[b] = rank[b] + rank_t'(1);
        end
      end
    end
    order = '0;
    for (int r = 0; r < Bits; r++) begin
      for (int b = 0; b < Bits; b++) begin
        if (rank[b] == rank_t'(r)) order[r] = rank_t'(b);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      label_s1     <= win_label;
      rel_s1       <= win_rel;
      order_s1     <= order;
      new_label_s1 <= new_label;
      new_rel_s1   <= new_rel;
      sova_win_s1  <= sova_win;
      for (int r = 0; r < Bits; r++) begin
        sorted_d_s1[r] <= competitor_d[order[r]];
      end
      for (int b = 0; b < Bits; b++) begin
        for (int a = 0; a < Ages; a++) begin
          diff_s1[b][a] <= win_label[a] ^ competitor_label[b][a];
        end
      end
    end
  end

  // Stage 2: lower each bit by its first differing competitor, shift in the new symbol

  logic [Ages-1:0][Bits-1:0][RelW-1:0] lowered;

  always_comb begin
    for (int a = 0; a < Ages; a++) begin
      for (int x = 0; x < Bits; x++) begin
        logic [RelW-1:0] bound;
        bound = RelMax;
        for (int r = Bits - 1; r >= 0; r--) begin
          if (diff_s1[order_s1[r]][a][x]) bound = sorted_d_s1[r];
        end
        lowered[a][x] = (bound < rel_s1[a][x]) ? bound : rel_s1[a][x];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_label[0] <= new_label_s1;
      out_rel[0]   <= new_rel_s1;
      for (int a = 1; a < Ages; a++) begin
        out_label[a] <= label_s1[a-1];
        out_rel[a]   <= lowered[a-1];
      end
      out_leave <= new_rel_s1;
      for (int a = 1; a < Ages; a++) begin
        if (32'(sova_win_s1) == a + 1) out_leave <= lowered[a-1];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_window_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> sova_win != '0 && 32'(sova_win) <= Ages);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {competitor_d, new_rel, new_label, sova_win}
  ));
`endif

endmodule
