// Port roles of each unit for the start from X of its netlist, printed for gate_sim.sh
module fm_gate_ports;
  import fm_pkg::*;

  localparam fm_cfg_t CFG = `FM_GATE_CFG;
  localparam int unsigned MaxW = 4096;

  typedef logic [MaxW-1:0] mask_t;

  int failures = 0;

  // One line per port: direction, name, width, two hex masks and a bit index. An input's first
  // mask gives the bits held low (the valids). An output's first mask gives the bits that must be
  // known in every cycle after reset, and its second mask the flags that must be known while the
  // port's own valid (the bit index, -1 for none) is high.
  task automatic port(input string direction, input string name, input int unsigned width,
                      input mask_t known, input mask_t flags = '0, input int valid_bit = -1);
    if (width > MaxW) begin
      $display("FAIL: %s is wider than %0d bits", name, MaxW);
      failures++;
      return;
    end
    $display("%s %s %0d %s %s %0d", direction, name, width, hex(known, width), hex(flags, width),
             valid_bit);
  endtask

  function automatic string hex(input mask_t mask, input int unsigned width);
    string digits;
    digits = "";
    for (int nibble = (int'(width) + 3) / 4 - 1; nibble >= 0; nibble--) begin
      digits = {digits, $sformatf("%h", mask[4*nibble+:4])};
    end
    return digits;
  endfunction

  function automatic int lowest_bit(input mask_t mask);
    for (int index = 0; index < MaxW; index++) begin
      if (mask[index]) return index;
    end
    return -1;
  endfunction

  // Branch lanes: the allowed and flip flags of every lane, which no valid of the port qualifies
  task automatic branch_ports();
    fm_issue_t issue_held;
    fm_bm_t [LanesAll-1:0] bm_known;
    issue_held = '0;
    issue_held.valid = 1'b1;
    bm_known = '0;
    for (int lane = 0; lane < LanesAll; lane++) begin
      bm_known[lane].allowed = 1'b1;
      bm_known[lane].flip_valid = '1;
    end
    port("input", "issue", $bits(issue_held), mask_t'(issue_held));
    port("input", "fwd", $bits(fm_fwd_t) * GMaxAll, '0);
    port("output", "bm", $bits(bm_known), mask_t'(bm_known));
  endtask

  // ACS: the select, done, final and SOVA valids, and the per-column flags of the select bus and
  // the best-state flag of the done record while their valids are high
  task automatic acs_ports();
    fm_issue_t issue_held;
    fm_sel_t sel_valid;
    fm_sel_t sel_flags;
    fm_done_t done_valid;
    fm_done_t done_flags;
    fm_sova_sel_t sova_valid;
    int sel_bit;
    int done_bit;
    issue_held = '0;
    issue_held.valid = 1'b1;
    sel_valid = '0;
    sel_valid.valid = 1'b1;
    sel_flags = '0;
    for (int column = 0; column < GMaxAll; column++) begin
      sel_flags.lane[column].valid = 1'b1;
      sel_flags.lane[column].sv = 1'b1;
    end
    done_valid = '0;
    done_valid.valid = 1'b1;
    done_flags = '0;
    done_flags.best_valid = 1'b1;
    sova_valid = '0;
    sova_valid.valid = 1'b1;
    sel_bit = lowest_bit(mask_t'(sel_valid));
    done_bit = lowest_bit(mask_t'(done_valid));
    port("input", "issue", $bits(issue_held), mask_t'(issue_held));
    port("input", "bm", $bits(fm_bm_t) * LanesAll, '0);
    port("output", "sel", $bits(sel_valid), mask_t'(sel_valid), mask_t'(sel_flags), sel_bit);
    port("output", "done", $bits(done_valid), mask_t'(done_valid), mask_t'(done_flags), done_bit);
    port("output", "final_valid", 1, 1);
    port("output", "final_ctx", CtxW, '0);
    port("output", "final_metric", MetW, '0);
    port("output", "sova", $bits(sova_valid), mask_t'(sova_valid));
  endtask

  // Egress: the symbol ready, the status room, the stream valid and the event valid
  task automatic egress_ports();
    localparam int unsigned CW = $clog2(CFG.contexts);
    mask_t room_known;
    room_known = '0;
    for (int ctx = 0; ctx < int'(CFG.contexts); ctx++) room_known[ctx] = 1'b1;
    port("input", "sym_valid", 1, 1);
    port("input", "sym", $bits(fm_sym_t), '0);
    port("input", "status_wr_en", 1, 1);
    port("input", "status_wr_ctx", CW, '0);
    port("input", "status_wr_data", $bits(fm_status_t), '0);
    port("input", "m_axis_tready", 1, '0);
    port("output", "sym_ready", 1, 1);
    port("output", "status_room", int'(CFG.contexts), room_known);
    port("output", "m_axis_tdata", 32, '0);
    port("output", "m_axis_tdest", CW, '0);
    port("output", "m_axis_tuser", 1, '0);
    port("output", "m_axis_tlast", 1, '0);
    port("output", "m_axis_tvalid", 1, 1);
    port("output", "sym_ev_valid", 1, 1);
    port("output", "sym_ev_ctx", CW, '0);
  endtask

  // Burst control: the stream ready and room, the valids and enables toward the other units, the
  // busy and burst flags and the issue valid, with the stream, every per-context control input
  // and every returning valid held low
  task automatic control_ports();
    localparam int unsigned Contexts = int'(CFG.contexts);
    localparam int unsigned CW = $clog2(Contexts);
    mask_t contexts_known;
    fm_issue_t issue_valid;
    fm_done_t done_held;
    fm_final_t final_held;
    contexts_known = '0;
    for (int ctx = 0; ctx < int'(Contexts); ctx++) contexts_known[ctx] = 1'b1;
    issue_valid = '0;
    issue_valid.valid = 1'b1;
    done_held = '0;
    done_held.valid = 1'b1;
    final_held = '0;
    final_held.valid = 1'b1;
    port("input", "s_axis_tdata", InBeatW, '0);
    port("input", "s_axis_tuser", CW, '0);
    port("input", "s_axis_tlast", 1, '0);
    port("input", "s_axis_tvalid", 1, 1);
    port("output", "s_axis_tready", 1, 1);
    port("output", "s_axis_room", Contexts, contexts_known);
    port("input", "ctx_enable", Contexts, contexts_known);
    port("input", "ctx_reset", Contexts, contexts_known);
    port("input", "active_valid", Contexts, contexts_known);
    port("input", "frozen", Contexts, contexts_known);
    port("input", "active_cfg", $bits(fm_ctx_cfg_t) * Contexts, '0);
    port("output", "take_valid", 1, 1);
    port("output", "take_ctx", CW, '0);
    port("input", "take_done", 1, 1);
    port("input", "take_done_ctx", CW, '0);
    port("output", "known_rd_en", 1, 1);
    port("output", "known_rd_ctx", CW, '0);
    port("output", "known_rd_index", 7, '0);
    port("input", "known_rd_label", LabelW, '0);
    port("output", "table_rd_en", 1, 1);
    port("output", "table_rd_ctx", CW, '0);
    port("input", "table_rd_data", TableAll * LabelW, '0);
    port("output", "init_rd_en", 1, 1);
    port("output", "init_rd_ctx", CW, '0);
    port("input", "init_rd_data", $bits(fm_init_t), '0);
    port("output", "saved_wr_en", 1, 1);
    port("output", "saved_wr_ctx", CW, '0);
    port("output", "saved_wr_data", $bits(fm_init_t), '0);
    port("output", "burst_ev_valid", 1, 1);
    port("output", "burst_ev_ctx", CW, '0);
    port("output", "burst_ev_status", $bits(fm_status_t), '0);
    port("output", "drop_ev_valid", 1, 1);
    port("output", "drop_ev_ctx", CW, '0);
    port("output", "drop_ev_disabled", 1, '0);
    port("output", "busy", Contexts, contexts_known);
    port("output", "in_burst", Contexts, contexts_known);
    port("input", "sat_valid", 1, 1);
    port("input", "sat_ctx", CtxW, '0);
    port("input", "rls_sat_valid", 1, 1);
    port("input", "rls_sat_ctx", CtxW, '0);
    port("input", "tim_sat_valid", 1, 1);
    port("input", "tim_sat_ctx", CW, '0);
    port("input", "status_room", Contexts, '0);
    port("output", "status_wr_en", 1, 1);
    port("output", "status_wr_ctx", CW, '0);
    port("output", "status_wr_data", $bits(fm_status_t), '0);
    port("output", "issue", $bits(issue_valid), mask_t'(issue_valid));
    port("input", "done", $bits(done_held), mask_t'(done_held));
    port("input", "final_bus", $bits(final_held), mask_t'(final_held));
    port("output", "tb_valid", 1, 1);
    port("input", "tb_ready", 1, '0);
    port("output", "tb_req", $bits(fm_tb_req_t), '0);
    port("input", "tb_done_valid", 1, 1);
    port("input", "tb_done_ctx", CW, '0);
  endtask

  // Estimator: the two saturation event valids
  task automatic est_ports();
    localparam int unsigned CW = $clog2(CFG.contexts);
    localparam int unsigned CountW = $clog2(GMaxAll + 1);
    fm_issue_t issue_held;
    fm_sel_t   sel_held;
    issue_held = '0;
    issue_held.valid = 1'b1;
    sel_held = '0;
    sel_held.valid = 1'b1;
    port("input", "issue", $bits(issue_held), mask_t'(issue_held));
    port("input", "tail", $bits(fm_tail_t) * GMaxAll, '0);
    port("input", "sel", $bits(sel_held), mask_t'(sel_held));
    port("input", "saved_wr_en", 1, 1);
    port("input", "saved_wr_ctx", CW, '0);
    port("output", "fwd_isi", $bits(fm_isi_t) * GMaxAll, '0);
    port("output", "fwd_f0", $bits(fm_tap_t) * GMaxAll, '0);
    port("output", "final_taps", $bits(fm_taps_t), '0);
    port("output", "sat_valid", 1, 1);
    port("output", "sat_ctx", CtxW, '0);
    port("output", "sat_count", CountW, '0);
    port("output", "rls_sat_valid", 1, 1);
    port("output", "rls_sat_ctx", CtxW, '0);
    port("output", "rls_sat_count", CountW, '0);
  endtask

  // Phase: no valid, ready or interrupt output, so nothing is checked and only the ports are
  // compared with the netlist's
  task automatic phase_ports();
    fm_issue_t issue_held;
    fm_sel_t   sel_held;
    issue_held = '0;
    issue_held.valid = 1'b1;
    sel_held = '0;
    sel_held.valid = 1'b1;
    port("input", "issue", $bits(issue_held), mask_t'(issue_held));
    port("input", "rot_in", $bits(fm_sample_t) * GMaxAll, '0);
    port("input", "rot_in1", $bits(fm_sample_t) * GMaxAll, '0);
    port("input", "tim_rot_valid", GMaxAll, {GMaxAll{1'b1}});
    port("input", "tim_rot", $bits(fm_sample_t) * GMaxAll, '0);
    port("input", "tim_rot1", $bits(fm_sample_t) * GMaxAll, '0);
    port("input", "sel", $bits(sel_held), mask_t'(sel_held));
    port("output", "fwd_y", $bits(fm_cy_t) * GMaxAll, '0);
    port("output", "fwd_y1", $bits(fm_cy_t) * GMaxAll, '0);
    port("output", "sel_eps", $bits(fm_cy_t) * GMaxAll, '0);
    port("output", "sel_eps1", $bits(fm_cy_t) * GMaxAll, '0);
    port("output", "final_phase", PhaseW, '0);
    port("output", "final_freq", FreqW, '0);
  endtask

  // Soft output: the reliability and final record valids
  task automatic sova_ports();
    fm_issue_t issue_held;
    fm_sel_t sel_held;
    fm_sova_sel_t sova_held;
    fm_rel_t rel_valid;
    fm_sova_final_t final_valid;
    issue_held = '0;
    issue_held.valid = 1'b1;
    sel_held = '0;
    sel_held.valid = 1'b1;
    sova_held = '0;
    sova_held.valid = 1'b1;
    rel_valid = '0;
    rel_valid.valid = 1'b1;
    final_valid = '0;
    final_valid.valid = 1'b1;
    port("input", "issue", $bits(issue_held), mask_t'(issue_held));
    port("input", "sel", $bits(sel_held), mask_t'(sel_held));
    port("input", "sova", $bits(sova_held), mask_t'(sova_held));
    port("output", "rel", $bits(rel_valid), mask_t'(rel_valid));
    port("output", "sova_final", $bits(final_valid), mask_t'(final_valid));
  endtask

  // Timing epoch: the rotated-sample valid of every column and the saturation event valid
  task automatic timing_ports();
    localparam int unsigned CountW = $clog2(GMaxAll + 1);
    fm_issue_t issue_held;
    fm_sel_t   sel_held;
    issue_held = '0;
    issue_held.valid = 1'b1;
    sel_held = '0;
    sel_held.valid = 1'b1;
    port("input", "issue", $bits(issue_held), mask_t'(issue_held));
    port("input", "behind", $bits(fm_sample_t) * BehindW, '0);
    port("input", "behind1", $bits(fm_sample_t) * BehindW, '0);
    port("input", "sel", $bits(sel_held), mask_t'(sel_held));
    port("input", "sel_eps", $bits(fm_cy_t) * GMaxAll, '0);
    port("input", "sel_eps1", $bits(fm_cy_t) * GMaxAll, '0);
    port("output", "rot_valid", GMaxAll, {GMaxAll{1'b1}});
    port("output", "rot_sample", $bits(fm_sample_t) * GMaxAll, '0);
    port("output", "rot_sample1", $bits(fm_sample_t) * GMaxAll, '0);
    port("output", "final_epoch", EpochW, '0);
    port("output", "final_drift", EpochW, '0);
    port("output", "sat_valid", 1, 1);
    port("output", "sat_ctx", CtxW, '0);
    port("output", "sat_count", CountW, '0);
  endtask

  // Survivor memory: the traceback ready and done valid and the symbol valid
  task automatic smu_ports();
    fm_issue_t issue_held;
    fm_sel_t sel_held;
    fm_rel_t rel_held;
    fm_sova_final_t final_held;
    issue_held = '0;
    issue_held.valid = 1'b1;
    sel_held = '0;
    sel_held.valid = 1'b1;
    rel_held = '0;
    rel_held.valid = 1'b1;
    final_held = '0;
    final_held.valid = 1'b1;
    port("input", "issue", $bits(issue_held), mask_t'(issue_held));
    port("output", "tail", $bits(fm_tail_t) * GMaxAll, '0);
    port("input", "sel", $bits(sel_held), mask_t'(sel_held));
    port("input", "rel", $bits(rel_held), mask_t'(rel_held));
    port("input", "sova_final", $bits(final_held), mask_t'(final_held));
    port("input", "tb_valid", 1, 1);
    port("output", "tb_ready", 1, 1);
    port("input", "tb_req", $bits(fm_tb_req_t), '0);
    port("output", "tb_done_valid", 1, 1);
    port("output", "tb_done_ctx", CtxW, '0);
    port("output", "sym_valid", 1, 1);
    port("input", "sym_ready", 1, '0);
    port("output", "sym", $bits(fm_sym_t), '0);
  endtask

  // Registers: the AXI4-Lite readies and valids, the interrupt, the per-context control outputs
  // and the take done valid, with every valid and enable toward the unit held low
  task automatic regs_ports();
    localparam int unsigned Contexts = int'(CFG.contexts);
    localparam int unsigned CW = $clog2(Contexts);
    localparam int unsigned SatCountW = ColW + 1;
    mask_t contexts_known;
    contexts_known = '0;
    for (int ctx = 0; ctx < int'(Contexts); ctx++) contexts_known[ctx] = 1'b1;
    port("input", "s_axil_awaddr", 20, '0);
    port("input", "s_axil_awvalid", 1, 1);
    port("output", "s_axil_awready", 1, 1);
    port("input", "s_axil_wdata", 32, '0);
    port("input", "s_axil_wstrb", 4, '0);
    port("input", "s_axil_wvalid", 1, 1);
    port("output", "s_axil_wready", 1, 1);
    port("output", "s_axil_bresp", 2, '0);
    port("output", "s_axil_bvalid", 1, 1);
    port("input", "s_axil_bready", 1, '0);
    port("input", "s_axil_araddr", 20, '0);
    port("input", "s_axil_arvalid", 1, 1);
    port("output", "s_axil_arready", 1, 1);
    port("output", "s_axil_rdata", 32, '0);
    port("output", "s_axil_rresp", 2, '0);
    port("output", "s_axil_rvalid", 1, 1);
    port("input", "s_axil_rready", 1, '0);
    port("output", "irq", 1, 1);
    port("output", "ctx_enable", Contexts, contexts_known);
    port("output", "ctx_reset", Contexts, contexts_known);
    port("output", "active_valid", Contexts, contexts_known);
    port("output", "frozen", Contexts, contexts_known);
    port("output", "active_cfg", $bits(fm_ctx_cfg_t) * Contexts, '0);
    port("input", "take_valid", 1, 1);
    port("input", "take_ctx", CW, '0);
    port("output", "take_done", 1, 1);
    port("output", "take_done_ctx", CW, '0);
    port("input", "known_rd_en", 1, 1);
    port("input", "known_rd_ctx", CW, '0);
    port("input", "known_rd_index", 7, '0);
    port("output", "known_rd_label", LabelW, '0);
    port("input", "table_rd_en", 1, 1);
    port("input", "table_rd_ctx", CW, '0);
    port("output", "table_rd_data", TableAll * LabelW, '0);
    port("input", "init_rd_en", 1, 1);
    port("input", "init_rd_ctx", CW, '0);
    port("output", "init_rd_data", $bits(fm_init_t), '0);
    port("input", "saved_wr_en", 1, 1);
    port("input", "saved_wr_ctx", CW, '0);
    port("input", "saved_wr_data", $bits(fm_init_t), '0);
    port("input", "burst_ev_valid", 1, 1);
    port("input", "burst_ev_ctx", CW, '0);
    port("input", "burst_ev_status", $bits(fm_status_t), '0);
    port("input", "drop_ev_valid", 1, 1);
    port("input", "drop_ev_ctx", CW, '0);
    port("input", "drop_ev_disabled", 1, '0);
    port("input", "busy", Contexts, contexts_known);
    port("input", "in_burst", Contexts, contexts_known);
    port("input", "sat_valid", 1, 1);
    port("input", "sat_ctx", CtxW, '0);
    port("input", "sat_count", SatCountW, '0);
    port("input", "rls_sat_valid", 1, 1);
    port("input", "rls_sat_ctx", CtxW, '0);
    port("input", "rls_sat_count", SatCountW, '0);
    port("input", "tim_sat_valid", 1, 1);
    port("input", "tim_sat_ctx", CW, '0);
    port("input", "tim_sat_count", SatCountW, '0);
    port("input", "sym_ev_valid", 1, 1);
    port("input", "sym_ev_ctx", CW, '0);
  endtask

  initial begin
    case (`FM_GATE_UNIT)
      "fm_branch": branch_ports();
      "fm_acs": acs_ports();
      "fm_egress": egress_ports();
      "fm_control": control_ports();
      "fm_est": est_ports();
      "fm_phase": phase_ports();
      "fm_sova": sova_ports();
      "fm_timing": timing_ports();
      "fm_smu": smu_ports();
      "fm_regs": regs_ports();
      default: begin
        $display("FAIL: no port roles for %s", `FM_GATE_UNIT);
        failures++;
      end
    endcase
    if (failures == 0) $display("end");
    $finish;
  end

endmodule
