// Copy-on-select proof of fm_survivor_buf against one tracked source
module fm_survivor_buf_formal
  import fm_pkg::*;
#(
    parameter int unsigned GMax = 1,
    parameter int unsigned InStage = StRead,
    parameter int unsigned StateBits = 3,
    parameter bit RamBuffers = 1'b0
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input fm_issue_t                              issue,
    input logic      [GMaxAll-1:0][StateBits-1:0] src_state,
    input logic      [GMaxAll-1:0]                lane_valid,
    input logic      [GMaxAll-1:0][   LabelW-1:0] lane_win_pos,
    input logic                                   track_now,
    input logic      [   ColW-1:0]                track_column_in
);

  // Small build, or the same with two columns
  localparam fm_cfg_t CFG = '{
      states: FM_CFG_SMALL.states,
      m_max: FM_CFG_SMALL.m_max,
      taps: FM_CFG_SMALL.taps,
      ff_taps: FM_CFG_SMALL.ff_taps,
      contexts: FM_CFG_SMALL.contexts,
      lanes: FM_CFG_SMALL.lanes,
      g_max: 4'(GMax),
      rls: FM_CFG_SMALL.rls,
      slots: FM_CFG_SMALL.slots,
      rls_slots: FM_CFG_SMALL.rls_slots,
      ff_slots: FM_CFG_SMALL.ff_slots,
      ring_rows: FM_CFG_SMALL.ring_rows,
      queue_depth: FM_CFG_SMALL.queue_depth
  };
  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned Positions = UAll;
  localparam int unsigned AgeW = 6;
  localparam int unsigned KMax = 4;  // build check limit on log2 U

  typedef logic [StateBits-1:0] state_t;

  // Reset in the first cycle, free afterwards
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Legal issue cycles
  logic                    group_end_in;
  logic [GMaxAll-1:0][3:0] spec_pos;

  assign group_end_in = issue.valid && issue.step != StepFinal && issue.grp_last;

  // Position in the group: the column when G is at least U, otherwise the predecessor digit y
  always_comb begin
    for (int c = 0; c < GMaxAll; c++) begin
      if (issue.geom.g_log >= issue.cfg.k) begin
        spec_pos[c] = 4'(c);
      end else begin
        spec_pos[c] = 4'(issue.src[c].state >> (issue.cfg.n - 4'(issue.cfg.k)));
      end
    end
  end

  // A cycle carries at most G sources, each in one of the first G columns
  logic [3:0] source_count;

  always_comb begin
    source_count = '0;
    for (int c = 0; c < GMaxAll; c++) begin
      source_count = source_count + 4'(issue.src[c].valid);
    end
  end

  // Geometry as fm_geometry builds it: one survivor spans cycles only when G is 1
  always_comb begin
    if (issue.valid) begin
      assume (issue.cfg.n <= 4'($clog2(
          int'(FM_CFG_SMALL.states)
      )) && issue.cfg.k <= 3'(KMax) && 4'(issue.cfg.k) <= issue.cfg.n);
      assume (issue.geom.r_log == '0 || issue.geom.g_log == '0);
      assume (issue.geom.g_log <= 3'($clog2(Columns)));
      assume (issue.geom.out_log <= 5'(issue.cfg.k));
      assume (source_count <= (4'd1 << issue.geom.g_log));
      for (int c = 0; c < GMaxAll; c++) begin
        if (issue.src[c].valid) begin
          assume (c < Columns && c < (1 << issue.geom.g_log));
          assume ((9'(issue.src[c].state) >> issue.cfg.n) == '0);
        end
      end
    end
  end

  // A group belongs to one step of one context, so its geometry holds in every cycle of it
  logic       in_group_q;
  logic [3:0] group_n_q;
  logic [2:0] group_k_q;
  logic [2:0] group_g_log_q;
  logic [2:0] group_r_log_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_group_q <= 1'b0;
      group_n_q <= '0;
      group_k_q <= '0;
      group_g_log_q <= '0;
      group_r_log_q <= '0;
    end else if (issue.valid && issue.step != StepFinal) begin
      in_group_q <= !issue.grp_last;
      if (!in_group_q) begin
        group_n_q <= issue.cfg.n;
        group_k_q <= issue.cfg.k;
        group_g_log_q <= issue.geom.g_log;
        group_r_log_q <= issue.geom.r_log;
      end
    end
  end

  always_comb begin
    if (issue.valid && issue.step != StepFinal && in_group_q) begin
      assume (issue.cfg.n == group_n_q && issue.cfg.k == group_k_q &&
              issue.geom.g_log == group_g_log_q && issue.geom.r_log == group_r_log_q);
    end
  end

  // Sources of one butterfly group sit at distinct positions. A survivor that spans several
  // issue cycles (R above 1) comes back at its position in every cycle of its span, as fm_sched
  // issues it, so a position may repeat with the state that first took it.
  logic   [Positions-1:0] used_q;
  logic   [Positions-1:0] used_now;
  state_t                 used_state_q[Positions];

  always_comb begin
    used_now = '0;
    if (issue.valid && issue.step != StepFinal) begin
      for (int c = 0; c < GMaxAll; c++) begin
        if (issue.src[c].valid) begin
          assume (!used_now[spec_pos[c]]);
          assume (!used_q[spec_pos[c]] || (issue.geom.r_log != '0 &&
                                            state_t'(issue.src[c].state) ==
                                            used_state_q[spec_pos[c]]));
          used_now[spec_pos[c]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (group_end_in) begin
      used_q <= '0;
    end else begin
      used_q <= used_q | used_now;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Positions; p++) begin
        used_state_q[p] <= '0;
      end
    end else begin
      for (int c = 0; c < GMaxAll; c++) begin
        if (issue.valid && issue.src[c].valid && !used_q[spec_pos[c]]) begin
          used_state_q[spec_pos[c]] <= state_t'(issue.src[c].state);
        end
      end
    end
  end

  // The next group ends no earlier than the previous group's last select cycle allows
  logic            seen_end_q;
  logic [AgeW-1:0] since_end_q;
  logic [     4:0] last_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_end_q  <= 1'b0;
      since_end_q <= '0;
      last_out_q  <= '0;
    end else if (group_end_in) begin
      seen_end_q  <= 1'b1;
      since_end_q <= AgeW'(1);
      last_out_q  <= issue.geom.out_log;
    end else if (since_end_q != '1) begin
      since_end_q <= since_end_q + 1'b1;
    end
  end

  always_comb begin
    if (group_end_in && seen_end_q) assume (since_end_q >= (AgeW'(1) << last_out_q));
  end

  // Select bus as fm_acs drives it: a group leaves StSel cycles after its last issue cycle
  // Context and step type of the select bus are read by the checks only.
  typedef struct packed {
    logic       valid;
    logic [4:0] out_log;
  } end_t;

  end_t end_q[StSel];
  logic [4:0] owed_q;
  fm_sel_t sel;
  logic sel_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < StSel; s++) begin
        end_q[s] <= '0;
      end
      owed_q <= '0;
    end else begin
      end_q[0] <= '{valid: group_end_in, out_log: issue.geom.out_log};
      for (int s = 1; s < StSel; s++) begin
        end_q[s] <= end_q[s-1];
      end
      if (sel_start) begin
        owed_q <= 5'((6'd1 << end_q[StSel-1].out_log) - 6'd1);
      end else if (owed_q != '0) begin
        owed_q <= owed_q - 1'b1;
      end
    end
  end

  assign sel_start = end_q[StSel-1].valid;

  always_comb begin
    sel = '0;
    sel.valid = sel_start || owed_q != '0;
    sel.step = StepData;
    for (int i = 0; i < GMaxAll; i++) begin
      sel.lane[i].valid   = sel.valid && lane_valid[i] && i < Columns;
      sel.lane[i].win_pos = lane_win_pos[i];
    end
  end

  // Design under proof
  state_t [GMaxAll-1:0] win_state;

  fm_survivor_buf #(
      .CFG       (CFG),
      .state_t   (state_t),
      .InStage   (InStage),
      .RamBuffers(RamBuffers)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .issue    (issue),
      .src_state(src_state),
      .sel      (sel),
      .win_state(win_state)
  );

  // Shadow of one source, chosen by the solver
  logic [ColW-1:0] track_column_q;

  always_ff @(posedge clk) begin
    track_column_q <= first_q ? track_column_in : track_column_q;
  end

  logic                 arm;
  logic                 armed_q;
  logic   [InStage-1:0] capture_q;
  logic   [        3:0] track_pos_q;
  state_t               track_state_q;
  logic                 ended_q;
  logic   [        4:0] track_out_q;
  logic   [   AgeW-1:0] age_q;
  logic   [   AgeW-1:0] track_age_q;
  logic                 window;
  logic   [GMaxAll-1:0] expect_q;

  assign arm = !armed_q && track_now && issue.valid && issue.step != StepFinal &&
      issue.src[track_column_q].valid;

  // Later issues of the tracked survivor in its group read the same entry, so they present the
  // recorded state again
  logic               again;
  logic [InStage-1:0] repeat_q;

  assign again = armed_q && !ended_q && issue.valid && issue.step != StepFinal &&
      issue.src[track_column_q].valid && spec_pos[track_column_q] == track_pos_q;

  always_comb begin
    if (repeat_q[InStage-1]) assume (src_state[track_column_q] == track_state_q);
  end
  assign window = ended_q && age_q >= AgeW'(StSel) &&
      age_q < AgeW'(StSel) + (AgeW'(1) << track_out_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      capture_q <= '0;
      repeat_q <= '0;
      track_pos_q <= '0;
      track_state_q <= '0;
      ended_q <= 1'b0;
      track_out_q <= '0;
      age_q <= '0;
      track_age_q <= '0;
      expect_q <= '0;
    end else begin
      // Cycles since the tracked issue, which only helps the prover place the source
      if (arm) begin
        track_age_q <= AgeW'(1);
      end else if (armed_q && track_age_q != '1) begin
        track_age_q <= track_age_q + 1'b1;
      end
      capture_q <= InStage'({capture_q, arm});
      repeat_q  <= InStage'({repeat_q, again});
      if (arm) begin
        armed_q <= 1'b1;
        track_pos_q <= spec_pos[track_column_q];
      end
      if (capture_q[InStage-1]) begin
        track_state_q <= src_state[track_column_q];
      end
      if ((arm || (armed_q && !ended_q)) && group_end_in) begin
        ended_q <= 1'b1;
        track_out_q <= issue.geom.out_log;
        age_q <= AgeW'(1);
      end else if (ended_q && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      for (int i = 0; i < GMaxAll; i++) begin
        expect_q[i] <= window && sel.lane[i].valid && sel.lane[i].win_pos == track_pos_q;
      end
    end
  end

  always_comb begin
    assume (track_column_q < ColW'(Columns));
  end

  // Every select lane that names the tracked source returns its state
  for (genvar i = 0; i < GMaxAll; i++) begin : g_check
    a_copy_on_select :
    assert property (@(posedge clk) !expect_q[i] || win_state[i] == track_state_q);
  end

  // Steps toward the check in the RAM buffers. smtbmc assumes every assertion in the steps after
  // the one where it passed, so these keep the solver from following a wide state across the
  // whole pipeline: the line returns the tracked state at its fill, the entry keeps it until the
  // last select cycle, and the select cycles read the buffer that the fill wrote.
  if (RamBuffers) begin : g_ram_steps
    localparam int unsigned Delay = StSel - 1 - InStage;

    logic [Delay-1:0] line_q;
    logic             fill_now;
    logic             filled_q;
    logic             track_buffer_q;
    logic             held;

    assign fill_now = line_q[Delay-1];
    assign held = filled_q && (!ended_q || age_q < AgeW'(StSel) + (AgeW'(1) << track_out_q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_q <= '0;
        filled_q <= 1'b0;
        track_buffer_q <= 1'b0;
      end else begin
        line_q <= Delay'({line_q, capture_q[InStage-1] || repeat_q[InStage-1]});
        if (fill_now && !filled_q) begin
          filled_q <= 1'b1;
          track_buffer_q <= dut.fill_buf_q;
        end
      end
    end

    always_comb begin
      if (rst_n && fill_now) begin
        a_line_state : assert (dut.line_out[0].state == track_state_q);
      end
      if (rst_n && held) begin
        a_entry_state :
        assert (dut.g_ram.u_buffers.mem_q[{track_buffer_q, track_pos_q}] == track_state_q);
      end
      if (rst_n && window) begin
        a_read_buffer : assert (dut.read_buf == track_buffer_q);
      end
    end
  end

endmodule
