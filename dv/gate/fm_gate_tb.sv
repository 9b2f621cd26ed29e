// Start from X and case replay on a flattened netlist of the block, for Icarus
`timescale 1ps / 1ps

`ifndef FM_GATE_TOP
`define FM_GATE_TOP fm_mlse_small
`endif
`ifndef FM_GATE_BUILD
`define FM_GATE_BUILD "small"
`endif
`ifndef FM_GATE_CONTEXTS
`define FM_GATE_CONTEXTS 8
`endif

module fm_gate_tb;

  localparam int Contexts = `FM_GATE_CONTEXTS;
  localparam int CtxBits = $clog2(Contexts);
  // InBeatW of fm_pkg, which the netlist runs do not compile
  localparam int InBeatW = 48;
  localparam int HalfPeriod = 1563;
  localparam int ResetCycles = 8;
  localparam int KnownCycles = 200;
  localparam int MaxCommands = 16384;
  localparam int MaxOutputs = 8192;
  localparam int WaitLimit = 200000;
  localparam int TrailCycles = 200;
  localparam logic [31:0] IdValue = 32'h464d_4c01;

  // Command kinds of the case file
  localparam int CmdWrite = 0;
  localparam int CmdRead = 1;
  localparam int CmdSample = 2;
  localparam int CmdIdle = 3;
  localparam int CmdSync = 4;
  localparam int CmdOutput = 5;

  logic                clk;
  logic                rst_n;
  logic [        19:0] s_axil_awaddr;
  logic                s_axil_awvalid;
  logic                s_axil_awready;
  logic [        31:0] s_axil_wdata;
  logic [         3:0] s_axil_wstrb;
  logic                s_axil_wvalid;
  logic                s_axil_wready;
  logic [         1:0] s_axil_bresp;
  logic                s_axil_bvalid;
  logic                s_axil_bready;
  logic [        19:0] s_axil_araddr;
  logic                s_axil_arvalid;
  logic                s_axil_arready;
  logic [        31:0] s_axil_rdata;
  logic [         1:0] s_axil_rresp;
  logic                s_axil_rvalid;
  logic                s_axil_rready;
  logic [ InBeatW-1:0] s_axis_tdata;
  logic [ CtxBits-1:0] s_axis_tuser;
  logic                s_axis_tlast;
  logic                s_axis_tvalid;
  logic                s_axis_tready;
  logic [Contexts-1:0] s_axis_room;
  logic [        31:0] m_axis_tdata;
  logic [ CtxBits-1:0] m_axis_tdest;
  logic                m_axis_tuser;
  logic                m_axis_tlast;
  logic                m_axis_tvalid;
  logic                m_axis_tready;
  logic                irq;

  `FM_GATE_TOP u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_room   (s_axis_room),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tdest  (m_axis_tdest),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .irq           (irq)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  integer failures = 0;
  integer checks = 0;
  integer cycle = 0;
  logic   watching = 1'b0;

  task automatic fail(input [8*200-1:0] message);
    failures = failures + 1;
    if (failures <= 20) $display("FAIL  cycle %0d: %0s", cycle, message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Known outputs
  // Outputs are sampled on the falling edge, when the netlist has settled after the rising one.
  // A payload is checked only while its valid is high. Each signal gets its own $isunknown,
  // because Icarus 13 reports a concatenation as unknown even when every bit is known.
  logic read_unknown;
  logic beat_unknown;
  logic flags_unknown;

  assign read_unknown  = |{$isunknown(s_axil_rresp), $isunknown(s_axil_rdata)};
  assign beat_unknown  = |{$isunknown(m_axis_tdata), $isunknown(m_axis_tdest), flags_unknown};
  assign flags_unknown = |{$isunknown(m_axis_tuser), $isunknown(m_axis_tlast)};

  always @(negedge clk) begin
    if (watching) begin
      checks = checks + 1;
      if ($isunknown(s_axil_awready)) fail("s_axil_awready is not known");
      if ($isunknown(s_axil_wready)) fail("s_axil_wready is not known");
      if ($isunknown(s_axil_bvalid)) fail("s_axil_bvalid is not known");
      if ($isunknown(s_axil_arready)) fail("s_axil_arready is not known");
      if ($isunknown(s_axil_rvalid)) fail("s_axil_rvalid is not known");
      if ($isunknown(s_axis_tready)) fail("s_axis_tready is not known");
      if ($isunknown(s_axis_room)) fail("s_axis_room is not known");
      if ($isunknown(m_axis_tvalid)) fail("m_axis_tvalid is not known");
      if ($isunknown(irq)) fail("irq is not known");
      if (s_axil_bvalid === 1'b1 && $isunknown(s_axil_bresp)) fail("s_axil_bresp is not known");
      if (s_axil_rvalid === 1'b1 && read_unknown) fail("s_axil_rresp or s_axil_rdata is not known");
      if (m_axis_tvalid === 1'b1 && beat_unknown) fail("m_axis payload is not known");
    end
  end

  // Case file
  integer               command_count = 0;
  integer               command_kind       [          MaxCommands];
  logic   [InBeatW-1:0] command_arg        [          MaxCommands] [4];
  integer               expected_count     [             Contexts];
  logic   [       33:0] expected_beat      [Contexts * MaxOutputs];
  integer               expected_total = 0;

  task automatic load_case(input [8*256-1:0] path);
    integer fd;
    integer line_number;
    integer fields;
    integer kind;
    reg [8*512-1:0] text;
    reg [8*16-1:0] word;
    reg [InBeatW-1:0] arg[4];
    reg [8*16-1:0] build;
    logic build_seen;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail("cannot open the case file");
      return;
    end

    line_number = 0;
    build_seen  = 1'b0;
    while ($fgets(
        text, fd
    ) != 0) begin
      line_number = line_number + 1;
      word = "";
      arg[0] = 0;
      arg[1] = 0;
      arg[2] = 0;
      arg[3] = 0;
      fields = $sscanf(text, "%s", word);
      if (fields <= 0 || word == "#") begin
        continue;
      end

      kind = -1;
      if (word == "build") begin
        fields = $sscanf(text, "%s %s", word, build);
        if (fields != 2 || build != `FM_GATE_BUILD) fail("the case is for another build");
        build_seen = 1'b1;
        continue;
      end else if (word == "W") begin
        kind   = CmdWrite;
        fields = $sscanf(text, "%s %h %h", word, arg[0], arg[1]) == 3;
      end else if (word == "R") begin
        kind   = CmdRead;
        fields = $sscanf(text, "%s %h %h %h", word, arg[0], arg[1], arg[2]) == 4;
      end else if (word == "S") begin
        kind   = CmdSample;
        fields = $sscanf(text, "%s %h %h %h", word, arg[0], arg[1], arg[2]) == 4;
      end else if (word == "IDLE") begin
        kind   = CmdIdle;
        fields = $sscanf(text, "%s %d", word, arg[0]) == 2;
      end else if (word == "SYNC") begin
        kind   = CmdSync;
        arg[0] = expected_total;
        fields = 1;
      end else if (word == "O") begin
        fields = $sscanf(text, "%s %h %h %h %h", word, arg[0], arg[1], arg[2], arg[3]) == 5;
        if (fields && arg[0] < Contexts && expected_count[arg[0]] < MaxOutputs) begin
          expected_beat[arg[0]*MaxOutputs+expected_count[arg[0]]] = {
            arg[2][0], arg[3][0], arg[1][31:0]
          };
          expected_count[arg[0]] = expected_count[arg[0]] + 1;
          expected_total = expected_total + 1;
        end else begin
          fields = 0;
        end
        kind = CmdOutput;
      end

      // Commands that this testbench does not drive make the case fail rather than pass short
      if (kind < 0 || !fields) begin
        $display("FAIL  case line %0d: cannot replay '%0s'", line_number, word);
        failures = failures + 1;
      end else if (kind != CmdOutput) begin
        if (command_count == MaxCommands) begin
          fail("too many commands in the case file");
        end else begin
          command_kind[command_count] = kind;
          command_arg[command_count][0] = arg[0];
          command_arg[command_count][1] = arg[1];
          command_arg[command_count][2] = arg[2];
          command_count = command_count + 1;
        end
      end
    end
    $fclose(fd);
    if (!build_seen) fail("the case file names no build");
    if (command_count == 0) fail("the case file has no commands");
  endtask

  // Output monitor
  integer seen_count[Contexts];
  integer seen_total = 0;

  initial m_axis_tready = 1'b1;

  always @(posedge clk) begin
    if (watching && m_axis_tvalid === 1'b1 && m_axis_tready) begin
      if ($isunknown(m_axis_tdest) || m_axis_tdest >= Contexts) begin
        fail("output beat for no context");
      end else if (seen_count[m_axis_tdest] >= expected_count[m_axis_tdest]) begin
        fail("output beat beyond the expected ones");
      end else begin
        if ({m_axis_tuser, m_axis_tlast, m_axis_tdata} !==
            expected_beat[m_axis_tdest*MaxOutputs+seen_count[m_axis_tdest]]) begin
          $display("FAIL  cycle %0d: context %0d beat %0d: %b %b %08x, expected %b %b %08x", cycle,
                   m_axis_tdest, seen_count[m_axis_tdest], m_axis_tuser, m_axis_tlast, m_axis_tdata,
                   expected_beat[m_axis_tdest*MaxOutputs+seen_count[m_axis_tdest]][33],
                   expected_beat[m_axis_tdest*MaxOutputs+seen_count[m_axis_tdest]][32],
                   expected_beat[m_axis_tdest*MaxOutputs+seen_count[m_axis_tdest]][31:0]);
          failures = failures + 1;
        end
        seen_count[m_axis_tdest] <= seen_count[m_axis_tdest] + 1;
        seen_total <= seen_total + 1;
      end
    end
  end

  // Register access
  task automatic axil_write(input [19:0] addr, input [31:0] data);
    integer waited;
    logic   address_done;
    logic   data_done;
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hf;
    s_axil_wvalid  <= 1'b1;
    address_done = 1'b0;
    data_done = 1'b0;
    waited = 0;
    while (!(address_done && data_done) && waited < WaitLimit) begin
      @(posedge clk);
      if (s_axil_awready === 1'b1) begin
        address_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wready === 1'b1) begin
        data_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      waited = waited + 1;
    end
    s_axil_bready <= 1'b1;
    do begin
      @(posedge clk);
      waited = waited + 1;
    end while (s_axil_bvalid !== 1'b1 && waited < WaitLimit);
    s_axil_bready <= 1'b0;
    if (waited >= WaitLimit) fail("write timed out");
    else if (s_axil_bresp !== 2'd0) fail("write response is not OKAY");
  endtask

  task automatic axil_read(input [19:0] addr, output [31:0] data, output [1:0] resp);
    integer waited;
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited = waited + 1;
    end while (s_axil_arready !== 1'b1 && waited < WaitLimit);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do begin
      @(posedge clk);
      waited = waited + 1;
    end while (s_axil_rvalid !== 1'b1 && waited < WaitLimit);
    s_axil_rready <= 1'b0;
    data = s_axil_rdata;
    resp = s_axil_rresp;
    if (waited >= WaitLimit) fail("read timed out");
  endtask

  task automatic send_sample(input [CtxBits-1:0] ctx, input [InBeatW-1:0] data, input last);
    integer waited;
    s_axis_tdata  <= data;
    s_axis_tuser  <= ctx;
    s_axis_tlast  <= last;
    s_axis_tvalid <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited = waited + 1;
    end while (s_axis_tready !== 1'b1 && waited < WaitLimit);
    s_axis_tvalid <= 1'b0;
    if (waited >= WaitLimit) fail("sample timed out");
  endtask

  task automatic wait_outputs(input integer count);
    integer waited;
    waited = 0;
    while (seen_total < count && waited < WaitLimit) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (seen_total < count) fail("expected output beats did not arrive");
  endtask

  // Stimulus
  reg     [8*256-1:0] case_path;
  logic   [     31:0] read_data;
  logic   [      1:0] read_resp;
  logic               have_case;
  integer             index;

  initial begin
    for (index = 0; index < Contexts; index = index + 1) begin
      expected_count[index] = 0;
      seen_count[index] = 0;
    end
    have_case = $value$plusargs("case=%s", case_path);
    if (have_case) load_case(case_path);

    // Inputs idle, reset asserted from the first instant
    rst_n = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_araddr = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    s_axis_tvalid = 1'b0;
    repeat (ResetCycles) @(posedge clk);

    // Release, with a read of ID offered in the same cycle
    @(negedge clk);
    rst_n = 1'b1;
    watching = 1'b1;
    axil_read(20'h00000, read_data, read_resp);
    if (read_resp !== 2'd0 || read_data !== IdValue) fail("read of ID in the first cycle failed");
    repeat (KnownCycles) @(posedge clk);

    // Case replay
    for (index = 0; index < command_count; index = index + 1) begin
      case (command_kind[index])
        CmdWrite: axil_write(command_arg[index][0][19:0], command_arg[index][1][31:0]);
        CmdRead: begin
          axil_read(command_arg[index][0][19:0], read_data, read_resp);
          if (read_resp !== 2'd0 ||
              (read_data & command_arg[index][2][31:0]) !== command_arg[index][1][31:0]) begin
            $display("FAIL  cycle %0d: read %05x: %0d %08x mask %08x, expected 0 %08x", cycle,
                     command_arg[index][0][19:0], read_resp, read_data,
                     command_arg[index][2][31:0], command_arg[index][1][31:0]);
            failures = failures + 1;
          end
        end
        CmdSample:
        send_sample(command_arg[index][0][CtxBits-1:0], command_arg[index][1],
                    command_arg[index][2][0]);
        CmdIdle: repeat (command_arg[index][0]) @(posedge clk);
        default: wait_outputs(command_arg[index][0]);
      endcase
    end
    wait_outputs(expected_total);
    repeat (TrailCycles) @(posedge clk);

    $display("gate: %0d cycles, %0d known-output checks, %0d of %0d output beats, %0d failures",
             cycle, checks, seen_total, expected_total, failures);
    if (failures == 0 && checks > KnownCycles && seen_total == expected_total)
      $display("gate: PASS");
    else $display("gate: FAIL");
    $finish;
  end

endmodule
