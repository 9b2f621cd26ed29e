// Per-bit SOVA competitors of one destination at the select stage.
// For every label bit we need the best losing candidate whose key differs from the winner's in
// that bit. Bits below Z are settled by the predecessor, so only a subset minimum can be that
// candidate. Bits above Z are parallel-index bits, where a predecessor offers its subset minimum
// when the bit already differs and otherwise its best parallel symbol with the bit flipped. The
// first stage forms every predecessor's difference per bit, and the second takes the minimum
// with ties to the lower digit, then scales and clamps it to the LLR range.
module fm_sova_select
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Bits = $clog2(int'(CFG.m_max)),
    localparam int unsigned Preds = 1 << Bits,
    localparam int unsigned ParallelBits = Bits - 1,
    localparam int unsigned ParallelIndexW = (ParallelBits > 1) ? $clog2(ParallelBits) : 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        in_valid,
    input  logic [      2:0]                            m_log,
    input  logic [      2:0]                            k,
    input  logic [      2:0]                            z,
    input  logic                                        coded,
    input  logic [      2:0]                            llr_shift,
    input  logic [ Bits-1:0]                            y_win,
    input  logic [Preds-1:0]                            candidate_valid,
    input  logic [Preds-1:0][        MetW-1:0]          candidate_metric,
    input  logic [Preds-1:0][         BmW-1:0]          candidate_bm,
    input  logic [Preds-1:0][        Bits-1:0]          candidate_label,
    input  logic [Preds-1:0][ParallelBits-1:0]          flip_valid,
    input  logic [Preds-1:0][ParallelBits-1:0][BmW-1:0] flip_bm,
    output logic                                        out_valid,
    output logic [ Bits-1:0][        Bits-1:0]          competitor_y,
    output logic [ Bits-1:0][        RelW-1:0]          competitor_d
);

  localparam logic [DeltaW-1:0] DeltaTop = '1;
  localparam logic [RelW-1:0] RelMax = '1;

  typedef logic [Bits-1:0] digit_t;

  // Stage 1: difference of every predecessor's best candidate per bit

  logic [ MetW-1:0]                       metric_win;
  logic [ Bits-1:0]                       label_win;
  logic [ Bits-1:0]                       parallel_win;
  logic [Preds-1:0][Bits-1:0]             offer;
  logic [Preds-1:0][Bits-1:0][DeltaW-1:0] delta;

  logic                                   valid_s1;
  logic [Preds-1:0][Bits-1:0]             offer_s1;
  logic [Preds-1:0][Bits-1:0][DeltaW-1:0] delta_s1;
  logic [      2:0]                       llr_shift_s1;

  function automatic logic [DeltaW-1:0] saturate(input logic [MetW-1:0] diff);
    return (diff > MetW'(DeltaTop)) ? DeltaTop : DeltaW'(diff);
  endfunction

  always_comb begin
    metric_win = '0;
    label_win  = '0;
    for (int y = 0; y < Preds; y++) begin
      if (y_win == digit_t'(y)) begin
        metric_win = candidate_metric[y];
        label_win  = candidate_label[y];
      end
    end
    parallel_win = label_win >> z;

    for (int y = 0; y < Preds; y++) begin
      logic [MetW-1:0] to_min;
      logic [Bits-1:0] parallel;
      to_min   = candidate_metric[y] - metric_win;
      parallel = candidate_label[y] >> z;
      for (int b = 0; b < Bits; b++) begin
        logic [ParallelIndexW-1:0] t;
        logic [MetW-1:0] to_flip;
        t = ParallelIndexW'(b - int'(z));
        to_flip = to_min + MetW'(flip_bm[y][t]) - MetW'(candidate_bm[y]);
        offer[y][b] = 1'b0;
        delta[y][b] = DeltaTop;
        if (b >= int'(m_log) || !candidate_valid[y]) begin
          offer[y][b] = 1'b0;
        end else if (b < int'(z)) begin
          // Settled by the predecessor: its digit, or its subset label when coded
          if (coded ? candidate_label[y][b] != label_win[b] : y[b] != y_win[b]) begin
            offer[y][b] = 1'b1;
            delta[y][b] = saturate(to_min);
          end
        end else if (digit_t'(y) != y_win && parallel[t] != parallel_win[t]) begin
          offer[y][b] = 1'b1;
          delta[y][b] = saturate(to_min);
        end else if (flip_valid[y][t]) begin
          offer[y][b] = 1'b1;
          delta[y][b] = saturate(to_flip);
        end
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
      offer_s1     <= offer;
      delta_s1     <= delta;
      llr_shift_s1 <= llr_shift;
    end
  end

  // Stage 2: first offer in the order (difference, digit), scaled and clamped. The tree keeps
  // the left, lower digit on a tie.

  localparam int unsigned Levels = Bits;

  logic [Levels:0][Preds-1:0][Bits-1:0]             node_found;
  logic [Levels:0][Preds-1:0][Bits-1:0][  Bits-1:0] node_y;
  logic [Levels:0][Preds-1:0][Bits-1:0][DeltaW-1:0] node_delta;

  always_comb begin
    node_found = '0;
    node_y     = '0;
    node_delta = '0;
    for (int y = 0; y < Preds; y++) begin
      for (int b = 0; b < Bits; b++) begin
        node_found[0][y][b] = offer_s1[y][b];
        node_y[0][y][b]     = digit_t'(y);
        node_delta[0][y][b] = delta_s1[y][b];
      end
    end
    for (int l = 0; l < Levels; l++) begin
      for (int i = 0; i < (Preds >> (l + 1)); i++) begin
        for (int b = 0; b < Bits; b++) begin
          if (node_found[l][2*i+1][b] &&
              (!node_found[l][2*i][b] || node_delta[l][2*i+1][b] < node_delta[l][2*i][b])) begin
            node_found[l+1][i][b] = 1'b1;
            node_y[l+1][i][b]     = node_y[l][2*i+1][b];
            node_delta[l+1][i][b] = node_delta[l][2*i+1][b];
          end else begin
            node_found[l+1][i][b] = node_found[l][2*i][b];
            node_y[l+1][i][b]     = node_y[l][2*i][b];
            node_delta[l+1][i][b] = node_delta[l][2*i][b];
          end
        end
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
      for (int b = 0; b < Bits; b++) begin
        logic [DeltaW-1:0] scaled;
        scaled = node_delta[Levels][0][b] >> llr_shift_s1;
        competitor_y[b] <= node_y[Levels][0][b];
        competitor_d[b] <= (!node_found[Levels][0][b] || scaled > DeltaW'(RelMax)) ? RelMax :
            RelW'(scaled);
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> k != '0 && k <= z && z <= m_log && 32'(m_log) <= Bits && (coded || k == z));

  a_digit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (candidate_valid >> (1 << k)) == '0 && 32'(y_win) < (1 << k));

  a_winner_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && candidate_valid != '0 |-> candidate_valid[y_win]);
`endif

endmodule
