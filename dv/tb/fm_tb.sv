// Top-level testbench, large build unless FM_TB_SMALL is defined
`ifdef FM_TB_SMALL
`define FM_TB_DUT fm_mlse_small
`else
`define FM_TB_DUT fm_mlse_large
`endif

module fm_tb;

  import fm_tb_pkg::*;

`ifdef FM_TB_SMALL
  localparam string Build = "small";
  localparam int unsigned Contexts = 8;
  localparam int unsigned CtxW = 3;
`else
  localparam string Build = "large";
  localparam int unsigned Contexts = 64;
  localparam int unsigned CtxW = 6;
`endif

  logic clk;
  logic [Contexts-1:0] room;
  logic [CtxW-1:0] out_dest;

  fm_tb_if bus (.clk(clk));

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  `FM_TB_DUT dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .s_axil_awaddr(bus.s_axil_awaddr),
      .s_axil_awvalid(bus.s_axil_awvalid),
      .s_axil_awready(bus.s_axil_awready),
      .s_axil_wdata(bus.s_axil_wdata),
      .s_axil_wstrb(bus.s_axil_wstrb),
      .s_axil_wvalid(bus.s_axil_wvalid),
      .s_axil_wready(bus.s_axil_wready),
      .s_axil_bresp(bus.s_axil_bresp),
      .s_axil_bvalid(bus.s_axil_bvalid),
      .s_axil_bready(bus.s_axil_bready),
      .s_axil_araddr(bus.s_axil_araddr),
      .s_axil_arvalid(bus.s_axil_arvalid),
      .s_axil_arready(bus.s_axil_arready),
      .s_axil_rdata(bus.s_axil_rdata),
      .s_axil_rresp(bus.s_axil_rresp),
      .s_axil_rvalid(bus.s_axil_rvalid),
      .s_axil_rready(bus.s_axil_rready),
      // An engine built before two-antenna combining has a 24-bit port, which takes antenna 0
      .s_axis_tdata(bus.s_axis_tdata),
      .s_axis_tuser(bus.s_axis_tuser[CtxW-1:0]),
      .s_axis_tlast(bus.s_axis_tlast),
      .s_axis_tvalid(bus.s_axis_tvalid),
      .s_axis_tready(bus.s_axis_tready),
      .s_axis_room(room),
      .m_axis_tdata(bus.m_axis_tdata),
      .m_axis_tdest(out_dest),
      .m_axis_tuser(bus.m_axis_tuser),
      .m_axis_tlast(bus.m_axis_tlast),
      .m_axis_tvalid(bus.m_axis_tvalid),
      .m_axis_tready(bus.m_axis_tready),
      .irq(bus.irq)
  );

  assign bus.s_axis_room  = 64'(room);
  assign bus.m_axis_tdest = 6'(out_dest);

  // Protocol checkers
  fm_axil_checker u_axil_checker (
      .clk(clk),
      .rst_n(bus.rst_n),
      .awaddr(bus.s_axil_awaddr),
      .awvalid(bus.s_axil_awvalid),
      .awready(bus.s_axil_awready),
      .wdata(bus.s_axil_wdata),
      .wstrb(bus.s_axil_wstrb),
      .wvalid(bus.s_axil_wvalid),
      .wready(bus.s_axil_wready),
      .bresp(bus.s_axil_bresp),
      .bvalid(bus.s_axil_bvalid),
      .bready(bus.s_axil_bready),
      .araddr(bus.s_axil_araddr),
      .arvalid(bus.s_axil_arvalid),
      .arready(bus.s_axil_arready),
      .rdata(bus.s_axil_rdata),
      .rresp(bus.s_axil_rresp),
      .rvalid(bus.s_axil_rvalid),
      .rready(bus.s_axil_rready)
  );

  fm_axis_checker #(
      .PayloadW(fm_pkg::InBeatW + CtxW + 1),
      .DutIsSource(1'b0)
  ) u_input_checker (
      .clk(clk),
      .rst_n(bus.rst_n),
      .valid(bus.s_axis_tvalid),
      .ready(bus.s_axis_tready),
      .payload({bus.s_axis_tlast, bus.s_axis_tuser[CtxW-1:0], bus.s_axis_tdata})
  );

  fm_axis_checker #(
      .PayloadW(32 + CtxW + 2),
      .DutIsSource(1'b1)
  ) u_output_checker (
      .clk(clk),
      .rst_n(bus.rst_n),
      .valid(bus.m_axis_tvalid),
      .ready(bus.m_axis_tready),
      .payload({bus.m_axis_tlast, bus.m_axis_tuser, out_dest, bus.m_axis_tdata})
  );

  // Case run
  initial begin
    fm_env env;
    env = new(bus, Build, Contexts);
    env.run();
  end

  // Room and interrupt in reset
  logic [1:0] high_edges;
  bit armed = 1'b0;

  always @(posedge clk) if (!bus.rst_n) armed <= 1'b1;

  always_ff @(posedge clk or negedge bus.rst_n) begin
    if (!bus.rst_n) high_edges <= '0;
    else if (high_edges != 2'd3) high_edges <= high_edges + 2'd1;
  end

  // Step spacing of a context alone (+step_cycles)
  //
  // With no input gaps or output stalls the queue of the only context stays at its room
  // limit, so two samples are accepted per step and one data beat leaves per step. The case
  // file gives the figure, the tolerance and both windows in a comment line
  // "# step_cycles <cycles> <tolerance> <first sample> <last sample> <first beat> <last beat>".
  bit step_check;
  bit step_done;
  real step_expected;
  real step_tolerance;
  longint unsigned sample_first;
  longint unsigned sample_last;
  longint unsigned beat_first;
  longint unsigned beat_last;
  longint unsigned cycle;
  longint unsigned samples_seen;
  longint unsigned beats_seen;
  longint unsigned sample_first_cycle;
  longint unsigned sample_last_cycle;
  longint unsigned beat_first_cycle;

  initial begin
    string case_path;
    string text;
    int fd;
    int fields;
    step_check = $test$plusargs("step_cycles");
    if (step_check) begin
      fields = 0;
      case_path = "";
      void'($value$plusargs("case=%s", case_path));
      fd = $fopen(case_path, "r");
      while (fd != 0 && !$feof(
          fd
      ) && fields != 6) begin
        text = "";
        if ($fgets(text, fd) == 0) break;
        if (text.len() > 14 && text.substr(0, 13) == "# step_cycles ")
          fields = $sscanf(
              text,
              "# step_cycles %f %f %d %d %d %d",
              step_expected,
              step_tolerance,
              sample_first,
              sample_last,
              beat_first,
              beat_last
          );
      end
      if (fd != 0) $fclose(fd);
      if (fields != 6 || sample_last <= sample_first || beat_last <= beat_first)
        fm_log::fail($sformatf("+step_cycles: no valid step_cycles line in '%s'", case_path));
    end
  end

  function automatic void check_step(string what, real measured);
    $display("STEP_CYCLES %s %0.3f cycles per step, specified %0.3f within %0.3f", what, measured,
             step_expected, step_tolerance);
    if (measured < step_expected - step_tolerance || measured > step_expected + step_tolerance)
      fm_log::fail($sformatf(
                   "%s step spacing %0.3f cycles, specified %0.3f within %0.3f",
                   what,
                   measured,
                   step_expected,
                   step_tolerance
                   ));
    else fm_log::pass();
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (step_check && bus.rst_n) begin
      if (bus.s_axis_tvalid && bus.s_axis_tready) begin
        if (samples_seen == sample_first) sample_first_cycle = cycle;
        if (samples_seen == sample_last) sample_last_cycle = cycle;
        samples_seen++;
      end
      if (bus.m_axis_tvalid && bus.m_axis_tready && !bus.m_axis_tuser) begin
        if (beats_seen == beat_first) beat_first_cycle = cycle;
        if (beats_seen == beat_last && !step_done) begin
          step_done = 1'b1;
          if (samples_seen <= sample_last)
            fm_log::fail($sformatf(
                         "input step spacing: sample %0d not accepted by data beat %0d",
                         sample_last,
                         beat_last
                         ));
          else
            check_step("input",
                       real'(sample_last_cycle - sample_first_cycle) * 2.0 /
                                    real'(sample_last - sample_first));
          check_step("output", real'(cycle - beat_first_cycle) / real'(beat_last - beat_first));
        end
        beats_seen++;
      end
    end
  end

  final if (step_check && !step_done) $display("FAIL step spacing was never measured");

  // Cover points
  c_sample_first_cycle :
  cover property (@(posedge clk) bus.rst_n && high_edges == 2'd0 && bus.s_axis_tvalid);

  c_write_first_cycle :
  cover property (@(posedge clk) bus.rst_n && high_edges == 2'd0 && bus.s_axil_awvalid);

  c_read_first_cycle :
  cover property (@(posedge clk) bus.rst_n && high_edges == 2'd0 && bus.s_axil_arvalid);

  c_sample_held :
  cover property (@(posedge clk) high_edges == 2'd3 && bus.s_axis_tvalid && !bus.s_axis_tready);

  c_status_end :
  cover property (@(posedge clk) disable iff (!bus.rst_n)
      bus.m_axis_tvalid && bus.m_axis_tready && bus.m_axis_tuser && bus.m_axis_tlast);

  c_reset_with_output_waiting :
  cover property (@(posedge clk) bus.m_axis_tvalid ##1 !bus.rst_n);

  c_irq :
  cover property (@(posedge clk) disable iff (!bus.rst_n) bus.irq);

  // Assertions
  a_room_zero_in_reset :
  assert property (@(posedge clk) armed && high_edges < 2'd3 |-> room == '0 && !bus.irq)
  else fm_log::fail("s_axis_room or irq set in reset");

endmodule
