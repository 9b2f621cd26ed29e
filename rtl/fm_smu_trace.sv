// Block traceback over the decision ring with four walkers.
// A walk reads one ring entry per step, and the entry's predecessor digit gives the next state,
// whose address is registered in front of the ring, so a walker takes one step every other
// cycle. Two pairs of walkers take turns on the ring, and the walkers of a pair always read
// opposite step-parity banks, which gives two steps per cycle. A job goes to a free walker of
// the pair in turn, each walker fills its own two-block buffer newest first, and the output
// side reads the blocks oldest first in the order the jobs started, so blocks leave in job
// order. With a soft-output
// window W the entry of step j also carries the final reliabilities of symbol j - W + 1, which
// go to that symbol's place in a second buffer, and the symbols of the last W - 1 steps of a
// burst take theirs from the terminal window as they leave.
module fm_smu_trace
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Cols = int'(CFG.g_max),
    localparam int unsigned RowBits = $clog2(int'(CFG.slots) / Cols),
    localparam int unsigned BankAddrW = RowBits + RingRowW - 1
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            tb_valid,
    output logic                                                            tb_ready,
    input  fm_tb_req_t                                                      tb_req,
    output logic       [RingBanks-1:0]                                      rd_valid,
    output logic       [RingBanks-1:0][     ColW-1:0]                       rd_col,
    output logic       [RingBanks-1:0][BankAddrW-1:0]                       rd_addr,
    input  logic       [RingBanks-1:0][     Cols-1:0][LabelW-1:0]           ring_y,
    input  logic       [RingBanks-1:0][     Cols-1:0][LabelW-1:0]           ring_label,
    input  logic       [RingBanks-1:0][     Cols-1:0][LabelW-1:0][RelW-1:0] ring_rel,
    output logic                                                            term_rd_en,
    output logic       [     CtxW-1:0]                                      term_rd_ctx,
    input  logic       [ SovaAges-2:0][   LabelW-1:0][  RelW-1:0]           term_rel,
    output logic                                                            tb_done_valid,
    output logic       [     CtxW-1:0]                                      tb_done_ctx,
    output logic                                                            sym_valid,
    input  logic                                                            sym_ready,
    output fm_sym_t                                                         sym
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned JobPtrW = $clog2(JobDepth);
  localparam int unsigned IndexW = $clog2(BlockLen);
  localparam int unsigned CountW = IndexW + 1;
  localparam int unsigned StepW = 8;
  localparam int unsigned Walkers = 4;
  localparam int unsigned WalkerW = $clog2(Walkers);
  localparam int unsigned PairSize = 2;  // walkers per pair
  localparam int unsigned Halves = 2;
  localparam int unsigned BlockAddrW = IndexW + 1;
  localparam int unsigned WinW = 7;
  localparam int unsigned SpanW = StepW + 1;
  localparam int unsigned AgeW = $clog2(SovaAges - 1);
  localparam int unsigned OrderDepth = Walkers * Halves;
  localparam int unsigned OrderPtrW = $clog2(OrderDepth);
  localparam logic signed [LlrW-1:0] LlrZero = LlrW'(31);
  localparam logic signed [LlrW-1:0] LlrOne = -LlrW'(31);

  typedef logic [BlockAddrW-1:0] block_addr_t;
  typedef logic [LabelW-1:0][RelW-1:0] rel_bits_t;

  // Job queue

  logic                     active_q;
  logic       [JobPtrW-1:0] job_wr_ptr_q;
  logic       [JobPtrW-1:0] job_rd_ptr_q;
  logic       [  JobPtrW:0] job_count_q;
  logic                     head_valid_q;
  fm_tb_req_t               head;
  logic                     job_push;
  logic                     job_read;
  logic                     start;

  assign tb_ready = active_q && job_count_q != (JobPtrW + 1)'(JobDepth);
  assign job_push = tb_valid && tb_ready;
  assign job_read = job_count_q != '0 && (!head_valid_q || start);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      job_wr_ptr_q <= '0;
      job_rd_ptr_q <= '0;
      job_count_q  <= '0;
      head_valid_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (job_push) begin
        job_wr_ptr_q <= job_wr_ptr_q + JobPtrW'(1);
      end
      if (job_read) begin
        job_rd_ptr_q <= job_rd_ptr_q + JobPtrW'(1);
      end
      job_count_q <= job_count_q + (JobPtrW + 1)'(job_push) - (JobPtrW + 1)'(job_read);
      if (job_read) begin
        head_valid_q <= 1'b1;
      end else if (start) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // The read data register holds the head until the next read.
  fm_ram_1r1w #(
      .Depth (JobDepth),
      .data_t(fm_tb_req_t)
  ) u_jobs (
      .clk    (clk),
      .rd_en  (job_read),
      .rd_addr(job_rd_ptr_q),
      .rd_data(head),
      .wr_en  (job_push),
      .wr_addr(job_wr_ptr_q),
      .wr_data(tb_req)
  );

  // Walkers

  typedef struct packed {
    logic [3:0]          n;
    logic [2:0]          k;
    logic [2:0]          g_log;
    logic [RowW-1:0]     slot_base;
    logic [StepW-1:0]    skip;
    logic [StepW-1:0]    total;
    logic [WinW-1:0]     win;
    logic [StepW-1:0]    step;
    logic [StateW-1:0]   state;
    logic [RingRowW-1:0] ring;
    logic [ColW-1:0]     col;
  } walk_t;

  walk_t walk_q[Walkers];
  logic [Walkers-1:0] busy_q;
  logic [Walkers-1:0] fill_half_q;
  logic [Walkers-1:0] walk_half_q;
  logic turn_q;  // pair whose read data is back this cycle

  // Blocks per walker and half
  logic [Walkers-1:0][Halves-1:0] half_full_q;
  logic [CountW-1:0] half_count_q[Walkers][Halves];
  logic [Walkers-1:0][Halves-1:0] half_last_q;
  logic [CtxW-1:0] half_ctx_q[Walkers][Halves];
  logic [2:0] half_m_log_q[Walkers][Halves];
  logic [StepW-1:0] half_total_q[Walkers][Halves];
  logic [WinW-1:0] half_win_q[Walkers][Halves];

  // The two walkers of the pair in turn
  walk_t pair_walk[PairSize];
  logic [PairSize-1:0] pair_busy;
  logic [PairSize-1:0] pair_last;
  logic [PairSize-1:0] pair_emit;
  logic [PairSize-1:0] pair_next;
  logic [PairSize-1:0] pair_issue;
  logic [LabelW-1:0] pair_y[PairSize];
  logic [LabelW-1:0] pair_label[PairSize];
  logic [IndexW-1:0] pair_index[PairSize];
  rel_bits_t pair_rel[PairSize];
  logic [PairSize-1:0] pair_rel_emit;
  logic [IndexW-1:0] pair_rel_index[PairSize];

  logic [PairSize-1:0] start_member;
  logic start_read;
  logic [StepW-1:0] start_total;
  logic [PairSize-1:0] member_free;
  logic [PairSize-1:0] member_clash;
  logic [PairSize-1:0] member_takes;
  logic start_pick;
  logic [WalkerW-1:0] start_walker;

  // Next read address per pair member
  logic [StateW-1:0] addr_state[PairSize];
  logic [RingRowW-1:0] addr_ring[PairSize];
  logic [ColW-1:0] addr_col[PairSize];
  logic [RowBits-1:0] addr_row[PairSize];

  always_comb begin
    for (int s = 0; s < PairSize; s++) begin
      pair_walk[s]  = walk_q[{turn_q, 1'(s)}];
      pair_busy[s]  = busy_q[{turn_q, 1'(s)}];
      pair_y[s]     = '0;
      pair_label[s] = '0;
      pair_rel[s]   = '0;
      for (int c = 0; c < Cols; c++) begin
        if (pair_walk[s].col == ColW'(c)) begin
          pair_y[s]     = ring_y[pair_walk[s].ring[0]][c];
          pair_label[s] = ring_label[pair_walk[s].ring[0]][c];
          pair_rel[s]   = ring_rel[pair_walk[s].ring[0]][c];
        end
      end
      pair_last[s] = pair_busy[s] && pair_walk[s].step == pair_walk[s].total - StepW'(1);
      pair_emit[s] = pair_busy[s] && pair_walk[s].step >= pair_walk[s].skip;
      pair_next[s] = pair_busy[s] && !pair_last[s];
      pair_index[s] = IndexW'(pair_walk[s].total - StepW'(1) - pair_walk[s].step);

      // Reliabilities of symbol j - W + 1, when that symbol is in the block
      pair_rel_emit[s] = pair_busy[s] && pair_walk[s].win != '0 &&
          SpanW'(pair_walk[s].step) + SpanW'(pair_walk[s].win) > SpanW'(pair_walk[s].skip) &&
          SpanW'(pair_walk[s].step) + SpanW'(pair_walk[s].win) <= SpanW'(pair_walk[s].total);
      pair_rel_index[s] = IndexW'(pair_walk[s].total - StepW'(pair_walk[s].win) -
                                  pair_walk[s].step);
    end
  end

  // Start of a job on a free walker of the pair in turn, member 0 first. A walker that would
  // read the bank of its partner's next read cannot take it, and if neither member can, the
  // job waits for the other pair's turn.
  assign start_total = StepW'(head.skip) + StepW'(head.count);

  always_comb begin
    for (int s = 0; s < PairSize; s++) begin
      member_free[s] = !busy_q[{turn_q, 1'(s)}] &&
          !half_full_q[{turn_q, 1'(s)}][fill_half_q[{turn_q, 1'(s)}]];
      member_clash[s] = pair_next[1-s] && pair_walk[1-s].ring[0] == !head.start_row[0];
      member_takes[s] = member_free[s] && !(member_clash[s] && start_total != '0);
    end
  end

  assign start = head_valid_q && |member_takes;
  assign start_pick = !member_takes[0];
  assign start_walker = {turn_q, start_pick};
  assign start_read = start && start_total != '0;

  always_comb begin
    for (int s = 0; s < PairSize; s++) begin
      start_member[s] = start && start_pick == 1'(s);
    end
  end

  always_comb begin
    for (int s = 0; s < PairSize; s++) begin
      pair_issue[s] = pair_next[s] || (start_member[s] && start_read);
      if (pair_next[s]) begin
        addr_state[s] = fm_pred(pair_walk[s].state, pair_walk[s].n, pair_walk[s].k, pair_y[s]);
        addr_ring[s] = pair_walk[s].ring - RingRowW'(1);
        addr_col[s] = fm_column(addr_state[s], pair_walk[s].n, pair_walk[s].k, pair_walk[s].g_log);
        addr_row[s] = RowBits'(fm_row(addr_state[s], pair_walk[s].slot_base, pair_walk[s].g_log));
      end else begin
        addr_state[s] = head.start_state;
        addr_ring[s]  = head.start_row;
        addr_col[s]   = fm_column(head.start_state, head.n, head.k, head.g_log);
        addr_row[s]   = RowBits'(fm_row(head.start_state, head.slot_base, head.g_log));
      end
    end
  end

  // Ring reads, one walker per bank
  always_comb begin
    rd_valid = '0;
    rd_col   = '0;
    rd_addr  = '0;
    for (int s = 0; s < PairSize; s++) begin
      for (int b = 0; b < RingBanks; b++) begin
        if (pair_issue[s] && addr_ring[s][0] == 1'(b)) begin
          rd_valid[b] = 1'b1;
          rd_col[b]   = addr_col[s];
          rd_addr[b]  = {addr_row[s], addr_ring[s][RingRowW-1:1]};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= '0;
      fill_half_q <= '0;
      walk_half_q <= '0;
      turn_q      <= 1'b0;
    end else begin
      turn_q <= !turn_q;
      for (int s = 0; s < PairSize; s++) begin
        if (start_member[s]) begin
          busy_q[{turn_q, 1'(s)}]      <= start_read;
          walk_half_q[{turn_q, 1'(s)}] <= fill_half_q[{turn_q, 1'(s)}];
          fill_half_q[{turn_q, 1'(s)}] <= !fill_half_q[{turn_q, 1'(s)}];
        end else if (pair_last[s]) begin
          busy_q[{turn_q, 1'(s)}] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < PairSize; s++) begin
      if (start_member[s]) begin
        walk_q[{turn_q, 1'(s)}].n         <= head.n;
        walk_q[{turn_q, 1'(s)}].k         <= head.k;
        walk_q[{turn_q, 1'(s)}].g_log     <= head.g_log;
        walk_q[{turn_q, 1'(s)}].slot_base <= head.slot_base;
        walk_q[{turn_q, 1'(s)}].skip      <= StepW'(head.skip);
        walk_q[{turn_q, 1'(s)}].total     <= start_total;
        walk_q[{turn_q, 1'(s)}].win       <= head.sova_win;
        walk_q[{turn_q, 1'(s)}].step      <= '0;
      end else if (pair_next[s]) begin
        walk_q[{turn_q, 1'(s)}].step <= pair_walk[s].step + StepW'(1);
      end
      if (pair_issue[s]) begin
        walk_q[{turn_q, 1'(s)}].state <= addr_state[s];
        walk_q[{turn_q, 1'(s)}].ring  <= addr_ring[s];
        walk_q[{turn_q, 1'(s)}].col   <= addr_col[s];
      end
    end
  end

  // Block buffers, written newest first at the mirrored index

  logic        [Walkers-1:0]             buf_wr_en;
  block_addr_t                           buf_wr_addr [Walkers];
  logic        [ LabelW-1:0]             buf_wr_data [Walkers];
  logic        [Walkers-1:0]             buf_rd_en;
  block_addr_t                           buf_rd_addr;
  logic        [Walkers-1:0][LabelW-1:0] buf_rd_data;

  always_comb begin
    for (int w = 0; w < Walkers; w++) begin
      buf_wr_en[w]   = turn_q == 1'(w >> 1) && pair_emit[w%PairSize];
      buf_wr_addr[w] = {walk_half_q[w], pair_index[w%PairSize]};
      buf_wr_data[w] = pair_label[w%PairSize];
    end
  end

  logic        [Walkers-1:0] rel_wr_en;
  block_addr_t               rel_wr_addr [Walkers];
  rel_bits_t                 rel_wr_data [Walkers];
  rel_bits_t   [Walkers-1:0] rel_rd_data;

  always_comb begin
    for (int w = 0; w < Walkers; w++) begin
      rel_wr_en[w]   = turn_q == 1'(w >> 1) && pair_rel_emit[w%PairSize];
      rel_wr_addr[w] = {walk_half_q[w], pair_rel_index[w%PairSize]};
      rel_wr_data[w] = pair_rel[w%PairSize];
    end
  end

  for (genvar w = 0; w < Walkers; w++) begin : g_block
    fm_ram_1r1w #(
        .Depth (Halves * BlockLen),
        .data_t(logic [LabelW-1:0])
    ) u_block (
        .clk    (clk),
        .rd_en  (buf_rd_en[w]),
        .rd_addr(buf_rd_addr),
        .rd_data(buf_rd_data[w]),
        .wr_en  (buf_wr_en[w]),
        .wr_addr(buf_wr_addr[w]),
        .wr_data(buf_wr_data[w])
    );

    fm_ram_1r1w #(
        .Depth (Halves * BlockLen),
        .data_t(rel_bits_t)
    ) u_block_rel (
        .clk    (clk),
        .rd_en  (buf_rd_en[w]),
        .rd_addr(buf_rd_addr),
        .rd_data(rel_rd_data[w]),
        .wr_en  (rel_wr_en[w]),
        .wr_addr(rel_wr_addr[w]),
        .wr_data(rel_wr_data[w])
    );
  end

  // Walkers in the order their jobs started
  logic [WalkerW-1:0] order_q[OrderDepth];
  logic [OrderPtrW-1:0] order_wr_q;
  logic [OrderPtrW-1:0] order_rd_q;
  logic [OrderPtrW:0] order_count_q;
  logic order_pop;
  logic [WalkerW-1:0] out_walker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q    <= '0;
      order_rd_q    <= '0;
      order_count_q <= '0;
    end else begin
      if (start) begin
        order_wr_q <= order_wr_q + OrderPtrW'(1);
      end
      if (order_pop) begin
        order_rd_q <= order_rd_q + OrderPtrW'(1);
      end
      order_count_q <= order_count_q + (OrderPtrW + 1)'(start) - (OrderPtrW + 1)'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      order_q[order_wr_q] <= start_walker;
    end
  end

  assign out_walker = order_q[order_rd_q];

  // Output side: a read stage for the block buffers and the terminal window, then the
  // symbol register towards egress

  logic [Walkers-1:0] rd_half_q;
  logic [ CountW-1:0] out_index_q;
  logic               out_valid_q;
  logic               out_marker_q;
  logic               out_final_q;
  logic [   CtxW-1:0] out_ctx_q;
  logic [        2:0] out_m_log_q;
  logic [WalkerW-1:0] out_buf_q;
  logic               out_soft_q;
  logic               out_term_q;
  logic [   AgeW-1:0] out_age_q;

  logic               out_free;
  logic               out_move;
  logic               out_accept;
  logic               sym_valid_q;
  logic               sym_final_q;
  logic               rd_half;
  logic               half_ready;
  logic [ CountW-1:0] half_count;
  logic               half_last;
  logic               more_symbols;
  logic               last_symbol;
  logic               load_symbol;
  logic               load_marker;
  logic               retire_empty;
  logic               release_half;
  logic [  StepW-1:0] half_total;
  logic [   WinW-1:0] half_win;
  logic               term_now;
  logic [   AgeW-1:0] term_age;

  assign out_move     = out_valid_q && (!sym_valid_q || sym_ready);
  assign out_free     = !out_valid_q || out_move;
  assign out_accept   = sym_valid_q && sym_ready;
  assign rd_half      = rd_half_q[out_walker];
  assign half_ready   = order_count_q != '0 && half_full_q[out_walker][rd_half];
  assign half_count   = half_count_q[out_walker][rd_half];
  assign half_last    = half_last_q[out_walker][rd_half];
  assign more_symbols = out_index_q != half_count;
  assign last_symbol  = out_index_q == half_count - CountW'(1);
  assign load_symbol  = half_ready && out_free && more_symbols;
  assign load_marker  = half_ready && out_free && !more_symbols && half_last;

  // A symbol whose window reaches past the first step walked leaves with the terminal
  // window's reliabilities. Only the blocks that end a burst at its last step have such symbols.
  logic [SpanW-1:0] reach;

  assign reach        = SpanW'(out_index_q) + SpanW'(half_win);
  assign half_total   = half_total_q[out_walker][rd_half];
  assign half_win     = half_win_q[out_walker][rd_half];
  assign term_now     = half_win != '0 && reach > SpanW'(half_total);
  assign term_age     = AgeW'(half_total - StepW'(1) - StepW'(out_index_q));
  assign term_rd_en   = load_symbol && term_now;
  assign term_rd_ctx  = half_ctx_q[out_walker][rd_half];

  // A block with neither symbols nor marker waits for both output stages to empty, so done
  // pulses stay in job order.
  assign retire_empty = half_ready && !out_valid_q && !sym_valid_q && !more_symbols && !half_last;
  assign release_half = (load_symbol && last_symbol && !half_last) || load_marker || retire_empty;
  assign order_pop    = release_half;

  always_comb begin
    for (int w = 0; w < Walkers; w++) begin
      buf_rd_en[w] = load_symbol && out_walker == WalkerW'(w);
    end
  end

  assign buf_rd_addr = {rd_half, out_index_q[IndexW-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_full_q <= '0;
      rd_half_q   <= '0;
      out_index_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      for (int w = 0; w < Walkers; w++) begin
        for (int h = 0; h < Halves; h++) begin
          if (start_member[w%PairSize] && turn_q == 1'(w >> 1) && !start_read &&
              fill_half_q[w] == 1'(h)) begin
            half_full_q[w][h] <= 1'b1;
          end else if (pair_last[w%PairSize] && turn_q == 1'(w >> 1) && walk_half_q[w] == 1'(h)) begin
            half_full_q[w][h] <= 1'b1;
          end else if (release_half && out_walker == WalkerW'(w) && rd_half_q[w] == 1'(h)) begin
            half_full_q[w][h] <= 1'b0;
          end
        end
      end
      if (release_half) begin
        rd_half_q[out_walker] <= !rd_half;
        out_index_q           <= '0;
      end else if (load_symbol) begin
        out_index_q <= out_index_q + CountW'(1);
      end
      if (out_free) begin
        out_valid_q <= load_symbol || load_marker;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      half_count_q[start_walker][fill_half_q[start_walker]] <= CountW'(head.count);
      half_last_q[start_walker][fill_half_q[start_walker]]  <= head.last;
      half_ctx_q[start_walker][fill_half_q[start_walker]]   <= head.ctx;
      half_m_log_q[start_walker][fill_half_q[start_walker]] <= head.m_log;
      half_total_q[start_walker][fill_half_q[start_walker]] <= start_total;
      half_win_q[start_walker][fill_half_q[start_walker]]   <= head.sova_win;
    end
    if (load_symbol || load_marker) begin
      out_marker_q <= load_marker;
      out_final_q  <= load_marker || (last_symbol && !half_last);
      out_ctx_q    <= half_ctx_q[out_walker][rd_half];
      out_m_log_q  <= half_m_log_q[out_walker][rd_half];
      out_buf_q    <= out_walker;
      out_soft_q   <= half_win != '0;
      out_term_q   <= term_now;
      out_age_q    <= term_age;
    end
  end

  rel_bits_t out_rel;

  assign out_rel = out_term_q ? term_rel[out_age_q] : rel_rd_data[out_buf_q];

  // Symbol with its LLRs, +R for a decided 0 and -R for a 1, or hard without a window
  fm_sym_t out_sym;

  always_comb begin
    out_sym        = '0;
    out_sym.marker = out_marker_q;
    out_sym.ctx    = out_ctx_q;
    if (!out_marker_q) begin
      for (int b = 0; b < LabelW; b++) begin
        if (b < int'(out_m_log_q)) begin
          out_sym.label[b] = buf_rd_data[out_buf_q][b];
          if (!out_soft_q) begin
            out_sym.llr[b] = buf_rd_data[out_buf_q][b] ? LlrOne : LlrZero;
          end else if (buf_rd_data[out_buf_q][b]) begin
            out_sym.llr[b] = -LlrW'(out_rel[b]);
          end else begin
            out_sym.llr[b] = LlrW'(out_rel[b]);
          end
        end
      end
    end
  end

  // Symbol register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_valid_q <= 1'b0;
    end else if (!sym_valid_q || sym_ready) begin
      sym_valid_q <= out_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (out_move) begin
      sym         <= out_sym;
      sym_final_q <= out_final_q;
    end
  end

  assign sym_valid = sym_valid_q;

  // Done after the job's last beat, or at once for a job that sends nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_done_valid <= 1'b0;
    end else begin
      tb_done_valid <= (out_accept && sym_final_q) || retire_empty;
    end
  end

  always_ff @(posedge clk) begin
    tb_done_ctx <= retire_empty ? half_ctx_q[out_walker][rd_half] : sym.ctx;
  end

  // Assertions
`ifndef SYNTHESIS
  a_sym_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_valid && !sym_ready |=> sym_valid && $stable(
      sym
  ));

  a_job_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> job_count_q < (JobPtrW + 1)'(JobDepth));

  a_job_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) job_count_q <= (JobPtrW + 1)'(JobDepth));

  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> !$isunknown(tb_req));

  a_job_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> 32'(tb_req.count) <= BlockLen);

  a_job_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> tb_req.k != '0 && 4'(tb_req.k) <= tb_req.n && 32'(tb_req.g_log) <= $clog2(
      Cols
  ));

  a_pair_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      &pair_issue |-> addr_ring[0][0] != addr_ring[1][0]);

  for (genvar s = 0; s < PairSize; s++) begin : g_sva_member
    a_walk_column_range :
    assert property (@(posedge clk) disable iff (!rst_n) pair_issue[s] |-> 32'(addr_col[s]) < Cols);
  end

  for (genvar w = 0; w < Walkers; w++) begin : g_sva_walker
    a_walk_half_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[w] |-> !half_full_q[w][walk_half_q[w]]);

    a_buffer_halves_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_wr_en[w] && buf_rd_en[w] |-> buf_wr_addr[w][IndexW] != buf_rd_addr[IndexW]);
  end

  a_term_age_range :
  assert property (@(posedge clk) disable iff (!rst_n) term_rd_en |-> 32'(term_age) < SovaAges - 1);

  a_job_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> 32'(tb_req.sova_win) <= SovaAges);

  a_done_pulse_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_accept && sym_final_q && retire_empty));

  a_order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> order_count_q < (OrderPtrW + 1)'(OrderDepth));

  // The output side only waits on a walker that holds or is filling a block of its own
  a_order_head_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_count_q != '0 |-> half_full_q[out_walker][rd_half] ||
      (busy_q[out_walker] && walk_half_q[out_walker] == rd_half));
`endif

endmodule
