// Classes of the queue room testbench
package fm_room_pkg;

  import fm_pkg::InBeatW;
  import fm_tb_pkg::*;

  typedef enum {
    RoomWrite,
    RoomRead,
    RoomSample,
    RoomOutput,
    RoomSync,
    RoomIdle,
    RoomHold,
    RoomRelease,
    RoomFill,
    RoomOverfill
  } fm_room_cmd_e;

  typedef struct {
    fm_room_cmd_e             kind;
    int                       line;
    bit [19:0]                addr;
    bit [31:0]                data;
    bit [31:0]                mask;
    bit [1:0]                 resp;
    bit                       check_data;
    int unsigned              ctx;
    bit                       tuser;
    bit                       tlast;
    int unsigned              count;
    int unsigned              limit;
    bit [InBeatW-1:0] sample;
  } fm_room_command_t;

  // Case file of the room test: the commands of the top-level cases that it needs, and
  // FILL and OVERFILL
  class fm_room_case;
    string path;
    fm_room_command_t commands[$];
    int unsigned outputs;

    local function string strip(string text);
      int last;
      last = text.len() - 1;
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == "#") begin
          last = i - 1;
          break;
        end
      end
      while (last >= 0 && (text[last] == " " || text[last] == "\t" || text[last] == "\n" ||
                           text[last] == "\r"))
      last--;
      if (last < 0) return "";
      return text.substr(0, last);
    endfunction

    // Number of words, so that a line with extra fields is refused
    local function int words(string text);
      int count;
      bit inside_word;
      count = 0;
      inside_word = 1'b0;
      foreach (text[i]) begin
        if (text[i] == " " || text[i] == "\t") inside_word = 1'b0;
        else if (!inside_word) begin
          inside_word = 1'b1;
          count++;
        end
      end
      return count;
    endfunction

    function bit load(string file, string expected_build, int unsigned contexts);
      int fd;
      int line;
      string text;
      string word;
      string build;
      int fields;
      bit parsed;
      bit ok;
      bit have_build;
      bit [31:0] value[4];
      bit [InBeatW-1:0] sample;
      fm_room_command_t cmd;

      path = file;
      ok = 1'b1;
      have_build = 1'b0;
      fd = $fopen(file, "r");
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
        text   = strip(text);
        fields = words(text);
        if (fields == 0) continue;
        void'($sscanf(text, "%s", word));
        cmd = '{kind: RoomSync, line: line, default: 0};
        parsed = 1'b0;
        case (word)
          "build": begin
            parsed = $sscanf(text, "build %s", build) == 1 && fields == 2 && !have_build;
            have_build = 1'b1;
            if (parsed && build != expected_build) begin
              fm_log::fail($sformatf(
                           "%s: the case is for the %s build, the testbench runs the %s build",
                           file,
                           build,
                           expected_build
                           ));
              ok = 1'b0;
            end
            if (parsed) continue;
          end
          "W", "WE": begin
            cmd.kind = RoomWrite;
            if (word == "W")
              parsed = $sscanf(text, "W %h %h", value[0], value[1]) == 2 && fields == 3;
            else
              parsed = $sscanf(
                  text, "WE %h %h %h", value[0], value[1], value[2]
              ) == 3 && fields == 4;
            cmd.addr = value[0][19:0];
            cmd.data = value[1];
            cmd.resp = (word == "WE") ? value[2][1:0] : 2'd0;
          end
          "R": begin
            cmd.kind = RoomRead;
            parsed = $sscanf(text, "R %h %h %h", value[0], value[1], value[2]) == 3 && fields == 4;
            cmd.addr = value[0][19:0];
            cmd.data = value[1];
            cmd.mask = value[2];
            cmd.check_data = 1'b1;
          end
          "RE": begin
            cmd.kind = RoomRead;
            parsed   = $sscanf(text, "RE %h %h", value[0], value[1]) == 2 && fields == 3;
            cmd.addr = value[0][19:0];
            cmd.resp = value[1][1:0];
          end
          "S": begin
            cmd.kind = RoomSample;
            parsed   = $sscanf(text, "S %h %h %h", value[0], sample, value[2]) == 3 && fields == 4;
            parsed &= value[0] < contexts && value[2] <= 1;
            cmd.ctx    = value[0];
            cmd.sample = sample;
            cmd.tlast  = value[2][0];
          end
          "O": begin
            cmd.kind = RoomOutput;
            parsed = $sscanf(text, "O %h %h %h %h", value[0], value[1], value[2], value[3]) == 4 &&
                fields == 5;
            parsed &= value[0] < contexts && value[2] <= 1 && value[3] <= 1;
            cmd.ctx   = value[0];
            cmd.data  = value[1];
            cmd.tuser = value[2][0];
            cmd.tlast = value[3][0];
            outputs++;
          end
          "SYNC", "HOLD", "RELEASE": begin
            cmd.kind = (word == "SYNC") ? RoomSync : (word == "HOLD") ? RoomHold : RoomRelease;
            parsed   = fields == 1;
          end
          "IDLE": begin
            cmd.kind = RoomIdle;
            parsed = $sscanf(text, "IDLE %d", value[0]) == 1 && fields == 2;
            cmd.count = value[0];
          end
          "FILL": begin
            cmd.kind = RoomFill;
            parsed = $sscanf(text, "FILL %h %d %d", value[0], value[1], value[2]) == 3 &&
                fields == 4;
            parsed &= value[0] < contexts;
            cmd.ctx   = value[0];
            cmd.limit = value[1];
            cmd.count = value[2];
          end
          "OVERFILL": begin
            cmd.kind = RoomOverfill;
            parsed   = $sscanf(text, "OVERFILL %h %d", value[0], value[1]) == 2 && fields == 3;
            parsed &= value[0] < contexts;
            cmd.ctx   = value[0];
            cmd.count = value[1];
          end
          default: parsed = 1'b0;
        endcase
        if (!have_build) parsed = 1'b0;
        if (!parsed) begin
          fm_log::fail($sformatf("%s line %0d: cannot parse '%s'", file, line, text));
          ok = 1'b0;
          continue;
        end
        commands.push_back(cmd);
      end
      $fclose(fd);
      if (!have_build) begin
        fm_log::fail($sformatf("%s: no build line", file));
        ok = 1'b0;
      end
      return ok;
    endfunction
  endclass

  // Sample source without gaps. A context waits for its s_axis_room bit unless it is set to
  // ignore room, and a phase can limit the source to one context.
  class fm_room_source;
    virtual fm_tb_if vif;
    fm_rng rng;
    int unsigned contexts;

    fm_sample_t pending[MaxContexts][$];
    int unsigned queued;
    bit ignore_room[MaxContexts];
    int only_ctx;

    // Beat on the bus
    bit offering;
    bit offered_with_room;
    bit reported;
    int unsigned offer_ctx;
    fm_sample_t offer;

    longint unsigned accepted[MaxContexts];
    longint unsigned total_accepted;
    int unsigned quiet_cycles;
    int unsigned refused_cycles;

    // Room check of one context whose queue starts empty and never drains: room must be high
    // exactly while it holds at most watch_limit beats
    bit watching;
    int unsigned watch_ctx;
    int unsigned watch_limit;
    int unsigned held;
    int unsigned room_errors;
    int unsigned room_fall;
    bit trace;

    function new(virtual fm_tb_if vif, int unsigned seed, int unsigned contexts);
      this.vif = vif;
      this.contexts = contexts;
      rng = new("room_stream", seed);
      only_ctx = -1;
    endfunction

    function void push(int unsigned ctx, bit [InBeatW-1:0] data, bit tlast, int line);
      pending[ctx].push_back('{data: data, tlast: tlast, line: line});
      queued++;
    endfunction

    function bit idle();
      return queued == 0;
    endfunction

    function void watch(int unsigned ctx, int unsigned limit);
      watching = 1'b1;
      watch_ctx = ctx;
      watch_limit = limit;
      held = 0;
      room_errors = 0;
      room_fall = 0;
      quiet_cycles = 0;
    endfunction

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

    task run();
      int unsigned ready_ctx[MaxContexts];
      int unsigned ready_count;
      bit room;
      bit expected;

      drive_idle();
      forever begin
        @(vif.cb);
        if (!vif.cb.rst_n) begin
          offering = 1'b0;
          drive_idle();
          continue;
        end

        // Room of the cycle that ended at this edge, against the beats held in it
        if (watching) begin
          room = vif.cb.s_axis_room[watch_ctx];
          expected = held <= watch_limit;
          if (room != expected) begin
            room_errors++;
            if (room_errors <= 4)
              fm_log::fail($sformatf(
                           "ctx %0d: s_axis_room %0d with %0d beats held, expected %0d (high while at most %0d are held)",
                           watch_ctx,
                           room,
                           held,
                           expected,
                           watch_limit
                           ));
          end else begin
            fm_log::pass();
          end
          if (!room && room_fall == 0) room_fall = held;
          if (trace)
            $display(
                "room trace %0t: held %0d room %0d offering %0d ctx %0d tready %0d rooms %b",
                $time,
                held,
                room,
                offering,
                offer_ctx,
                vif.cb.s_axis_tready,
                vif.cb.s_axis_room[7:0]
            );
        end

        // Handshake of the beat offered in that cycle
        if (offering && vif.cb.s_axis_tready) begin
          void'(pending[offer_ctx].pop_front());
          queued--;
          accepted[offer_ctx]++;
          total_accepted++;
          if (watching && offer_ctx == watch_ctx) held++;
          offering = 1'b0;
          quiet_cycles = 0;
          refused_cycles = 0;
        end else begin
          quiet_cycles++;
          refused_cycles = offering ? refused_cycles + 1 : 0;
          if (offering && offered_with_room && !reported) begin
            reported = 1'b1;
            fm_log::fail($sformatf(
                         "s_axis_tready low for a beat of context %0d offered with room (line %0d)",
                         offer_ctx,
                         offer.line
                         ));
          end
        end

        // Next beat, at once
        if (!offering && queued != 0) begin
          ready_count = 0;
          for (int unsigned ctx = 0; ctx < contexts; ctx++) begin
            if (pending[ctx].size() != 0 && (only_ctx < 0 || ctx == only_ctx) &&
                (ignore_room[ctx] || vif.cb.s_axis_room[ctx])) begin
              ready_ctx[ready_count] = ctx;
              ready_count++;
            end
          end
          if (ready_count != 0) begin
            offer_ctx = ready_ctx[rng.below(ready_count)];
            offer = pending[offer_ctx][0];
            offering = 1'b1;
            offered_with_room = !ignore_room[offer_ctx];
            reported = 1'b0;
          end
        end

        if (offering) drive_offer();
        else drive_idle();
      end
    endtask
  endclass

  // Runs one room case against the engine
  class fm_room_env;
    virtual fm_tb_if vif;
    string build;
    int unsigned contexts;

    int unsigned seed;
    int unsigned timeout_cycles;
    int unsigned stall_cycles;
    int unsigned quiet;
    int unsigned drain_cycles;

    fm_room_case test_case;
    fm_axil_driver axil;
    fm_room_source source;
    fm_stream_sink sink;
    fm_scoreboard scoreboard;
    int current_line;
    longint unsigned fill_start;
    int unsigned fill_ctx;
    int fill_index;

    function new(virtual fm_tb_if vif, string build, int unsigned contexts);
      this.vif = vif;
      this.build = build;
      this.contexts = contexts;
    endfunction

    local task finish();
      if (test_case.outputs != 0 && scoreboard.compared == 0)
        fm_log::fail("no output beat was compared");
      $display(
          "room case %s: %0d checks, %0d input beats accepted, %0d output beats compared, %0d failures",
          test_case.path, fm_log::checks, source.total_accepted, scoreboard.compared,
          fm_log::failures);
      if (fm_log::failures == 0) $display("TEST PASSED");
      $finish;
      forever @(vif.cb);
    endtask

    local task watchdog();
      repeat (timeout_cycles) @(vif.cb);
      fm_log::fail($sformatf(
                   "watchdog: %0d cycles passed, at line %0d", timeout_cycles, current_line));
      scoreboard.report_missing();
      finish();
    endtask

    local task settle();
      longint unsigned last_in;
      longint unsigned last_out;
      int unsigned still;
      still = 0;
      while (!(source.idle() && scoreboard.empty())) begin
        last_in  = source.total_accepted;
        last_out = scoreboard.compared;
        @(vif.cb);
        if (source.total_accepted == last_in && scoreboard.compared == last_out) still++;
        else still = 0;
        if (still >= stall_cycles) begin
          fm_log::fail($sformatf(
                       "no progress for %0d cycles at line %0d, %0d input beats pending",
                       stall_cycles,
                       current_line,
                       source.queued
                       ));
          scoreboard.report_missing();
          finish();
        end
      end
    endtask

    // The sender that waits for room has stopped on the context once nothing was accepted
    // for `quiet` cycles while beats of it are still pending
    local task fill_end(fm_room_command_t cmd);
      int unsigned waited;
      longint unsigned taken;
      waited = 0;
      while (source.quiet_cycles < quiet && source.pending[fill_ctx].size() != 0 &&
             waited < stall_cycles) begin
        @(vif.cb);
        waited++;
      end
      taken = source.accepted[fill_ctx] - fill_start;
      if (source.pending[fill_ctx].size() == 0)
        fm_log::fail($sformatf(
                     "line %0d: every beat of context %0d was accepted (%0d) before room fell",
                     cmd.line,
                     fill_ctx,
                     taken
                     ));
      else if (waited >= stall_cycles)
        fm_log::fail($sformatf(
                     "line %0d: the sender on context %0d never stopped", cmd.line, fill_ctx));
      else if (taken != source.held)
        fm_log::fail(
            $sformatf(
            "line %0d: %0d beats accepted but %0d counted as held", cmd.line, taken, source.held));
      else fm_log::pass();
      $display(
          "line %0d: context %0d, sender that waits for room stopped after %0d beats, room fell at %0d held",
          cmd.line, fill_ctx, taken, source.room_fall);
    endtask

    local task overfill(fm_room_command_t cmd);
      int unsigned waited;
      longint unsigned first;
      longint unsigned taken;

      fill_end(cmd);
      if (source.held != test_case.commands[fill_index].count)
        fm_log::fail($sformatf(
                     "line %0d: a sender that waits for room stopped after %0d beats of context %0d, expected %0d",
                     test_case.commands[fill_index].line,
                     source.held,
                     fill_ctx,
                     test_case.commands[fill_index].count
                     ));
      else fm_log::pass();

      // Beats offered whatever room says, until one waits at s_axis_tready
      first = source.accepted[fill_ctx];
      source.ignore_room[fill_ctx] = 1'b1;
      waited = 0;
      while (source.refused_cycles < quiet && source.pending[fill_ctx].size() != 0 &&
             waited < stall_cycles) begin
        @(vif.cb);
        waited++;
      end
      taken = source.accepted[fill_ctx] - first;
      $display(
          "line %0d: context %0d, %0d more beats accepted with room ignored, then s_axis_tready low",
          cmd.line, fill_ctx, taken);
      if (waited >= stall_cycles || source.refused_cycles < quiet)
        fm_log::fail($sformatf(
                     "line %0d: s_axis_tready never held a beat of context %0d", cmd.line, fill_ctx
                     ));
      else if (taken != cmd.count)
        fm_log::fail($sformatf(
                     "line %0d: %0d beats of context %0d accepted beyond room, expected %0d",
                     cmd.line,
                     taken,
                     fill_ctx,
                     cmd.count
                     ));
      else fm_log::pass();
      if (source.room_errors > 4)
        fm_log::fail($sformatf("ctx %0d: %0d room mismatches in all", fill_ctx, source.room_errors
                     ));
      // Later beats of the context wait for room again, so that the others are not held
      source.watching = 1'b0;
      source.only_ctx = -1;
      source.ignore_room[fill_ctx] = 1'b0;
    endtask

    local task execute();
      fm_room_command_t cmd;
      foreach (test_case.commands[i]) begin
        cmd = test_case.commands[i];
        current_line = cmd.line;
        case (cmd.kind)
          RoomWrite: axil.write(cmd.addr, cmd.data, cmd.resp, cmd.line);
          RoomRead: axil.read(cmd.addr, cmd.check_data, cmd.data, cmd.mask, cmd.resp, cmd.line);
          RoomSample: source.push(cmd.ctx, cmd.sample, cmd.tlast, cmd.line);
          RoomOutput: scoreboard.expect_beat(cmd.ctx, cmd.data, cmd.tuser, cmd.tlast, cmd.line);
          RoomSync: settle();
          RoomIdle: repeat (cmd.count) @(vif.cb);
          RoomHold: sink.hold = 1'b1;
          RoomRelease: sink.hold = 1'b0;
          RoomFill: begin
            // Samples of the context wait for the phase, which starts from an idle bus
            while (source.offering) @(vif.cb);
            if (source.pending[cmd.ctx].size() != 0)
              fm_log::fail($sformatf(
                           "line %0d: context %0d still has beats to send", cmd.line, cmd.ctx));
            fill_index = i;
            fill_ctx = cmd.ctx;
            fill_start = source.accepted[cmd.ctx];
            source.ignore_room[cmd.ctx] = 1'b0;
            source.only_ctx = cmd.ctx;
            source.watch(cmd.ctx, cmd.limit);
          end
          RoomOverfill: begin
            if (!source.watching || cmd.ctx != fill_ctx)
              fm_log::fail($sformatf(
                           "line %0d: OVERFILL without FILL of context %0d", cmd.line, cmd.ctx));
            else overfill(cmd);
          end
          default: ;
        endcase
      end
      current_line = 0;
      settle();
    endtask

    task run();
      string case_path;

      vif.rst_n = 1'b1;
      #1;
      vif.rst_n = 1'b0;

      seed = 1;
      timeout_cycles = 2000000;
      stall_cycles = 50000;
      quiet = 500;
      drain_cycles = 1000;
      case_path = "";
      void'($value$plusargs("case=%s", case_path));
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("timeout_cycles=%d", timeout_cycles));
      void'($value$plusargs("quiet=%d", quiet));

      axil = new(vif, seed);
      scoreboard = new(contexts);
      source = new(vif, seed, contexts);
      sink = new(vif, seed, scoreboard);
      sink.stall_percent = 0;
      // The watched context's room, held count and ready, one line per cycle
      source.trace = $test$plusargs("room_trace");
      axil.park();
      $display("room case %s, build %s, seed %0d", case_path, build, seed);

      test_case = new();
      if (case_path == "") begin
        fm_log::fail("no case file given (+case=<file>)");
        finish();
      end
      if (!test_case.load(case_path, build, contexts)) finish();

      fork
        watchdog();
        source.run();
        sink.run();
      join_none

      repeat (8) @(vif.cb);
      vif.rst_n <= 1'b1;
      repeat (4) @(vif.cb);

      execute();
      repeat (drain_cycles) @(vif.cb);
      scoreboard.report_missing();
      finish();
    endtask
  endclass

endpackage
