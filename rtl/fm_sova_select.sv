// Per-bit SOVA competitors of one destination, two stages after its select cycle.
// The ACS compare tree keeps, for every label bit b and value v, the best counted candidate
// whose key has bit b equal to v, so the competitor of bit b is the rival on the side the
// winner's key is not on. The first stage takes that rival and its metric difference, and the
// second scales and clamps the difference to the reliability range.
module fm_sova_select
  import fm_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    input  logic [       2:0]                         m_log,
    input  logic [       2:0]                         z,
    input  logic                                      coded,
    input  logic [       2:0]                         llr_shift,
    input  logic [LabelW-1:0]                         win_y,
    input  logic [LabelW-1:0]                         win_label,
    input  logic [  MetW-1:0]                         win_metric,
    input  logic [       3:0][       1:0]             rival_valid,
    input  logic [       3:0][       1:0][  MetW-1:0] rival_metric,
    input  logic [       3:0][       1:0][LabelW-1:0] rival_pos,
    input  logic [       3:0][       1:0][LabelW-1:0] rival_label,
    output logic                                      out_valid,
    output logic [       3:0][LabelW-1:0]             pos,
    output logic [       3:0][LabelW-1:0]             label,
    output logic [       3:0][  RelW-1:0]             d
);

  localparam logic [DeltaW-1:0] DeltaTop = '1;
  localparam logic [RelW-1:0] RelMax = '1;

  // Stage 1: the rival across each bit of the winner's key
  logic [LabelW-1:0] win_key;
  logic [3:0] found_d;
  logic [3:0][DeltaW-1:0] delta_d;
  logic [3:0][LabelW-1:0] pos_d;
  logic [3:0][LabelW-1:0] label_d;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      win_key[b] = (!coded && 3'(b) < z) ? win_y[b] : win_label[b];
    end
    for (int unsigned b = 0; b < 4; b++) begin
      logic side;
      logic [MetW-1:0] difference;
      side = !win_key[b];
      difference = rival_metric[b][side] - win_metric;
      found_d[b] = rival_valid[b][side] && 3'(b) < m_log;
      delta_d[b] = (|difference[MetW-1:DeltaW]) ? DeltaTop : difference[DeltaW-1:0];
      pos_d[b] = rival_pos[b][side];
      label_d[b] = rival_label[b][side];
    end
  end

  logic valid_s1;
  logic [3:0] found_s1;
  logic [3:0][DeltaW-1:0] delta_s1;
  logic [3:0][LabelW-1:0] pos_s1;
  logic [3:0][LabelW-1:0] label_s1;
  logic [2:0] llr_shift_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    found_s1 <= found_d;
    delta_s1 <= delta_d;
    pos_s1 <= pos_d;
    label_s1 <= label_d;
    llr_shift_s1 <= llr_shift;
  end

  // Stage 2: scale and clamp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < 4; b++) begin
      logic [DeltaW-1:0] scaled;
      scaled = delta_s1[b] >> llr_shift_s1;
      d[b] <= (!found_s1[b] || scaled > DeltaW'(RelMax)) ? RelMax : RelW'(scaled);
    end
    pos   <= pos_s1;
    label <= label_s1;
  end

  // Assertions
`ifndef SYNTHESIS
  // Assertions are armed one cycle after reset, so rst_n stays a pure asynchronous reset.
  logic sva_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_armed <= 1'b0;
    end else begin
      sva_armed <= 1'b1;
    end
  end

  function automatic logic difference_negative(input logic [MetW-1:0] rival,
                                               input logic [MetW-1:0] winner);
    logic [MetW-1:0] difference;
    difference = rival - winner;
    return difference[MetW-1];
  endfunction

  // A rival is never ahead of the winner
  for (genvar b = 0; b < 4; b++) begin : g_bit_check
    a_rival_behind :
    assert property (@(posedge clk) disable iff (!sva_armed)
        in_valid && found_d[b] |-> !difference_negative(
        rival_metric[b][!win_key[b]], win_metric
    ));
  end
`endif

endmodule
