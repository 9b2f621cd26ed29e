// Per-survivor SOVA window with copy-on-select.
// Every survivor slot holds the labels and reliabilities of the last 64 symbols on its path in
// its column memory. The memory is read at stage 5 with only the address carried from the issue
// cycle, so a FINAL's terminal window leaves straight from the read at StFinal, and source
// windows wait for the select stage in the line and butterfly buffers of fm_sova_buf. A
// destination takes its winner's window and its competitors' label windows at StSova, runs the
// register-exchange update and writes the new window to the other bank. The symbol that leaves
// the window goes to the ring at StRel.
module fm_sova
  import fm_pkg::*;
#(
    parameter fm_cfg_t CFG = FM_CFG_LARGE
) (
    input  logic           clk,
    input  logic           rst_n,
    input  fm_issue_t      issue,
    input  fm_sel_t        sel,
    input  fm_sova_sel_t   sova,
    output fm_rel_t        rel,
    output fm_sova_final_t sova_final
);

  localparam int unsigned Cols = int'(CFG.g_max);
  localparam int unsigned Bits = $clog2(int'(CFG.m_max));
  localparam int unsigned Ages = SovaAges;
  localparam int unsigned RowsPerBank = int'(CFG.slots) / Cols;
  localparam int unsigned RowBits = $clog2(RowsPerBank);
  localparam int unsigned Depth = 2 * RowsPerBank;
  localparam int unsigned AddrW = RowBits + 1;
  localparam int unsigned ReadStage = StFinal - 1;
  localparam logic [RelW-1:0] RelMax = '1;

  typedef logic [Ages-1:0][Bits-1:0] labels_t;
  typedef logic [Ages-1:0][Bits-1:0][RelW-1:0] rels_t;

  typedef struct packed {
    labels_t label;
    rels_t   rel;
  } window_t;

  typedef logic [AddrW-1:0] addr_t;

  // Symbols before the burst: label 0 and no competitor yet
  localparam window_t InitWindow = '{label: '0, rel: '1};

  // Issue side, carried to the read stage

  logic    [     Cols-1:0]           issue_en;
  addr_t   [     Cols-1:0]           issue_addr;
  logic    [ReadStage-1:0][Cols-1:0] en_q;
  addr_t   [ReadStage-1:0][Cols-1:0] addr_q;
  logic    [     Cols-1:0]           rd_en;
  addr_t   [     Cols-1:0]           rd_addr;
  window_t [     Cols-1:0]           rd_data;
  logic    [     Cols-1:0]           valid_out;
  logic                              issue_final;
  logic    [  StFinal-1:0]           final_q;
  logic    [  StFinal-1:0][CtxW-1:0] final_ctx_q;

  assign issue_final = issue.valid && issue.step == StepFinal;

  // Contexts without a window read nothing.
  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      issue_en[c]   = issue.valid && issue.src[c].valid && issue.cfg.sova_win != '0;
      issue_addr[c] = {issue.bank, issue.src[c].row[RowBits-1:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q      <= '0;
      valid_out <= '0;
      final_q   <= '0;
    end else begin
      en_q      <= {en_q[ReadStage-2:0], issue_en};
      valid_out <= rd_en;
      final_q   <= {final_q[StFinal-2:0], issue_final};
    end
  end

  always_ff @(posedge clk) begin
    addr_q      <= {addr_q[ReadStage-2:0], issue_addr};
    final_ctx_q <= {final_ctx_q[StFinal-2:0], issue.ctx};
  end

  assign rd_en   = en_q[ReadStage-1];
  assign rd_addr = addr_q[ReadStage-1];

  // Column memories

  logic    [Cols-1:0] wr_en;
  addr_t   [Cols-1:0] wr_addr;
  window_t [Cols-1:0] wr_data;

  for (genvar c = 0; c < Cols; c++) begin : g_col
    fm_ram_1r1w #(
        .Depth (Depth),
        .data_t(window_t)
    ) u_mem (
        .clk    (clk),
        .rd_en  (rd_en[c]),
        .rd_addr(rd_addr[c]),
        .rd_data(rd_data[c]),
        .wr_en  (wr_en[c]),
        .wr_addr(wr_addr[c]),
        .wr_data(wr_data[c])
    );
  end

  // Terminal window of a FINAL cycle
  window_t final_window;

  always_comb begin
    final_window = '0;
    for (int c = 0; c < Cols; c++) begin
      final_window = final_window | (rd_data[c] & {$bits(window_t) {valid_out[c]}});
    end
  end

  always_comb begin
    sova_final = '0;
    sova_final.valid = final_q[StFinal-1];
    sova_final.ctx = final_ctx_q[StFinal-1];
    sova_final.rel = '1;
    for (int a = 0; a < Ages; a++) begin
      sova_final.label[a][Bits-1:0] = final_window.label[a];
      sova_final.rel[a][Bits-1:0]   = final_window.rel[a];
    end
  end

  // Butterfly buffers

  // The update never reads the oldest age, which leaves the window, so the buffers drop it.
  localparam int unsigned HeldAges = Ages - 1;

  typedef logic [HeldAges-1:0][Bits-1:0] held_labels_t;
  typedef logic [HeldAges-1:0][Bits-1:0][RelW-1:0] held_rels_t;

  held_labels_t [Cols-1:0]                       src_label;
  held_rels_t   [Cols-1:0]                       src_rel;
  held_labels_t [Cols-1:0]                       win_label;
  held_rels_t   [Cols-1:0]                       win_rel;
  logic         [Cols-1:0][Bits-1:0]             comp_en;
  logic         [Cols-1:0][Bits-1:0][LabelW-1:0] comp_pos;
  held_labels_t [Cols-1:0][Bits-1:0]             comp_label;

  always_comb begin
    for (int c = 0; c < Cols; c++) begin
      src_label[c] = rd_data[c].label[HeldAges-1:0];
      src_rel[c]   = rd_data[c].rel[HeldAges-1:0];
    end
  end

  fm_sova_buf #(
      .CFG    (CFG),
      .label_t(held_labels_t),
      .rel_t  (held_rels_t)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .issue     (issue),
      .src_label (src_label),
      .src_rel   (src_rel),
      .sel       (sel),
      .win_rel   (win_rel),
      .win_label (win_label),
      .read_en   (comp_en),
      .read_pos  (comp_pos),
      .read_label(comp_label)
  );

  // Select lanes, carried to the write

  typedef struct packed {
    logic               write;
    logic               init;
    logic               update;
    logic               bank;
    logic [RowBits-1:0] row;
    logic [Bits-1:0]    label;
  } lane_ctl_t;

  typedef struct packed {
    logic       valid;
    logic [2:0] m_log;
    logic [6:0] sova_win;
  } step_ctl_t;

  lane_ctl_t [Cols-1:0] lane_s15;
  lane_ctl_t [Cols-1:0] lane_s16;
  lane_ctl_t [Cols-1:0] lane_s17;
  lane_ctl_t [Cols-1:0] lane_s18;
  step_ctl_t            step_s15;
  step_ctl_t            step_s16;
  step_ctl_t            step_s17;
  step_ctl_t            step_s18;
  logic                 sel_write;

  assign sel_write = sel.valid && sel.step != StepFinal && sel.cfg.sova_win != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_s15 <= '0;
      lane_s16 <= '0;
      lane_s17 <= '0;
      lane_s18 <= '0;
      step_s15 <= '0;
      step_s16 <= '0;
      step_s17 <= '0;
      step_s18 <= '0;
    end else begin
      for (int c = 0; c < Cols; c++) begin
        lane_s15[c].write  <= sel_write && sel.lane[c].valid;
        lane_s15[c].init   <= sel.step == StepInit;
        lane_s15[c].update <= sel_write && sel.lane[c].valid && sel.step != StepInit;
        lane_s15[c].bank   <= sel.bank;
        lane_s15[c].row    <= sel.lane[c].row[RowBits-1:0];
        lane_s15[c].label  <= sel.lane[c].label[Bits-1:0];
      end
      step_s15.valid    <= sel.valid;
      step_s15.m_log    <= sel.cfg.m_log;
      step_s15.sova_win <= sel.cfg.sova_win;
      lane_s16          <= lane_s15;
      lane_s17          <= lane_s16;
      lane_s18          <= lane_s17;
      step_s16          <= step_s15;
      step_s17          <= step_s16;
      step_s18          <= step_s17;
    end
  end

  // Window update per lane
  logic [GMaxAll-1:0][3:0][RelW-1:0] leave;

  for (genvar c = 0; c < GMaxAll; c++) begin : g_lane
    if (c < Cols) begin : g_used
      logic    [Bits-1:0][RelW-1:0] comp_d;
      logic    [Bits-1:0][RelW-1:0] new_rel;
      logic                         out_valid;
      labels_t                      out_label;
      rels_t                        out_rel;
      logic    [Bits-1:0][RelW-1:0] out_leave;

      // Competitor paths of the own step lower every bit in which their label differs.
      always_comb begin
        for (int b = 0; b < Bits; b++) begin
          comp_d[b]      = sova.lane[c].d[b];
          comp_pos[c][b] = sova.lane[c].pos[b];
          comp_en[c][b]  = lane_s16[c].update && sova.lane[c].d[b] != RelMax;
        end
        for (int x = 0; x < Bits; x++) begin
          new_rel[x] = RelMax;
          for (int b = 0; b < Bits; b++) begin
            if (sova.lane[c].label[b][x] != lane_s16[c].label[x] && comp_d[b] < new_rel[x]) begin
              new_rel[x] = comp_d[b];
            end
          end
        end
      end

      // The oldest age goes in as an empty symbol.
      labels_t            full_label;
      rels_t              full_rel;
      labels_t [Bits-1:0] full_comp_label;

      always_comb begin
        full_label = labels_t'(win_label[c]);
        full_rel   = {{(Bits * RelW) {1'b1}}, win_rel[c]};
        for (int b = 0; b < Bits; b++) begin
          full_comp_label[b] = labels_t'(comp_label[c][b]);
        end
      end

      fm_sova_update #(
          .CFG(CFG)
      ) u_update (
          .clk             (clk),
          .rst_n           (rst_n),
          .in_valid        (lane_s16[c].update),
          .win_label       (full_label),
          .win_rel         (full_rel),
          .competitor_label(full_comp_label),
          .competitor_d    (comp_d),
          .new_rel         (new_rel),
          .new_label       (lane_s16[c].label),
          .sova_win        (step_s16.sova_win),
          .out_valid       (out_valid),
          .out_label       (out_label),
          .out_rel         (out_rel),
          .out_leave       (out_leave)
      );

      // Destination write, one cycle ahead of StWrite
      assign wr_en[c] = lane_s18[c].write;
      assign wr_addr[c] = {lane_s18[c].bank, lane_s18[c].row};
      assign wr_data[c] = lane_s18[c].init ? InitWindow : window_t'{
              label: out_label,
              rel: out_rel
          };

      // Leaving symbol, 31 for bits above the constellation and lanes without an update
      always_comb begin
        leave[c] = '1;
        for (int b = 0; b < Bits; b++) begin
          if (lane_s18[c].update && b < int'(step_s18.m_log)) leave[c][b] = out_leave[b];
        end
      end

      logic unused_lane;
      assign unused_lane = ^{out_valid, sova.lane[c]};
    end else begin : g_unused
      assign leave[c] = '1;

      logic unused_lane;
      assign unused_lane = ^sova.lane[c];
    end
  end

  assign rel = '{valid: step_s18.valid, rel: leave};

  logic unused_inputs;
  assign unused_inputs = ^{sova.valid, step_s18.sova_win};

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (ReadStage >= 2 && Bits <= LabelW)
    else $fatal(1, "fm_sova: read stage or label width out of range");
  end

  a_final_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      sova_final.valid && valid_out != '0 |-> $onehot(
      valid_out
  ));

  for (genvar c = 0; c < GMaxAll; c++) begin : g_sva_col
    if (c < Cols) begin : g_used
      a_issue_row_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue.valid && issue.src[c].valid |-> 32'(issue.src[c].row) < RowsPerBank);

      a_sel_row_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          sel.valid && sel.lane[c].valid |-> 32'(sel.lane[c].row) < RowsPerBank);

      a_competitors_on_time :
      assert property (@(posedge clk) disable iff (!rst_n) lane_s16[c].update |-> sova.valid);

      a_competitors_known :
      assert property (@(posedge clk) disable iff (!rst_n) lane_s16[c].update |-> !$isunknown(
          sova.lane[c].d
      ));

      a_write_known :
      assert property (@(posedge clk) disable iff (!rst_n) wr_en[c] |-> !$isunknown(wr_addr[c]));

      // The late read relies on no step writing a window that is still to be read.
      a_read_not_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_en[c] && wr_en[c] |-> rd_addr[c] != wr_addr[c]);
    end else begin : g_unused
      a_no_issue_beyond_build :
      assert property (@(posedge clk) disable iff (!rst_n) issue.valid |-> !issue.src[c].valid);

      a_no_select_beyond_build :
      assert property (@(posedge clk) disable iff (!rst_n) sel.valid |-> !sel.lane[c].valid);
    end
  end
`endif

endmodule
