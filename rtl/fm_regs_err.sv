// Error status and interrupt of the register block
//
// Every context has its own ERR bits, and GLB_ERR collects the same events over all contexts.
// Bits are set by events and cleared by software writes of ones. A software clear is applied
// first so that an event of the same cycle wins. The interrupt is the registered OR of the
// GLB_ERR bits that IRQ_EN lets through.
module fm_regs_err
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE,
    localparam int unsigned CW = $clog2(CFG.contexts),
    localparam int unsigned SatCountW = ColW + 1,
    localparam int unsigned ErrW = 7,
    localparam int unsigned GlbW = 6
) (
    input logic clk,
    input logic rst_n,

    // Software writes
    input logic          err_write,
    input logic          glb_err_write,
    input logic          irq_en_write,
    input logic [CW-1:0] acc_ctx,
    input logic [  31:0] acc_wdata,
    input logic [  31:0] byte_mask,

    // Events
    input logic                       burst_ev_valid,
    input logic       [       CW-1:0] burst_ev_ctx,
    // Only the four error flags of the status record are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input fm_status_t                 burst_ev_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       sat_valid,
    input logic       [       CW-1:0] sat_ctx,
    input logic       [SatCountW-1:0] sat_count,
    input logic                       rls_sat_valid,
    input logic       [       CW-1:0] rls_sat_ctx,
    input logic       [SatCountW-1:0] rls_sat_count,
    input logic                       tim_sat_valid,
    input logic       [       CW-1:0] tim_sat_ctx,
    input logic       [SatCountW-1:0] tim_sat_count,
    input logic                       drop_ev_valid,
    input logic       [       CW-1:0] drop_ev_ctx,
    input logic                       drop_ev_disabled,
    input logic                       check_refused,
    input logic       [       CW-1:0] check_ctx,
    input logic                       refused_pulse,

    output logic [CFG.contexts-1:0][ErrW-1:0] err,
    output logic [        GlbW-1:0]           glb_err,
    output logic [        GlbW-1:0]           irq_en,
    output logic                              irq
);

  localparam int unsigned Contexts = int'(CFG.contexts);

  // ERR bits
  localparam int unsigned ErrRefused = 0;
  localparam int unsigned ErrFrozenWrite = 1;
  localparam int unsigned ErrShort = 2;
  localparam int unsigned ErrOdd = 3;
  localparam int unsigned ErrAborted = 4;
  localparam int unsigned ErrSaturation = 5;
  localparam int unsigned ErrDropped = 6;

  // GLB_ERR bits
  localparam int unsigned GlbRefused = 0;
  localparam int unsigned GlbDropped = 1;
  localparam int unsigned GlbBurst = 2;
  localparam int unsigned GlbAborted = 3;
  localparam int unsigned GlbSaturation = 4;
  localparam int unsigned GlbFrozenWrite = 5;

  logic [Contexts-1:0][ErrW-1:0] err_q;
  logic [Contexts-1:0][ErrW-1:0] err_next;
  logic [GlbW-1:0] glb_err_q;
  logic [GlbW-1:0] irq_en_q;
  logic irq_q;

  // Context error bits
  always_comb begin
    err_next = err_q;
    if (err_write) begin
      err_next[acc_ctx] = err_q[acc_ctx] & ~ErrW'(acc_wdata & byte_mask);
    end
    if (burst_ev_valid) begin
      err_next[burst_ev_ctx][ErrShort] = err_next[burst_ev_ctx][ErrShort]
          || burst_ev_status.short_burst;
      err_next[burst_ev_ctx][ErrOdd] = err_next[burst_ev_ctx][ErrOdd] || burst_ev_status.odd;
      err_next[burst_ev_ctx][ErrAborted] = err_next[burst_ev_ctx][ErrAborted]
          || burst_ev_status.aborted;
      err_next[burst_ev_ctx][ErrSaturation] = err_next[burst_ev_ctx][ErrSaturation]
          || burst_ev_status.saturated;
    end
    if (sat_valid && sat_count != '0) begin
      err_next[sat_ctx][ErrSaturation] = 1'b1;
    end
    if (rls_sat_valid && rls_sat_count != '0) begin
      err_next[rls_sat_ctx][ErrSaturation] = 1'b1;
    end
    if (tim_sat_valid && tim_sat_count != '0) begin
      err_next[tim_sat_ctx][ErrSaturation] = 1'b1;
    end
    if (drop_ev_valid) begin
      err_next[drop_ev_ctx][ErrDropped] = 1'b1;
    end
    if (check_refused) begin
      err_next[check_ctx][ErrRefused] = 1'b1;
    end
    if (refused_pulse) begin
      err_next[acc_ctx][ErrFrozenWrite] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q <= err_next;
    end
  end

  // Global error and interrupt
  logic [GlbW-1:0] glb_set;
  logic [GlbW-1:0] glb_clear;

  always_comb begin
    glb_set = '0;
    glb_set[GlbRefused] = check_refused;
    glb_set[GlbDropped] = drop_ev_valid && drop_ev_disabled;
    glb_set[GlbBurst] = burst_ev_valid && (burst_ev_status.short_burst || burst_ev_status.odd);
    glb_set[GlbAborted] = burst_ev_valid && burst_ev_status.aborted;
    glb_set[GlbSaturation] = (burst_ev_valid && burst_ev_status.saturated)
        || (sat_valid && sat_count != '0) || (rls_sat_valid && rls_sat_count != '0)
        || (tim_sat_valid && tim_sat_count != '0);
    glb_set[GlbFrozenWrite] = refused_pulse;
    glb_clear = glb_err_write ? GlbW'(acc_wdata & byte_mask) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glb_err_q <= '0;
      irq_en_q <= '0;
      irq_q <= 1'b0;
    end else begin
      glb_err_q <= (glb_err_q & ~glb_clear) | glb_set;
      if (irq_en_write) begin
        irq_en_q <= (irq_en_q & ~GlbW'(byte_mask)) | GlbW'(acc_wdata & byte_mask);
      end
      irq_q <= |(glb_err_q & irq_en_q);
    end
  end

  assign err = err_q;
  assign glb_err = glb_err_q;
  assign irq_en = irq_en_q;
  assign irq = irq_q;

  // Assertions
`ifndef SYNTHESIS
  // Checks start one cycle after reset, so disable iff never samples rst_n itself.
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_irq_low_in_reset :
  assert property (@(posedge clk) !checks_on |-> !irq);
`endif

endmodule
