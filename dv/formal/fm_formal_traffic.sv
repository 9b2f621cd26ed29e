// Legal issue and select traffic for the per-survivor units, from free choices
//
// We play the scheduler and the ACS for a few contexts whose configurations are taken during
// reset. Every choice input is masked into a legal step under the pipeline contract, so a
// solver or a random generator needs no assumption beyond the configuration check. The
// select schedule names the owner of every select cycle, and with FreeStart the first step of
// a context reads whatever the memories hold. With TrainAfterInit a context takes TRAIN steps
// only between its INIT step and its first DATA or TAIL step, as burst control issues them.
module fm_formal_traffic
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_SMALL,
    parameter int unsigned Contexts = 2,
    parameter int unsigned NMax = 4,
    parameter bit Uncoded = 1'b0,
    parameter bit FullState = 1'b0,
    parameter bit FreeStart = 1'b0,
    parameter bit Rls = 1'b0,
    parameter bit Filter = 1'b0,
    parameter bit CodedTrain = 1'b1,
    parameter bit TrainAfterInit = 1'b0,
    parameter bit FreeBank = 1'b0,
    localparam int unsigned CtxIdW = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input logic clk,
    input logic rst_n,

    // Configurations, taken while reset is low
    input  fm_ctx_cfg_t                              cfg_in      [Contexts],
    input  logic        [  Contexts-1:0]             enable_in,
    input  logic        [CodeRowLen-1:0][LabelW-1:0] table_in,
    output logic                                     config_legal,

    // Choices of every cycle
    input logic                        start_choice,
    input logic         [  CtxIdW-1:0] ctx_choice,
    input logic         [         2:0] step_choice,
    input logic         [  LabelW-1:0] known_choice,
    input logic         [RingRowW-1:0] ring_row_choice,
    input logic         [  StateW-1:0] final_choice,
    input fm_sample_t                  sample_choice,
    input fm_init_t                    init_choice,
    input fm_sel_lane_t [ GMaxAll-1:0] lane_choice,

    output fm_ctx_cfg_t                cfg       [Contexts],
    output logic        [Contexts-1:0] enabled,
    output logic        [    RowW-1:0] range_base[Contexts],
    output logic        [    RowW-1:0] range_size[Contexts],
    output logic        [         3:0] span_steps[Contexts],

    output fm_issue_t issue,

    // Owner of the select cycle, and the select bus as the ACS would drive it
    output logic                    owner_valid,
    output logic     [  CtxIdW-1:0] owner_ctx,
    output fm_step_e                owner_step,
    output logic                    owner_bank,
    output logic     [RingRowW-1:0] owner_ring_row,
    output logic     [         1:0] owner_tag,
    output fm_sel_t                 sel
);

  localparam int unsigned LanesLog = $clog2(int'(CFG.lanes));
  localparam int unsigned GMaxLog = $clog2(int'(CFG.g_max));
  localparam int unsigned GMax = int'(CFG.g_max);
  localparam int unsigned PoolRows = int'(CFG.slots) / GMax;
  localparam int unsigned MLogMax = $clog2(int'(CFG.m_max));
  localparam int unsigned TapCount = int'(CFG.taps);
  localparam int unsigned WaitW = 7;
  localparam int unsigned SinceW = 6;
  localparam int unsigned CycW = 9;
  localparam int unsigned RlsPoolRows = int'(CFG.rls_slots) / RlsLanes;
  localparam int unsigned FfBlocks = int'(CFG.ff_slots) / FfBlock;

  // Configuration check, the subset of the build check that the units rely on
  function automatic logic record_legal(input fm_ctx_cfg_t record);
    logic legal;
    legal = record.m_log != '0 && 32'(record.m_log) <= MLogMax;
    legal &= record.n != '0 && 32'(record.n) <= NMax;
    legal &= record.k != '0 && 4'(record.k) <= record.n && record.k <= 3'd4;
    legal &= record.z <= record.m_log && record.z >= record.k && record.nu <= record.n;
    legal &= record.nu != '0 || record.z == record.k;
    legal &= 32'(record.nu) + 32'(record.k) <= 4;
    legal &= !Uncoded || record.nu == '0;
    legal &= !FullState || record.n == 4'(record.k);
    legal &= 32'(record.l) < TapCount;
    legal &= record.est == EstFixed || record.est == EstLms || (Rls && CFG.rls &&
        record.est == EstRls && record.l <= 3'd3 && record.n <= 4'd6 &&
        record.forget >= ForgetMin && record.forget <= ForgetMax);
    legal &= record.ff_mode == FfBypass || (Filter && record.ff_len >= 5'd2 &&
        record.ff_len <= CFG.ff_taps && (record.ff_mode == FfShared ||
        (record.ff_mode == FfSurvivor && record.n <= 4'd4 && 32'(record.ff_base) < FfBlocks)));
    legal &= record.init_state < (StateW'(1) << record.n);
    return legal;
  endfunction

  function automatic fm_geom_t geometry(input fm_ctx_cfg_t record);
    return fm_geometry(record, LanesLog, GMaxLog);
  endfunction

  // Rows a context owns in the slot pool
  function automatic logic [RowW-1:0] rows_of(input fm_ctx_cfg_t record);
    fm_geom_t geom;
    geom = geometry(record);
    return RowW'(1) << (record.n - 4'(geom.g_log));
  endfunction

  // Steps within which every state descends from any state, D = ceil(n / k)
  function automatic logic [3:0] span_of(input logic [3:0] n, input logic [2:0] k);
    logic [3:0] span;
    span = 4'd8;
    for (int d = 8; d >= 1; d--) begin
      if (7'(d) * 7'(k) >= 7'(n)) span = 4'(d);
    end
    return span;
  endfunction

  // Configurations, taken while reset is low. Both contexts share one code row, so C·U is at
  // most 16.
  logic [CodeRowLen-1:0][LabelW-1:0] table_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= cfg_in;
      enabled <= enable_in;
      table_q <= table_in;
    end
  end

  always_comb begin
    config_legal = 1'b1;
    for (int c = 0; c < Contexts; c++) begin
      if (enable_in[c]) begin
        config_legal &= record_legal(cfg_in[c]);
        config_legal &= 32'(cfg_in[c].slot_base) + 32'(rows_of(cfg_in[c])) <= PoolRows;
        if (cfg_in[c].est == EstRls) begin
          config_legal &= 32'(cfg_in[c].rls_base) + 32'(rows_of(cfg_in[c])) <= RlsPoolRows;
        end
        for (int d = 0; d < Contexts; d++) begin
          if (d != c && enable_in[d]) begin
            config_legal &= 32'(cfg_in[c].slot_base) + 32'(rows_of(
                cfg_in[c]
            )) <= 32'(cfg_in[d].slot_base) || 32'(cfg_in[d].slot_base) + 32'(rows_of(
                cfg_in[d]
            )) <= 32'(cfg_in[c].slot_base);
            // RLS ranges and per-survivor filter blocks are disjoint as well
            if (cfg_in[c].est == EstRls && cfg_in[d].est == EstRls) begin
              config_legal &=
                  32'(cfg_in[c].rls_base) + 32'(rows_of(cfg_in[c])) <= 32'(cfg_in[d].rls_base) ||
                  32'(cfg_in[d].rls_base) + 32'(rows_of(cfg_in[d])) <= 32'(cfg_in[c].rls_base);
            end
            if (cfg_in[c].ff_mode == FfSurvivor && cfg_in[d].ff_mode == FfSurvivor) begin
              config_legal &= cfg_in[c].ff_base != cfg_in[d].ff_base;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      range_base[c] = cfg[c].slot_base;
      range_size[c] = rows_of(cfg[c]);
      span_steps[c] = span_of(cfg[c].n, cfg[c].k);
    end
  end

  // Per-context step state
  logic        [Contexts-1:0]            started_q;
  logic        [Contexts-1:0]            training_q;
  logic        [Contexts-1:0]            bank_q;
  logic        [Contexts-1:0][      1:0] tag_q;
  logic        [Contexts-1:0][WaitW-1:0] wait_q;

  // Running step
  logic                                  run_valid_q;
  logic        [  CtxIdW-1:0]            run_ctx_q;
  fm_step_e                              run_step_q;
  logic        [    CycW-1:0]            run_cycle_q;
  logic        [    CycW-1:0]            run_last_q;
  logic                                  run_bank_q;
  logic        [RingRowW-1:0]            run_ring_row_q;
  logic        [  LabelW-1:0]            run_known_q;
  logic        [  StateW-1:0]            run_final_q;
  logic        [         1:0]            run_tag_q;
  fm_sample_t                            run_sample_q;
  fm_ctx_cfg_t                           run_cfg;
  fm_geom_t                              run_geom;

  assign run_cfg  = cfg[run_ctx_q];
  assign run_geom = geometry(run_cfg);

  logic at_last;
  logic group_end;
  logic [CycW-1:0] grp_mask;
  logic [CycW-1:0] rep_mask;

  assign at_last = run_valid_q && run_cycle_q == run_last_q;
  assign grp_mask = (CycW'(1) << run_geom.grp_log) - 1'b1;
  assign rep_mask = (CycW'(1) << run_geom.r_log) - 1'b1;
  assign group_end = run_valid_q && run_step_q != StepFinal && (run_cycle_q & grp_mask) == grp_mask;

  // Select spacing: cycles since the last group end and its select length
  logic [SinceW-1:0] since_q;
  logic [       4:0] out_q;
  logic [SinceW-1:0] since_now;
  logic [       4:0] out_now;

  assign since_now = group_end ? '0 : since_q;
  assign out_now   = group_end ? run_geom.out_log : out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '1;
      out_q   <= '0;
    end else begin
      since_q <= (since_now != '1) ? since_now + 1'b1 : since_now;
      out_q   <= out_now;
    end
  end

  // Next step, masked to what the contract allows
  logic        [CtxIdW-1:0] next_ctx;
  fm_ctx_cfg_t              next_cfg;
  fm_geom_t                 next_geom;
  fm_step_e                 next_step;
  logic                     next_ok;
  logic                     start;

  assign next_ctx  = (32'(ctx_choice) < Contexts) ? ctx_choice : '0;
  assign next_cfg  = cfg[next_ctx];
  assign next_geom = geometry(next_cfg);

  always_comb begin
    if (!started_q[next_ctx]) begin
      next_step = StepInit;
    end else begin
      case (step_choice)
        3'd0: begin
          next_step = (CodedTrain || next_cfg.nu == '0) ? StepTrain : StepData;
          if (TrainAfterInit && !training_q[next_ctx]) next_step = StepData;
        end
        3'd1: next_step = StepTail;
        3'd6: next_step = FreeStart ? StepInit : StepData;
        3'd7: next_step = StepFinal;
        default: next_step = StepData;
      endcase
    end
    next_ok = enabled[next_ctx] && wait_q[next_ctx] <= WaitW'(1) &&
        (!run_valid_q || (at_last && run_ctx_q != next_ctx));
    // The first group of the step must end after the last select cycle already claimed
    if (next_step != StepFinal) begin
      next_ok &= 32'(since_now) + (32'(1) << next_geom.grp_log) >= (32'(1) << out_now);
    end
  end

  assign start = start_choice && next_ok;

  // An INIT step reads no bank, so with FreeBank it may write either one. So may the first
  // step after reset, which with FreeStart stands for a step of a burst already under way.
  logic [Contexts-1:0] fresh_q;
  logic                next_bank;

  assign next_bank = (FreeBank && (next_step == StepInit || fresh_q[next_ctx])) ?
      known_choice[0] : bank_q[next_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= FreeStart ? '1 : '0;
      fresh_q <= '1;
      training_q <= FreeStart ? '1 : '0;
      bank_q <= '0;
      tag_q <= '0;
      wait_q <= '0;
      run_valid_q <= 1'b0;
      run_ctx_q <= '0;
      run_step_q <= StepInit;
      run_cycle_q <= '0;
      run_last_q <= '0;
      run_bank_q <= 1'b0;
      run_ring_row_q <= '0;
      run_known_q <= '0;
      run_final_q <= '0;
      run_tag_q <= '0;
      run_sample_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (wait_q[c] != '0) wait_q[c] <= wait_q[c] - 1'b1;
      end

      // The next step of this context may issue StWrite + select cycles after this one, later
      // for the RLS and per-survivor filter writes as fm_sched spaces them
      if (at_last) begin
        wait_q[run_ctx_q] <= WaitW'(StWrite) +
            ((run_step_q == StepFinal) ? WaitW'(1) : WaitW'(1) << run_geom.out_log) - 1'b1 +
            WaitW'(run_cfg.ff_mode == FfSurvivor) +
            ((run_cfg.est == EstRls) ? WaitW'(StWriteRls - StWrite) : '0);
      end

      if (start) begin
        run_valid_q <= 1'b1;
        run_ctx_q <= next_ctx;
        run_step_q <= next_step;
        run_cycle_q <= '0;
        run_last_q <= (next_step == StepFinal) ? '0 : (CycW'(1) << next_geom.cyc_log) - 1'b1;
        run_bank_q <= next_bank;
        run_ring_row_q <= ring_row_choice;
        run_final_q <= final_choice & ((StateW'(1) << next_cfg.n) - 1'b1);
        run_sample_q <= (next_step == StepInit || next_step == StepFinal) ? '0 : sample_choice;
        run_tag_q <= tag_q[next_ctx] + 2'(next_step != StepFinal);
        if (next_step == StepTrain) begin
          run_known_q <= known_choice & ((LabelW'(1) << next_cfg.m_log) - 1'b1);
        end else if (next_step == StepTail) begin
          run_known_q <= known_choice & ((LabelW'(1) << next_cfg.k) - 1'b1);
        end else begin
          run_known_q <= '0;
        end
        if (next_step != StepFinal) begin
          bank_q[next_ctx] <= !next_bank;
          tag_q[next_ctx]  <= tag_q[next_ctx] + 1'b1;
        end
        started_q[next_ctx]  <= next_step != StepFinal;
        fresh_q[next_ctx]    <= 1'b0;
        training_q[next_ctx] <= next_step == StepInit || next_step == StepTrain;
      end else if (at_last) begin
        run_valid_q <= 1'b0;
      end else if (run_valid_q) begin
        run_cycle_q <= run_cycle_q + 1'b1;
      end
    end
  end

  // Issue bus of the current cycle
  always_comb begin
    issue = '0;
    issue.valid = run_valid_q;
    issue.ctx = CtxW'(run_ctx_q);
    issue.step = run_step_q;
    issue.step_first = run_cycle_q == '0;
    issue.step_last = run_cycle_q == run_last_q;
    issue.grp_first = run_step_q == StepFinal || (run_cycle_q & grp_mask) == '0;
    issue.grp_last = run_step_q == StepFinal || (run_cycle_q & grp_mask) == grp_mask;
    issue.cycle = CycleW'(run_cycle_q);
    issue.bank = run_bank_q;
    issue.ring_row = run_ring_row_q;
    issue.cfg = run_cfg;
    issue.geom = run_geom;
    issue.sample = run_sample_q;
    issue.known = run_known_q;
    issue.x_base = (run_step_q == StepFinal) ? '0 :
        LabelW'((run_cycle_q & rep_mask) << run_geom.xc_log);
    issue.init = (run_step_q == StepInit) ? init_choice : '0;
    for (int c = 0; c < GMaxAll; c++) begin
      for (int e = 0; e < CodeRowLen; e++) begin
        issue.code_row[c][e] = table_q[e] & ((LabelW'(1) << run_cfg.z) - 1'b1);
      end
    end
    for (int pos = 0; pos < GMax; pos++) begin
      logic              used;
      logic [StateW-1:0] state;
      logic [  ColW-1:0] column;
      if (run_step_q == StepFinal) begin
        used  = pos == 0;
        state = run_final_q;
      end else begin
        used  = (run_geom.r_log != '0) ? pos == 0 : pos < (1 << run_geom.g_log);
        state = fm_source(run_cfg, run_geom, CycleW'(run_cycle_q), 4'(pos));
      end
      column = fm_column(state, run_cfg.n, run_cfg.k, run_geom.g_log);
      if (run_valid_q && used) begin
        issue.src[column].valid = 1'b1;
        issue.src[column].state = state;
        issue.src[column].row   = fm_row(state, run_cfg.slot_base, run_geom.g_log);
      end
    end
  end

  // Select schedule: a group leaves StSel cycles after its last issue cycle
  typedef struct packed {
    logic                valid;
    logic [CtxIdW-1:0]   ctx;
    fm_step_e            step;
    logic                step_last;
    logic                bank;
    logic [RingRowW-1:0] ring_row;
    logic [1:0]          tag;
    logic [4:0]          out_log;
  } group_t;

  group_t group_q[StSel];
  group_t group_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < StSel; s++) begin
        group_q[s] <= '0;
      end
    end else begin
      group_q[0] <= '{
          valid: group_end,
          ctx: run_ctx_q,
          step: run_step_q,
          step_last: at_last,
          bank: !run_bank_q,
          ring_row: run_ring_row_q,
          tag: run_tag_q,
          out_log: run_geom.out_log
      };
      for (int s = 1; s < StSel; s++) begin
        group_q[s] <= group_q[s-1];
      end
    end
  end

  assign group_out = group_q[StSel-1];

  group_t select_q;
  logic [5:0] owed_q;
  logic [5:0] block_q;
  logic [5:0] block_now;
  group_t select_now;

  assign select_now = group_out.valid ? group_out : select_q;
  assign block_now  = group_out.valid ? '0 : block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
      owed_q   <= '0;
      block_q  <= '0;
    end else if (group_out.valid) begin
      select_q <= group_out;
      owed_q   <= (6'd1 << group_out.out_log) - 1'b1;
      block_q  <= 6'd1;
    end else if (owed_q != '0) begin
      owed_q  <= owed_q - 1'b1;
      block_q <= block_q + 1'b1;
    end else begin
      select_q.valid <= 1'b0;
    end
  end

  assign owner_valid = group_out.valid || (select_q.valid && owed_q != '0);
  assign owner_ctx = select_now.ctx;
  assign owner_step = select_now.step;
  assign owner_bank = select_now.bank;
  assign owner_ring_row = select_now.ring_row;
  assign owner_tag = select_now.tag;

  // Select bus of the owner: destinations anywhere in its state space, winners at captured
  // positions. Only the step's last select cycle carries step_last.
  always_comb begin
    fm_ctx_cfg_t record;
    fm_geom_t    geom;
    logic        last_block;
    record = cfg[select_now.ctx];
    geom = geometry(record);
    last_block = block_now == (6'd1 << select_now.out_log) - 1'b1;
    sel = '0;
    sel.valid = owner_valid;
    sel.ctx = CtxW'(select_now.ctx);
    sel.step = select_now.step;
    sel.step_last = owner_valid && select_now.step_last && last_block;
    sel.bank = select_now.bank;
    sel.ring_row = select_now.ring_row;
    sel.cfg = record;
    sel.init = (select_now.step == StepInit) ? init_choice : '0;
    for (int i = 0; i < GMax; i++) begin
      logic [StateW-1:0] state;
      state = lane_choice[i].state & ((StateW'(1) << record.n) - 1'b1);
      sel.lane[i] = lane_choice[i];
      sel.lane[i].valid = owner_valid && i < (1 << geom.g_log);
      sel.lane[i].state = state;
      sel.lane[i].row = fm_row(state, record.slot_base, geom.g_log);
      // Digits and labels stay inside the configuration, as the ACS gives them
      sel.lane[i].y = lane_choice[i].y & ((LabelW'(1) << record.k) - 1'b1);
      sel.lane[i].label = lane_choice[i].label & ((LabelW'(1) << record.m_log) - 1'b1);
      if (geom.g_log >= record.k && geom.r_log == '0) begin
        sel.lane[i].win_pos = lane_choice[i].win_pos & ((LabelW'(1) << geom.g_log) - 1'b1);
      end else begin
        sel.lane[i].win_pos = lane_choice[i].win_pos & ((LabelW'(1) << record.k) - 1'b1);
      end
    end
  end

endmodule
