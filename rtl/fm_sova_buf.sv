// Source delay line and butterfly buffers of the SOVA windows.
// The label and reliability windows of every source arrive at StFinal, wait in a line RAM per
// column and fill a buffer entry at StSel - 1, at the position the select bus names its winner
// by. Positions and ages are those the build can use. Labels rotate through three buffers,
// because the competitors and the winner's labels are read together two cycles after the
// select cycle. The winner's reliabilities are read one cycle after it, from two buffers in
// flops or, with one column, from a RAM that follows the label rotation.
module fm_sova_buf
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    parameter type label_t = logic [62:0][3:0],
    parameter type rel_t = logic [62:0][3:0][RelW-1:0],
    localparam int unsigned Columns = int'(CFG.g_max),
    localparam int unsigned Reads = $clog2(int'(CFG.m_max))
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  fm_issue_t                                      issue,
    input  label_t    [Columns-1:0]                        src_label,
    input  rel_t      [Columns-1:0]                        src_rel,
    input  fm_sel_t                                        sel,
    output rel_t      [Columns-1:0]                        win_rel,
    output label_t    [Columns-1:0]                        win_label,
    input  logic      [Columns-1:0][Reads-1:0]             read_en,
    input  logic      [Columns-1:0][Reads-1:0][LabelW-1:0] read_pos,
    output label_t    [Columns-1:0][Reads-1:0]             read_label
);

  localparam int unsigned Positions = fm_buffer_positions(CFG);
  localparam int unsigned PosW = $clog2(Positions);
  localparam int unsigned InStage = StFinal;
  localparam int unsigned FillStage = StSel - 1;
  localparam int unsigned Delay = FillStage - InStage;
  localparam int unsigned LineDepth = 1 << $clog2(Delay);
  localparam int unsigned PtrW = $clog2(LineDepth);
  localparam int unsigned LabelBuffers = 3;
  localparam int unsigned RelBuffers = 2;  // flops only, the RAM follows the label rotation
  localparam int unsigned LabelDelay = StSova - StSel;
  localparam int unsigned RelDelay = LabelDelay - 1;
  // One column fills one entry and one lane reads one winner per cycle, so a RAM holds them.
  localparam bit RelRam = Columns == 1;

  typedef logic [PosW-1:0] pos_t;
  typedef logic [$clog2(LabelBuffers)-1:0] label_buf_t;
  typedef logic rel_buf_t;

  typedef struct packed {
    pos_t   pos;
    label_t label;
  } label_line_t;

  typedef struct packed {
    logic [Columns-1:0] valid;
    logic               grp_last;
  } meta_t;

  typedef struct packed {
    logic [Columns-1:0] valid;
    pos_t [Columns-1:0] pos;
  } win_req_t;

  function automatic label_buf_t next_label_buf(input label_buf_t index);
    return (32'(index) == LabelBuffers - 1) ? '0 : index + 1'b1;
  endfunction

  // Position in the group: the column when a group is one issue cycle, else the digit y
  logic                            column_mode;
  meta_t                           issue_meta;
  logic  [Columns-1:0][LabelW-1:0] issue_pos;

  assign column_mode = issue.geom.g_log >= issue.cfg.k && issue.geom.r_log == '0;

  // FINAL cycles have no select, so they never take a buffer.
  always_comb begin
    issue_meta = '0;
    if (issue.valid && issue.step != StepFinal) begin
      for (int c = 0; c < Columns; c++) begin
        issue_meta.valid[c] = issue.src[c].valid;
      end
      issue_meta.grp_last = issue.grp_last;
    end
    for (int c = 0; c < Columns; c++) begin
      if (column_mode) begin
        issue_pos[c] = LabelW'(c);
      end else begin
        issue_pos[c] = LabelW'(issue.src[c].state >> (issue.cfg.n - 4'(issue.cfg.k)));
      end
    end
  end

  // Issue pipeline, stage s in meta_q[s-1]. Packed, because Yosys infers a memory otherwise.
  meta_t [FillStage-1:0]              meta_q;
  pos_t  [  InStage-1:0][Columns-1:0] pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < FillStage; s++) begin
        meta_q[s] <= '0;
      end
    end else begin
      meta_q[0] <= issue_meta;
      for (int s = 1; s < FillStage; s++) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Columns; c++) begin
      pos_q[0][c] <= pos_t'(issue_pos[c]);
    end
    for (int s = 1; s < InStage; s++) begin
      pos_q[s] <= pos_q[s-1];
    end
  end

  logic  [Columns-1:0] in_valid;
  logic  [Columns-1:0] before_fill_valid;
  meta_t               fill_meta;

  assign in_valid = meta_q[InStage-1].valid;
  assign before_fill_valid = meta_q[FillStage-2].valid;
  assign fill_meta = meta_q[FillStage-1];

  // Delay line, labels with the position and reliabilities apart
  logic        [   PtrW-1:0] line_ptr_q;
  logic        [   PtrW-1:0] line_rd_addr;
  label_line_t [Columns-1:0] label_out;
  rel_t        [Columns-1:0] rel_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ptr_q <= '0;
    end else begin
      line_ptr_q <= line_ptr_q + PtrW'(1);
    end
  end

  assign line_rd_addr = line_ptr_q - PtrW'(Delay - 1);

  for (genvar c = 0; c < Columns; c++) begin : g_line
    label_line_t label_in;

    assign label_in.pos   = pos_q[InStage-1][c];
    assign label_in.label = src_label[c];

    fm_ram_1r1w #(
        .Depth (LineDepth),
        .data_t(label_line_t)
    ) u_label_line (
        .clk    (clk),
        .rd_en  (before_fill_valid[c]),
        .rd_addr(line_rd_addr),
        .rd_data(label_out[c]),
        .wr_en  (in_valid[c]),
        .wr_addr(line_ptr_q),
        .wr_data(label_in)
    );

    fm_ram_1r1w #(
        .Depth (LineDepth),
        .data_t(rel_t)
    ) u_rel_line (
        .clk    (clk),
        .rd_en  (before_fill_valid[c]),
        .rd_addr(line_rd_addr),
        .rd_data(rel_out[c]),
        .wr_en  (in_valid[c]),
        .wr_addr(line_ptr_q),
        .wr_data(src_rel[c])
    );
  end

  // Buffer rotation
  label_buf_t label_fill_q;
  label_buf_t label_read_q;
  rel_buf_t   rel_fill_q;
  rel_buf_t   rel_read_q;
  logic       group_end;

  assign group_end = fill_meta.grp_last;

  // The read buffer starts one behind the fill buffer, so that a select lane ahead of the
  // first group end (INIT or FINAL) never reads the RAM word that the first fill writes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      label_fill_q <= '0;
      label_read_q <= label_buf_t'(LabelBuffers - 1);
      rel_fill_q   <= '0;
      rel_read_q   <= '0;
    end else if (group_end) begin
      label_read_q <= label_fill_q;
      label_fill_q <= next_label_buf(label_fill_q);
      rel_read_q   <= rel_fill_q;
      rel_fill_q   <= !rel_fill_q;
    end
  end

  // Select lanes and buffers, carried to the reads
  win_req_t sel_req;
  win_req_t [LabelDelay-1:0] sel_req_q;
  label_buf_t [LabelDelay-1:0] label_buf_q;
  rel_buf_t rel_buf_q;

  always_comb begin
    sel_req = '0;
    for (int i = 0; i < Columns; i++) begin
      sel_req.valid[i] = sel.valid && sel.lane[i].valid;
      sel_req.pos[i]   = pos_t'(sel.lane[i].win_pos);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < LabelDelay; d++) begin
        sel_req_q[d]   <= '0;
        label_buf_q[d] <= '0;
      end
      rel_buf_q <= '0;
    end else begin
      sel_req_q[0]   <= sel_req;
      label_buf_q[0] <= label_read_q;
      for (int d = 1; d < LabelDelay; d++) begin
        sel_req_q[d]   <= sel_req_q[d-1];
        label_buf_q[d] <= label_buf_q[d-1];
      end
      rel_buf_q <= rel_read_q;
    end
  end

  // Entry writes, the column whose position names the entry
  logic   [Positions-1:0] entry_hit;
  label_t [Positions-1:0] entry_label;
  rel_t   [Positions-1:0] entry_rel;

  always_comb begin
    for (int e = 0; e < Positions; e++) begin
      entry_hit[e]   = 1'b0;
      entry_label[e] = '0;
      entry_rel[e]   = '0;
      for (int c = 0; c < Columns; c++) begin
        if (fill_meta.valid[c] && label_out[c].pos == pos_t'(e)) begin
          entry_hit[e]   = 1'b1;
          entry_label[e] = entry_label[e] | label_out[c].label;
          entry_rel[e]   = entry_rel[e] | rel_out[c];
        end
      end
    end
  end

  // Label buffers, read by the winner and the competitors at StSova
  label_t [LabelBuffers-1:0][Positions-1:0] label_buffer;
  label_t [   Positions-1:0]                label_entries;

  for (genvar b = 0; b < LabelBuffers; b++) begin : g_label_buf
    for (genvar e = 0; e < Positions; e++) begin : g_entry
      label_t entry_q;

      always_ff @(posedge clk) begin
        if (entry_hit[e] && label_fill_q == label_buf_t'(b)) begin
          entry_q <= entry_label[e];
        end
      end

      assign label_buffer[b][e] = entry_q;
    end
  end

  assign label_entries = label_buffer[label_buf_q[LabelDelay-1]];

  for (genvar i = 0; i < Columns; i++) begin : g_label_read
    assign win_label[i] = label_entries[sel_req_q[LabelDelay-1].pos[i]];
    for (genvar r = 0; r < Reads; r++) begin : g_read
      assign read_label[i][r] = label_entries[pos_t'(read_pos[i][r])];
    end
  end

  // Reliability buffers, read by the winner into its register at StSova
  if (RelRam) begin : g_rel_ram
    // The RAM words follow the label rotation of three, so the winner is read one cycle after
    // the select cycle without meeting a fill, and the read data goes to the update directly.
    localparam int unsigned RelRamAddrW = $bits(label_buf_t) + PosW;

    logic                   rel_wr_en;
    logic [RelRamAddrW-1:0] rel_wr_addr;
    logic                   rel_rd_en;
    logic [RelRamAddrW-1:0] rel_rd_addr;

    assign rel_wr_en   = fill_meta.valid[0];
    assign rel_wr_addr = {label_fill_q, label_out[0].pos};
    assign rel_rd_en   = sel_req_q[RelDelay-1].valid[0];
    assign rel_rd_addr = {label_buf_q[RelDelay-1], sel_req_q[RelDelay-1].pos[0]};

    fm_ram_1r1w #(
        .Depth (LabelBuffers * Positions),
        .data_t(rel_t)
    ) u_rel_buf (
        .clk    (clk),
        .rd_en  (rel_rd_en),
        .rd_addr(rel_rd_addr),
        .rd_data(win_rel[0]),
        .wr_en  (rel_wr_en),
        .wr_addr(rel_wr_addr),
        .wr_data(rel_out[0])
    );

    logic unused_rel;
    assign unused_rel = ^{entry_rel, rel_buf_q, rel_fill_q};
  end else begin : g_rel_flops
    rel_t [RelBuffers-1:0][Positions-1:0] rel_buffer;
    rel_t [ Positions-1:0]                rel_entries;

    for (genvar b = 0; b < RelBuffers; b++) begin : g_rel_buf
      for (genvar e = 0; e < Positions; e++) begin : g_entry
        rel_t entry_q;

        always_ff @(posedge clk) begin
          if (entry_hit[e] && rel_fill_q == rel_buf_t'(b)) begin
            entry_q <= entry_rel[e];
          end
        end

        assign rel_buffer[b][e] = entry_q;
      end
    end

    assign rel_entries = rel_buffer[rel_buf_q];

    for (genvar i = 0; i < Columns; i++) begin : g_rel_read
      always_ff @(posedge clk) begin
        if (sel_req_q[RelDelay-1].valid[i]) begin
          win_rel[i] <= rel_entries[sel_req_q[RelDelay-1].pos[i]];
        end
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{issue, sel, read_en, read_pos, sel_req_q[LabelDelay-1].valid};

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (Delay >= 2 && RelDelay == 1 && Positions <= (1 << LabelW))
    else $fatal(1, "fm_sova_buf: stage or position count out of range");
  end

  // Entries filled by the group that each label buffer holds. A buffer is cleared at the first
  // fill of its next group, because its last reads come after the group end before that fill.
  logic [Positions-1:0] captured_q   [LabelBuffers];
  logic                 fresh_q;
  logic [Positions-1:0] fill_mask;
  logic                 select_cycle;

  assign select_cycle = sel.valid && sel.step != StepFinal;

  always_comb begin
    fill_mask = '0;
    for (int c = 0; c < Columns; c++) begin
      if (fill_meta.valid[c]) begin
        fill_mask[label_out[c].pos] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < LabelBuffers; b++) begin
        captured_q[b] <= '0;
      end
      fresh_q <= 1'b1;
    end else if (fill_mask != '0 || group_end) begin
      captured_q[label_fill_q] <= (fresh_q ? '0 : captured_q[label_fill_q]) | fill_mask;
      fresh_q <= group_end;
    end
  end

  a_label_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) label_fill_q == next_label_buf(
      label_read_q
  ));

  for (genvar c = 0; c < Columns; c++) begin : g_sva_col
    a_issue_pos_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_meta.valid[c] |-> 32'(issue_pos[c]) < Positions);

    a_win_pos_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_cycle && sel.step != StepInit && sel.lane[c].valid |->
        32'(sel.lane[c].win_pos) < Positions);

    a_win_captured :
    assert property (@(posedge clk) disable iff (!rst_n)
        select_cycle && sel.step != StepInit && sel.lane[c].valid |->
        captured_q[label_read_q][pos_t'(sel.lane[c].win_pos)]);

    for (genvar r = 0; r < Reads; r++) begin : g_read
      a_read_pos_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_en[c][r] |-> 32'(read_pos[c][r]) < Positions);

      a_read_captured :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_en[c][r] |-> captured_q[label_buf_q[LabelDelay-1]][pos_t'(read_pos[c][r])]);
    end

    for (genvar d = c + 1; d < Columns; d++) begin : g_pair
      a_distinct_positions :
      assert property (@(posedge clk) disable iff (!rst_n)
          fill_meta.valid[c] && fill_meta.valid[d] |-> label_out[c].pos != label_out[d].pos);
    end
  end

  // Copy-on-select: one source at a time is followed from issue to the select cycles of its
  // group, and every read that names its position must return its windows. The position is
  // taken from the rule (column when G >= U, else digit y), not from the fill logic.
  localparam int unsigned TrackAgeW = 6;

  logic                    track_arm;
  logic                    track_armed_q;
  logic   [      ColW-1:0] track_column_q;
  logic   [   InStage-1:0] track_capture_q;
  logic   [    LabelW-1:0] track_pos_q;
  label_t                  track_label_q;
  rel_t                    track_rel_q;
  logic                    track_ended_q;
  logic   [           4:0] track_out_q;
  logic   [ TrackAgeW-1:0] track_age_q;
  logic                    track_window;
  logic                    track_done;
  logic   [    LabelW-1:0] track_spec_pos;
  logic   [   Columns-1:0] track_win_q     [LabelDelay];
  logic   [LabelDelay-1:0] track_sel_q;

  assign track_spec_pos = (issue.geom.g_log >= issue.cfg.k) ? LabelW'(track_column_q) :
      LabelW'(issue.src[track_column_q].state >> (issue.cfg.n - 4'(issue.cfg.k)));
  assign track_arm = !track_armed_q && issue.valid && issue.step != StepFinal &&
      issue.src[track_column_q].valid;
  assign track_window = track_ended_q && track_age_q >= TrackAgeW'(StSel) &&
      track_age_q < TrackAgeW'(StSel) + (TrackAgeW'(1) << track_out_q);
  assign track_done = track_ended_q && track_age_q >= TrackAgeW'(StSel + LabelDelay) +
      (TrackAgeW'(1) << track_out_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_armed_q <= 1'b0;
      track_column_q <= '0;
      track_capture_q <= '0;
      track_ended_q <= 1'b0;
      track_out_q <= '0;
      track_age_q <= '0;
      track_sel_q <= '0;
      for (int d = 0; d < LabelDelay; d++) begin
        track_win_q[d] <= '0;
      end
    end else begin
      track_capture_q <= InStage'({track_capture_q, track_arm});
      if (!track_armed_q && !track_arm) begin
        track_column_q <= (32'(track_column_q) + 1 < Columns) ? track_column_q + 1'b1 : '0;
      end
      if (track_arm) begin
        track_armed_q <= 1'b1;
        track_pos_q   <= track_spec_pos;
      end else if (track_done) begin
        track_armed_q <= 1'b0;
        track_ended_q <= 1'b0;
      end
      if (track_capture_q[InStage-1]) begin
        track_label_q <= src_label[track_column_q];
        track_rel_q   <= src_rel[track_column_q];
      end
      if ((track_arm || (track_armed_q && !track_ended_q)) && issue.valid &&
          issue.step != StepFinal && issue.grp_last) begin
        track_ended_q <= 1'b1;
        track_out_q   <= issue.geom.out_log;
        track_age_q   <= TrackAgeW'(1);
      end else if (track_ended_q && track_age_q != '1) begin
        track_age_q <= track_age_q + 1'b1;
      end
      for (int i = 0; i < Columns; i++) begin
        track_win_q[0][i] <= track_window && select_cycle && sel.step != StepInit &&
            sel.lane[i].valid && sel.lane[i].win_pos == track_pos_q;
      end
      for (int d = 1; d < LabelDelay; d++) begin
        track_win_q[d] <= track_win_q[d-1];
      end
      track_sel_q <= LabelDelay'({
        track_sel_q, track_window && select_cycle && sel.step != StepInit
      });
    end
  end

  for (genvar i = 0; i < Columns; i++) begin : g_check_copy
    a_copy_rel :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_win_q[LabelDelay-1][i] |-> win_rel[i] == track_rel_q);

    a_copy_label :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_win_q[LabelDelay-1][i] |-> win_label[i] == track_label_q);

    for (genvar r = 0; r < Reads; r++) begin : g_read
      a_read_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          track_sel_q[LabelDelay-1] && read_en[i][r] && read_pos[i][r] == track_pos_q |->
          read_label[i][r] == track_label_q);
    end
  end
`endif

endmodule
