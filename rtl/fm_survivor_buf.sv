// Source delay line and butterfly buffer for copy-on-select
//
// Source states arrive at InStage and travel through a small RAM per column to the cycle
// before the select stage, where they fill one of two butterfly buffers in flops at the
// winner position (the column when a group is one issue cycle, otherwise the predecessor
// digit y). A group's buffer is read by its select cycles while the next group fills the
// other one, and each select lane returns its winner's state one cycle later. With one column,
// RamBuffers puts both buffers in one 1R1W RAM, written at the fill and read at the select cycle.
module fm_survivor_buf
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    parameter type state_t = logic [31:0],
    parameter int unsigned InStage = StRead,
    parameter bit RamBuffers = 1'b0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  fm_issue_t               issue,
    input  state_t    [GMaxAll-1:0] src_state,
    input  fm_sel_t                 sel,
    output state_t    [GMaxAll-1:0] win_state
);

  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned FillStage = StSel - 1;
  localparam int unsigned Delay = FillStage - InStage;
  localparam int unsigned LineDepth = 1 << $clog2(Delay);
  localparam int unsigned PtrW = $clog2(LineDepth);
  localparam int unsigned Entries = (Columns > UAll) ? Columns : UAll;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned Buffers = 2;
  localparam int unsigned BufW = $clog2(Buffers);

  typedef logic [LabelW-1:0] pos_t;
  typedef logic [BufW-1:0] buf_t;

  typedef struct packed {
    pos_t   pos;
    state_t state;
  } line_t;

  typedef struct packed {
    logic [GMaxAll-1:0] valid;
    logic               grp_last;
    logic [CtxW-1:0]    ctx;
    logic [4:0]         out_log;
  } meta_t;

  // Position in the group
  logic                column_mode;
  meta_t               issue_meta;
  pos_t  [GMaxAll-1:0] issue_pos;

  assign column_mode = issue.geom.g_log >= issue.cfg.k && issue.geom.r_log == '0;

  // FINAL cycles have no select, so they never take a buffer.
  always_comb begin
    issue_meta = '0;
    if (issue.valid && issue.step != StepFinal) begin
      for (int c = 0; c < GMaxAll; c++) begin
        issue_meta.valid[c] = issue.src[c].valid;
      end
      issue_meta.grp_last = issue.grp_last;
    end
    issue_meta.ctx = issue.ctx;
    issue_meta.out_log = issue.geom.out_log;
    for (int c = 0; c < GMaxAll; c++) begin
      if (column_mode) begin
        issue_pos[c] = pos_t'(c);
      end else begin
        issue_pos[c] = pos_t'(issue.src[c].state >> (issue.cfg.n - 4'(issue.cfg.k)));
      end
    end
  end

  // Issue pipeline
  meta_t               meta_q[FillStage];
  pos_t  [GMaxAll-1:0] pos_q [  InStage];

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
    pos_q[0] <= issue_pos;
    for (int s = 1; s < InStage; s++) begin
      pos_q[s] <= pos_q[s-1];
    end
  end

  // Stage s lives in meta_q[s-1].
  logic [GMaxAll-1:0] in_valid;
  logic [GMaxAll-1:0] before_fill_valid;
  meta_t fill_meta;

  assign in_valid = meta_q[InStage-1].valid;
  assign before_fill_valid = meta_q[FillStage-2].valid;
  assign fill_meta = meta_q[FillStage-1];

  // Fixed delay line
  logic [PtrW-1:0] line_ptr_q;
  logic [PtrW-1:0] line_rd_addr;
  line_t [GMaxAll-1:0] line_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ptr_q <= '0;
    end else begin
      line_ptr_q <= line_ptr_q + PtrW'(1);
    end
  end

  assign line_rd_addr = line_ptr_q - PtrW'(Delay - 1);

  for (genvar c = 0; c < GMaxAll; c++) begin : g_line
    if (c < Columns) begin : g_used
      line_t line_in;

      assign line_in.pos   = pos_q[InStage-1][c];
      assign line_in.state = src_state[c];

      fm_ram_1r1w #(
          .Depth (LineDepth),
          .data_t(line_t)
      ) u_line (
          .clk    (clk),
          .rd_en  (before_fill_valid[c]),
          .rd_addr(line_rd_addr),
          .rd_data(line_out[c]),
          .wr_en  (in_valid[c]),
          .wr_addr(line_ptr_q),
          .wr_data(line_in)
      );
    end else begin : g_unused
      assign line_out[c] = '0;
    end
  end

  // Butterfly buffers
  buf_t               fill_buf_q;
  buf_t               read_buf;
  logic [Entries-1:0] captured_q [Buffers];
  logic [Entries-1:0] fill_mask;
  logic               group_end;

  assign group_end = fill_meta.grp_last;

  always_comb begin
    fill_mask = '0;
    for (int c = 0; c < Columns; c++) begin
      if (fill_meta.valid[c]) begin
        fill_mask[EntryW'(line_out[c].pos)] = 1'b1;
      end
    end
  end

  // The select cycles read the buffer that is not being filled, so a read never meets the fill
  // write in the RAM, even before the first group has ended.
  assign read_buf = ~fill_buf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_buf_q <= '0;
      for (int b = 0; b < Buffers; b++) begin
        captured_q[b] <= '0;
      end
    end else begin
      captured_q[fill_buf_q] <= captured_q[fill_buf_q] | fill_mask;
      if (group_end) begin
        fill_buf_q <= read_buf;
        captured_q[read_buf] <= '0;
      end
    end
  end

  if (RamBuffers) begin : g_ram

    // One RAM word per buffer entry
    localparam int unsigned RamDepth = (1 << BufW) * Entries;

    typedef struct packed {
      buf_t              index;
      logic [EntryW-1:0] entry;
    } ram_addr_t;

    ram_addr_t ram_wr_addr;
    ram_addr_t ram_rd_addr;
    state_t    ram_rd_data;

    assign ram_wr_addr.index = fill_buf_q;
    assign ram_wr_addr.entry = EntryW'(line_out[0].pos);
    assign ram_rd_addr.index = read_buf;
    assign ram_rd_addr.entry = EntryW'(sel.lane[0].win_pos);

    fm_ram_1r1w #(
        .Depth (RamDepth),
        .data_t(state_t)
    ) u_buffers (
        .clk    (clk),
        .rd_en  (sel.valid && sel.lane[0].valid),
        .rd_addr(ram_rd_addr),
        .rd_data(ram_rd_data),
        .wr_en  (fill_meta.valid[0]),
        .wr_addr(ram_wr_addr),
        .wr_data(line_out[0].state)
    );

    for (genvar i = 0; i < GMaxAll; i++) begin : g_win
      if (i == 0) begin : g_used
        assign win_state[i] = ram_rd_data;
      end else begin : g_unused
        assign win_state[i] = '0;
      end
    end

  end else begin : g_flops

    // Each entry of each buffer is its own register with its own write enable, so no buffer
    // is a memory: the column whose position names the entry writes it (positions are
    // distinct within a cycle, a_distinct_positions), and the reads go through multiplexers.
    logic   [Entries-1:0]              entry_hit;
    state_t [Entries-1:0]              entry_data;
    state_t [Buffers-1:0][Entries-1:0] buffer;
    state_t [Entries-1:0]              win_entries;

    // AND-OR selection of the column that writes each entry
    always_comb begin
      for (int e = 0; e < Entries; e++) begin
        entry_hit[e]  = 1'b0;
        entry_data[e] = '0;
        for (int c = 0; c < Columns; c++) begin
          if (fill_meta.valid[c] && EntryW'(line_out[c].pos) == EntryW'(e)) begin
            entry_hit[e]  = 1'b1;
            entry_data[e] = entry_data[e] | line_out[c].state;
          end
        end
      end
    end

    for (genvar b = 0; b < Buffers; b++) begin : g_buf
      for (genvar e = 0; e < Entries; e++) begin : g_entry
        state_t entry_q;

        always_ff @(posedge clk) begin
          if (entry_hit[e] && fill_buf_q == BufW'(b)) begin
            entry_q <= entry_data[e];
          end
        end

        assign buffer[b][e] = entry_q;
      end
    end

    assign win_entries = buffer[read_buf];

    for (genvar i = 0; i < GMaxAll; i++) begin : g_win
      if (i < Columns) begin : g_used
        always_ff @(posedge clk) begin
          if (sel.valid && sel.lane[i].valid) begin
            win_state[i] <= win_entries[EntryW'(sel.lane[i].win_pos)];
          end
        end
      end else begin : g_unused
        assign win_state[i] = '0;
      end
    end

  end

  logic unused_inputs;
  assign unused_inputs = ^{issue, sel, src_state, in_valid, before_fill_valid};

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (InStage >= 1 && Delay >= 2)
    else $fatal(1, "fm_survivor_buf: InStage must lie between 1 and StSel - 3");
    assert (!RamBuffers || Columns == 1)
    else $fatal(1, "fm_survivor_buf: RamBuffers needs one column");
  end

  // Group bookkeeping for the checks: selects still owed to the group being read
  logic [5:0] owed_q;
  logic [CtxW-1:0] group_ctx_q[Buffers];
  logic [CtxW-1:0] read_ctx;
  logic select_cycle;

  assign select_cycle = sel.valid && sel.step != StepFinal;
  assign read_ctx = group_ctx_q[read_buf];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else if (group_end) begin
      owed_q <= 6'(1) << fill_meta.out_log;
    end else if (select_cycle && owed_q != '0) begin
      owed_q <= owed_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_meta.valid != '0) begin
      group_ctx_q[fill_buf_q] <= fill_meta.ctx;
    end
  end

  for (genvar i = 0; i < GMaxAll; i++) begin : g_check_lane
    if (i < Columns) begin : g_used
      a_win_captured :
      assert property (@(posedge clk) disable iff (!rst_n)
          select_cycle && sel.step != StepInit && sel.lane[i].valid |->
          captured_q[read_buf][EntryW'(sel.lane[i].win_pos)]);

      a_source_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue.valid && issue.src[i].valid |-> !$isunknown(
          issue.src[i].state
      ));

      a_win_pos_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          select_cycle && sel.lane[i].valid |-> 32'(sel.lane[i].win_pos) < Entries);
    end else begin : g_unused
      a_lane_unused :
      assert property (@(posedge clk) disable iff (!rst_n) sel.valid |-> !sel.lane[i].valid);

      a_source_unused :
      assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> !issue.src[i].valid);
    end
  end

  for (genvar c = 0; c < GMaxAll; c++) begin : g_check_fill
    for (genvar d = c + 1; d < GMaxAll; d++) begin : g_pair
      if (d < Columns) begin : g_used
        a_distinct_positions :
        assert property (@(posedge clk) disable iff (!rst_n)
            fill_meta.valid[c] && fill_meta.valid[d] |-> line_out[c].pos != line_out[d].pos);
      end
    end
  end

  a_select_in_group :
  assert property (@(posedge clk) disable iff (!rst_n) select_cycle |-> owed_q != '0);

  a_select_context :
  assert property (@(posedge clk) disable iff (!rst_n) select_cycle |-> sel.ctx == read_ctx);

  a_group_done_before_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_end |-> owed_q == '0 || (owed_q == 1 && select_cycle));

  a_fill_starts_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fill_meta.valid != '0 && $past(
      group_end
  ) |-> captured_q[fill_buf_q] == '0);

  // Copy-on-select: one source at a time is followed from issue to the select cycles of its
  // group, and every lane that names its position must return its state. The position is
  // taken from the rule (column when G >= U, else digit y), not from the buffer's own logic.
  localparam int unsigned TrackAgeW = 6;

  logic                   track_arm;
  logic                   track_armed_q;
  logic   [     ColW-1:0] track_column_q;
  logic   [  InStage-1:0] track_capture_q;
  pos_t                   track_pos_q;
  state_t                 track_state_q;
  logic                   track_ended_q;
  logic   [          4:0] track_out_q;
  logic   [TrackAgeW-1:0] track_age_q;
  logic                   track_window;
  logic                   track_done;
  logic   [  Columns-1:0] track_expect_q;
  pos_t                   track_spec_pos;

  assign track_spec_pos = (issue.geom.g_log >= issue.cfg.k) ? pos_t'(track_column_q) :
      pos_t'(issue.src[track_column_q].state >> (issue.cfg.n - 4'(issue.cfg.k)));
  assign track_arm = !track_armed_q && issue.valid && issue.step != StepFinal &&
      issue.src[track_column_q].valid;
  assign track_window = track_ended_q && track_age_q >= TrackAgeW'(StSel) &&
      track_age_q < TrackAgeW'(StSel) + (TrackAgeW'(1) << track_out_q);
  assign track_done = track_ended_q && track_age_q >= TrackAgeW'(StSel) +
      (TrackAgeW'(1) << track_out_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_armed_q <= 1'b0;
      track_column_q <= '0;
      track_capture_q <= '0;
      track_ended_q <= 1'b0;
      track_out_q <= '0;
      track_age_q <= '0;
      track_expect_q <= '0;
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
        track_state_q <= src_state[track_column_q];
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
        track_expect_q[i] <= track_window && select_cycle && sel.step != StepInit &&
            sel.lane[i].valid && sel.lane[i].win_pos == track_pos_q;
      end
    end
  end

  for (genvar i = 0; i < GMaxAll; i++) begin : g_check_copy
    if (i < Columns) begin : g_used
      a_copy_on_select :
      assert property (@(posedge clk) disable iff (!rst_n)
          track_expect_q[i] |-> win_state[i] == track_state_q);
    end
  end

`endif

endmodule
