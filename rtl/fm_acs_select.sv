// Select bus, group drain and SOVA competitors of the ACS
//
// The last issue cycle of a butterfly group puts its finished lane records on the select bus,
// together with the header that the group carried through the header ring. A group of more
// than G destinations waits in the drain buffer and leaves G lanes per cycle over the
// following select cycles. Two cycles later fm_sova_select turns each lane's rivals into
// SOVA competitors.
module fm_acs_select
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    parameter type header_t = logic,
    parameter type shape_t = logic,
    parameter type rivals_t = logic
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         select_valid,
    input  logic         select_grp_first,
    input  logic         select_grp_last,
    input  logic         select_step_first,
    input  logic         select_step_last,
    input  shape_t       shape,
    input  header_t      header,
    input  fm_sel_lane_t finished         [UAll],
    input  rivals_t      finished_rival   [UAll],
    output fm_sel_t      sel,
    output logic         select_first,
    output fm_sova_sel_t sova
);

  localparam int unsigned Columns = int'(CFG.g_max);
  localparam int unsigned Positions = UAll;
  localparam int unsigned Taps = int'(CFG.taps);

  // Select bus and drain of groups that span several select cycles
  logic start;
  logic draining_q;
  logic [3:0] drain_block_q;
  logic [4:0] drain_out_log_q;
  logic [2:0] drain_g_log_q;
  logic drain_step_last_q;
  logic group_step_first_q;
  logic group_step_first;
  logic select_first_q;
  fm_sel_lane_t drain_q[Positions];
  rivals_t drain_rival_q[Positions];
  logic drain_last;

  assign start = select_valid && select_grp_last;
  assign group_step_first = select_grp_first ? select_step_first : group_step_first_q;
  assign drain_last = drain_block_q == 4'((5'd1 << drain_out_log_q) - 5'd1);

  logic [GMaxAll-1:0][3:0] drain_index;
  logic select_valid_q;
  logic select_step_last_q;
  logic [GMaxAll-1:0] lane_valid_q;
  fm_sel_lane_t [GMaxAll-1:0] lane_q;
  rivals_t [GMaxAll-1:0] lane_rival_q;
  header_t select_header_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
      drain_block_q <= '0;
      drain_out_log_q <= '0;
      drain_g_log_q <= '0;
      drain_step_last_q <= 1'b0;
      group_step_first_q <= 1'b0;
      select_valid_q <= 1'b0;
      select_step_last_q <= 1'b0;
      select_first_q <= 1'b0;
      lane_valid_q <= '0;
    end else begin
      if (select_valid && select_grp_first) begin
        group_step_first_q <= select_step_first;
      end
      select_valid_q <= start || draining_q;
      select_first_q <= start && group_step_first;
      if (start) begin
        select_step_last_q <= select_step_last && shape.out_log == '0;
        draining_q <= shape.out_log != '0;
        drain_block_q <= 4'd1;
        drain_out_log_q <= shape.out_log;
        drain_g_log_q <= shape.g_log;
        drain_step_last_q <= select_step_last;
      end else if (draining_q) begin
        select_step_last_q <= drain_last && drain_step_last_q;
        draining_q <= !drain_last;
        drain_block_q <= drain_block_q + 4'd1;
      end else begin
        select_step_last_q <= 1'b0;
      end
      for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
        if (lane >= Columns) begin
          lane_valid_q[lane] <= 1'b0;
        end else if (start) begin
          lane_valid_q[lane] <= finished[lane].valid && lane < (1 << shape.g_log);
        end else if (draining_q) begin
          lane_valid_q[lane] <= drain_q[drain_index[lane]].valid && lane < (1 << drain_g_log_q);
        end else begin
          lane_valid_q[lane] <= 1'b0;
        end
      end
    end
  end

  assign select_first = select_first_q;

  always_comb begin
    for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
      drain_index[lane] = 4'((32'(drain_block_q) << drain_g_log_q) | lane);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      drain_q <= finished;
      drain_rival_q <= finished_rival;
      select_header_q <= header;
    end
    for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
      if (lane >= Columns) begin
        lane_q[lane] <= '0;
        lane_rival_q[lane] <= '0;
      end else if (start) begin
        lane_q[lane] <= finished[lane];
        lane_rival_q[lane] <= finished_rival[lane];
      end else if (draining_q) begin
        lane_q[lane] <= drain_q[drain_index[lane]];
        lane_rival_q[lane] <= drain_rival_q[drain_index[lane]];
      end
    end
  end

  always_comb begin
    sel.valid = select_valid_q;
    sel.ctx = select_header_q.ctx;
    sel.step = select_header_q.step;
    sel.step_last = select_step_last_q;
    sel.bank = select_header_q.bank;
    sel.ring_row = select_header_q.ring_row;
    sel.cfg = '0;
    sel.cfg.m_log = select_header_q.cfg.m_log;
    sel.cfg.z = select_header_q.cfg.z;
    sel.cfg.nu = select_header_q.cfg.nu;
    sel.cfg.l = select_header_q.cfg.l;
    sel.cfg.est = select_header_q.cfg.est;
    sel.cfg.mu = select_header_q.cfg.mu;
    sel.cfg.forget = CFG.rls ? GainW'(select_header_q.cfg.forget) : '0;
    sel.cfg.g1 = select_header_q.cfg.g1;
    sel.cfg.g2 = select_header_q.cfg.g2;
    sel.cfg.ff_mode = select_header_q.cfg.ff_mode;
    sel.cfg.ff_len = select_header_q.cfg.ff_len;
    sel.cfg.ff_mu = select_header_q.cfg.ff_mu;
    sel.cfg.from_saved = select_header_q.cfg.from_saved;
    sel.cfg.sova_win = select_header_q.cfg.sova_win;
    sel.cfg.slot_base = select_header_q.cfg.slot_base;
    sel.cfg.rls_base = CFG.rls ? 8'(select_header_q.cfg.rls_base) : '0;
    sel.cfg.ff_base = select_header_q.cfg.ff_base;
    sel.cfg.llr_shift = select_header_q.cfg.llr_shift;
    sel.cfg.two_antennas = select_header_q.cfg.two_antennas;
    sel.init = '0;
    for (int unsigned tap = 0; tap < Taps; tap++) begin
      sel.init.taps[tap] = select_header_q.init.taps[tap];
    end
    sel.init.phase = select_header_q.init.phase;
    sel.init.freq  = select_header_q.init.freq;
    for (int unsigned lane = 0; lane < GMaxAll; lane++) begin
      sel.lane[lane] = lane_q[lane];
      sel.lane[lane].valid = lane_valid_q[lane];
    end
  end

  // SOVA competitors, two stages after the select bus
  logic [GMaxAll-1:0] sova_valid;

  for (genvar lane = 0; lane < GMaxAll; lane++) begin : g_sova
    if (lane < Columns) begin : g_lane
      logic [3:0][1:0] rival_valid;
      logic [3:0][1:0][MetW-1:0] rival_metric;
      logic [3:0][1:0][LabelW-1:0] rival_pos;
      logic [3:0][1:0][LabelW-1:0] rival_label;

      always_comb begin
        for (int unsigned b = 0; b < 4; b++) begin
          for (int unsigned v = 0; v < 2; v++) begin
            rival_valid[b][v]  = lane_rival_q[lane][b][v].valid;
            rival_metric[b][v] = lane_rival_q[lane][b][v].metric;
            rival_pos[b][v]    = lane_rival_q[lane][b][v].pos;
            rival_label[b][v]  = lane_rival_q[lane][b][v].label;
          end
        end
      end

      fm_sova_select u_sova_select (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (sel.valid && sel.lane[lane].valid),
          .m_log       (sel.cfg.m_log),
          .z           (sel.cfg.z),
          .coded       (sel.cfg.nu != '0),
          .llr_shift   (sel.cfg.llr_shift),
          .win_y       (sel.lane[lane].y),
          .win_label   (sel.lane[lane].label),
          .win_metric  (sel.lane[lane].metric),
          .rival_valid (rival_valid),
          .rival_metric(rival_metric),
          .rival_pos   (rival_pos),
          .rival_label (rival_label),
          .out_valid   (sova_valid[lane]),
          .pos         (sova.lane[lane].pos),
          .label       (sova.lane[lane].label),
          .d           (sova.lane[lane].d)
      );
    end else begin : g_none
      assign sova_valid[lane] = 1'b0;
      assign sova.lane[lane]  = '0;
    end
  end

  logic [1:0] sova_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sova_valid_q <= '0;
    end else begin
      sova_valid_q <= {sova_valid_q[0], sel.valid};
    end
  end

  assign sova.valid = sova_valid_q[1];

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{shape, sova_valid, lane_rival_q};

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

  // One select stream at a time
  a_select_free :
  assert property (@(posedge clk) disable iff (!sva_armed) start |-> !draining_q);

  for (genvar lane = 0; lane < GMaxAll; lane++) begin : g_lane_check
    a_select_lane_valid :
    assert property (@(posedge clk) disable iff (!sva_armed)
        sel.lane[lane].valid |-> sel.valid && lane < Columns);

    // fm_branch zeroes antenna 1's error of a one-antenna step, and it must arrive unchanged
    a_one_antenna_error_zero :
    assert property (@(posedge clk) disable iff (!sva_armed)
        sel.valid && sel.lane[lane].valid && !sel.cfg.two_antennas |->
        sel.lane[lane].ant1_e == '0);
  end
`endif

endmodule
