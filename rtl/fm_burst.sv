// Burst control: per-context burst state, step types, traceback jobs and status records.
// Each context walks take, INIT, symbol steps and FINAL, and offers the scheduler one step at a
// time once its samples, ring rows and previous jobs allow it. End-of-step records turn finished
// blocks of 32 DATA symbols into traceback jobs, and the FINAL read-out becomes the status record
// and the saved state before the last job of the burst is handed over.
module fm_burst
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxIdW = $clog2(Contexts),
    localparam int unsigned Pairs = int'(CFG.queue_depth) / 2,
    localparam int unsigned CountW = $clog2(Pairs + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic        [Contexts-1:0] ctx_accept,
    input logic        [Contexts-1:0] ctx_reset,
    input logic        [Contexts-1:0] active_valid,
    input logic        [Contexts-1:0] frozen,
    input fm_ctx_cfg_t                active_cfg  [Contexts],

    output logic              take_valid,
    output logic [CtxIdW-1:0] take_ctx,
    input  logic              take_done,
    input  logic [CtxIdW-1:0] take_done_ctx,

    input  logic [Contexts-1:0][CountW-1:0] q_count,
    input  logic [Contexts-1:0]             q_end_known,
    input  logic [Contexts-1:0][CountW-1:0] q_head_len,
    input  logic [Contexts-1:0]             q_head_odd,
    input  logic [Contexts-1:0]             q_stable,
    output logic [Contexts-1:0]             head_active,
    output logic                            pop_valid,
    output logic                            pop_ahead,
    output logic                            peek_valid,
    output logic                            pair2_valid,
    output logic                            ahead_zero,
    output logic                            ahead2_zero,
    output logic [  CtxIdW-1:0]             pop_ctx,
    output logic                            skip_valid,
    output logic [  CtxIdW-1:0]             skip_ctx,

    output logic [Contexts-1:0] cand_init,
    output logic [Contexts-1:0] cand_sym,
    output logic [Contexts-1:0] cand_final,
    output logic [Contexts-1:0] cand_short,
    output logic                short_slot_free,

    input logic              pick_valid,
    input logic [CtxIdW-1:0] pick_ctx,
    input logic              pick_allow_issue,
    input logic              pick_allow_short,

    output logic                    act_issue,
    output logic                    act_short,
    output fm_step_e                act_step,
    output logic     [RingRowW-1:0] act_ring_row,
    output logic                    act_bank,
    output logic                    act_known_en,
    output logic     [         6:0] act_known_index,
    output logic     [  StateW-1:0] act_final_state,

    input logic                  short_init_valid,
    input logic     [CtxIdW-1:0] short_init_ctx,
    input fm_init_t              short_init_data,

    input logic [Contexts-1:0][2:0] ctx_g_log,
    input logic [Contexts-1:0]      inflight,

    input fm_done_t  done,
    input fm_final_t final_bus,

    input logic              sat_valid,
    input logic [  CtxW-1:0] sat_ctx,
    input logic              rls_sat_valid,
    input logic [  CtxW-1:0] rls_sat_ctx,
    input logic              tim_sat_valid,
    input logic [CtxIdW-1:0] tim_sat_ctx,

    output logic                    tb_valid,
    input  logic                    tb_ready,
    output fm_tb_req_t              tb_req,
    input  logic                    tb_done_valid,
    input  logic       [CtxIdW-1:0] tb_done_ctx,

    input  logic       [Contexts-1:0] status_room,
    output logic                      status_wr_en,
    output logic       [  CtxIdW-1:0] status_wr_ctx,
    output fm_status_t                status_wr_data,
    output logic                      saved_wr_en,
    output logic       [  CtxIdW-1:0] saved_wr_ctx,
    output fm_init_t                  saved_wr_data,
    output logic                      burst_ev_valid,
    output logic       [  CtxIdW-1:0] burst_ev_ctx,
    output fm_status_t                burst_ev_status,

    output logic [Contexts-1:0] busy,
    output logic [Contexts-1:0] in_burst
);

  localparam int unsigned RowCountW = RingRowW + 1;
  localparam int unsigned JobsW = 4;
  localparam int unsigned PosW = $clog2(BlockLen);
  localparam int unsigned PendW = 3;
  localparam int unsigned CountFieldW = 6;
  localparam int unsigned SkipW = 7;
  localparam logic [RowCountW-1:0] RingRows = RowCountW'(CFG.ring_rows);
  localparam logic [RowCountW-1:0] BlockRows = RowCountW'(BlockLen);
  localparam logic [6:0] TailKnownBase = 7'd64;

  typedef enum logic [2:0] {
    BIdle,
    BTake,
    BSettle,
    BInit,
    BRun,
    BFinal,
    BShort,
    BDrain
  } burst_state_e;

  // Traceback depth d. A soft-output window needs W - 1 steps after a block's last symbol, so
  // that the ring entry holding that symbol's final reliabilities is on the walk.
  function automatic logic [6:0] trace_depth(input logic [6:0] tb_depth,
                                             input logic [6:0] sova_win);
    return (sova_win > tb_depth + 7'd1) ? sova_win - 7'd1 : tb_depth;
  endfunction

  logic [Contexts-1:0][6:0] depth_of;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      depth_of[c] = trace_depth(active_cfg[c].tb_depth, active_cfg[c].sova_win);
    end
  end

  // Per-context state, all in flops
  burst_state_e [Contexts-1:0] state_q, state_d;
  logic [Contexts-1:0] bank_q, bank_d;
  logic [Contexts-1:0][RingRowW-1:0] row_q, row_d;
  logic [Contexts-1:0][6:0] train_left_q, train_left_d;
  logic [Contexts-1:0] started_q, started_d;
  logic [Contexts-1:0] data_seen_q, data_seen_d;
  logic [Contexts-1:0] tail_seen_q, tail_seen_d;
  logic [Contexts-1:0][PosW-1:0] data_pos_q, data_pos_d;
  logic [Contexts-1:0][PendW-1:0] pend_q, pend_d;
  logic [Contexts-1:0][RingRowW-1:0] oldest_q, oldest_d;
  logic [Contexts-1:0] fin_known_q, fin_known_d;
  logic [Contexts-1:0][RingRowW-1:0] fin_last_q, fin_last_d;
  logic [Contexts-1:0][RingRowW-1:0] fin_target_q, fin_target_d;
  logic [Contexts-1:0][CountFieldW-1:0] fin_count_q, fin_count_d;
  logic [Contexts-1:0] fin_hit_q, fin_hit_d;
  logic [Contexts-1:0][StateW-1:0] fin_state_q, fin_state_d;
  logic [Contexts-1:0][RowCountW-1:0] live_q, live_d;
  logic [Contexts-1:0][JobsW-1:0] jobs_q, jobs_d;
  logic [Contexts-1:0] done_wait_q, done_wait_d;
  logic [Contexts-1:0][StateW-1:0] last_state_q, last_state_d;
  logic [Contexts-1:0][RingRowW-1:0] last_row_q, last_row_d;
  logic [Contexts-1:0][MetW-1:0] snap_q, snap_d;
  logic [Contexts-1:0] abort_q, abort_d;
  logic [Contexts-1:0] consumed_q, consumed_d;
  logic [Contexts-1:0] odd_q, odd_d;
  logic [Contexts-1:0] sat_q, sat_d;
  logic [Contexts-1:0] last_sent_q, last_sent_d;
  logic [Contexts-1:0] all_issued_q, all_issued_d;
  logic [Contexts-1:0] accept_q;

  // Traceback job waiting for the output register
  logic [Contexts-1:0] due_q, due_d;
  logic [Contexts-1:0][StateW-1:0] due_state_q, due_state_d;
  logic [Contexts-1:0][RingRowW-1:0] due_row_q, due_row_d;
  logic [Contexts-1:0][SkipW-1:0] due_skip_q, due_skip_d;
  logic [Contexts-1:0][CountFieldW-1:0] due_count_q, due_count_d;
  logic [Contexts-1:0] due_last_q, due_last_d;

  // Shared take request
  logic take_busy_q;
  logic [CtxIdW-1:0] take_cur_q;
  logic take_start;
  logic [CtxIdW-1:0] take_pick;

  // Job output
  logic job_load;
  logic [CtxIdW-1:0] job_pick;
  logic job_accept;

  // Status output
  logic status_out;
  logic [CtxIdW-1:0] status_ctx;

  // Candidate steps per context
  logic [Contexts-1:0][CountW-1:0] remaining;
  logic [Contexts-1:0] end_here;
  logic [Contexts-1:0] tail_next;
  logic [Contexts-1:0] init_fed;
  logic [Contexts-1:0] sym_go;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      logic final_now;
      logic short_now;
      logic sym_now;
      logic fed;
      logic [4:0] tail_len;
      logic [4:0] ahead_len;
      tail_len = active_cfg[c].tail_len;
      remaining[c] = q_head_len[c] - CountW'(q_head_odd[c]);
      end_here[c] = q_end_known[c] && !consumed_q[c];
      tail_next[c] = end_here[c] && 7'(remaining[c]) <= 7'(tail_len);
      // A filter also needs the next symbol's pair, and the timing interpolator the two next
      // pairs. The tail's lookahead is never shorter, so the queue limit holds for both.
      ahead_len = tail_len;
      if (active_cfg[c].tim_on) begin
        ahead_len = (tail_len < 5'd2) ? 5'd2 : tail_len;
      end else if (active_cfg[c].ff_mode != FfBypass && tail_len == '0) begin
        ahead_len = 5'd1;
      end
      fed = end_here[c] || 8'(q_count[c]) >= 8'(ahead_len) + 8'd1;
      // A timing INIT interpolates from the pairs of symbols 0 and 1. After an abort it reads
      // nothing and runs at once.
      init_fed[c] = !active_cfg[c].tim_on || consumed_q[c] || end_here[c] ||
          q_count[c] >= CountW'(2);
      short_now = !abort_q[c] && end_here[c] && !data_seen_q[c] && !tail_seen_q[c] &&
          8'(remaining[c]) < 8'(train_left_q[c]) + 8'(tail_len) + 8'd1;
      // FINAL overwrites the terminal soft-output window that the previous burst's last blocks
      // read as they leave. The first symbol step already waits for their done pulses, because
      // it reuses their ring rows, so only a burst aborted before that step waits here.
      final_now = !done_wait_q[c] && (started_q[c] || jobs_q[c] == '0) &&
          (abort_q[c] || consumed_q[c] || (end_here[c] && remaining[c] == '0));
      sym_now = !abort_q[c] && !consumed_q[c] && !(end_here[c] && remaining[c] == '0) &&
          q_count[c] != '0 && fed && (started_q[c] || jobs_q[c] == '0) &&
          (!started_q[c] || live_q[c] < RingRows);
      cand_init[c] = state_q[c] == BInit && init_fed[c];
      cand_short[c] = state_q[c] == BRun && short_now && status_room[c];
      cand_final[c] = state_q[c] == BRun && !short_now && final_now && status_room[c];
      // A symbol step is offered only with no job due, but the pick one cycle later ignores
      // due_q. The end record of a block's start step can set it in exactly that cycle, and
      // the next block is due no sooner than 32 steps later, so the job is never overwritten.
      sym_go[c] = state_q[c] == BRun && !short_now && !final_now && sym_now;
      cand_sym[c] = sym_go[c] && !due_q[c];
      head_active[c] = (state_q[c] == BTake || state_q[c] == BSettle || state_q[c] == BInit ||
                        state_q[c] == BRun) && !consumed_q[c];
      busy[c] = state_q[c] != BIdle || inflight[c] || jobs_q[c] != '0 || done_wait_q[c] || due_q[c];
      in_burst[c] = state_q[c] != BIdle;
    end
  end

  // Action for the picked context, from fresh state
  logic act_sym;
  logic act_final;

  always_comb begin
    act_issue = pick_valid && pick_allow_issue &&
        (cand_init[pick_ctx] || sym_go[pick_ctx] || cand_final[pick_ctx]);
    act_short = pick_valid && pick_allow_short && cand_short[pick_ctx];
    act_sym = act_issue && sym_go[pick_ctx];
    act_final = act_issue && cand_final[pick_ctx];
    act_bank = bank_q[pick_ctx];
    act_final_state = last_state_q[pick_ctx];
    act_known_en = 1'b0;
    act_known_index = '0;
    act_ring_row = '0;
    if (cand_init[pick_ctx]) begin
      act_step = StepInit;
    end else if (cand_final[pick_ctx]) begin
      act_step = StepFinal;
      act_ring_row = last_row_q[pick_ctx];
    end else if (tail_next[pick_ctx]) begin
      act_step = StepTail;
      act_ring_row = row_q[pick_ctx];
      act_known_en = 1'b1;
      act_known_index = TailKnownBase + 7'(active_cfg[pick_ctx].tail_len) - 7'(remaining[pick_ctx]);
    end else if (train_left_q[pick_ctx] != '0) begin
      act_step = StepTrain;
      act_ring_row = row_q[pick_ctx];
      act_known_en = 1'b1;
      act_known_index = 7'(row_q[pick_ctx]);
    end else begin
      act_step = StepData;
      act_ring_row = row_q[pick_ctx];
    end
  end

  // Queue reads. Pairs at or beyond the burst's symbol count read as zero, and so do the pairs
  // of an INIT after an abort, because the queue may already hold the next burst.
  logic act_init;
  logic act_tim;
  logic pick_gone;

  assign act_init  = act_issue && cand_init[pick_ctx];
  assign act_tim   = active_cfg[pick_ctx].tim_on;
  assign pick_gone = consumed_q[pick_ctx];

  always_comb begin
    ahead_zero  = act_sym && end_here[pick_ctx] && remaining[pick_ctx] == CountW'(1);
    ahead2_zero = act_sym && end_here[pick_ctx] && remaining[pick_ctx] <= CountW'(2);
    if (act_init) begin
      ahead_zero  = pick_gone || (end_here[pick_ctx] && remaining[pick_ctx] == '0);
      ahead2_zero = pick_gone || (end_here[pick_ctx] && remaining[pick_ctx] <= CountW'(1));
    end
  end

  assign pop_valid = act_sym;
  assign pop_ctx = pick_ctx;
  assign pop_ahead = act_sym && (active_cfg[pick_ctx].ff_mode != FfBypass || act_tim) &&
      !ahead_zero;
  assign peek_valid = act_init && !ahead_zero &&
      (act_tim || active_cfg[pick_ctx].ff_mode != FfBypass);
  assign pair2_valid = (act_sym || act_init) && act_tim && !ahead2_zero;
  assign skip_valid = act_short || (act_final && !consumed_q[pick_ctx]);
  assign skip_ctx = pick_ctx;

  // Per-context next state
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      logic [6:0] depth;
      logic [4:0] tail_len;
      logic here;
      logic done_here;
      logic trigger;
      logic ending;
      logic [PendW-1:0] pend_now;
      logic [RingRowW-1:0] tb_reach;
      logic [RowCountW-1:0] live_base;

      depth = depth_of[c];
      tail_len = active_cfg[c].tail_len;
      pend_now = '0;
      tb_reach = '0;
      live_base = '0;
      here = pick_valid && pick_ctx == CtxIdW'(c);
      done_here = done.valid && done.ctx[CtxIdW-1:0] == CtxIdW'(c) &&
          (done.step == StepTrain || done.step == StepData || done.step == StepTail);
      trigger = (accept_q[c] && !ctx_accept[c]) || ctx_reset[c];
      ending = here && (act_short || act_final);

      state_d[c] = state_q[c];
      bank_d[c] = bank_q[c];
      row_d[c] = row_q[c];
      train_left_d[c] = train_left_q[c];
      started_d[c] = started_q[c];
      data_seen_d[c] = data_seen_q[c];
      tail_seen_d[c] = tail_seen_q[c];
      data_pos_d[c] = data_pos_q[c];
      pend_d[c] = pend_q[c];
      oldest_d[c] = oldest_q[c];
      fin_known_d[c] = fin_known_q[c];
      fin_last_d[c] = fin_last_q[c];
      fin_target_d[c] = fin_target_q[c];
      fin_count_d[c] = fin_count_q[c];
      fin_hit_d[c] = fin_hit_q[c];
      fin_state_d[c] = fin_state_q[c];
      live_d[c] = live_q[c];
      jobs_d[c] = jobs_q[c];
      done_wait_d[c] = done_wait_q[c];
      last_state_d[c] = last_state_q[c];
      last_row_d[c] = last_row_q[c];
      snap_d[c] = snap_q[c];
      abort_d[c] = abort_q[c];
      consumed_d[c] = consumed_q[c];
      odd_d[c] = odd_q[c];
      sat_d[c] = sat_q[c];
      last_sent_d[c] = last_sent_q[c];
      all_issued_d[c] = all_issued_q[c];
      due_d[c] = due_q[c];
      due_state_d[c] = due_state_q[c];
      due_row_d[c] = due_row_q[c];
      due_skip_d[c] = due_skip_q[c];
      due_count_d[c] = due_count_q[c];
      due_last_d[c] = due_last_q[c];

      if (job_load && job_pick == CtxIdW'(c)) begin
        due_d[c] = 1'b0;
      end

      // End of a step
      if (done_here) begin
        done_wait_d[c]  = 1'b0;
        last_state_d[c] = done.best_state;
        last_row_d[c]   = done.ring_row;
        if (done.step != StepTail) begin
          snap_d[c] = done.best_metric;
        end
        tb_reach = oldest_q[c] + RingRowW'(depth);
        if (pend_q[c] != '0 && done.ring_row == tb_reach) begin
          due_d[c] = 1'b1;
          due_state_d[c] = done.best_state;
          due_row_d[c] = done.ring_row;
          due_skip_d[c] = SkipW'(depth);
          due_count_d[c] = CountFieldW'(BlockLen);
          due_last_d[c] = 1'b0;
          pend_d[c] = pend_q[c] - 1'b1;
          oldest_d[c] = oldest_q[c] + RingRowW'(BlockLen);
        end
        if (fin_known_q[c] && !fin_hit_q[c] && done.ring_row == fin_target_q[c]) begin
          fin_hit_d[c]   = 1'b1;
          fin_state_d[c] = done.best_state;
        end
      end

      if ((sat_valid && sat_ctx == CtxW'(c)) || (rls_sat_valid && rls_sat_ctx == CtxW'(c)) ||
          (tim_sat_valid && tim_sat_ctx == CtxIdW'(c))) begin
        sat_d[c] = 1'b1;
      end

      // Jobs handed over and finished
      if (job_accept && tb_req.ctx[CtxIdW-1:0] == CtxIdW'(c)) begin
        jobs_d[c] = jobs_d[c] + 1'b1;
        if (tb_req.last) begin
          state_d[c] = BIdle;
        end
      end
      if (tb_done_valid && tb_done_ctx == CtxIdW'(c)) begin
        jobs_d[c] = jobs_d[c] - 1'b1;
        live_d[c] = (live_q[c] > BlockRows) ? live_q[c] - BlockRows : '0;
      end

      // Burst start and take
      if (state_q[c] == BIdle && q_stable[c] && ctx_accept[c] && !ctx_reset[c] &&
          q_count[c] != '0 && (active_valid[c] || frozen[c])) begin
        state_d[c] = frozen[c] ? BTake : BInit;
        abort_d[c] = 1'b0;
        consumed_d[c] = 1'b0;
      end
      if (state_q[c] == BTake && take_done && take_busy_q && take_cur_q == CtxIdW'(c) &&
          take_done_ctx == CtxIdW'(c)) begin
        state_d[c] = BSettle;
      end
      if (state_q[c] == BSettle) begin
        state_d[c] = BInit;
      end

      // Picked step
      if (here && act_issue && cand_init[c]) begin
        state_d[c] = BRun;
        bank_d[c] = !bank_q[c];
        row_d[c] = '0;
        train_left_d[c] = active_cfg[c].pre_len;
        started_d[c] = 1'b0;
        data_seen_d[c] = 1'b0;
        tail_seen_d[c] = 1'b0;
        data_pos_d[c] = '0;
        pend_d[c] = '0;
        fin_known_d[c] = 1'b0;
        fin_hit_d[c] = 1'b0;
        fin_count_d[c] = '0;
        done_wait_d[c] = 1'b0;
        last_state_d[c] = active_cfg[c].blind ? '0 : active_cfg[c].init_state;
        last_row_d[c] = '0;
        snap_d[c] = '0;
        odd_d[c] = 1'b0;
        sat_d[c] = 1'b0;
        last_sent_d[c] = 1'b0;
        all_issued_d[c] = 1'b0;
      end

      // A traceback block may finish in the same cycle, so count from live_d.
      if (here && act_sym) begin
        // From live_d, so that a traceback finishing in this cycle still returns its rows
        live_base = started_q[c] ? live_d[c] : '0;
        row_d[c] = row_q[c] + 1'b1;
        bank_d[c] = !bank_q[c];
        done_wait_d[c] = 1'b1;
        started_d[c] = 1'b1;
        live_d[c] = live_base;
        if (end_here[c] && q_head_len[c] == CountW'(1) && !q_head_odd[c]) begin
          consumed_d[c] = 1'b1;
        end
        if (act_step == StepTrain) begin
          train_left_d[c] = train_left_q[c] - 1'b1;
        end else begin
          live_d[c] = live_base + 1'b1;
        end
        if (act_step == StepData) begin
          data_seen_d[c] = 1'b1;
          data_pos_d[c]  = data_pos_q[c] + 1'b1;
          if (data_pos_q[c] == PosW'(BlockLen - 1)) begin
            pend_now  = pend_d[c];
            pend_d[c] = pend_now + 1'b1;
            if (pend_now == '0) begin
              oldest_d[c] = row_q[c];
            end
          end
        end
        if (act_step == StepTail && !tail_seen_q[c]) begin
          tail_seen_d[c] = 1'b1;
          if (data_seen_q[c]) begin
            fin_known_d[c]  = 1'b1;
            fin_last_d[c]   = row_q[c] - 1'b1;
            fin_count_d[c]  = CountFieldW'(data_pos_q[c]);
            fin_target_d[c] = row_q[c] - 1'b1 + ((depth < 7'(tail_len)) ? depth : 7'(tail_len));
            // A full last block leaves the pending list and goes out as the last job.
            if (data_pos_q[c] == '0) begin
              fin_count_d[c] = CountFieldW'(BlockLen);
              pend_d[c] = pend_d[c] - 1'b1;
            end
          end
        end
      end

      // Every step issued with the TLAST queued, so the clamped blocks and the last block are
      // due. An abort sets consumed_q, which hides the end, so the flag keeps it.
      if (state_q[c] == BRun && !abort_q[c] && end_here[c] &&
          (remaining[c] == '0 || (here && act_sym && remaining[c] == CountW'(1)))) begin
        all_issued_d[c] = 1'b1;
      end

      if (here && act_final) begin
        state_d[c] = BFinal;
        consumed_d[c] = 1'b1;
        if (!consumed_q[c]) begin
          odd_d[c] = q_head_odd[c];
        end
        // An abort keeps the blocks that were due. Before the last step only the last block
        // can be, once a TAIL step has passed its start step, and no pending block then.
        if (abort_q[c] && !all_issued_q[c]) begin
          pend_d[c] = '0;
          if (!fin_hit_q[c]) begin
            fin_known_d[c] = 1'b0;
            fin_count_d[c] = '0;
          end
        end else if (data_seen_q[c] && !tail_seen_q[c]) begin
          fin_known_d[c] = 1'b1;
          fin_hit_d[c] = 1'b0;
          fin_last_d[c] = last_row_q[c];
          fin_target_d[c] = last_row_q[c];
          fin_count_d[c] = CountFieldW'(data_pos_q[c]);
          if (data_pos_q[c] == '0) begin
            fin_count_d[c] = CountFieldW'(BlockLen);
            pend_d[c] = pend_d[c] - 1'b1;
          end
        end
      end

      if (here && act_short) begin
        state_d[c] = BShort;
        consumed_d[c] = 1'b1;
        odd_d[c] = q_head_odd[c];
        pend_d[c] = '0;
        fin_known_d[c] = 1'b0;
        fin_count_d[c] = '0;
      end

      // Disable or reset in mid-burst
      if (trigger && !ending && (state_q[c] == BTake || state_q[c] == BSettle ||
                                 state_q[c] == BInit || state_q[c] == BRun)) begin
        abort_d[c] = 1'b1;
        consumed_d[c] = 1'b1;
      end

      // Status written, so the remaining jobs can go
      if (status_out && status_ctx == CtxIdW'(c)) begin
        state_d[c] = BDrain;
      end

      if (state_q[c] == BDrain && !due_q[c]) begin
        if (pend_q[c] != '0) begin
          due_d[c] = 1'b1;
          due_state_d[c] = last_state_q[c];
          due_row_d[c] = last_row_q[c];
          due_skip_d[c] = SkipW'(last_row_q[c] - oldest_q[c]);
          due_count_d[c] = CountFieldW'(BlockLen);
          due_last_d[c] = 1'b0;
          pend_d[c] = pend_q[c] - 1'b1;
          oldest_d[c] = oldest_q[c] + RingRowW'(BlockLen);
        end else if (!last_sent_q[c]) begin
          due_d[c] = 1'b1;
          due_state_d[c] = fin_hit_q[c] ? fin_state_q[c] : last_state_q[c];
          due_row_d[c] = fin_hit_q[c] ? fin_target_q[c] : last_row_q[c];
          due_skip_d[c] = fin_known_q[c] ?
              SkipW'((fin_hit_q[c] ? fin_target_q[c] : last_row_q[c]) - fin_last_q[c]) : '0;
          due_count_d[c] = fin_count_q[c];
          due_last_d[c] = 1'b1;
          last_sent_d[c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        state_q[c] <= BIdle;
      end
      bank_q <= '0;
      row_q <= '0;
      train_left_q <= '0;
      started_q <= '0;
      data_seen_q <= '0;
      tail_seen_q <= '0;
      data_pos_q <= '0;
      pend_q <= '0;
      oldest_q <= '0;
      fin_known_q <= '0;
      fin_last_q <= '0;
      fin_target_q <= '0;
      fin_count_q <= '0;
      fin_hit_q <= '0;
      fin_state_q <= '0;
      live_q <= '0;
      jobs_q <= '0;
      done_wait_q <= '0;
      last_state_q <= '0;
      last_row_q <= '0;
      snap_q <= '0;
      abort_q <= '0;
      consumed_q <= '0;
      odd_q <= '0;
      sat_q <= '0;
      last_sent_q <= '0;
      all_issued_q <= '0;
      accept_q <= '0;
      due_q <= '0;
      due_state_q <= '0;
      due_row_q <= '0;
      due_skip_q <= '0;
      due_count_q <= '0;
      due_last_q <= '0;
    end else begin
      state_q <= state_d;
      bank_q <= bank_d;
      row_q <= row_d;
      train_left_q <= train_left_d;
      started_q <= started_d;
      data_seen_q <= data_seen_d;
      tail_seen_q <= tail_seen_d;
      data_pos_q <= data_pos_d;
      pend_q <= pend_d;
      oldest_q <= oldest_d;
      fin_known_q <= fin_known_d;
      fin_last_q <= fin_last_d;
      fin_target_q <= fin_target_d;
      fin_count_q <= fin_count_d;
      fin_hit_q <= fin_hit_d;
      fin_state_q <= fin_state_d;
      live_q <= live_d;
      jobs_q <= jobs_d;
      done_wait_q <= done_wait_d;
      last_state_q <= last_state_d;
      last_row_q <= last_row_d;
      snap_q <= snap_d;
      abort_q <= abort_d;
      consumed_q <= consumed_d;
      odd_q <= odd_d;
      sat_q <= sat_d;
      last_sent_q <= last_sent_d;
      all_issued_q <= all_issued_d;
      accept_q <= ctx_accept;
      due_q <= due_d;
      due_state_q <= due_state_d;
      due_row_q <= due_row_d;
      due_skip_q <= due_skip_d;
      due_count_q <= due_count_d;
      due_last_q <= due_last_d;
    end
  end

  // Take requests, one at a time
  always_comb begin
    take_start = 1'b0;
    take_pick  = '0;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (state_q[c] == BTake) begin
        take_start = !take_busy_q;
        take_pick  = CtxIdW'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_busy_q <= 1'b0;
      take_cur_q <= '0;
      take_valid <= 1'b0;
      take_ctx <= '0;
    end else begin
      take_valid <= take_start;
      if (take_start) begin
        take_busy_q <= 1'b1;
        take_cur_q <= take_pick;
        take_ctx <= take_pick;
      end else if (take_done && take_done_ctx == take_cur_q) begin
        take_busy_q <= 1'b0;
      end
    end
  end

  // Traceback job output register
  assign job_accept = tb_valid && tb_ready;

  fm_burst_job #(
      .CFG(CFG)
  ) u_job (
      .clk       (clk),
      .rst_n     (rst_n),
      .active_cfg(active_cfg),
      .ctx_g_log (ctx_g_log),
      .due       (due_q),
      .due_state (due_state_q),
      .due_row   (due_row_q),
      .due_skip  (due_skip_q),
      .due_count (due_count_q),
      .due_last  (due_last_q),
      .job_load  (job_load),
      .job_pick  (job_pick),
      .tb_valid  (tb_valid),
      .tb_ready  (tb_ready),
      .tb_req    (tb_req)
  );

  // Status records
  fm_burst_status #(
      .CFG(CFG)
  ) u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .active_cfg      (active_cfg),
      .final_bus       (final_bus),
      .snap            (snap_q),
      .odd             (odd_q),
      .aborted         (abort_q),
      .saturated       (sat_q),
      .short_init_valid(short_init_valid),
      .short_init_ctx  (short_init_ctx),
      .short_init_data (short_init_data),
      .short_slot_free (short_slot_free),
      .status_out      (status_out),
      .status_ctx      (status_ctx),
      .status_wr_en    (status_wr_en),
      .status_wr_ctx   (status_wr_ctx),
      .status_wr_data  (status_wr_data),
      .saved_wr_en     (saved_wr_en),
      .saved_wr_ctx    (saved_wr_ctx),
      .saved_wr_data   (saved_wr_data),
      .burst_ev_valid  (burst_ev_valid),
      .burst_ev_ctx    (burst_ev_ctx),
      .burst_ev_status (burst_ev_status)
  );

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  // A step can leave every destination invalid, for example a coded TRAIN step whose known
  // symbol no subset holds. Its record then carries best state 0.
  a_done_best_state :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      done.valid && !done.best_valid |-> done.best_state == '0);

  a_take_single :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) take_valid |-> take_busy_q);

  a_take_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      take_done |-> take_busy_q && take_done_ctx == take_cur_q);

  a_final_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      final_bus.valid |-> state_q[final_bus.ctx[CtxIdW-1:0]] == BFinal);

  a_pick_action :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(act_issue && act_short));

  // A symbol step issues only where the arbiter saw one offered, with no job due
  logic [Contexts-1:0] offered_sym_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_sym_q <= '0;
    end else begin
      offered_sym_q <= cand_sym;
    end
  end

  a_sym_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      act_sym |-> offered_sym_q[pick_ctx]);

  a_tb_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      tb_done_valid |-> jobs_q[tb_done_ctx] != '0);

  // Jobs of the context's previous burst that are still open. They can read the terminal
  // window, which the FINAL of the next burst overwrites.
  logic [Contexts-1:0][JobsW-1:0] old_jobs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_jobs_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (pick_valid && pick_ctx == CtxIdW'(c) && act_issue && cand_init[c]) begin
          old_jobs_q[c] <= jobs_d[c];
        end else if (tb_done_valid && tb_done_ctx == CtxIdW'(c) && old_jobs_q[c] != '0) begin
          old_jobs_q[c] <= old_jobs_q[c] - 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : g_assert
    a_terminal_window_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        act_final && pick_ctx == CtxIdW'(c) |-> old_jobs_q[c] == '0);

    // A new burst starts only once the previous one has handed over its last job.
    a_init_after_jobs_out :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        act_issue && pick_ctx == CtxIdW'(c) && cand_init[c] |-> !due_q[c] &&
        !(tb_valid && tb_req.ctx[CtxIdW-1:0] == CtxIdW'(c)));

    a_depth_range :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        (act_issue && pick_ctx == CtxIdW'(c)) || done_wait_q[c] |-> depth_of[c] <= 7'd64);

    a_done_expected :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        done.valid && done.ctx[CtxIdW-1:0] == CtxIdW'(c) && done.step != StepInit &&
        done.step != StepFinal |-> done_wait_q[c]);

    a_due_not_lost :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        done.valid && done.ctx[CtxIdW-1:0] == CtxIdW'(c) && pend_q[c] != '0 &&
        done.ring_row == RingRowW'(oldest_q[c] + RingRowW'(depth_of[c])) && done.step != StepInit &&
        done.step != StepFinal |-> !due_q[c] || (job_load && job_pick == CtxIdW'(c)));

    // Once every step of the burst has issued, no symbol step of it is left.
    a_no_step_after_last :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        act_sym && pick_ctx == CtxIdW'(c) |-> !all_issued_q[c]);

    // A start-step hit belongs to a recorded last block.
    a_last_block_hit :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
        fin_hit_q[c] |-> fin_known_q[c]);

    a_ring_credit :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) live_q[c] <= RingRows);

    a_jobs_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on) jobs_q[c] != '1);
  end
`endif

endmodule
