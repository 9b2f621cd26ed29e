// Classes of the top-level testbench
package fm_tb_pkg;

  import fm_pkg::InBeatW;

  localparam int unsigned MaxContexts = 64;
  localparam real ClockMhz = 320.0;

  // Simulation time is counted in clock periods, not in nanoseconds
  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned ResetSkew = 3;

  // Case file commands
  typedef enum {
    CmdBuild,
    CmdWrite,
    CmdRead,
    CmdSample,
    CmdOutput,
    CmdSync,
    CmdIdle,
    CmdReset,
    CmdQuick,
    CmdHold,
    CmdRelease,
    CmdWaitOutput,
    CmdCompare,
    CmdIgnoreRoom
  } fm_cmd_e;

  typedef struct {
    fm_cmd_e                  kind;
    int                       line;
    string                    build;
    bit [19:0]                addr;
    bit [31:0]                data;
    bit [31:0]                mask;
    bit [1:0]                 resp;
    bit                       check_data;
    bit                       check_range;
    bit [31:0]                high;
    int unsigned              ctx;
    int unsigned              other_ctx;
    bit                       tuser;
    bit                       tlast;
    int unsigned              cycles;
    bit [InBeatW-1:0] sample;
  } fm_command_t;

  typedef struct {
    bit [31:0] data;
    bit        tuser;
    bit        tlast;
    int        line;
  } fm_beat_t;

  typedef struct {
    bit [InBeatW-1:0] data;
    bit               tlast;
    int               line;
  } fm_sample_t;

  typedef struct {
    bit [19:0] addr;
    bit [31:0] data;
    bit [31:0] mask;
    bit [1:0]  resp;
    bit        check_data;
    bit        check_range;
    bit [31:0] high;
    int        line;
  } fm_access_t;

  // Check counts and failure lines
  class fm_log;
    static int unsigned checks;
    static int unsigned failures;
    static int unsigned max_failures = 200;

    static function void pass();
      checks++;
    endfunction

    static function void fail(string text);
      checks++;
      failures++;
      $display("FAIL %s", text);
      if (failures == max_failures) begin
        $display("FAIL stopping after %0d failures", failures);
        $finish;
      end
    endfunction
  endclass

  // Seeded generator, one per component so that adding a draw in one leaves the others alone
  class fm_rng;
    local bit [63:0] state;

    function new(string name, int unsigned seed);
      bit [63:0] hash;

      // FNV-1a of the name, mixed with the test seed
      hash = 64'hcbf29ce484222325;
      foreach (name[i]) begin
        hash ^= 64'(name[i]);
        hash *= 64'h100000001b3;
      end
      state = hash ^ {32'(seed) * 32'h9e3779b9, 32'(seed)};
      if (state == 0) state = 64'h1;
    endfunction

    // xorshift64*
    function bit [31:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545f4914f6cdd1d) >> 32);
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Case file reader
  class fm_case;
    string path;
    string name;
    string build;
    fm_command_t commands[$];
    int unsigned outputs;
    int unsigned data_beats;

    // CMP pairs, the one-antenna context first
    int unsigned compare_one[$];
    int unsigned compare_two[$];

    local int unsigned rejects;

    local function void reject(int line, string text);
      rejects++;
      fm_log::fail($sformatf("%s line %0d: %s", path, line, text));
    endfunction

    local function string strip(string text);
      int first;
      int last;
      first = 0;
      last  = text.len() - 1;
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == "#") begin
          last = i - 1;
          break;
        end
      end
      while (first <= last && (text[first] == " " || text[first] == "\t")) first++;
      while (last >= first && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                               text[last] == "\r"))
      last--;
      if (last < first) return "";
      return text.substr(first, last);
    endfunction

    local function string base_name(string file);
      int start;
      int stop;
      start = 0;
      stop  = file.len() - 1;
      for (int i = 0; i < file.len(); i++) if (file[i] == "/") start = i + 1;
      if (file.len() > 4 && file.substr(file.len() - 4, file.len() - 1) == ".vec")
        stop = file.len() - 5;
      return file.substr(start, stop);
    endfunction

    local function void split(string text, ref string words[$]);
      int first;
      words.delete();
      first = -1;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == " " || text[i] == "\t") begin
          if (first >= 0) words.push_back(text.substr(first, i - 1));
          first = -1;
        end else if (first < 0) begin
          first = i;
        end
      end
    endfunction

    // Hex without 0x, or decimal, at most width bits
    local function bit number(string word, bit hex, int unsigned width, output bit [63:0] value);
      bit [63:0] wide;
      int digit;
      wide  = 0;
      value = 0;
      if (word.len() == 0) return 0;
      foreach (word[i]) begin
        if (word[i] >= "0" && word[i] <= "9") digit = int'(word[i]) - 48;
        else if (hex && word[i] >= "a" && word[i] <= "f") digit = int'(word[i]) - 87;
        else if (hex && word[i] >= "A" && word[i] <= "F") digit = int'(word[i]) - 55;
        else return 0;
        wide = wide * (hex ? 16 : 10) + 64'(digit);
        if (wide >> width != 0) return 0;
      end
      value = wide;
      return 1;
    endfunction

    // A compared context appears in one CMP only and has no O lines
    local function bit compare_rules();
      int unsigned uses[MaxContexts];
      bit ok;
      ok = 1'b1;
      foreach (compare_one[i]) begin
        uses[compare_one[i]]++;
        uses[compare_two[i]]++;
      end
      foreach (uses[ctx]) begin
        if (uses[ctx] > 1) begin
          reject(0, $sformatf("context %0d is named by more than one CMP", ctx));
          ok = 1'b0;
        end
      end
      foreach (commands[i]) begin
        if (commands[i].kind == CmdOutput && uses[commands[i].ctx] != 0) begin
          reject(commands[i].line, $sformatf(
                 "context %0d is compared by CMP and cannot have O lines", commands[i].ctx));
          ok = 1'b0;
          break;
        end
      end
      return ok;
    endfunction

    // Returns 0 when the file is missing or has a line that does not parse
    function bit load(string file, string expected_build, int unsigned contexts);
      int fd;
      int line;
      string text;
      string words[$];
      bit [31:0] field[4];
      bit [63:0] wide;
      bit [InBeatW-1:0] sample;
      int fields;
      bit ok;
      bit line_ok;
      fm_command_t cmd;

      path = file;
      name = base_name(file);
      ok   = 1'b1;
      fd   = $fopen(file, "r");
      if (fd == 0) begin
        fm_log::fail($sformatf("cannot open case file '%s'", file));
        return 0;
      end

      line = 0;
      while (!$feof(
          fd
      )) begin
        text = "";
        if ($fgets(text, fd) == 0) break;
        line++;
        split(strip(text), words);
        if (words.size() == 0) continue;
        cmd = '{kind: CmdSync, line: line, build: "", default: 0};

        // Operands after the command word. A sample takes both antennas' halves.
        line_ok = 1'b1;
        fields = words.size() - 1;
        sample = '0;
        for (int i = 0; i < fields && i < 4; i++) begin
          if (!number(
                  words[i+1],
                  !(words[0] inside {"IDLE", "RESET"}),
                  (words[0] == "S" && i == 1) ? InBeatW : 32,
                  wide
              ))
            line_ok = words[0] == "build";
          field[i] = wide[31:0];
          if (i == 1) sample = wide[InBeatW-1:0];
        end

        case (words[0])
          "build": begin
            cmd.kind = CmdBuild;
            if (fields == 1) cmd.build = words[1];
            line_ok = fields == 1 && (cmd.build == "large" || cmd.build == "small");
          end
          "W", "WE": begin
            cmd.kind = CmdWrite;
            cmd.addr = field[0][19:0];
            cmd.data = field[1];
            cmd.resp = (words[0] == "WE") ? field[2][1:0] : 2'd0;
            line_ok &= fields == ((words[0] == "WE") ? 3 : 2) && field[0] <= 32'hfffff;
            if (words[0] == "WE") line_ok &= field[2] <= 3;
          end
          "R": begin
            cmd.kind = CmdRead;
            cmd.addr = field[0][19:0];
            cmd.data = field[1];
            cmd.mask = field[2];
            cmd.check_data = 1'b1;
            line_ok &= fields == 3 && field[0] <= 32'hfffff;
          end
          "RR": begin
            cmd.kind = CmdRead;
            cmd.addr = field[0][19:0];
            cmd.data = field[1];
            cmd.high = field[2];
            cmd.check_range = 1'b1;
            line_ok &= fields == 3 && field[0] <= 32'hfffff && field[1] <= field[2];
          end
          "RE": begin
            cmd.kind = CmdRead;
            cmd.addr = field[0][19:0];
            cmd.resp = field[1][1:0];
            line_ok &= fields == 2 && field[0] <= 32'hfffff && field[1] <= 3;
          end
          "S": begin
            cmd.kind   = CmdSample;
            cmd.ctx    = field[0];
            cmd.sample = sample;
            cmd.tlast  = field[2][0];
            line_ok &= fields == 3 && field[0] < contexts && field[2] <= 1;
          end
          "O": begin
            cmd.kind  = CmdOutput;
            cmd.ctx   = field[0];
            cmd.data  = field[1];
            cmd.tuser = field[2][0];
            cmd.tlast = field[3][0];
            line_ok &= fields == 4 && field[0] < contexts && field[2] <= 1 && field[3] <= 1;
            outputs++;
            if (!cmd.tuser) data_beats++;
          end
          "SYNC": begin
            cmd.kind = CmdSync;
            line_ok &= fields == 0;
          end
          "CMP": begin
            cmd.kind = CmdCompare;
            cmd.ctx = field[0];
            cmd.other_ctx = field[1];
            line_ok &= fields == 2 && field[0] < contexts && field[1] < contexts &&
                field[0] != field[1];
            if (line_ok) begin
              compare_one.push_back(cmd.ctx);
              compare_two.push_back(cmd.other_ctx);
            end
          end
          "IDLE", "RESET": begin
            cmd.kind   = (words[0] == "IDLE") ? CmdIdle : CmdReset;
            cmd.cycles = field[0];
            line_ok &= fields == 1 && (cmd.kind == CmdIdle || field[0] != 0);
          end
          "IGNORE_ROOM": begin
            cmd.kind = CmdIgnoreRoom;
            cmd.ctx  = field[0];
            cmd.data = field[1];
            line_ok &= fields == 2 && field[0] < contexts && field[1] <= 1;
          end
          "QUICK", "HOLD", "RELEASE", "WAIT_OUTPUT": begin
            case (words[0])
              "QUICK": cmd.kind = CmdQuick;
              "HOLD": cmd.kind = CmdHold;
              "RELEASE": cmd.kind = CmdRelease;
              default: cmd.kind = CmdWaitOutput;
            endcase
            line_ok &= fields == 0;
          end
          default: line_ok = 1'b0;
        endcase

        if (!line_ok) reject(line, $sformatf("cannot parse '%s'", strip(text)));
        if (line_ok && cmd.kind == CmdBuild && commands.size() != 0)
          reject(line, "build must be the first command");
        if (line_ok && cmd.kind != CmdBuild && commands.size() == 0)
          reject(line, "the first command must be build");
        ok &= line_ok && ((cmd.kind == CmdBuild) == (commands.size() == 0));
        commands.push_back(cmd);

        if (cmd.kind == CmdBuild && line_ok && cmd.build != expected_build) begin
          reject(line, $sformatf(
                 "the case is for the %s build, the testbench runs the %s build",
                 cmd.build,
                 expected_build
                 ));
          ok = 1'b0;
          break;
        end
        if (rejects == 10) begin
          fm_log::fail($sformatf("%s: further lines not read", path));
          break;
        end
      end
      $fclose(fd);

      if (commands.size() == 0) begin
        reject(line, "no commands");
        ok = 1'b0;
      end else begin
        build = commands[0].build;
      end
      ok &= compare_rules();
      return ok;
    endfunction
  endclass

  // AXI4-Lite master with random valid and ready delays
  class fm_axil_driver;
    virtual fm_tb_if vif;
    fm_rng rng;
    int unsigned max_delay;

    // Set by reset so that the next access starts in the first cycle after it
    bit quick;
    int unsigned checks;

    // Back-to-back mode: a run of writes or a run of reads is issued without waiting for
    // the responses, and valid stays high from one transfer to the next. Both response
    // readies drop for the first StallCycles cycles of every StallWindow, so that two
    // responses queue in the slave and then leave in consecutive cycles.
    bit back_to_back;
    localparam int unsigned StallWindow = 16;
    localparam int unsigned StallCycles = 7;
    local int unsigned window_cycle;
    local fm_access_t address_queue[$];
    local fm_access_t data_queue[$];
    local fm_access_t read_queue[$];
    local fm_access_t write_responses[$];
    local fm_access_t read_responses[$];
    local bit address_on;
    local bit data_on;
    local bit read_on;
    local bit responses_ready;

    // Set by an injected reset so that no task waits for a response any longer
    bit abandon;

    function new(virtual fm_tb_if vif, int unsigned seed);
      this.vif = vif;
      rng = new("axil", seed);
      max_delay = 3;
    endfunction

    function void park();
      vif.cb.s_axil_awvalid <= 1'b0;
      vif.cb.s_axil_wvalid  <= 1'b0;
      vif.cb.s_axil_bready  <= 1'b0;
      vif.cb.s_axil_arvalid <= 1'b0;
      vif.cb.s_axil_rready  <= 1'b0;
      vif.cb.s_axil_awaddr  <= 20'(rng.next());
      vif.cb.s_axil_wdata   <= rng.next();
      vif.cb.s_axil_wstrb   <= 4'(rng.next());
      vif.cb.s_axil_araddr  <= 20'(rng.next());
    endfunction

    local function int unsigned delay();
      if (quick) return 0;
      return rng.below(max_delay + 1);
    endfunction

    function int unsigned outstanding();
      return write_responses.size() + read_responses.size();
    endfunction

    // Reset drops every access not yet answered
    function void flush();
      address_queue.delete();
      data_queue.delete();
      read_queue.delete();
      write_responses.delete();
      read_responses.delete();
      address_on = 1'b0;
      data_on = 1'b0;
      read_on = 1'b0;
      abandon = 1'b0;
    endfunction

    local function void check_write(fm_access_t access, bit [1:0] resp);
      if (resp != access.resp)
        fm_log::fail($sformatf(
                     "line %0d: write %05x data %08x: bresp %0d, expected %0d",
                     access.line,
                     access.addr,
                     access.data,
                     resp,
                     access.resp
                     ));
      else fm_log::pass();
      checks++;
    endfunction

    local function void check_read(fm_access_t access, bit [1:0] resp, bit [31:0] seen);
      if (resp != access.resp)
        fm_log::fail($sformatf(
                     "line %0d: read %05x: rresp %0d, expected %0d",
                     access.line,
                     access.addr,
                     resp,
                     access.resp
                     ));
      else if (access.check_data && (seen & access.mask) != access.data)
        fm_log::fail($sformatf(
                     "line %0d: read %05x: data %08x mask %08x, expected %08x",
                     access.line,
                     access.addr,
                     seen,
                     access.mask,
                     access.data
                     ));
      else if (access.check_range && (seen < access.data || seen > access.high))
        fm_log::fail($sformatf(
                     "line %0d: read %05x: data %08x, expected %08x to %08x",
                     access.line,
                     access.addr,
                     seen,
                     access.data,
                     access.high
                     ));
      else fm_log::pass();
      checks++;
    endfunction

    // Cycle loop of the back-to-back mode
    task run();
      forever begin
        @(vif.cb);

        // Transfers of the cycle that ended at this edge
        if (vif.cb.rst_n) begin
          if (address_on && vif.cb.s_axil_awready) void'(address_queue.pop_front());
          if (data_on && vif.cb.s_axil_wready) void'(data_queue.pop_front());
          if (read_on && vif.cb.s_axil_arready) void'(read_queue.pop_front());
          if (responses_ready && vif.cb.s_axil_bvalid) begin
            if (write_responses.size() == 0)
              fm_log::fail("write response with no write outstanding in the driver");
            else check_write(write_responses.pop_front(), vif.cb.s_axil_bresp);
          end
          if (responses_ready && vif.cb.s_axil_rvalid) begin
            if (read_responses.size() == 0)
              fm_log::fail("read response with no read outstanding in the driver");
            else check_read(read_responses.pop_front(), vif.cb.s_axil_rresp, vif.cb.s_axil_rdata);
          end
        end

        // Next transfers
        address_on = address_queue.size() != 0;
        data_on = data_queue.size() != 0;
        read_on = read_queue.size() != 0;
        responses_ready = window_cycle >= StallCycles;
        window_cycle = (window_cycle + 1) % StallWindow;
        vif.cb.s_axil_awvalid <= address_on;
        vif.cb.s_axil_awaddr  <= address_on ? address_queue[0].addr : 20'(rng.next());
        vif.cb.s_axil_wvalid  <= data_on;
        vif.cb.s_axil_wdata   <= data_on ? data_queue[0].data : rng.next();
        vif.cb.s_axil_wstrb   <= data_on ? 4'hf : 4'(rng.next());
        vif.cb.s_axil_arvalid <= read_on;
        vif.cb.s_axil_araddr  <= read_on ? read_queue[0].addr : 20'(rng.next());
        vif.cb.s_axil_bready  <= responses_ready;
        vif.cb.s_axil_rready  <= responses_ready;
      end
    endtask

    task drain();
      while (outstanding() != 0 && !abandon) @(vif.cb);
    endtask

    // Reads and writes are not ordered against each other, so a change of direction
    // waits for the responses of the other direction.
    task post(fm_access_t access, bit is_write);
      if (is_write) begin
        while (read_responses.size() != 0 && !abandon) @(vif.cb);
        address_queue.push_back(access);
        data_queue.push_back(access);
        write_responses.push_back(access);
      end else begin
        while (write_responses.size() != 0 && !abandon) @(vif.cb);
        read_queue.push_back(access);
        read_responses.push_back(access);
      end
    endtask

    local task send_address(bit [19:0] addr, int unsigned wait_cycles);
      repeat (wait_cycles) @(vif.cb);
      vif.cb.s_axil_awaddr  <= addr;
      vif.cb.s_axil_awvalid <= 1'b1;
      do @(vif.cb); while (!vif.cb.s_axil_awready);
      vif.cb.s_axil_awvalid <= 1'b0;
      vif.cb.s_axil_awaddr  <= 20'(rng.next());
    endtask

    local task send_data(bit [31:0] data, int unsigned wait_cycles);
      repeat (wait_cycles) @(vif.cb);
      vif.cb.s_axil_wdata  <= data;
      vif.cb.s_axil_wstrb  <= 4'hf;
      vif.cb.s_axil_wvalid <= 1'b1;
      do @(vif.cb); while (!vif.cb.s_axil_wready);
      vif.cb.s_axil_wvalid <= 1'b0;
      vif.cb.s_axil_wdata  <= rng.next();
      vif.cb.s_axil_wstrb  <= 4'(rng.next());
    endtask

    // Ready is raised either ahead of valid or some cycles after it
    local task take_write_response(output bit [1:0] resp);
      bit early;
      int unsigned lag;
      early = rng.chance(50);
      lag   = rng.below(max_delay + 1);
      if (early) vif.cb.s_axil_bready <= 1'b1;
      do @(vif.cb); while (!vif.cb.s_axil_bvalid);
      if (!early) begin
        repeat (lag) @(vif.cb);
        vif.cb.s_axil_bready <= 1'b1;
        @(vif.cb);
      end
      resp = vif.cb.s_axil_bresp;
      vif.cb.s_axil_bready <= 1'b0;
    endtask

    task write(bit [19:0] addr, bit [31:0] data, bit [1:0] expected, int line);
      bit [1:0] resp;
      int unsigned order;
      int unsigned first_wait;
      int unsigned second_wait;

      order = rng.below(3);
      first_wait = delay();
      second_wait = rng.below(max_delay + 1);
      quick = 1'b0;
      case (order)
        0: begin
          send_address(addr, first_wait);
          send_data(data, second_wait);
        end
        1: begin
          send_data(data, first_wait);
          send_address(addr, second_wait);
        end
        default: begin
          fork
            send_address(addr, first_wait);
            send_data(data, first_wait);
          join
        end
      endcase
      take_write_response(resp);

      if (resp != expected)
        fm_log::fail($sformatf(
                     "line %0d: write %05x data %08x: bresp %0d, expected %0d",
                     line,
                     addr,
                     data,
                     resp,
                     expected
                     ));
      else fm_log::pass();
      checks++;
    endtask

    task read(bit [19:0] addr, bit check_data, bit [31:0] data, bit [31:0] mask, bit [1:0] expected,
              int line, bit check_range = 1'b0, bit [31:0] high = '0);
      bit early;
      int unsigned lag;
      bit [1:0] resp;
      bit [31:0] seen;

      repeat (delay()) @(vif.cb);
      quick = 1'b0;
      vif.cb.s_axil_araddr  <= addr;
      vif.cb.s_axil_arvalid <= 1'b1;
      do @(vif.cb); while (!vif.cb.s_axil_arready);
      vif.cb.s_axil_arvalid <= 1'b0;
      vif.cb.s_axil_araddr  <= 20'(rng.next());

      early = rng.chance(50);
      lag   = rng.below(max_delay + 1);
      if (early) vif.cb.s_axil_rready <= 1'b1;
      do @(vif.cb); while (!vif.cb.s_axil_rvalid);
      if (!early) begin
        repeat (lag) @(vif.cb);
        vif.cb.s_axil_rready <= 1'b1;
        @(vif.cb);
      end
      resp = vif.cb.s_axil_rresp;
      seen = vif.cb.s_axil_rdata;
      vif.cb.s_axil_rready <= 1'b0;

      if (resp != expected)
        fm_log::fail($sformatf(
                     "line %0d: read %05x: rresp %0d, expected %0d", line, addr, resp, expected));
      else if (check_data && (seen & mask) != data)
        fm_log::fail(
            $sformatf(
            "line %0d: read %05x: data %08x mask %08x, expected %08x", line, addr, seen, mask, data
            ));
      else if (check_range && (seen < data || seen > high))
        fm_log::fail(
            $sformatf(
            "line %0d: read %05x: data %08x, expected %08x to %08x", line, addr, seen, data, high));
      else fm_log::pass();
      checks++;
    endtask
  endclass

  // Sample source, interleaving contexts at random with gaps
  class fm_stream_source;
    virtual fm_tb_if vif;
    fm_rng rng;
    int unsigned contexts;
    int unsigned gap_percent;
    bit ignore_room;

    // IGNORE_ROOM sends the samples of one context whatever its room says
    bit ignore_room_of[MaxContexts];

    fm_sample_t pending[MaxContexts][$];
    int unsigned queued;
    bit quick;
    bit flushing;

    // Beat on the bus
    bit offering;
    bit held;
    int unsigned offer_ctx;
    fm_sample_t offer;
    time offer_time;
    int unsigned high_edges;

    longint unsigned accepted;
    time first_accept;
    bit accepted_any;

    function new(virtual fm_tb_if vif, int unsigned seed, int unsigned contexts);
      this.vif = vif;
      this.contexts = contexts;
      rng = new("stream", seed);
    endfunction

    function void push(int unsigned ctx, bit [InBeatW-1:0] data, bit tlast, int line);
      pending[ctx].push_back('{data: data, tlast: tlast, line: line});
      queued++;
    endfunction

    // Drop every beat not yet accepted, including the one on the bus
    function void flush();
      foreach (pending[ctx]) pending[ctx].delete();
      queued   = 0;
      flushing = 1'b1;
    endfunction

    function bit idle();
      return queued == 0;
    endfunction

    // One draw fills both halves, so the generator's sequence is that of one antenna
    local function void drive_idle();
      bit [31:0] noise;
      noise = rng.next();
      vif.cb.s_axis_tvalid <= 1'b0;
      vif.cb.s_axis_tdata  <= InBeatW'({noise[31:8], noise[23:0]});
      vif.cb.s_axis_tuser  <= 6'(rng.next());
      vif.cb.s_axis_tlast  <= 1'(rng.next());
    endfunction

    local function void drive_offer();
      vif.cb.s_axis_tvalid <= 1'b1;
      vif.cb.s_axis_tdata  <= offer.data;
      vif.cb.s_axis_tuser  <= 6'(offer_ctx);
      vif.cb.s_axis_tlast  <= offer.tlast;
    endfunction

    // Puts the head of ctx on the bus in the cycle that starts at this edge. The caller
    // runs in the same time step as the run loop, in either order, so offer_time keeps
    // the loop from taking this edge as the beat's handshake.
    function void offer_now(int unsigned ctx, bit after_reset);
      if (offering) begin
        fm_log::fail($sformatf(
                     "line %0d: the sample cannot go out at once, a beat of context %0d is on the bus",
                     pending[ctx][0].line,
                     offer_ctx
                     ));
        return;
      end
      if (!after_reset && !ignore_room && !ignore_room_of[ctx] && !vif.cb.s_axis_room[ctx]) begin
        fm_log::fail($sformatf(
                     "line %0d: the sample cannot go out at once, context %0d has no room",
                     pending[ctx][0].line,
                     ctx
                     ));
        return;
      end
      offer_ctx = ctx;
      offer = pending[ctx][0];
      offering = 1'b1;
      held = 1'b0;
      quick = 1'b0;
      offer_time = $time;
      drive_offer();
    endfunction

    task run();
      int unsigned ready_ctx[MaxContexts];
      int unsigned ready_count;
      int unsigned pick;
      bit on_bus;

      drive_idle();
      forever begin
        @(vif.cb);
        high_edges = vif.cb.rst_n ? high_edges + 1 : 0;

        // Handshake of the beat offered since the last edge. A beat that offer_now put on
        // the bus at this very edge has not been seen by the engine yet.
        on_bus = offering && offer_time != $time;
        if (on_bus && vif.cb.rst_n && vif.cb.s_axis_tready && !flushing) begin
          if (!accepted_any) first_accept = $time;
          accepted_any = 1'b1;
          accepted++;
          void'(pending[offer_ctx].pop_front());
          queued--;
          offering = 1'b0;
        end else if (on_bus && !flushing && !ignore_room && !ignore_room_of[offer_ctx] &&
                     high_edges > 3 && !held) begin
          held = 1'b1;
          fm_log::fail($sformatf(
                       "s_axis_tready low for a beat of context %0d offered with room (line %0d)",
                       offer_ctx,
                       offer.line
                       ));
        end

        if (flushing) begin
          offering = 1'b0;
          flushing = 1'b0;
        end
        if (high_edges > 3) quick = 1'b0;

        // Next beat, context chosen at random among those allowed to send
        if (!offering && queued != 0 && (quick || !rng.chance(gap_percent))) begin
          ready_count = 0;
          for (int unsigned ctx = 0; ctx < contexts; ctx++) begin
            if (pending[ctx].size() != 0 &&
                (ignore_room || ignore_room_of[ctx] || quick || vif.cb.s_axis_room[ctx])) begin
              ready_ctx[ready_count] = ctx;
              ready_count++;
            end
          end
          if (ready_count != 0) begin
            pick = rng.below(ready_count);
            offer_ctx = ready_ctx[pick];
            offer = pending[offer_ctx][0];
            offering = 1'b1;
            held = 1'b0;
            quick = 1'b0;
            offer_time = $time;
          end
        end

        if (offering) drive_offer();
        else drive_idle();
      end
    endtask
  endclass

  // Expected beats per context, compared in order within each context
  class fm_scoreboard;
    int unsigned contexts;
    fm_beat_t expected[MaxContexts][$];
    int unsigned index[MaxContexts];
    int unsigned waiting;
    longint unsigned compared;
    longint unsigned mismatches;
    longint unsigned observed;
    time last_beat;

    // Contexts named by CMP keep their beats for the comparison at the end
    bit recorded[MaxContexts];
    fm_beat_t record[MaxContexts][$];
    int unsigned records_due[MaxContexts];
    int unsigned records_seen[MaxContexts];
    longint unsigned pair_compared;

    function new(int unsigned contexts);
      this.contexts = contexts;
    endfunction

    // A status record is due for every burst that ends with TLAST
    function void expect_record(int unsigned ctx);
      records_due[ctx]++;
    endfunction

    function void expect_beat(int unsigned ctx, bit [31:0] data, bit tuser, bit tlast, int line);
      expected[ctx].push_back('{data: data, tuser: tuser, tlast: tlast, line: line});
      waiting++;
    endfunction

    function void flush();
      foreach (expected[ctx]) expected[ctx].delete();
      foreach (record[ctx]) record[ctx].delete();
      records_due = '{default: 0};
      records_seen = '{default: 0};
      waiting = 0;
    endfunction

    function bit empty();
      for (int unsigned ctx = 0; ctx < contexts; ctx++) begin
        if (recorded[ctx] && records_seen[ctx] < records_due[ctx]) return 0;
      end
      return waiting == 0;
    endfunction

    function void observe(int unsigned ctx, bit [31:0] data, bit tuser, bit tlast);
      fm_beat_t want;
      last_beat = $time;
      observed++;
      if (ctx < contexts && recorded[ctx]) begin
        record[ctx].push_back('{data: data, tuser: tuser, tlast: tlast, line: 0});
        if (tuser && tlast) records_seen[ctx]++;
        return;
      end
      if (ctx >= contexts || expected[ctx].size() == 0) begin
        fm_log::fail($sformatf(
                     "ctx %0d beat %0d: extra beat tdata %08x tuser %0d tlast %0d",
                     ctx,
                     index[ctx],
                     data,
                     tuser,
                     tlast
                     ));
        mismatches++;
        if (ctx < contexts) index[ctx]++;
        return;
      end
      want = expected[ctx].pop_front();
      waiting--;
      compared++;
      if (want.data != data || want.tuser != tuser || want.tlast != tlast) begin
        fm_log::fail($sformatf(
                     "ctx %0d beat %0d (line %0d): expected tdata %08x tuser %0d tlast %0d, seen tdata %08x tuser %0d tlast %0d",
                     ctx,
                     index[ctx],
                     want.line,
                     want.data,
                     want.tuser,
                     want.tlast,
                     data,
                     tuser,
                     tlast
                     ));
        mismatches++;
      end else begin
        fm_log::pass();
      end
      index[ctx]++;
    endfunction

    // One line per context still waiting for beats
    function void report_missing();
      for (int unsigned ctx = 0; ctx < contexts; ctx++) begin
        if (recorded[ctx] && records_seen[ctx] < records_due[ctx])
          fm_log::fail($sformatf(
                       "ctx %0d (CMP): %0d of %0d status records seen",
                       ctx,
                       records_seen[ctx],
                       records_due[ctx]
                       ));
        if (expected[ctx].size() != 0)
          fm_log::fail($sformatf(
                       "ctx %0d beat %0d (line %0d): expected tdata %08x tuser %0d tlast %0d, seen nothing (%0d beats missing)",
                       ctx,
                       index[ctx],
                       expected[ctx][0].line,
                       expected[ctx][0].data,
                       expected[ctx][0].tuser,
                       expected[ctx][0].tlast,
                       expected[ctx].size()
                       ));
      end
    endfunction

    // A tap beat may sit at another place of the record, so its tlast is not compared
    local function void pair_beat(int unsigned one, int unsigned two, int unsigned burst,
                                  string what, fm_beat_t want, fm_beat_t seen,
                                  ref int unsigned reported, input bit moved = 1'b0);
      pair_compared++;
      if (want.data == seen.data && want.tuser == seen.tuser &&
          (moved || want.tlast == seen.tlast)) begin
        fm_log::pass();
        return;
      end
      reported++;
      fm_log::fail($sformatf(
                   "CMP %0d %0d burst %0d %s: ctx %0d has tdata %08x tuser %0d tlast %0d, ctx %0d has tdata %08x tuser %0d tlast %0d",
                   one,
                   two,
                   burst,
                   what,
                   one,
                   want.data,
                   want.tuser,
                   want.tlast,
                   two,
                   seen.data,
                   seen.tuser,
                   seen.tlast
                   ));
    endfunction

    // Burst by burst: the same data beats, status beats 0 to 2 equal, and each antenna's taps
    // (and filter taps) of the two-antenna context equal to the one-antenna context's. The
    // record length tells the filter beats (F more) and the timing beats (the last 2) apart.
    function void compare_pair(int unsigned one, int unsigned two, int unsigned taps,
                               int unsigned ff_taps);
      int unsigned i;
      int unsigned j;
      int unsigned burst;
      int unsigned length;
      int unsigned other_length;
      int unsigned extra;
      int unsigned half;
      int unsigned ff_half;
      int unsigned reported;

      half = taps / 2;
      ff_half = ff_taps / 2;
      i = 0;
      j = 0;
      burst = 0;
      reported = 0;
      while (i < record[one].size() || j < record[two].size()) begin
        // Data beats
        while (i < record[one].size() && j < record[two].size() && !record[one][i].tuser &&
               !record[two][j].tuser) begin
          pair_beat(one, two, burst, $sformatf("data beat at %0d", i), record[one][i],
                    record[two][j], reported);
          i++;
          j++;
        end
        if (i < record[one].size() && j < record[two].size() &&
            record[one][i].tuser != record[two][j].tuser) begin
          fm_log::fail($sformatf(
                       "CMP %0d %0d burst %0d: the data beats differ in number (ctx %0d beat %0d, ctx %0d beat %0d)",
                       one,
                       two,
                       burst,
                       one,
                       i,
                       two,
                       j
                       ));
          return;
        end

        // Status record
        length = 0;
        while (i + length < record[one].size() && !record[one][i+length].tlast) length++;
        other_length = 0;
        while (j + other_length < record[two].size() && !record[two][j+other_length].tlast)
        other_length++;
        if (i + length >= record[one].size() || j + other_length >= record[two].size()) begin
          fm_log::fail($sformatf(
                       "CMP %0d %0d burst %0d: ctx %0d has %0d beats left and ctx %0d %0d, not both a whole burst",
                       one,
                       two,
                       burst,
                       one,
                       record[one].size() - i,
                       two,
                       record[two].size() - j
                       ));
          return;
        end
        length++;
        other_length++;
        extra = length - 3 - taps;
        if (length != other_length || length < 3 + taps ||
            !(extra == 0 || extra == 2 || extra == ff_taps || extra == ff_taps + 2)) begin
          fm_log::fail($sformatf(
                       "CMP %0d %0d burst %0d: status records of %0d and %0d beats",
                       one,
                       two,
                       burst,
                       length,
                       other_length
                       ));
          return;
        end
        for (int unsigned k = 0; k < 3; k++) begin
          pair_beat(one, two, burst, $sformatf("status beat %0d", k), record[one][i+k],
                    record[two][j+k], reported);
        end
        for (int unsigned k = 0; k < half; k++) begin
          for (int unsigned a = 0; a < 2; a++) begin
            pair_beat(one, two, burst, $sformatf("tap %0d against antenna %0d tap %0d", k, a, k),
                      record[one][i+3+k], record[two][j+3+a*half+k], reported, 1'b1);
          end
        end
        if (extra >= ff_taps) begin
          for (int unsigned k = 0; k < ff_half; k++) begin
            for (int unsigned a = 0; a < 2; a++) begin
              pair_beat(one, two, burst, $sformatf(
                        "filter tap %0d against antenna %0d filter tap %0d", k, a, k),
                        record[one][i+3+taps+k], record[two][j+3+taps+a*ff_half+k], reported, 1'b1);
            end
          end
        end
        if (extra == 2 || extra == ff_taps + 2) begin
          for (int unsigned k = length - 2; k < length; k++) begin
            pair_beat(one, two, burst, $sformatf("timing beat %0d", k), record[one][i+k],
                      record[two][j+k], reported);
          end
        end
        i += length;
        j += length;
        burst++;
      end
      if (burst == 0) fm_log::fail($sformatf("CMP %0d %0d: no burst to compare", one, two));
      $display("CMP %0d %0d: %0d bursts compared, %0d mismatching beats", one, two, burst,
               reported);
    endfunction
  endclass

  // Output sink with random backpressure, and the monitor feeding the scoreboard
  class fm_stream_sink;
    virtual fm_tb_if vif;
    fm_rng rng;
    fm_scoreboard scoreboard;
    int unsigned stall_percent;
    bit ready;

    // HOLD keeps m_axis_tready low until RELEASE
    bit hold;
    int unsigned held_edges;

    function new(virtual fm_tb_if vif, int unsigned seed, fm_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
      rng = new("sink", seed);
    endfunction

    task run();
      ready = !rng.chance(stall_percent);
      vif.cb.m_axis_tready <= ready;
      forever begin
        @(vif.cb);
        if (vif.cb.rst_n && vif.cb.m_axis_tvalid && ready)
          scoreboard.observe(int'(vif.cb.m_axis_tdest), vif.cb.m_axis_tdata, vif.cb.m_axis_tuser,
                             vif.cb.m_axis_tlast);
        held_edges = (hold && !ready) ? held_edges + 1 : 0;
        ready = !rng.chance(stall_percent) && !hold;
        vif.cb.m_axis_tready <= ready;
      end
    endtask
  endclass

  // Random second-antenna halves in the samples of one-antenna contexts (+high_half_seed=<n>
  // with +high_half_ctx=<ctx>,<ctx>... or all). They replace whatever high half the case gives,
  // and the expected beats stay those of the case.
  class fm_high_half;
    localparam int unsigned Half = InBeatW / 2;

    fm_rng rng;
    bit enabled;
    bit named[MaxContexts];
    longint unsigned filled;

    function new(int unsigned contexts);
      int unsigned seed;
      string list;
      string word;
      bit any;
      enabled = $value$plusargs("high_half_seed=%d", seed);
      if (!enabled) return;
      rng  = new("high_half", seed);
      list = "";
      void'($value$plusargs("high_half_ctx=%s", list));
      any = 1'b0;
      if (list == "") begin
        fm_log::fail("+high_half_seed needs +high_half_ctx=<ctx>,<ctx>... or all");
        enabled = 1'b0;
        return;
      end
      if (list == "all") begin
        for (int unsigned ctx = 0; ctx < contexts; ctx++) named[ctx] = 1'b1;
        any = contexts != 0;
      end else begin
        word = "";
        for (int i = 0; i <= list.len(); i++) begin
          if (i == list.len() || list[i] == ",") begin
            if (word.len() == 0 || word.atoi() >= int'(contexts) || $sformatf(
                    "%0d", word.atoi()
                ) != word) begin
              fm_log::fail($sformatf("+high_half_ctx=%s: '%s' is not a context", list, word));
              enabled = 1'b0;
              return;
            end
            named[word.atoi()] = 1'b1;
            any = 1'b1;
            word = "";
          end else begin
            word = {word, list.substr(i, i)};
          end
        end
      end
      if (!any) begin
        fm_log::fail("+high_half_seed needs +high_half_ctx=<ctx>,<ctx>... or all");
        enabled = 1'b0;
      end
    endfunction

    function bit [InBeatW-1:0] fill(int unsigned ctx, bit [InBeatW-1:0] data);
      if (!enabled || !named[ctx]) return data;
      filled++;
      return {Half'(rng.next()), data[Half-1:0]};
    endfunction

    // A run that filled nothing has not tested anything
    function void report();
      if (!enabled) return;
      $display("HIGH_HALF %0d sample beats given a random second-antenna half", filled);
      if (filled == 0) fm_log::fail("+high_half_seed: no sample of the named contexts");
      else fm_log::pass();
    endfunction
  endclass

  // Runs one case file against the engine
  class fm_env;
    virtual fm_tb_if vif;
    string build;
    int unsigned contexts;

    int unsigned seed;
    int unsigned timeout_cycles;
    int unsigned stall_cycles;
    int unsigned drain_cycles;
    int unsigned reset_cycles;
    real throughput_target;
    bit measure;

    // Injected reset: cycles after the first accepted sample, then the case runs again
    int unsigned reset_after;
    bit inject;
    bit reset_due;
    bit injected;

    fm_case test_case;
    fm_axil_driver axil;
    fm_stream_source source;
    fm_stream_sink sink;
    fm_scoreboard scoreboard;
    fm_high_half high_half;
    int current_line;

    // The next sample goes out at once: after a reset, or after the command before QUICK
    bit prompt;
    bit prompt_after_reset;

    function new(virtual fm_tb_if vif, string build, int unsigned contexts);
      this.vif = vif;
      this.build = build;
      this.contexts = contexts;
    endfunction

    local function void read_plusargs(output string case_path);
      int unsigned percent;
      seed = 1;
      timeout_cycles = 2000000;
      stall_cycles = 50000;
      drain_cycles = 1000;
      reset_cycles = 8;
      case_path = "";
      void'($value$plusargs("case=%s", case_path));
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("timeout_cycles=%d", timeout_cycles));
      void'($value$plusargs("stall_cycles=%d", stall_cycles));
      void'($value$plusargs("drain_cycles=%d", drain_cycles));
      measure = $value$plusargs("throughput=%f", throughput_target);
      inject = $value$plusargs("reset_after=%d", reset_after);

      axil = new(vif, seed);
      scoreboard = new(contexts);
      source = new(vif, seed, contexts);
      sink = new(vif, seed, scoreboard);
      source.gap_percent = 20;
      if ($value$plusargs("gap=%d", percent)) source.gap_percent = percent;
      source.ignore_room = $test$plusargs("ignore_room");
      axil.back_to_back  = $test$plusargs("axil_back_to_back");
      sink.stall_percent = 0;
      if ($value$plusargs("bp=%d", percent)) sink.stall_percent = percent;
      high_half = new(contexts);
    endfunction

    local function string where();
      if (current_line == 0) return "the end of the case";
      return $sformatf("line %0d", current_line);
    endfunction

    local function string pending_summary();
      string text;
      text = $sformatf("%0d input beats pending, %0d output beats expected", source.queued,
                       scoreboard.waiting);
      for (int unsigned ctx = 0; ctx < contexts; ctx++) begin
        if (source.pending[ctx].size() != 0 || scoreboard.expected[ctx].size() != 0)
          text = {
            text,
            $sformatf(
                "; ctx %0d: %0d in, %0d out",
                ctx,
                source.pending[ctx].size(),
                scoreboard.expected[ctx].size()
            )
          };
        if (scoreboard.records_seen[ctx] < scoreboard.records_due[ctx])
          text = {
            text,
            $sformatf(
                "; ctx %0d: %0d status records to come",
                ctx,
                scoreboard.records_due[ctx] - scoreboard.records_seen[ctx]
            )
          };
      end
      return text;
    endfunction

    // CMP pairs at the end of the run
    local function void compare_pairs();
      fm_pkg::fm_cfg_t engine;
      engine = (build == "large") ? fm_pkg::FM_CFG_LARGE : fm_pkg::FM_CFG_SMALL;
      foreach (test_case.compare_one[i])
      scoreboard.compare_pair(test_case.compare_one[i], test_case.compare_two[i], int'(engine.taps),
                              int'(engine.ff_taps));
    endfunction

    // Ends the run and never returns
    local task finish();
      real rate;
      if (measure) begin
        if (source.accepted_any && scoreboard.compared != 0 && scoreboard.last_beat >= source.first_accept) begin
          rate = real'(test_case.data_beats) * ClockMhz /
              (real'((scoreboard.last_beat - source.first_accept) / time'(ClockPeriod)) + 1.0);
          $display("THROUGHPUT %s %0.2f Msym/s target %0.2f", test_case.name, rate,
                   throughput_target);
          if (rate < throughput_target)
            fm_log::fail(
                $sformatf(
                "throughput %0.2f Msym/s below the target of %0.2f", rate, throughput_target));
          else fm_log::pass();
          if (scoreboard.mismatches != 0 || !scoreboard.empty())
            fm_log::fail("throughput measured on a case whose outputs mismatch or are missing");
        end else begin
          fm_log::fail("throughput could not be measured: no input accepted or no output seen");
        end
      end

      compare_pairs();
      high_half.report();

      // A case without O lines expects silence on the output, so its register checks count
      if (test_case.outputs != 0 && scoreboard.compared == 0)
        fm_log::fail("no output beat was compared");
      if (test_case.outputs == 0 && axil.checks == 0) fm_log::fail("no check ran");
      $display("case %s: %0d checks, %0d output beats compared, %0d by CMP, %0d failures",
               test_case.name, fm_log::checks, scoreboard.compared, scoreboard.pair_compared,
               fm_log::failures);
      if (axil.outstanding() != 0)
        fm_log::fail($sformatf("%0d register accesses never answered", axil.outstanding()));
      if (fm_log::failures == 0) $display("TEST PASSED");
      $finish;
      forever @(vif.cb);
    endtask

    local task watchdog();
      repeat (timeout_cycles) @(vif.cb);
      fm_log::fail(
          $sformatf(
          "watchdog: %0d cycles passed, at %s; %s", timeout_cycles, where(), pending_summary()));
      scoreboard.report_missing();
      finish();
    endtask

    // Waits until every sample is accepted and every expected beat seen
    local task settle();
      longint unsigned last_in;
      longint unsigned last_out;
      int unsigned quiet;
      quiet = 0;
      while (!(source.idle() && scoreboard.empty()) && !reset_due) begin
        last_in  = source.accepted;
        last_out = scoreboard.observed;
        @(vif.cb);
        if (source.accepted == last_in && scoreboard.observed == last_out) quiet++;
        else quiet = 0;
        if (quiet >= stall_cycles) begin
          fm_log::fail(
              $sformatf(
              "no progress for %0d cycles at %s; %s", stall_cycles, where(), pending_summary()));
          scoreboard.report_missing();
          finish();
        end
      end
    endtask

    task apply_reset(int unsigned cycles);
      @(vif.cb);
      #(ResetSkew);
      vif.rst_n = 1'b0;
      source.flush();
      scoreboard.flush();
      axil.flush();
      axil.park();
      repeat (cycles) @(vif.cb);
      vif.rst_n <= 1'b1;
      axil.quick = 1'b1;
      source.quick = 1'b1;
      prompt = 1'b1;
      prompt_after_reset = 1'b1;
    endtask

    local task wait_cycles(int unsigned cycles);
      for (int unsigned i = 0; i < cycles && !reset_due; i++) @(vif.cb);
    endtask

    // Waits until an output beat has waited for m_axis_tready for two edges
    local task wait_output();
      int unsigned seen;
      int unsigned waited;
      if (!sink.hold) begin
        fm_log::fail($sformatf("line %0d: WAIT_OUTPUT without HOLD", current_line));
        return;
      end
      seen   = 0;
      waited = 0;
      while (seen < 2 && !reset_due) begin
        @(vif.cb);
        if (vif.cb.rst_n && vif.cb.m_axis_tvalid && sink.held_edges >= 2) seen++;
        else seen = 0;
        waited++;
        if (waited >= stall_cycles) begin
          fm_log::fail(
              $sformatf(
              "line %0d: no output beat waited within %0d cycles", current_line, stall_cycles));
          return;
        end
      end
    endtask

    local task reset_trigger();
      wait (source.accepted_any);
      repeat (reset_after) @(vif.cb);
      reset_due = 1'b1;
      axil.abandon = 1'b1;
    endtask

    local task register_access(fm_command_t cmd);
      fm_access_t request;
      if (!axil.back_to_back) begin
        if (cmd.kind == CmdWrite) axil.write(cmd.addr, cmd.data, cmd.resp, cmd.line);
        else
          axil.read(cmd.addr, cmd.check_data, cmd.data, cmd.mask, cmd.resp, cmd.line,
                    cmd.check_range, cmd.high);
        return;
      end
      request = '{
          addr: cmd.addr,
          data: cmd.data,
          mask: cmd.mask,
          resp: cmd.resp,
          check_data: cmd.check_data,
          check_range: cmd.check_range,
          high: cmd.high,
          line: cmd.line
      };
      axil.post(request, cmd.kind == CmdWrite);
    endtask

    // Runs the commands in file order until the end or an injected reset
    local task execute();
      fm_command_t cmd;
      foreach (source.ignore_room_of[ctx]) source.ignore_room_of[ctx] = 1'b0;
      foreach (test_case.commands[i]) begin
        if (reset_due) break;
        cmd = test_case.commands[i];
        current_line = cmd.line;

        // A run of register accesses ends before anything else happens
        if (!(cmd.kind inside {CmdWrite, CmdRead, CmdOutput})) axil.drain();
        if (reset_due) break;

        case (cmd.kind)
          CmdWrite, CmdRead: register_access(cmd);
          CmdSample: begin
            source.push(cmd.ctx, high_half.fill(cmd.ctx, cmd.sample), cmd.tlast, cmd.line);
            if (cmd.tlast && scoreboard.recorded[cmd.ctx]) scoreboard.expect_record(cmd.ctx);
            if (prompt) source.offer_now(cmd.ctx, prompt_after_reset);
          end
          CmdOutput: scoreboard.expect_beat(cmd.ctx, cmd.data, cmd.tuser, cmd.tlast, cmd.line);
          CmdSync: settle();
          CmdIdle: wait_cycles(cmd.cycles);
          CmdReset: apply_reset(cmd.cycles);
          CmdHold: sink.hold = 1'b1;
          CmdRelease: sink.hold = 1'b0;
          CmdWaitOutput: wait_output();
          CmdIgnoreRoom: source.ignore_room_of[cmd.ctx] = cmd.data[0];
          default: ;
        endcase

        // QUICK applies to the sample and the register access that follow it
        if (cmd.kind == CmdQuick) begin
          prompt = 1'b1;
          prompt_after_reset = 1'b0;
          axil.quick = 1'b1;
        end else if (!(cmd.kind inside {CmdReset, CmdBuild, CmdOutput, CmdCompare})) begin
          prompt = 1'b0;
        end
      end
      axil.drain();
      if (!reset_due) begin
        current_line = 0;
        settle();
      end
    endtask

    task run();
      string case_path;

      // Power-up reset, asserted after time 0 so that every flop sees the edge
      vif.rst_n = 1'b1;
      #1;
      vif.rst_n = 1'b0;

      read_plusargs(case_path);
      axil.park();
      $display("case %s, build %s, seed %0d, gap %0d%%, backpressure %0d%%, room %s%s", case_path,
               build, seed, source.gap_percent, sink.stall_percent,
               source.ignore_room ? "ignored" : "respected",
               axil.back_to_back ? ", registers back to back" : "");

      test_case = new();
      if (case_path == "") begin
        fm_log::fail("no case file given (+case=<file>)");
        test_case.name = "none";
        finish();
      end
      if (!test_case.load(case_path, build, contexts)) finish();
      foreach (test_case.compare_one[i]) begin
        scoreboard.recorded[test_case.compare_one[i]] = 1'b1;
        scoreboard.recorded[test_case.compare_two[i]] = 1'b1;
      end

      fork
        watchdog();
        source.run();
        sink.run();
      join_none
      if (axil.back_to_back)
        fork
          axil.run();
        join_none

      // Power-up reset, then an access may start in the first cycle after it
      repeat (reset_cycles) @(vif.cb);
      vif.rst_n <= 1'b1;
      axil.quick = 1'b1;
      source.quick = 1'b1;
      prompt = 1'b1;
      prompt_after_reset = 1'b1;

      if (inject)
        fork
          reset_trigger();
        join_none

      // A reset in mid-traffic discards what is pending, and the whole case runs again on the
      // freshly reset engine, so every output of the second run is checked.
      execute();
      if (reset_due) begin
        $display("reset injected at line %0d, %0d output beats compared so far", current_line,
                 scoreboard.compared);
        apply_reset(reset_cycles);
        reset_due = 1'b0;
        injected  = 1'b1;
        execute();
      end
      if (inject && !injected)
        fm_log::fail($sformatf("the case ended before the reset at %0d cycles", reset_after));

      // Everything delivered, then nothing extra may follow
      repeat (drain_cycles) @(vif.cb);
      finish();
    endtask
  endclass

endpackage
