// Ownership check of one memory's write ports against the select schedule
//
// A write Lag cycles after a select cycle belongs to the context that owns that cycle. Its row
// must lie in that context's range of the memory's pool and its tag (the bank, or the ring row
// of the step) must be the owner's. Each pool passes its own ranges, so a new pool needs only
// its range arrays and one more instance on its memory.
module fm_formal_owner #(
    parameter int unsigned Contexts = 2,
    parameter int unsigned Columns = 1,
    parameter int unsigned Lag = 0,
    parameter int unsigned RowBits = 4,
    parameter int unsigned TagW = 1,
    parameter int unsigned BaseW = 9,
    localparam int unsigned CtxIdW = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic              owner_valid,
    input logic [CtxIdW-1:0] owner_ctx,
    input logic [  TagW-1:0] owner_tag,
    input logic              owner_writes,
    input logic [ BaseW-1:0] range_base  [Contexts],
    input logic [ BaseW-1:0] range_size  [Contexts],

    input logic [Columns-1:0]              wr_en,
    input logic [Columns-1:0][RowBits-1:0] wr_row,
    input logic [Columns-1:0][   TagW-1:0] wr_tag
);

  typedef struct packed {
    logic              valid;
    logic [CtxIdW-1:0] ctx;
    logic [TagW-1:0]   tag;
  } owner_t;

  owner_t owner_now;
  owner_t owner_late;

  assign owner_now = '{valid: owner_valid && owner_writes, ctx: owner_ctx, tag: owner_tag};

  // Owner of the select cycle Lag cycles back
  if (Lag == 0) begin : g_now
    assign owner_late = owner_now;
  end else begin : g_late
    owner_t line_q[Lag];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int s = 0; s < Lag; s++) begin
          line_q[s] <= '0;
        end
      end else begin
        line_q[0] <= owner_now;
        for (int s = 1; s < Lag; s++) begin
          line_q[s] <= line_q[s-1];
        end
      end
    end

    assign owner_late = line_q[Lag-1];
  end

  logic [Columns-1:0] owned;

  always_comb begin
    logic [BaseW:0] base;
    logic [BaseW:0] limit;
    base  = {1'b0, range_base[owner_late.ctx]};
    limit = base + {1'b0, range_size[owner_late.ctx]};
    for (int c = 0; c < Columns; c++) begin
      owned[c] = owner_late.valid && owner_late.tag == wr_tag[c] &&
          (BaseW + 1)'(wr_row[c]) >= base && (BaseW + 1)'(wr_row[c]) < limit;
    end
  end

  for (genvar c = 0; c < Columns; c++) begin : g_column
`ifdef FORMAL
    a_write_owner :
    assert property (@(posedge clk) !rst_n || !wr_en[c] || owned[c]);
`else
    a_write_owner :
    assert property (@(posedge clk) disable iff (!rst_n) wr_en[c] |-> owned[c]);
`endif
  end

endmodule
