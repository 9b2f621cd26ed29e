// Block traceback over the decision ring.
// Jobs wait in a short queue. The walker reads one ring entry per cycle, and the entry's
// predecessor digit gives the next state, whose ring address goes out in the same cycle.
// Decided labels after the skipped steps land newest first in one half of a block buffer,
// and the output side reads the other half oldest first towards egress, so the next walk
// overlaps the previous block's output.
module fm_smu_trace
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Cols = int'(CFG.g_max),
    localparam int unsigned RowBits = $clog2(int'(CFG.slots) / Cols),
    localparam int unsigned RingAddrW = RowBits + RingRowW
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   tb_valid,
    output logic                                   tb_ready,
    input  fm_tb_req_t                             tb_req,
    output logic       [     Cols-1:0]             ring_rd_en,
    output logic       [RingAddrW-1:0]             ring_rd_addr,
    input  logic       [     Cols-1:0][LabelW-1:0] ring_y,
    input  logic       [     Cols-1:0][LabelW-1:0] ring_label,
    output logic                                   tb_done_valid,
    output logic       [     CtxW-1:0]             tb_done_ctx,
    output logic                                   sym_valid,
    input  logic                                   sym_ready,
    output fm_sym_t                                sym
);

  localparam int unsigned JobDepth = 4;
  localparam int unsigned JobPtrW = $clog2(JobDepth);
  localparam int unsigned IndexW = $clog2(BlockLen);
  localparam int unsigned CountW = IndexW + 1;
  localparam int unsigned StepW = 8;
  localparam int unsigned Halves = 2;
  localparam int unsigned BlockAddrW = IndexW + 1;
  localparam logic signed [LlrW-1:0] LlrZero = LlrW'(31);
  localparam logic signed [LlrW-1:0] LlrOne = -LlrW'(31);

  typedef logic [BlockAddrW-1:0] block_addr_t;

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

  // Walker

  typedef struct packed {
    logic [3:0]       n;
    logic [2:0]       k;
    logic [2:0]       g_log;
    logic [RowW-1:0]  slot_base;
    logic [StepW-1:0] skip;
  } walk_job_t;

  walk_job_t                job_q;
  logic                     walk_busy_q;
  logic      [  StateW-1:0] state_q;
  logic      [RingRowW-1:0] ring_q;
  logic      [   StepW-1:0] step_q;
  logic      [   StepW-1:0] total_q;
  logic      [    ColW-1:0] col_q;
  logic                     walk_half_q;
  logic                     fill_half_q;

  // Blocks waiting for output, one per half
  logic      [  Halves-1:0] half_full_q;
  logic      [  CountW-1:0] half_count_q[Halves];
  logic      [  Halves-1:0] half_last_q;
  logic      [    CtxW-1:0] half_ctx_q  [Halves];
  logic      [         2:0] half_m_log_q[Halves];

  logic      [  LabelW-1:0] entry_y;
  logic      [  LabelW-1:0] entry_label;
  logic                     walk_last;
  logic                     walk_emit;
  logic                     walk_next;
  logic      [  StateW-1:0] pred_state;
  logic      [   StepW-1:0] start_total;
  logic                     start_read;
  logic      [  IndexW-1:0] emit_index;

  // Read address
  logic      [  StateW-1:0] addr_state;
  logic      [RingRowW-1:0] addr_ring;
  logic      [         3:0] addr_n;
  logic      [         2:0] addr_k;
  logic      [         2:0] addr_g_log;
  logic      [    RowW-1:0] addr_base;
  logic      [    ColW-1:0] addr_col;
  logic      [ RowBits-1:0] addr_row;

  always_comb begin
    entry_y     = '0;
    entry_label = '0;
    for (int c = 0; c < Cols; c++) begin
      if (col_q == ColW'(c)) begin
        entry_y     = ring_y[c];
        entry_label = ring_label[c];
      end
    end
  end

  assign walk_last = walk_busy_q && step_q == total_q - StepW'(1);
  assign walk_emit = walk_busy_q && step_q >= job_q.skip;
  assign walk_next = walk_busy_q && !walk_last;
  assign pred_state = fm_pred(state_q, job_q.n, job_q.k, entry_y);
  assign emit_index = IndexW'(total_q - StepW'(1) - step_q);

  assign start_total = StepW'(head.skip) + StepW'(head.count);
  assign start = head_valid_q && (!walk_busy_q || walk_last) && !half_full_q[fill_half_q];
  assign start_read = start && start_total != '0;

  always_comb begin
    if (walk_next) begin
      addr_state = pred_state;
      addr_ring  = ring_q - RingRowW'(1);
      addr_n     = job_q.n;
      addr_k     = job_q.k;
      addr_g_log = job_q.g_log;
      addr_base  = job_q.slot_base;
    end else begin
      addr_state = head.start_state;
      addr_ring  = head.start_row;
      addr_n     = head.n;
      addr_k     = head.k;
      addr_g_log = head.g_log;
      addr_base  = head.slot_base;
    end
    addr_col = fm_column(addr_state, addr_n, addr_k, addr_g_log);
    addr_row = RowBits'(fm_row(addr_state, addr_base, addr_g_log));
  end

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      ring_rd_en[c] = (walk_next || start_read) && addr_col == ColW'(c);
    end
  end

  assign ring_rd_addr = {addr_row, addr_ring};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
      fill_half_q <= 1'b0;
      walk_half_q <= 1'b0;
    end else begin
      if (start) begin
        walk_busy_q <= start_read;
        walk_half_q <= fill_half_q;
        fill_half_q <= !fill_half_q;
      end else if (walk_last) begin
        walk_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      job_q.n         <= head.n;
      job_q.k         <= head.k;
      job_q.g_log     <= head.g_log;
      job_q.slot_base <= head.slot_base;
      job_q.skip      <= StepW'(head.skip);
      total_q         <= start_total;
      step_q          <= '0;
    end else if (walk_next) begin
      step_q <= step_q + StepW'(1);
    end
    if (walk_next || start_read) begin
      state_q <= addr_state;
      ring_q  <= addr_ring;
      col_q   <= addr_col;
    end
  end

  // Block buffer, written newest first at the mirrored index
  logic                     buf_wr_en;
  block_addr_t              buf_wr_addr;
  logic                     buf_rd_en;
  block_addr_t              buf_rd_addr;
  logic        [LabelW-1:0] buf_rd_data;

  assign buf_wr_en   = walk_emit;
  assign buf_wr_addr = {walk_half_q, emit_index};

  fm_ram_1r1w #(
      .Depth (Halves * BlockLen),
      .data_t(logic [LabelW-1:0])
  ) u_block (
      .clk    (clk),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data),
      .wr_en  (buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(entry_label)
  );

  // Output side

  logic              rd_half_q;
  logic [CountW-1:0] out_index_q;
  logic              out_valid_q;
  logic              out_marker_q;
  logic              out_final_q;
  logic [  CtxW-1:0] out_ctx_q;
  logic [       2:0] out_m_log_q;

  logic              out_free;
  logic              out_accept;
  logic              half_ready;
  logic [CountW-1:0] half_count;
  logic              half_last;
  logic              more_symbols;
  logic              last_symbol;
  logic              load_symbol;
  logic              load_marker;
  logic              retire_empty;
  logic              release_half;

  assign out_accept   = out_valid_q && sym_ready;
  assign out_free     = !out_valid_q || sym_ready;
  assign half_ready   = half_full_q[rd_half_q];
  assign half_count   = half_count_q[rd_half_q];
  assign half_last    = half_last_q[rd_half_q];
  assign more_symbols = out_index_q != half_count;
  assign last_symbol  = out_index_q == half_count - CountW'(1);
  assign load_symbol  = half_ready && out_free && more_symbols;
  assign load_marker  = half_ready && out_free && !more_symbols && half_last;

  // A block with neither symbols nor marker waits for an empty output register, so done
  // pulses stay in job order.
  assign retire_empty = half_ready && !out_valid_q && !more_symbols && !half_last;
  assign release_half = (load_symbol && last_symbol && !half_last) || load_marker || retire_empty;

  assign buf_rd_en    = load_symbol;
  assign buf_rd_addr  = {rd_half_q, out_index_q[IndexW-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_full_q <= '0;
      rd_half_q   <= 1'b0;
      out_index_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      for (int h = 0; h < Halves; h++) begin
        if (start && start_total == '0 && fill_half_q == 1'(h)) begin
          half_full_q[h] <= 1'b1;
        end else if (walk_last && walk_half_q == 1'(h)) begin
          half_full_q[h] <= 1'b1;
        end else if (release_half && rd_half_q == 1'(h)) begin
          half_full_q[h] <= 1'b0;
        end
      end
      if (release_half) begin
        rd_half_q   <= !rd_half_q;
        out_index_q <= '0;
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
      half_count_q[fill_half_q] <= CountW'(head.count);
      half_last_q[fill_half_q]  <= head.last;
      half_ctx_q[fill_half_q]   <= head.ctx;
      half_m_log_q[fill_half_q] <= head.m_log;
    end
    if (load_symbol || load_marker) begin
      out_marker_q <= load_marker;
      out_final_q  <= load_marker || (last_symbol && !half_last);
      out_ctx_q    <= half_ctx_q[rd_half_q];
      out_m_log_q  <= half_m_log_q[rd_half_q];
    end
  end

  // Symbol with hard LLRs
  always_comb begin
    sym        = '0;
    sym.marker = out_marker_q;
    sym.ctx    = out_ctx_q;
    if (!out_marker_q) begin
      for (int b = 0; b < LabelW; b++) begin
        if (b < int'(out_m_log_q)) begin
          sym.label[b] = buf_rd_data[b];
          sym.llr[b]   = buf_rd_data[b] ? LlrOne : LlrZero;
        end
      end
    end
  end

  assign sym_valid = out_valid_q;

  // Done after the job's last beat, or at once for a job that sends nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_done_valid <= 1'b0;
    end else begin
      tb_done_valid <= (out_accept && out_final_q) || retire_empty;
    end
  end

  always_ff @(posedge clk) begin
    tb_done_ctx <= retire_empty ? half_ctx_q[rd_half_q] : out_ctx_q;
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

  a_one_ring_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ring_rd_en));

  a_walk_column_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_next || start_read) |-> 32'(addr_col) < Cols);

  a_buffer_halves_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr_en && buf_rd_en |-> buf_wr_addr[IndexW] != buf_rd_addr[IndexW]);

  a_walk_half_free :
  assert property (@(posedge clk) disable iff (!rst_n) walk_busy_q |-> !half_full_q[walk_half_q]);

  a_done_pulse_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_accept && out_final_q && retire_empty));
`endif

endmodule
