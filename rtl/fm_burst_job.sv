// Traceback job output of burst control.
// Every context holds at most one due job, and we load one of them into the output register
// whenever it is empty or being taken. The pick is round robin, starting above the context
// loaded last, and the request carries that context's trellis settings with the job's own
// start, skip and count.
module fm_burst_job
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned Contexts = int'(CFG.contexts),
    localparam int unsigned CtxIdW = $clog2(Contexts),
    localparam int unsigned SkipW = 7,
    localparam int unsigned CountFieldW = 6
) (
    input logic clk,
    input logic rst_n,

    input fm_ctx_cfg_t                     active_cfg[Contexts],
    input logic        [Contexts-1:0][2:0] ctx_g_log,

    input logic [Contexts-1:0]                  due,
    input logic [Contexts-1:0][     StateW-1:0] due_state,
    input logic [Contexts-1:0][   RingRowW-1:0] due_row,
    input logic [Contexts-1:0][      SkipW-1:0] due_skip,
    input logic [Contexts-1:0][CountFieldW-1:0] due_count,
    input logic [Contexts-1:0]                  due_last,

    output logic              job_load,
    output logic [CtxIdW-1:0] job_pick,

    output logic       tb_valid,
    input  logic       tb_ready,
    output fm_tb_req_t tb_req
);

  logic job_found;
  logic [CtxIdW-1:0] job_rr_q;

  assign job_load = job_found && (!tb_valid || tb_ready);

  always_comb begin
    logic found_high;
    logic [CtxIdW-1:0] high_pick;
    logic [CtxIdW-1:0] low_pick;
    found_high = 1'b0;
    high_pick  = '0;
    low_pick   = '0;
    job_found  = |due;
    for (int c = Contexts - 1; c >= 0; c--) begin
      if (due[c]) begin
        low_pick = CtxIdW'(c);
        if (CtxIdW'(c) > job_rr_q) begin
          found_high = 1'b1;
          high_pick  = CtxIdW'(c);
        end
      end
    end
    job_pick = found_high ? high_pick : low_pick;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_valid <= 1'b0;
      job_rr_q <= '0;
    end else if (job_load) begin
      tb_valid <= 1'b1;
      job_rr_q <= job_pick;
    end else if (tb_ready) begin
      tb_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      tb_req.ctx <= CtxW'(job_pick);
      tb_req.n <= active_cfg[job_pick].n;
      tb_req.k <= active_cfg[job_pick].k;
      tb_req.g_log <= ctx_g_log[job_pick];
      tb_req.m_log <= active_cfg[job_pick].m_log;
      tb_req.slot_base <= active_cfg[job_pick].slot_base;
      tb_req.start_row <= due_row[job_pick];
      tb_req.start_state <= due_state[job_pick];
      tb_req.skip <= due_skip[job_pick];
      tb_req.count <= due_count[job_pick];
      tb_req.last <= due_last[job_pick];
      tb_req.sova_win <= active_cfg[job_pick].sova_win;
    end
  end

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

  a_tb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      tb_valid && !tb_ready |=> tb_valid && $stable(
      tb_req
  ));
`endif

endmodule
