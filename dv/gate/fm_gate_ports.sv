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

  initial begin
    case (`FM_GATE_UNIT)
      "fm_branch": branch_ports();
      "fm_acs": acs_ports();
      "fm_egress": egress_ports();
      default: begin
        $display("FAIL: no port roles for %s", `FM_GATE_UNIT);
        failures++;
      end
    endcase
    if (failures == 0) $display("end");
    $finish;
  end

endmodule
