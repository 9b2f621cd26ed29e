Verification
============

The engine is checked at the top level by replaying case files through a class-based
SystemVerilog testbench. A case file holds the register accesses, the input samples and
the output beats that the bit-exact reference model expects, so the testbench needs no
model of its own. It drives the samples in a random interleaving with random gaps,
applies random backpressure on the output, and compares every output beat with the
expected beats of its context. Protocol checkers watch all three interfaces. Every test
starts from random initial state with assertions on. A test passes only when every
check passed and at least one output beat was compared, or, for a case that expects no
output at all, at least one register response was checked.

Testbench
---------

The testbench top ``fm_tb`` instantiates ``fm_mlse_large``, or ``fm_mlse_small`` when
``FM_TB_SMALL`` is defined. The classes live in ``fm_tb_pkg`` and reach the ports
through the interface ``fm_tb_if``, which is sized for the large build. The small
build's narrower context fields are zero-extended into it.

.. list-table::
   :header-rows: 1

   * - part
     - job
   * - ``fm_case``
     - reads and checks the case file before the run starts
   * - ``fm_axil_driver``
     - AXI4-Lite master. Each write puts the address first, the data first, or both in the
       same cycle, at random. Valid delays and the ready of the response are random. In
       back-to-back mode it issues a run of accesses without waiting for responses.
   * - ``fm_stream_source``
     - keeps one queue of samples per context and offers the head of a random context
       whose ``s_axis_room`` bit is set, with random gaps
   * - ``fm_stream_sink``
     - drives ``m_axis_tready`` with random stalls and hands every accepted beat to the
       scoreboard
   * - ``fm_scoreboard``
     - one queue of expected beats per context, exact compare of tdata, tuser and tlast
   * - ``fm_env``
     - runs the commands in file order, the watchdog, reset injection and the throughput
       figure
   * - ``fm_axis_checker``
     - valid/ready rules of one channel, used for both streams and inside the AXI4-Lite
       checker
   * - ``fm_axil_checker``
     - the five AXI4-Lite channels and their request and response pairing

Random numbers come from one xorshift generator per component, seeded from ``+seed``
and the component's name. A change in one component's draws leaves the others alone,
so a failure reproduces with the same seed.

Case files
----------

A case is one text file in ``dv/tests/cases`` with one command per line. ``#`` starts a
comment. Numbers are hexadecimal without ``0x``, except the cycle counts of IDLE and
RESET and the beat counts of FILL and OVERFILL, which are decimal.

.. list-table::
   :header-rows: 1

   * - command
     - meaning
   * - ``build large|small``
     - first command, the build the case is for
   * - ``W addr data``
     - AXI4-Lite write, response OKAY expected
   * - ``WE addr data bresp``
     - AXI4-Lite write with this response expected (2 is SLVERR)
   * - ``R addr data mask``
     - AXI4-Lite read, OKAY and ``(rdata & mask) == data`` expected
   * - ``RR addr low high``
     - AXI4-Lite read, OKAY and ``low <= rdata <= high`` expected, for a count whose
       timing the specification leaves free
   * - ``RE addr rresp``
     - AXI4-Lite read with this response expected
   * - ``S ctx tdata tlast``
     - one input beat of up to 48 bits (12 hex digits), antenna 0 in the low half (I in bits
       11:0, Q in bits 23:12) and antenna 1 in bits 47:24. Six digits or fewer leave
       antenna 1 at zero
   * - ``O ctx tdata tuser tlast``
     - one expected output beat of context ctx
   * - ``CMP one two``
     - compare the output of context two, which runs two antennas, with that of context
       one, which runs one, instead of with expected beats (see below)
   * - ``SYNC``
     - wait until every sample so far was accepted and every expected beat so far was seen
   * - ``IDLE cycles``
     - let that many cycles pass
   * - ``RESET cycles``
     - hold ``rst_n`` low that long. Samples and expected beats still pending are
       discarded.
   * - ``QUICK``
     - the next sample and the next register access start in the first cycle after the
       command before ``QUICK`` has ended
   * - ``HOLD``, ``RELEASE``
     - hold ``m_axis_tready`` low from here, and return to the random backpressure
   * - ``WAIT_OUTPUT``
     - after HOLD, wait until an output beat has waited for ``m_axis_tready``
   * - ``IGNORE_ROOM ctx on``
     - with on = 1, the samples of ctx that follow go out whatever ``s_axis_room[ctx]``
       says, and with on = 0 they wait for room again
   * - ``FILL ctx limit count``
     - room testbench only: the samples of ctx that follow go out alone and without gaps,
       each in the cycle after one with ``s_axis_room[ctx]`` high, onto an empty queue
       that does not drain. Room must be high exactly while at most limit beats are held,
       and the sender must stop after count beats.
   * - ``OVERFILL ctx count``
     - room testbench only: after FILL, the rest of the samples of ctx go out whatever
       room says, and exactly count more must be accepted before ``s_axis_tready`` holds
       one

Register accesses run in file order and wait for their response. S and O lines only
queue their beat, so samples can still be in flight when a later register access runs.
A case that needs a sample accepted before a register access puts a SYNC between them.
The beats of one context keep their order, and the order between contexts is free.
Beats that leave before a RESET are compared with the expected beats given before it.
A SYNC between HOLD and RELEASE waits in vain and fails on the progress check, so a case
lets time pass with IDLE while the output is held.

IGNORE_ROOM lets one context's sender fill its queue and leave a beat waiting in the input
register, while every other context keeps to room. The room check skips the beats of that
context, but a beat of another context offered with room still fails it when it finds
``s_axis_tready`` low, so a case turns IGNORE_ROOM on only while no other context has a
sample to send with room. Every run of the case starts with it off.

CMP needs no model. The two contexts must differ, a context may be named by one CMP only,
and a compared context may have no O lines, or the case is refused before the run. The
testbench records every beat of both contexts and expects one status record for each S
line of theirs with tlast set. At the end of the run it goes through the recorded beats
burst by burst:

* The data beats must be equal in number, tdata, tuser and tlast.
* Both status records must have the same length, 3 + T beats plus 0, 2 (timing), F
  (filter) or F + 2, with T and F the build's taps and filter taps.
* Status beats 0 to 2 must be equal.
* Tap beat k of context one, for k below T/2, must equal tap beat k and tap beat T/2 + k
  of context two, so each antenna's taps match the one-antenna taps. The filter beats are
  compared the same way with F/2. The tlast of a tap beat is not compared, because the
  beat can sit at another place of the record.
* The two timing beats at the end of the record must be equal.

Every beat pair counts as a check, and a case whose CMP finds no burst fails.

FILL and OVERFILL run on the room testbench ``fm_room_tb``, which takes the same case files
with the driver, sink and scoreboard of ``fm_tb``. Its source sends without gaps, so the
limits of a FILL follow from the room rule of the interface specification (section Ingress
flow control) cycle by cycle. ``room_fill`` in the reference model works them out: room is
high while at most 60 beats are held, a sender that registers room stops at 62, and 4 more
go in with room ignored (the input register, the first sample beside the queue and the pair
that fills place 32).

A sample that must start in the first cycle after a reset or a register access is put
on the bus by the command loop itself, in the same time step as the edge at which the
reset or the response ended. After a reset the beat goes out before ``s_axis_room``
rises. After QUICK it needs room for its context and a free input bus, and the test
fails when either is missing, because the case could then not do what it says.

With ``+axil_back_to_back`` the driver keeps awvalid, wvalid and arvalid high from one
access of a run to the next and drops both response readies for 7 cycles in every 16,
so that responses queue in the slave and every AXI4-Lite channel can carry transfers in
consecutive cycles. A run is a sequence of accesses in the same direction. Reads and writes are not ordered against each other on AXI4-Lite,
so a read waits for the responses of the writes before it, and the other way round.
Any other command waits until every response of the run has arrived.

Checks
------

.. list-table::
   :header-rows: 1

   * - check
     - fails when
   * - scoreboard
     - a beat differs from the next expected beat of its context, a beat arrives for a
       context with none expected, or expected beats are still missing at the end
   * - CMP
     - the beats of a compared pair differ by the rules of CMP, or a status record of a
       compared context is still missing at the end
   * - register responses
     - a response code differs, or the masked read data differs
   * - room
     - ``s_axis_tready`` is low outside reset while a sample offered with room waits
   * - handshakes, every channel
     - valid drops or the payload changes before ready
   * - reset
     - a ready output, ``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axis_tvalid``, ``irq``
       or ``s_axis_room`` is set at a rising edge while ``rst_n`` is low, or at one of the
       first three edges at which ``rst_n`` is high. The first edge of power-up is not
       checked (see below).
   * - AXI4-Lite pairing
     - a write response comes before its address and data were accepted, or a read
       response before its address
   * - progress
     - nothing is accepted or delivered for ``+stall_cycles`` while the testbench waits
   * - watchdog
     - the run is longer than ``+timeout_cycles``
   * - throughput
     - the figure is below its target, or the case also had a mismatch or a missing beat

Each failure prints one line that contains ``FAIL``. A mismatch line gives the context,
the beat index within the context, the case line of the expected beat, and both values.
The run stops after 200 failures.

The third edge in the reset check follows from the interface specification: outputs stay
quiet for two cycles after ``rst_n`` is first sampled high. The very first edge of
power-up is skipped. From random initial state, a flop behind the engine's reset
synchronizer sees no reset edge when the synchronizer output starts at 0, and it keeps
its random value until that edge. Every later reset is checked from its first edge.

When the testbench releases reset, the next register access is offered in the same
cycle. A sample that directly follows a RESET line, or the ``build`` line for power-up,
is offered in that cycle too, before ``s_axis_room`` rises. Beats handshaked while
``rst_n`` is low are not transfers and are ignored.

Throughput
----------

A throughput test runs with no input gaps and no backpressure. The testbench counts the
cycles from the first accepted sample to the last output beat, both included, and prints

``THROUGHPUT <case> <value> Msym/s target <target>``

where the value is the number of data beats (O lines with tuser 0) times 320 MHz over that
cycle count. The test fails below the target. The requirements set the first three targets.
The TCM case has none there, and its 107 Msym/s is the ceiling of a traceback that reads one
ring step per cycle (Design review, section First review, R9), so the case fails whenever
traceback limits it that way.

.. list-table::
   :header-rows: 1

   * - case
     - configuration
     - target (Msym/s)
   * - ``throughput_large_8ctx``
     - large build, 8 contexts, 64 states, M = 4, five taps
     - 36
   * - ``throughput_large_1ctx``
     - large build, the same configuration on one context
     - 10
   * - ``throughput_small_16state``
     - small build, 16 states, M = 4
     - 18
   * - ``ff_throughput_large_1ctx``
     - large build, one 16-state QPSK context with a per-survivor 16-tap filter
     - 7, the architecture's estimate of one step per 40 cycles less a margin, since the
       requirements give no filter figure
   * - ``throughput_large_tcm4``
     - large build, 16 contexts, 4-state TCM 8-PSK, one-cycle steps, tb_depth 64
     - 107
   * - ``throughput_rls_1ctx``, ``throughput_rls_8ctx``
     - large build, one and 8 contexts, 64 states, M = 4, four taps with RLS
     - none (measured and printed, run with a target of 0)
   * - ``sova_throughput_large_8ctx``
     - ``throughput_large_8ctx`` with SOVA window 32
     - 36
   * - ``sova_throughput_large_1ctx``
     - ``throughput_large_1ctx`` with SOVA window 32
     - 10
   * - ``sova_throughput_small_16state``
     - ``throughput_small_16state`` with SOVA window 32
     - 18
   * - ``sova_throughput_large_tcm4``
     - ``throughput_large_tcm4`` with SOVA window 32, which leaves the traceback start at
       tb_depth 64
     - 107
   * - ``throughput_walker_mix``
     - large build, 12 contexts of 4-state TCM 8-PSK with tb_depth 64 (400 symbols each)
       and 4 contexts sending 100 bursts of one DATA symbol each
     - 107
   * - ``ff_step_rate_large``
     - large build, one 16-state 16-QAM context (k = Z = 4, L = 1) in filter mode 1 with
       4 filter taps, LMS, no preamble or tail, tb_depth 32, one burst of 500 symbols
     - 6.15, which is 502 steps of 51 cycles and 400 cycles more
   * - ``ff_step_rate_small``
     - small build, the same with 16-state QPSK (k = Z = 2)
     - 8.01, which is 502 steps of 39 cycles and 400 cycles more

The walker mix puts one-step traceback jobs of short bursts between the full blocks of
96 walked steps. With round-robin walkers this order could put every full block on one
walker, at 5.6 cycles per symbol or 57 Msym/s (Design review, section Decision ring and
SOVA review, V3). Jobs now go to free walkers, and full blocks spread over the walkers need
at most 1.54 cycles per symbol, which is faster than the input can deliver symbols. The
target is the 107 Msym/s of the TCM case, so a traceback that falls behind the input fails
it. With free walkers the case measured 118.56 Msym/s (``make test``,
``top_throughput_walker_mix``). The testbench cannot force the job order, and the buffer
limit of the mix stays a known issue.

The two step-rate cases check the step spacing of a filter-mode-1 context alone, which the
interface specification gives in section Scheduling as 19 + 2^out + 1 cycles after the last
of the step's 16 issue cycles. That is 15 + 19 + 16 + 1 = 51 cycles for 16-QAM and
15 + 19 + 4 + 1 = 39 cycles for QPSK. The counted cycles cover INIT, the 500 symbol steps and
FINAL, so the target allows 502 steps at that spacing and 400 cycles for the first pair's
way into the queue, the walk of the last block and the output of its data beats and status
record. A context that loses one step period at each of the 15 traceback start steps needs
765 cycles (large) or 585 cycles (small) more than the spacing allows and fails.

Running a case
--------------

Every test is a line of ``dv/tests.list``, and ``make test`` runs them all. One case can
be run by hand from the repository root:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
     --top-module fm_tb --Mdir build/tb/large -o sim -f rtl/fm_large.f \
     dv/tb/fm_tb_if.sv dv/tb/fm_tb_pkg.sv dv/tb/fm_axis_checker.sv \
     dv/tb/fm_axil_checker.sv dv/tb/fm_tb.sv
   build/tb/large/sim +verilator+rand+reset+2 +case=dv/tests/cases/interleaved_8ctx.vec +bp=50

For the small build, use ``rtl/fm_small.f`` and add ``+define+FM_TB_SMALL``.

.. list-table:: Plusargs
   :header-rows: 1

   * - plusarg
     - default
     - effect
   * - ``+case=<file>``
     - none
     - case file to run
   * - ``+seed=<n>``
     - 1
     - seed of every random generator
   * - ``+bp=<percent>``
     - 0
     - chance that ``m_axis_tready`` is low in a cycle
   * - ``+gap=<percent>``
     - 20
     - chance that no sample is offered in a cycle
   * - ``+ignore_room``
     - off
     - offer samples whatever ``s_axis_room`` says
   * - ``+reset_after=<cycles>``
     - off
     - reset in mid-traffic that many cycles after the first accepted sample, then run the
       whole case again
   * - ``+throughput=<Msym/s>``
     - off
     - measure and check the throughput against this target
   * - ``+timeout_cycles=<n>``
     - 2,000,000
     - watchdog
   * - ``+stall_cycles=<n>``
     - 50,000
     - cycles without progress before a wait fails
   * - ``+drain_cycles=<n>``
     - 1,000
     - cycles after the last expected beat in which no further beat may arrive
   * - ``+axil_back_to_back``
     - off
     - issue runs of register accesses without waiting for each response
   * - ``+high_half_seed=<n>``
     - off
     - replace bits 47:24 of every sample of the contexts named by ``+high_half_ctx`` with
       random data from this seed. The expected beats stay those of the case
   * - ``+high_half_ctx=<list>``
     - none
     - the contexts for ``+high_half_seed``, as decimal numbers separated by commas or
       ``all``. It is required with ``+high_half_seed``

With ``+high_half_seed`` the testbench prints how many beats it filled, and the test fails
when none of the named contexts had a sample. The option is meant for one-antenna
contexts, whose outputs must not depend on the high half.

With ``+reset_after`` the testbench waits for the next command boundary or waiting cycle,
resets the engine with beats pending on both streams, discards what is pending and runs
the case again from its first line. The engine has lost its configuration by then, so
the second run must reproduce every expected beat from a clean start.

Tests
-----

Every case file runs as a test on its build, named ``top_`` and the case name. The
interleaved case also runs with heavy backpressure, with the room ignored and with a
reset in mid-traffic. Each test has its own fixed ``+seed``.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - covers
   * - ``top_one_ctx_qpsk64_lms_phase``
     - large
     - one context end to end: 64-state QPSK DFSE, LMS and phase loop, trained start
   * - ``top_interleaved_8ctx``
     - large
     - eight contexts with different configurations, two bursts each, interleaved
   * - ``top_interleaved_8ctx_bp50``, ``top_interleaved_8ctx_bp90``
     - large
     - the same with 50 % and 90 % output stalls, so the decision rings fill and issue
       waits for output space
   * - ``top_interleaved_8ctx_ignore_room``
     - large
     - samples offered without regard to ``s_axis_room`` and with no gaps, so queues fill
       and ``s_axis_tready`` holds beats
   * - ``top_interleaved_8ctx_reset``
     - large
     - reset 400 cycles into the traffic with beats pending on both streams, then the whole
       case again (``+reset_after=400 +bp=30``)
   * - ``top_small_qpsk16``
     - small
     - 16-state QPSK DFSE with LMS and phase loop, two bursts
   * - ``top_qam16_256state``
     - large
     - 256-state 16-QAM, where a butterfly spans many issue cycles
   * - ``top_dfse_k_equals_l``
     - large
     - K = L, full-state trellises
   * - ``top_tcm8psk_phase``, ``top_small_tcm8psk_k0``
     - both
     - 4-state TCM 8-PSK with K = 0, per-survivor phase, tail termination by labels
   * - ``top_tcm_tables_large``
     - large
     - code tables of 256 entries, interleaved: 64-state TCM 8-PSK with K = 0, 256-state
       TCM 8-PSK over three ISI taps (C = 64) and 64-state TCM 16-QAM with four parallel
       symbols, where a butterfly spans two issue cycles
   * - ``top_small_tcm_tables``
     - small
     - code tables of 64 entries: 16-state TCM 8-PSK with k = 2, one with Z = 3 and one
       with two parallel symbols, where a source spans two issue cycles. Also the unused
       end of the SUBSET window
   * - ``top_small_ring_release``
     - small
     - two uncoded contexts of different step lengths, where a traceback job releases ring
       rows in the cycle that picks the same context's next symbol (``+seed=153`` hits it)
   * - ``top_phase_wrap``
     - large
     - phase wrapping through ±π in both directions
   * - ``top_phase_false_lock``
     - large
     - a blind 4-state TCM 8-PSK burst of 1,500 symbols whose loop stays at a false lock
       about 65 degrees from the channel phase (see Blind phase acquisition)
   * - ``top_metric_ties``
     - large
     - exact metric ties and the tie-break rules
   * - ``top_trained_max_d_large``, ``top_trained_max_d_small``
     - both
     - trained start at the largest D with saturated branch metrics
   * - ``top_saved_state``
     - large
     - a burst that starts from the saved state of the previous one
   * - ``top_short_and_odd``
     - small
     - short burst and odd sample count, status flags and ERR
   * - ``top_reconfigure_while_running``
     - large
     - a new configuration committed in mid-burst and taken at the next INIT while three
       other contexts run
   * - ``top_disable_mid_burst``, ``top_enable_mid_burst``, ``top_reset_context_mid_burst``
     - both
     - abort and drop up to TLAST, with the next burst queued behind it
   * - ``top_reset_mid_traffic``
     - large
     - block reset with traffic queued, then a register access in the first cycle after it
   * - ``top_reset_first_cycle_large``, ``top_reset_first_cycle_small``
     - both
     - a sample and a write in the first cycle after power-up, a sample and a write after
       a block reset, and a sample without TLAST and a read after a second one. Each
       sample is for a disabled context, so it is held until the block leaves reset,
       then accepted, dropped and counted. The context of the last one is enabled in
       mid-burst, so its next burst is dropped up to TLAST and the one after decodes.
   * - ``top_reset_context_first_cycle``
     - large
     - CTRL.reset of an idle context and of a context in mid-burst, each followed in the
       first cycle after the write response by a sample of that context and a read. The
       idle context loses nothing, and the other drops up to TLAST and decodes its next
       burst from the saved state.
   * - ``top_reset_output_waiting_large``, ``top_reset_output_waiting_small``
     - both
     - block reset while a beat waits with ``m_axis_tready`` held low and samples of three
       contexts are queued, then a read in the first cycle, reset values, and new bursts
       that must decode with no stale beat
   * - ``top_status_room_large``, ``top_status_room_small``
     - both
     - status-record room (Design review, section Found during integration, I3): ten
       bursts in each of four contexts, six of them short (status beats only) or of one
       data symbol, with the output held for 20,000 cycles, then every data and status beat
       compared
   * - ``top_dropped_flag``
     - small
     - ERR bit 6 after beats for a disabled context
   * - ``top_small_tail16``, ``top_timing_small_tail16``
     - small
     - tail length 16, the longest that the build check accepts, without and with the
       timing epoch. Each step waits for 17 places of the queue, fed by a sender that waits
       for room, over three bursts back to back.
   * - ``top_tail_refused_small``
     - small
     - tail length 17 refused with reason 12 while the context runs at tail length 4, then
       tail length 16 committed and decoded
   * - ``top_queue_room_small``, ``top_queue_reset_small``
     - small
     - room testbench. With the output held, six contexts fill the traceback buffers, so a
       burst of context 5 behind a finished one cannot start and its queue does not drain.
       FILL and OVERFILL check room and ready (62 beats, then 4 more). Then the output is
       released, in the second test after a CTRL.reset that finds no current burst and
       changes nothing, and the burst is decoded whole.
   * - ``top_drops_example_small``
     - small
     - the example of Ingress flow control, section Drops. A disable aborts burst A and
       drops its last 20 samples and the first 40 of burst B, the last 30 of B arrive while
       the context is disabled, and burst C after the enable is decoded on its own. DROPPED
       grows by 90 and DROP_COUNT by 30, read while the output is held and again after.
   * - ``top_reset_open_burst_small``
     - small
     - CTRL.reset with burst A current and burst B open behind it. A is aborted and loses
       its last 20 samples, and B keeps its 40 queued samples and is decoded whole.
   * - ``top_drops_heavy_large``, ``top_drops_heavy_small``
     - both
     - a sender floods a context that never accepts samples while every other context but
       two is filled with 33 samples, made current by a SYNC and then dropped by a disable,
       a disable and enable that drops its TLAST, or a context reset, round after round (6
       rounds large, 30 small), followed by a burst per context that must decode. DROPPED,
       ERR bit 6, DROP_COUNT and GLB_ERR bit 1 must match the model exactly
   * - ``top_owed_drops_large``
     - large
     - 33 queued samples in every context, contexts 0 to 62 disabled and a sender that keeps
       sending to context 0, so queue drops can be counted only after it stops, while
       context 63 is refilled and disabled 16 times. DROPPED of context 63 must read 544,
       more than an 8-bit backlog could hold
   * - ``top_disable_queued_burst_small``
     - small
     - a disable with burst A current, a complete burst D and an open burst E queued. A is
       aborted and E dropped whole, and D stays queued while the context is disabled, also
       once the output is released, and runs after the enable.
   * - ``top_abort_due_reset_large``, ``top_abort_due_reset_small``,
       ``top_abort_due_disable_large``, ``top_abort_due_disable_small``
     - both
     - 4-state QPSK in bypass with tb_depth 8 and a burst of 80 samples, so both blocks
       start at e = 39. With the output held, two one-sample bursts fill the context's
       status-record room, every symbol step issues and FINAL waits. CTRL.reset, or a
       disable, then aborts the burst. All 40 data beats must come before the aborted
       status, which holds the state after step 39, and the saved state is unchanged.
   * - ``top_abort_due_tail_large``, ``top_abort_due_tail_small``
     - both
     - the same with tail_len 8 and tb_depth 2, aborted by CTRL.reset after the TAIL steps.
       The one block is due from step 33 and its 32 data beats must be sent.
   * - ``top_abort_due_clamped_large``, ``top_abort_due_clamped_small``
     - both
     - the same with 80 symbols in three blocks and tb_depth 20, so block 0 starts at 51
       and blocks 1 and 2 at 79 (block 1 clamped), aborted by a disable after step 79.
       All 80 data beats must be sent.
   * - ``top_tcm_empty_subset_large``, ``top_tcm_empty_subset_small``
     - both
     - 4-state TCM 8-PSK trained from state 0 with every SUBSET entry 0 and KNOWN entries
       0 and 1 set to 0 and 1, so the second TRAIN step has no allowed candidate and every
       survivor stays invalid (winner y = 0, best state 0). The burst must decode as the
       model does with no assertion firing, and the next burst with the proper code after
       a new commit must decode.
   * - ``top_waiting_tlast_disable_large``, ``top_waiting_tlast_disable_small``
     - both
     - burst A current and stopped as in ``top_drops_example_small`` (the large build fills
       the walkers from twelve other contexts), its last 20 samples queued with TLAST. With
       IGNORE_ROOM, burst B of 46 samples fills the queue and its TLAST beat is handshaked
       and waits in the input register. A disable aborts A and drops its 20 samples, and B
       arrived before the write, so it is a complete burst queued behind A and is kept. After
       the enable B and then C are decoded. DROPPED grows by 20, DROP_COUNT and GLB_ERR bit 1
       stay 0.
   * - ``top_waiting_tlast_reset_large``, ``top_waiting_tlast_reset_small``
     - both
     - the same with CTRL.reset instead of the disable and enable
   * - ``top_waiting_beat_disable_large``, ``top_waiting_beat_disable_small``
     - both
     - burst A current and stopped, and 66 more of its samples sent with IGNORE_ROOM, so the
       last waits in the input register. A disable drops all 66 in DROPPED only, and
       DROP_COUNT and GLB_ERR bit 1 read 0 before any later beat. The last 38 samples of A
       then arrive while the context is disabled and count in both, and C after the enable is
       decoded.
   * - ``top_frozen_write``
     - small
     - SLVERR on writes to a frozen configuration until INIT takes it
   * - ``top_config_refused_large``, ``top_config_refused_small``
     - both
     - every build check reason, pool overlap, active configuration kept
   * - ``top_registers_large``, ``top_registers_small``
     - both
     - ID and build registers, unused and missing addresses, interrupt enable, beats for a
       disabled context
   * - ``top_throughput_large_8ctx``
     - large
     - 36 Msym/s target
   * - ``top_throughput_large_1ctx``
     - large
     - 10 Msym/s target
   * - ``top_throughput_small_16state``
     - small
     - 18 Msym/s target
   * - ``top_throughput_large_tcm4``
     - large
     - 107 Msym/s target, traceback at full input rate
   * - ``top_rls_qpsk64_trained``, ``top_rls_qpsk64_blind``
     - large
     - 64-state QPSK DFSE with the 4-tap RLS estimator, trained and blind starts from a
       single tap, two bursts each
   * - ``top_rls_with_lms``
     - large
     - one RLS context interleaved with four LMS and fixed-tap contexts
   * - ``top_rls_lms_switch``
     - large
     - one context switched from LMS to RLS and back between bursts while three others run
   * - ``top_rls_saved_state``
     - large
     - RLS bursts from the saved state, where P is restored only after an RLS burst saved it
       (RLS, RLS, LMS, RLS)
   * - ``top_rls_pool_refused``
     - large
     - RLS range overlap refused at commit and at enable, the end of the RLS pool, the
       forgetting factor limits, and an LMS context that owns no RLS rows
   * - ``top_rls_forget_mix``
     - large
     - four RLS contexts with forgetting factors 0xE000, 0xFFC0, 0xF000 and 0xF800 (64-state
       and 16-state QPSK, 4-state TCM 8-PSK) whose steps interleave, two bursts each, so a
       context scaled by another's 1/w would show in its symbols and taps
   * - ``top_rls_step_spacing``
     - large
     - one 64-state QPSK RLS context alone over 1,600 symbols. With no input gaps and no
       output stall, the testbench (``+step_cycles``) times 1,344 steps by the accepted
       samples and 1,408 by the data beats, and each must give the 58 cycles per step of the
       Scheduling section (15 + 19 + 1 + 23) within one cycle, so a gap two cycles off fails
   * - ``top_short_saturation``
     - large
     - short bursts of an RLS and an LMS context that saturate in their last TRAIN steps,
       with TLAST right behind the last step's samples. The status carries bit 28 clear and
       the short flag, SATURATION and ERR bit 5 count the events, and a normal burst right
       after a short one reports no saturation

   * - ``top_ff_survivor_large``, ``top_ff_survivor_small``
     - both
     - per-survivor T/2 filter (16 taps large, 8 small) with LMS and phase on 16-state QPSK,
       a two-path raised-cosine channel sampled 0.3 symbol late, a carrier offset of 3π/4
       and a frequency offset
   * - ``top_ff_shared_qpsk64``
     - large
     - shared decision-directed filter on 64-state QPSK next to a per-survivor filter
       context that names the same block
   * - ``top_ff_bypass``
     - large
     - filter fields set in bypass are ignored: no filter beats, no saved filter, no block
       owned
   * - ``top_ff_with_rls``
     - large
     - per-survivor filter with the RLS estimator, f_0 out of the RLS update
   * - ``top_ff_saved_state``
     - large
     - filter start from the saved state, from ``FF_INIT_TAPS`` and from the unit tap, with
       ``SAVED_FF`` and ``SAVED_FF_TAPS`` read after every burst
   * - ``top_ff_pool_refused``
     - large
     - filter block overlap refused at commit and at enable, a block beyond the pool, and
       filters of one tap
   * - ``top_ff_gain_hold``
     - large
     - a 400-symbol burst of the gain-hold run below
   * - ``top_ff_throughput_large_1ctx``
     - large
     - rate of one per-survivor filter context
   * - ``top_ff_step_rate_large``, ``top_ff_step_rate_small``
     - both
     - step spacing of one filter-mode-1 context alone (section Throughput), with no step
       period lost at the traceback start of a block
   * - ``top_sova_worked_example``
     - large
     - the soft-output example of the interface specification, LLRs +17 and +25 on the
       symbol received as (2, 3)
   * - ``top_sova_qpsk_uncoded``
     - large
     - 16-state QPSK DFSE with LMS and phase, window 24, two bursts at 9 dB
   * - ``top_sova_qam16_256state``
     - large
     - 256-state 16-QAM, four soft bits per symbol, window 12
   * - ``top_sova_tcm8psk_phase``
     - large
     - 4-state TCM 8-PSK with per-survivor phase, window 20, where the key is the label
   * - ``top_sova_dfse_k_below_l``
     - large
     - 16-state QPSK with K = 2 and L = 4, window 16
   * - ``top_sova_window_1``
     - large
     - window 1 on uncoded QPSK, whose digit bits stay at 31, next to TCM 8-PSK, whose bits
       get soft values from the step itself
   * - ``top_sova_window_64``
     - large
     - window 64, so the traceback starts 63 symbols after each block
   * - ``top_sova_short_burst``
     - large
     - window 32 on bursts of 20 and 9 symbols
   * - ``top_sova_w64_n40``, ``top_sova_w33_n50``
     - large
     - bursts without preamble or tail in which every block starts its traceback at
       N - 1, so the first block takes its windows from the end of the burst
   * - ``top_sova_throughput_large_8ctx``
     - large
     - the 36 Msym/s workload with window 32
   * - ``top_sova_throughput_large_1ctx``
     - large
     - the 10 Msym/s workload of one context with window 32
   * - ``top_sova_throughput_small_16state``
     - small
     - the 18 Msym/s workload with window 32
   * - ``top_sova_throughput_large_tcm4``
     - large
     - the 107 Msym/s TCM workload with window 32
   * - ``top_sova_coded_k2``
     - large
     - two coded bits per step: 64-state TCM 16-QAM with four parallel symbols (llr_shift
       4) and 16-state TCM 8-PSK over ISI with window 40 above tb_depth 12 (llr_shift 6)
   * - ``top_sova_rsse_bpsk``
     - large
     - 16-state 16-QAM RSSE, whose parallel bits are soft from their own step, with
       llr_shift 1, and 32-state BPSK with L = 5
   * - ``top_sova_small``
     - small
     - 16-state QPSK with window 24 over two bursts, and 16-state TCM 8-PSK with two
       parallel symbols and window 64
   * - ``top_sova_disable_mid_burst``
     - large
     - window 40 over tb_depth 8, disabled after 90 symbols, so only the block whose
       traceback start (j_last + 39) ran is sent, then the next burst
   * - ``top_sova_qpsk_uncoded_bp50``
     - large
     - ``sova_qpsk_uncoded`` with 50 % output stalls
   * - ``top_sova_window_changes``
     - large
     - one context reconfigured between bursts from window 8 to window 64 and then to hard
       output, next to two contexts with window 24
   * - ``top_sova_filter_rls``
     - large
     - windows 24, 16 and 32 on a per-survivor filter context, a shared filter context and
       an RLS context, two bursts each
   * - ``top_sova_terminal_overwrite``
     - large
     - window 64, bursts of 40, 1 and 3 symbols back to back on two contexts with the
       output held, so later FINALs run while the end blocks of the first burst wait.
       BURSTS is read before the output is released and must be at least 2 on context 2
       (its N = 1 FINAL ran) and 1 to 3 on context 1, whose progress depends on the output
       space left by context 2
   * - ``top_sova_terminal_reset``
     - large
     - window 64, a burst of 40 symbols waits in the held output while the next burst is
       reset by CTRL.reset after its first step. BURSTS read before the output is released
       must be 2 or 3, because the first burst and the aborted one have ended, and the third
       burst may still wait for status-record room
   * - ``top_sova_final_hold_abort``
     - large
     - window 64, tail 3: a burst of 128 DATA symbols waits in the held output, so its last
       two blocks, which take their reliabilities from the terminal window, are still in
       the traceback. The next burst sends one pair, which lets INIT run but no symbol step,
       and is then aborted, by CTRL.reset on context 1 and by disable on context 3. Its FINAL
       must not write the terminal window before those blocks have read it. On a copy of
       ``fm_burst`` whose FINAL does not wait for the context's open jobs, the case fails
       with ``a_terminal_window_kept``
   * - ``top_sova_reset_mid_burst_large``, ``top_sova_reset_mid_burst_small``
     - both
     - windows 24 and 40 with LMS: CTRL.reset of a context after 70 symbols while the other
       runs, then a burst from the saved state, then ``rst_n`` with both contexts in
       mid-burst and fresh bursts after the new configuration
   * - ``top_throughput_walker_mix``
     - large
     - the traceback mix of Design review, section Decision ring and SOVA review, V3, at full
       input rate, 107 Msym/s target
   * - ``top_stats_tcm_wiener``, ``top_stats_dfse_rayleigh``, ``top_stats_lms_acquisition``,
       ``top_stats_rls_against_lms``, ``top_stats_llr_calibration``
     - large
     - bursts of the statistical workloads, see Statistical figures

The register cases expect no output at all, so any beat that comes out fails them.

``top_drops_example_small``, ``top_reset_open_burst_small`` and
``top_disable_queued_burst_small`` need a burst that is current with its steps stopped and
samples queued behind its TLAST, as in the example of the interface specification. Contexts
1 to 6 first fill every traceback buffer with the output held. Burst A of context 0
(bypass, pre_len = tail_len = 0, tb_depth 16) then gets 48 symbols, and once its block 0
is due at step 47 and cannot start, the engine issues no further step of the context. The
interface specification does not say when output backpressure stops the steps, so this
stop point comes from the engine, and the generator tells the model with ``hold_steps``
and ``hold_traceback``. The status beats of the aborted burst (the best survivor after step
47) and the reads of DROPPED check it. Block 0 of the aborted burst was due when the abort
took effect, although no walker had taken it, so the three cases expect its data beats
ahead of the status beats (interface specification, section Errors).

The ``top_abort_due`` cases need an abort that lands after the last symbol step and before
FINAL, a window of a few dozen cycles when the output flows. We widen it with the
status-record room of egress (Design review, section Found during integration, I3). With
the output held, two one-sample bursts of the context leave their status records waiting,
and burst control issues no FINAL for the context until a record has left. The symbol
steps of the next burst still issue, so its blocks all fall due, and the CTRL write lands
in the window however long the steps take. The generator tells the model with
``hold_final``. The status beats of the aborted burst (the best survivor after step N - 1)
check that every step ran and that FINAL came after the abort. The cases rely on a room
of two records per context. With more room, FINAL would run before the write and the cases
would fail on a status record without the aborted flag.

The block has two resets, ``rst_n`` and a context's CTRL.reset. Each is tested alone,
in mid-traffic, and with accesses in the first cycle after it ends. For CTRL.reset that
cycle is the one after the write response.

.. list-table::
   :header-rows: 1

   * - reset
     - alone
     - in mid-traffic
     - first cycle after it
   * - ``rst_n``
     - ``top_reset_first_cycle_large``, ``top_reset_first_cycle_small``
     - ``top_reset_mid_traffic``, ``top_interleaved_8ctx_reset``,
       ``top_reset_output_waiting_large``, ``top_reset_output_waiting_small``,
       ``top_sova_reset_mid_burst_large``, ``top_sova_reset_mid_burst_small``
     - sample, write and read in ``top_reset_first_cycle_large`` and
       ``top_reset_first_cycle_small``, a write in ``top_reset_mid_traffic`` and
       ``top_interleaved_8ctx_reset``, and a read in ``top_reset_output_waiting_large``
       and ``top_reset_output_waiting_small``
   * - CTRL.reset
     - ``top_reset_context_first_cycle`` (idle context)
     - ``top_reset_context_mid_burst``, ``top_reset_context_first_cycle``,
       ``top_sova_reset_mid_burst_large``, ``top_sova_reset_mid_burst_small``,
       ``top_sova_terminal_reset``, ``top_sova_final_hold_abort``
     - sample and read in ``top_reset_context_first_cycle``

Three cases also run with ``+axil_back_to_back``: ``top_registers_large_back_to_back``,
``top_config_refused_small_back_to_back`` (SLVERR responses in a run) and
``top_reconfigure_while_running_back_to_back`` (configuration runs while other contexts
stream, with 30 % output stalls). They check every response of a run in order. The
register slave takes AW, W and AR into two-entry skid buffers, so the first two transfers
of a run go in consecutive cycles and the address and write data ``c_back_to_back``
points are hit here. The register core behind the slave serves one access every three
cycles, so with both response readies high the responses of a run would come three
cycles apart. The driver therefore drops bready and rready for the first 7 cycles of
every 16. Two responses then wait in the slave's response queue and leave in consecutive
cycles once the readies rise, which hits the write response and read data
``c_back_to_back`` points.

``fm_regs_tb`` runs the same kind of traffic against the register block alone, with
valid held high on AW, W and AR. In half of its rounds bready and rready stay low for 8
to 20 cycles, long enough to fill the two-entry response queues, and the test requires
two responses in consecutive cycles on both response channels, back-to-back transfers on
every request channel, and every response in order against its register model, SLVERR
included.
Its ``test_pool_union`` drives the order of finding L1 (Design review, section RLS review)
in both builds, for the slot range and, in the large build, for the RLS range. A context
runs on some rows, commits a move to other rows and keeps running. Another context's commit
on the old rows, on the new rows and, after the first context is disabled with work still in
flight, on the old rows again must be refused with reason 14. In the mirror order the second
context holds the old rows in its active copy while the first is idle, and its enable must
be refused once the first context runs and has moved, and pass once the move has been taken.
A copy of ``fm_regs_check`` that leaves the scanned context's active RLS range (the rows
a mover is leaving) out of the comparison was built in a scratch folder, and
``fm_regs_tb`` fails on it in the RLS half of this test.
Its ``test_events`` also ends one burst that is short but not odd and one that is odd but
not short, each with GLB_ERR clear, and reads GLB_ERR, the context's ERR and LAST_FLAGS
after each. Either flag alone must set GLB_ERR bit 2, which catches M049.

The front filter, the RLS estimator and SOVA are contained in this release, and their
cases run in ``make test`` like every other case.

The unit test ``fm_ffe_tb`` (both builds) drives the front filter's issue and select
buses directly and checks the rotator input, every filter slot write, the final taps and
the merged saturation events against a model of the specification written in the
testbench. It covers the T/2 window with random lengths, copy-on-select of the filter
taps, the look-ahead output, mode 2 with its best-survivor error, saturation of taps and
outputs, and a reset in mid-traffic. ``fm_phase_tb`` checks the filter-frame error of
every select lane.

Random taps almost never end an update on a bound, so bursts 4 and 5 of two contexts are
edge bursts in mode 1 with full-length filters, samples of ±16 and one error for every
destination. In the first, every tap component starts on +32767 or -32768 with α = 0.
In the second, they start one LSB inside the bounds with α = 256, so a tap moves one LSB
per step once its regressor is nonzero. Its first update then ends on the bound and the
next one saturates. An update that ends on a bound is in range and counts no saturation
event. The test fails unless updates ended on each bound with a zero and with a nonzero
step.

``fm_control_tb`` (both builds) runs a per-survivor and a shared filter context at full
rate and three contexts (mode 1, mode 2 and bypass, no tail) whose beats arrive 60 cycles
apart. Its issue monitor requires the first pair of the burst on ``ahead`` at INIT, the
pair of symbol j + 1 on ``ahead`` at symbol step j (so symbol 0 shows that INIT did not
pop the first pair) and zero at the last symbol, no symbol step in a filter mode before
the next pair or TLAST has arrived, one survivor per issue cycle in mode 1 with its one
extra cycle between steps, and, for the spaced contexts, every step within 24 cycles of
the last sample it needs. The bypass sample on the issue bus is checked in mode 0 only,
because the filter modes take the rotator input from the filter.

Its soft-output phases set ``sova_win``. Four contexts with windows 40, 33, 64 and 1 over
tb_depth 12, 50, 16 and 20 check every traceback job against the block rule with
d = max(tb_depth, sova_win - 1), and that the job carries the burst's window. Then, twice,
the traceback stand-in holds the done pulses of one context (window 40, tail 2) after a
full burst, the next burst sends one pair so that INIT runs and no symbol step can, and the
burst is aborted, by ``ctx_reset`` and by clearing ``ctx_enable``. Every FINAL of a context
with a window that follows no symbol step must issue only after the context's last job done
pulse has been seen, the aborted FINAL must still be waiting 400 cycles later, and it must
issue once the jobs are done.

Its abort phases hold the traceback jobs of an aborted burst against the due rule of
Traceback, written in the testbench: a block is due once step e has issued and, when its
start is clamped (j_last + d > N - 1), the burst's TLAST is queued, and an empty last job
follows unless the last block was due. One QPSK context is aborted, once by ``ctx_reset`` and once by clearing
``ctx_enable``, after a chosen number of issued steps and before FINAL. The cases are two
blocks that both start at step N - 1, a block due inside a tail of 8 and the same block
one step before it is due, blocks clamped to N - 1 with N = 80, the same with a window of
40, and a timing context. Every job and the number of symbols handed to the walkers must
match. A burst aborted after its last symbol step must also send its block. Then the
datapath stand-in returns records without a valid destination from the second TRAIN step
of a 4-state TCM 8-PSK burst on, with best state 0 as Best state gives, and every job and
the FINAL must start from state 0 with the assertions on.

The datapath stand-in of ``fm_control_tb`` sends a step's end record two cycles after the
step's last select cycle, which is when ``fm_acs`` sends it. The scheduler chooses a
mode-1 context for its next step in the cycle in which that record arrives, and burst
control decides that pick one cycle later, when the record of a block's start step has
just made the block's traceback job due. The step-spacing phase runs one context alone with the traceback
stand-in always ready and requires every symbol step, and symbol 0 after INIT, to issue
exactly as the Scheduling rule of the interface specification says: 19 + 2^out cycles
after the last issue cycle of the step before, one cycle more in filter mode 1 and 23
more with RLS. Its first burst is the 500-symbol case of 16-state 16-QAM (16-state QPSK
in the small build) in filter mode 1 with tb_depth 32, which must take 51 cycles per
step (39 in the small build) at each of its 499 gaps. The other bursts have 200 symbols
and change one setting each: two antennas, a preamble of 5 and a tail of 3 with
sova_win 40 over tb_depth 8, filter mode 2, bypass, the timing epoch, and RLS in the large
build. The test prints the cycles per step of every burst and the gaps before symbol 0
and before FINAL. FINAL is not held to the rule. It waits for the last symbol step's end
record and issues one cycle late in filter mode 1 and two cycles late in bypass and
mode 2 (on time with RLS).

Its waiting-beat phases check that a beat is judged by its handshake when it waits in the
input register across a CTRL change (interface specification, Ingress flow control,
section Drops). Context 7 runs 4-state QPSK in bypass with pre_len = tail_len = 0, the
sender ignores room, and held done pulses stop the steps after 128 symbols, so that a beat
that completes a place of a full queue waits with ``s_axis_tready`` low. The drop events
are counted as DROPPED (every event) and DROP_COUNT (events marked ``drop_ev_disabled``).

.. list-table::
   :header-rows: 1

   * - case
     - waiting beat and CTRL change
     - expected
   * - TLAST, disable
     - burst A stopped with its last 13 places queued, the TLAST beat of the 40-sample
       burst B waits behind B's 19 places, then ``ctx_enable`` clears and is set again
     - A aborted, DROPPED +26, DROP_COUNT +0, then B and a burst C sent after the
       enable decode whole
   * - TLAST, reset
     - the same, with a ``ctx_reset`` pulse instead
     - the same
   * - running burst, disable
     - the beat completes place 33 of the running burst, whose TLAST has not been sent
     - DROPPED +66 (64 queued samples, the first sample beside the queue and the waiting
       beat) and DROP_COUNT +0 with no later beat, then DROPPED +80 and DROP_COUNT +14
       once the 14 remaining beats have arrived
   * - TLAST, no current burst
     - the previous burst has ended but its jobs are not taken, so burst B of 33 places
       cannot start and its TLAST beat waits, then a disable and an enable
     - nothing dropped, the beat still waits, and B decodes whole once the jobs go

The unit test ``fm_sova_win_tb`` (both builds) drives ``fm_sova`` with issue, select and
competitor buses and keeps every survivor's window in a register-exchange model of the
Soft output rule written in the testbench. Winners, new labels, competitor sources, labels
and differences are random, and a quarter of the differences are 31 with a random
position. Every leaving reliability and every terminal window of a FINAL probe after each
step is compared. The contexts cover every geometry of ``fm_phase_tb`` with windows
between 1 and 64 (1, 32, 33 and 64 among them), a burst with window 0 next to running
contexts, and bursts long enough for every window to send symbols that competitors have
lowered.

The unit test ``fm_sova_tb`` (both builds) checks ``fm_sova_update`` and
``fm_sova_select`` against direct models of the reliability rule. A monitor in the
testbench keeps the input valids of both units two cycles deep, clears them on reset, and
requires every output valid to match them in every cycle, so an output valid in reset or
after it that no issued vector explains fails the test. The test ends with two resets
asserted between clock edges while both stages of both units hold a vector. After the
first, the inputs stay idle for six cycles. After the second, a vector is offered to each
unit in the first cycle after reset, and its output must arrive two cycles later and
match the model. The monitor catches M058 at every reset of the test.

The unit test ``fm_smu_tb`` (both builds) drives the ring writes, traceback jobs and
terminal windows of ``fm_smu`` directly and keeps its own model of the ring. For windows 0,
1, 12, 24, 33, 47 and 64 it checks the reliabilities stored with each entry, the symbols
that take theirs from the terminal window, and blocks that start d = max(tb_depth, W - 1)
steps on. A directed case holds a block that reads the terminal window at a stalled output
for 200 cycles while other contexts capture windows every three cycles and the same
context captures its next window right after the block is done.
Two rate phases run with the output always ready: 16 full blocks at depth 64 of one
context, then 16 rounds of one such block followed by one-symbol jobs of three other
contexts. Both print their cycle counts and must stay within the bounds given under
Traceback walkers in the architecture.

The last directed case runs one more burst of the context with window 0 and makes a job
of 16 to 24 steps from its newest step after every step. Each job is handed one cycle
later after the last select cycle of its step than the one before, over a sweep of 32
cycles, so the walks meet the ring writes of the next step at every offset. With one
column (small build) the even ring row of a word waits in a hold copy for its odd partner,
and a read of a row in the cycle of a hold write of that row and bank must take the RAM
word. The testbench counts such reads at the ring's ports and requires at least one in
this case. In ``make test`` the case of ``fm_smu_small_tb`` makes 13 such reads, and its
random traffic before the case 47 more. The beats of these jobs are checked against the
model like every other beat.
M060 turns the rule around, so that only such reads use the hold, and ``fm_smu_small_tb``
catches it in its random traffic already, at the first read of a row that is still in the
hold. The large build pairs columns and has no hold copy, so ``fm_smu_tb`` cannot reach
that line.

The SOVA model is checked in ``model_selftest`` in five ways. The worked example must give
+17 and +25. On eight small trellises with random survivor states, the competitors are
compared with a plain sort of every candidate, and the block update with whole competitor
paths that are not cut where they merge, for windows 1, 2, 5 and 64. The same trellises
are run with metrics on a coarse grid so that many differences tie. On 16-state QPSK with
ISI at 7 dB, bits with an LLR magnitude of 8 or less must be wrong more than five times as
often as bits with a magnitude of 24 or more (39 % against 1.5 % on its seed). With window
32 on the two setups of the LLR calibration below (16-QAM at 14 dB and QPSK over five taps
at 6 dB, 12 bursts each), bits with a magnitude below 4 must be wrong more than four times
as often as bits from 4 to 11, and those more than four times as often as bits of 12 or
more, which must still have errors. The batch decode of that figure must give exactly the
labels and LLRs of the data beats that the burst model sends.

Note that no check tells the tie order (lower y, then lower p) from the reverse. When the
branch metric does not depend on the source, the candidates that qualify for a bit form
a product of digits and parallel indices, so both orders pick the same one, and with ISI
an exact tie of that kind has not come up on the seeds we ran.
The estimator unit test ``fm_est_tb`` runs random step sequences of three contexts through
``fm_est`` and compares every tap, P and ISI value with its own fixed-point model of the
interface specification, written with 128-bit integers. Half of the large-build bursts of
up to 64 states use RLS, with the forgetting factor at 0xE000, at 0xFFC0 or between,
δ up to 0xFFFF, L from 0 to 3 (L = 0 with the filter adapting leaves the active set
empty), INIT from the saved P, and random errors up to full scale so that taps and P
entries saturate. In some steps the testbench overwrites a few source entries of the RLS
memory and of its model with arbitrary P, which is the only way to reach a P that is not
positive definite and a negative aᴴPa. Two destinations of one butterfly often pick the
same winner, and the run requires every one of these cases at least once.

Timing epoch tests
~~~~~~~~~~~~~~~~~~

The timing cases send raised-cosine T/2 samples whose symbol j peaks at sample
2j + epoch + drift·j, at about the amplitude of the constellation points, so the epoch has
something to follow. Each generator also asserts on the model that the case does what its
name says (the epoch crosses the integer, sits at the clamp or acquires the drift, the
commit is refused with reason 16, ``SAVED_TIMING`` reads as intended, the data decodes),
so a case cannot quietly lose its point when the model changes. Every case runs in both
builds unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``top_timing_cross_large``, ``_small``
     - a drift that carries the epoch over an integer sample, upward in one burst and
       downward in the next
   * - ``top_timing_clamp_large``, ``_small``
     - an offset beyond +2 and below -2 samples, so the epoch sits at each clamp and the
       saturation shows in the status beat and in SATURATION
   * - ``top_timing_blind_drift_large``, ``_small``
     - a drift acquired from a blind start
   * - ``top_timing_trained_lms_large``, ``_small``
     - a trained start with LMS channel estimation
   * - ``top_timing_reconfigure_large``, ``_small``
     - one context switched from bypass to timing between bursts while others run, with a
       gap after its pair 0
   * - ``top_timing_refused_large``, ``_small``
     - timing with filter mode 1 and with mode 2 refused at commit, reason 16 in STATUS
   * - ``top_timing_throughput_large_1ctx``
     - the first release's one-context throughput case with timing on, at 10 Msym/s or more
   * - ``top_timing_small_tail15``, ``top_timing_small_tail15_ignore_room``
     - a small-build context at tail length 15, once with a sender that respects
       ``s_axis_room`` and once with the queue kept full by a sender that ignores it
   * - ``top_timing_init_pause_large``, ``_small``
     - INIT with a positive start epoch and only pair 0 sent before a pause, and a burst
       aborted before its INIT has issued
   * - ``top_timing_from_saved_large``, ``_small``
     - a burst without timing followed by one with timing and from_saved, and the same
       after a block reset
   * - ``top_timing_output_held_large``, ``_small``
     - output backpressure at the FIFO limit while a timing context finishes its burst
   * - ``top_timing_large_correction_large``, ``_small``
     - a step right after a large correction (large γ_t1 and an offset start), with the
       saved epoch, drift and flag read back
   * - ``fm_timing_tb``, ``fm_timing_small_tb``
     - the unit against the testbench's own model of the specification's arithmetic: every
       integer part, both clamps, drift saturation, butterflies over several issue cycles
       and one event per source
   * - ``fm_formal_timing_twin``
     - the ownership property of ``timing_owner`` as concurrent SVA in Verilator
   * - ``model_stats_timing``
     - the floating-point interpolator and loop, and agreement of the two models on a
       clean burst

Two-antenna tests
~~~~~~~~~~~~~~~~~

Every test below is a line of ``dv/tests.list`` and runs in ``make test`` like every other
case. Their cases are generated with the model's two-antenna feature enabled, and each
generator asserts on the model that the case does what its name says (both antennas
decode, the refusal carries reason 17, the saved antenna count reads as intended, INIT
starts from the intended taps).

All of them pass on the RTL (``make test``) except the four known issues named below the
table, the throughput cases at 36.55, 10.92 and 19.06 Msym/s against 36, 10 and 18.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - covers
   * - ``top_ant2_qpsk64_lms_large``, ``top_ant2_qpsk16_lms_small``
     - large, small
     - DFSE with LMS and the phase loop at the largest per-antenna channel length (L + 1 =
       4 and 2), 64-state and 16-state QPSK, two different channels, next to a
       one-antenna context
   * - ``top_ant2_tcm8psk_large``, ``top_ant2_tcm8psk_small``
     - large, small
     - 4-state TCM 8-PSK with K = 0 and the phase loop, with one Wiener phase common to
       both antennas
   * - ``top_ant2_rls_large``
     - large
     - RLS with one P per survivor and both antennas' taps updated from the shared gain,
       the second burst from the saved state
   * - ``top_ant2_ff_survivor_large``, ``top_ant2_ff_survivor_small``
     - large, small
     - filter mode 1 at N_f = 8 and 4 per antenna, with a second next output per slot
       (review row A3)
   * - ``top_ant2_ff_shared_large``, ``top_ant2_ff_shared_small``
     - large, small
     - filter mode 2, one shared filter per antenna (A3)
   * - ``top_ant2_timing_large``, ``top_ant2_timing_small``
     - large, small
     - the timing epoch with both antennas interpolated at one point and the summed
       detector (A3)
   * - ``top_ant2_timing_mix_large``, ``top_ant2_timing_mix_small``
     - large, small
     - a two-antenna and a one-antenna timing context whose steps interleave, the
       one-antenna context fed random bits 47:24. Each is then committed to the other
       antenna count with from_saved, so INIT takes the saved epoch and drift and the taps
       of ``INIT_TAPS``. A gate of antenna 1's window taken one stage early passes
       ``top_ant2_timing_large`` and fails this case
   * - ``top_ant2_timing_reset_large``, ``top_ant2_timing_reset_small``
     - large, small
     - a block reset while a two-antenna and a one-antenna timing context are in mid-burst
       with output under way, a register access in the first cycle after it, and fresh
       bursts with the antenna counts swapped on the same slot rows
   * - ``top_ant2_rls_filter_large``
     - large
     - RLS beside an adapting filter of 8 taps per antenna, mode 1 on 16-state and mode 2 on
       64-state QPSK, so f_(0,0) and f_(1,0) both stay out of the shared gain. The second
       burst of each context starts from the saved taps, filter taps and P
   * - ``top_ant2_tap_saturation_large``, ``top_ant2_tap_saturation_small``
     - large, small
     - antenna 1's main path lies beyond the tap range, so its f_0 saturates at every LMS
       step while antenna 0's taps stay inside. The generator asserts both on the model, and
       the saturation count and the reported taps are compared
   * - ``top_ant2_sova_parallel_large``, ``top_ant2_sova_parallel_small``
     - large, small
     - soft output where subsets hold several symbols, so the parallel bits take the
       parallel metric difference of the summed metric: 4-state TCM 8-PSK with K = 0 in
       both builds, 16-state 16-QAM RSSE (large) and 4-state 8-PSK RSSE (small). The
       generator asserts that parallel bits get reliabilities below 31
   * - ``top_ant2_full_scale_large``, ``top_ant2_full_scale_small``
     - large, small
     - antenna 1 carries samples at or near full scale beside a normal antenna 0, in a DFSE
       context with LMS and in a mode-1 filter context, so antenna 1's errors, the summed
       metric, the summed phase detector and antenna 1's taps and filter reach their limits
   * - ``top_ant2_reconfigure_large``
     - large
     - one context switched between one and two antennas while others run, from_saved
       across each change, the RLS burst sequence of A1, and a one-antenna LMS burst
       followed by a two-antenna RLS burst. P must start from δ·I whenever the taps start
       from ``INIT_TAPS``
   * - ``top_ant2_saved_before_final_large``, ``top_ant2_saved_before_final_small``
     - large, small
     - a two-antenna from_saved INIT before any FINAL, from random initial state. After a
       context reset ``SAVED_ANTENNAS`` must still read 1 and a two-antenna from_saved burst
       takes the saved taps. After a second reset a one-antenna from_saved burst with L + 1 =
       8 and 4 must start from ``INIT_TAPS``, and ``SAVED_ANTENNAS`` reads 0 after its
       FINAL (A2, B1)
   * - ``top_ant2_saved_filter_large``, ``top_ant2_saved_filter_small``
     - large, small
     - two-antenna bursts in filter modes 1 and 2 save their filter taps, and after a
       context reset two-antenna from_saved bursts take them. After a second reset
       one-antenna from_saved bursts with N_f = 16 and 8 must start from ``FF_INIT_TAPS``
       (mode 1) and the unit tap (mode 2), not from the two-antenna list (B5)
   * - ``top_ant2_saved_reset_mid_burst_large``, ``top_ant2_saved_reset_mid_burst_small``
     - large, small
     - a one-antenna burst saves its state, then a two-antenna burst gets a context reset
       after 70 of its 140 symbols, long before its TLAST. Its status beats carry the
       aborted flag, and ``SAVED_ANTENNAS`` and the saved taps must still be those of the
       one-antenna burst. A two-antenna from_saved burst must then start from
       ``INIT_TAPS`` and set the count to 1, and a one-antenna from_saved burst after it
       must start from ``INIT_TAPS`` and clear it (B1)
   * - ``top_ant2_refused_large``, ``top_ant2_refused_small``
     - large, small
     - every length that reason 17 refuses (L + 1 of 5 and 3, N_f of 9 and 5 in modes 1
       and 2), and the longest legal ones beside them
   * - ``top_ant2_short_filter_large``, ``top_ant2_short_filter_small``
     - large, small
     - short bursts in filter modes 1 and 2 with two antennas, one from the unit taps and
       one from ``FF_INIT_TAPS`` with every entry non-zero, beside a one-antenna context in
       mode 2. The status beats must carry the filter taps that INIT wrote in both halves of
       the list, with entries N_f to F/2 - 1 of each antenna at 0
   * - ``top_ant2_status_taps_large``, ``top_ant2_status_taps_small``
     - large, small
     - two-antenna bursts below the longest per-antenna lengths with every ``INIT_TAPS`` and
       ``FF_INIT_TAPS`` entry non-zero: the example of Status beats (L = 2 in filter mode 1
       with N_f = 6), LMS with L = 1 and RLS with L = 2 in the large build, L = 0 with
       N_f = 3 in the small build, and filter mode 2 with N_f = 3 in both. Each antenna's taps above L must keep their start values
       and its filter taps from N_f up must be 0
   * - ``top_ant2_reconfigure_modes_large``, ``top_ant2_reconfigure_modes_small``
     - large, small
     - one 16-state context changes its antenna count at every burst: one antenna in filter
       mode 2, two with the timing epoch, two in filter mode 1, one in bypass, each later
       one with from_saved. The first change is committed while its burst waits in the
       middle (a frozen EST write is refused), the next burst is queued behind TLAST and the
       output is held across the boundary. A two-antenna context and a one-antenna timing
       context run beside it. Only the filter-mode burst takes the saved taps
   * - ``top_ant2_block_reset_large``, ``top_ant2_block_reset_small``
     - large, small
     - ``rst_n`` in the middle of a two-antenna from_saved burst, after an earlier one saved
       its state, with a one-antenna burst in flight beside it. In the first cycle after
       reset a beat with TLAST for the context is offered and ``SAVED_ANTENNAS`` is read, and
       they must be dropped and read 0. The same configuration committed again must start
       from ``INIT_TAPS`` and ``INIT_PHASE``, and set the count after its FINAL (A2)
   * - ``top_ant2_high_half_ignored_large``, ``top_ant2_high_half_ignored_small``
     - large, small
     - one-antenna contexts in bypass, in the filter modes and with the timing epoch, fed
       random bits 47:24 by ``+high_half_seed`` and ``+high_half_ctx=all`` and checked
       against the model run with those bits zero
   * - ``top_ant2_backpressure_large``
     - large
     - output backpressure held at the FIFO limit while two-antenna bursts end, so their
       status beats must fit the unchanged grant
   * - ``top_ant2_same_samples_large``, ``top_ant2_same_samples_small``
     - large, small
     - no model (CMP). Both antennas get the same samples and start taps, bm_shift is one
       higher and the phase gains are 0, and the two-antenna context must give exactly the
       symbols, LLRs and, on each antenna, the taps of the same context run with one
       antenna
   * - ``top_ant2_same_samples_modes_large``, ``top_ant2_same_samples_modes_small``
     - large, small
     - no model (CMP). The same comparison in filter modes 1 and 2 and with the timing
       epoch (its gains at 0), and in the large build also with RLS alone and RLS beside a
       mode-1 filter, two bursts per pair with the second from the saved state. The
       filter taps of both antennas and the epoch and drift are compared too
   * - ``top_ant2_throughput_large_8ctx``, ``top_ant2_throughput_large_1ctx``,
       ``top_ant2_throughput_small_16state``
     - large, small
     - the throughput configurations of the README with two antennas at the largest
       per-antenna channel length, held to the same figures (36, 10 and 18 Msym/s)
   * - ``top_ant2_random_mix_large_a`` .. ``_c``, ``top_ant2_random_mix_small_a`` .. ``_c``
     - large, small
     - constrained-random mix (see below), each case from its own named seed with its own
       ``+seed``, ``+bp`` and ``+gap``
   * - ``top_ant2_short_filter_saved_large``, ``top_ant2_short_filter_saved_small``
     - large, small
     - short bursts of two-antenna contexts in filter modes 1 and 2, whose status beats must
       carry the start filter taps of both antennas (saved taps, ``FF_INIT_TAPS`` and the
       unit taps), and a one-antenna short burst beside them

The random mix is drawn by ``case_ant2_random_mix`` in ``dv/model/gen_cases.py`` from the
seeds named in ``MIX_SEEDS`` (``ant2_mix_large_a`` is 7301 and so on). A case runs six
contexts in the large build and four in the small build over five rounds. Each round sends
one or two bursts per context, interleaved by the testbench, and holds the output for a
while now and then. Every context draws its antenna count, trellis (DFSE, RSSE or 4-state
TCM 8-PSK with up to 64 states, up to 256 states uncoded in the large build), channel
length up to the per-antenna limit, LMS or RLS (large build, within the limits of reason
10), filter mode and length or the timing epoch, gains, TRAIN and tail lengths, SOVA
window, ``from_saved``, start taps and burst lengths, with a share of short bursts and
odd counts. About a third of the contexts are reconfigured between rounds, the antenna
count included, within pool rows and a filter block of their own. Every drawn
configuration passes the model's build check. After each round a few commits that the build
check must refuse (reasons 10, 12, 14, 16 and 17) are written, and the active configuration
must keep working. Counters, ``ERR``, ``GLB_ERR`` and the whole saved state are read after
every round. The comment lines at the end of each case count what it drew.

The random mix found that the status beats of a short two-antenna burst in filter mode 1 or
2 carried 0 for antenna 1's filter taps (``top_ant2_random_mix_large_b``,
``top_ant2_random_mix_small_c`` and the two short-filter cases failed). The short-burst
record now masks each antenna's half of the filter list by N_f on its own, and all eight
cases pass. 24 further seeds (8101 to 8112 in the small build, 9101 to 9112 in the large
build) were run by hand before that fix, each with backpressure from 0 to 75 % and gaps from
0 to 60 %, again with 85 % backpressure, no gaps and back-to-back register accesses, and four
of them with a reset in mid-traffic. They showed no mismatch other than this one. The mix
also found an odd sample count in bypass with no tail, where the model closed the burst
without the blocks that fall due once N is known, and the model was fixed.

The unit testbenches drive ``cfg.two_antennas`` on their unit directly and check antenna 1
against their own models. Each runs in both builds.

.. list-table::
   :header-rows: 1

   * - testbench
     - two-antenna additions
   * - ``fm_branch_tb``
     - Half of the configurations have two antennas, and antenna 1's forward values are
       random in every cycle, which a one-antenna context must ignore. ``ant1_e`` and the
       summed metric are checked, with columns whose four error components are -32768 (a
       sum of 2^32) or whose sum sits at the clamp, and the run must see every bm_shift, a
       clamp that only the sum reaches and a subset minimum that antenna 1 moves. One
       directed cycle carries the worked example of the interface specification and must
       give its errors and bm = 10.
   * - ``fm_acs_tb``
     - Every branch result of a two-antenna step carries a random ``ant1_e``, and each
       select lane must carry the winner's. A one-antenna step's results carry zero, as
       ``fm_branch`` gives them.
   * - ``fm_est_tb``
     - Two-antenna LMS bursts, and RLS bursts in the large build, check antenna 1's ISI,
       f_0 and taps, and P at INIT is restored only when the drawn ``taps_saved`` bit is
       set. The run must reach a saved P left for restarted taps and a saturation of
       antenna 1 alone.
   * - ``fm_phase_tb``
     - Antenna 1's y' and filter-frame error ``sel_eps1`` are checked for every column and
       lane, and the run must reach a detector that saturates only as a sum. One-antenna
       contexts see random antenna-1 samples and errors.
   * - ``fm_timing_tb``
     - Antenna 1's interpolated sample (``rot_sample1``, which the top level connects to
       ``tim_rot1``) and the summed detector are checked,
       and the run must saturate antenna 1's sample and reach a detector that saturates
       only as a sum. One-antenna contexts see random antenna-1 samples and errors. One
       context of each antenna count runs its second burst with the other count on the
       same rows, so a one-antenna burst follows one that left antenna-1 values in its
       slots.
   * - ``fm_ffe_tb``
     - Half of the bursts have two antennas with up to half the filter taps each. Antenna
       1's output z in every slot write, ``rot_in1`` and ``tim_behind1`` are checked, with
       more than 10 two-antenna steps in each mode and a saturation of antenna 1 alone.
   * - ``fm_regs_tb``, ``fm_regs_ant2_tb``
     - The EST field, reason 17 at and above every per-antenna limit (nothing from timing
       or RLS), reason 15 and BUILD1 bit 26 as the gate gives them, ``SAVED_ANTENNAS``
       across saved writes and context resets, and the INIT choice of saved or initial
       taps. ``fm_regs_tb`` and ``fm_regs_small_tb`` build the block with the gate closed,
       ``fm_regs_ant2_tb`` and ``fm_regs_ant2_small_tb`` open it with
       ``FM_TB_ANTENNAS_OPEN``.
   * - ``fm_control_tb``
     - Every other context has two antennas, and every beat carries antenna 1. Antenna 1
       must be on the issue bus beside antenna 0's sample and pairs in a two-antenna
       context and zero in a one-antenna one (at least 100 issue cycles of each), and each
       saved-state write must carry the burst's antenna count.

The model's own two-antenna checks are ``model_ant2`` (``dv/model/test_ant2.py``), a pytest
line of ``dv/tests.list``. They hold the summed metric, LMS, RLS, both filter modes and the
timing detector against plain scalar code, and follow the saved antenna count through FINAL
steps, context resets between bursts and in mid-burst, and ``rst_n``, together with the INIT
choice of taps, P and filter taps that it makes.

``model_ant2_examples`` (``dv/model/test_ant2_examples.py``) runs the two-antenna worked
examples of the interface specification on the model: the summed metric, the LMS, RLS,
phase and timing updates, the reason 17 limits, the input beat, the status record and the
start addresses of antenna 1. Its expected values were computed apart from the model.
``model_regs_header`` (``dv/model/test_regs_header.py``) reads the register tables, the
build check reasons and the beat layouts of the interface specification and requires the
same offsets, bit positions and widths of ``sw/fm_mlse_regs.h`` and of the address
constants of ``fm_pkg``, with every field define of the header accounted for. It also
holds the pending fields against the model's write masks and the reset values against the
model. Its own cases plant one mismatch at a time in a copy of each file and require that
it is reported.

Every unit that sends antenna-1 values also asserts that they are zero in a one-antenna
context. Each assertion takes the antenna count of the issue or select cycle that the
value belongs to and checks the value at the stage where it leaves. They hold in the unit
testbenches of both builds, in the formal twins of ``fm_phase``, ``fm_timing`` and
``fm_acs``, and in the top-level two-antenna tests.

.. list-table::
   :header-rows: 1

   * - unit
     - assertions
     - values checked
   * - ``fm_sched``
     - ``a_one_antenna_high_half_zero``
     - ``ant1_sample``, ``ant1_ahead`` and ``ant1_ahead2`` on the issue bus
   * - ``fm_ffe``
     - ``a_one_antenna_quiet``
     - ``rot_in1`` and ``tim_behind1``
   * - ``fm_est``
     - ``a_one_antenna_ant1_zero`` in ``fm_est_isi``, ``a_one_antenna_error`` in
       ``fm_est_lms``
     - ``ant1_isi`` and ``ant1_f0`` on the forward bus, and in the LMS stage after select
       antenna 1's scaled error, which must be zero, and the error that the upper taps
       take, which must be antenna 0's
   * - ``fm_phase``
     - ``a_one_antenna_forward_zero``, ``a_one_antenna_eps_zero``
     - ``fwd_y1`` at StFwd of every issue cycle, and ``sel_eps1`` at StEps of every select
       lane of a TRAIN, DATA or TAIL step. An INIT step has no winner, so its error is
       not checked
   * - ``fm_timing``
     - ``a_one_antenna_next_zero``, ``a_one_antenna_slot_zero``,
       ``a_one_antenna_rotator_zero``
     - antenna 1's interpolated sample and derivative at the survivor buffer (stage 11),
       the slot write at StWrite, and ``rot_sample1`` at StRotIn of a timing TRAIN, DATA
       or TAIL step. The last is checked only on slots that a write has left with a zero
       antenna-1 part since reset, because the memory is not reset and the formal twin
       reads slots that no step of the burst wrote
   * - ``fm_branch``
     - ``a_one_antenna_error_zero``
     - ``ant1_e`` of every branch result at StBm
   * - ``fm_acs``
     - ``a_one_antenna_error_zero`` in ``fm_acs_select``
     - ``ant1_e`` of every select lane. ``fm_acs`` passes on the error that ``fm_branch``
       gives, so this holds only with ``fm_branch``'s zero, and the ``fm_acs`` testbench and
       formal harness give one-antenna steps a zero ``ant1_e``

The formal tasks of the filter, timing and estimator memories run on the widened entries
(see Formal). The two statistical runs are the figures ``ant2_dfse_ser`` (4-state DFSE on
two independent Rayleigh channels) and ``ant2_tcm_ser`` (4-state TCM 8-PSK with a Wiener
phase common to both antennas) of ``make stats``. Each is held within 0.3 dB of floating
point at SER 1e-3 and prints the diversity gain over antenna 0 alone. Sampled bursts of both
are replayed on the RTL bit for bit: ``top_stats_ant2_dfse_rayleigh`` (12 bursts of 61
symbols at 14 dB per antenna) and ``top_stats_ant2_tcm_wiener`` (4 bursts of 300 symbols at
6.5 dB), both in the large build. The full runs (``make stats STATS_ARGS="--only
ant2_dfse_ser --only ant2_tcm_ser"``, 1,159 s) gave +0.01 dB for the DFSE workload
(14.12 dB bit-exact against 14.11 dB per antenna, from a line through 9 points, 15.64 dB
better than antenna 0 alone) and -0.00 dB for the TCM workload (7.22 dB against 7.22 dB,
5 points, 2.96 dB better than one antenna).

Build and run time
~~~~~~~~~~~~~~~~~~

``make test`` runs ``scripts/run_test.sh`` on every line of ``dv/tests.list``, as many at once
as ``JOBS`` (the number of cores by default). Tests with the same top, sources and defines
share one Verilator build, so all top-level tests of one build size share one simulator.
Most of the CPU time goes into the C++ compiler. In a CI run pinned to 2 cores before the
changes below, the builds took 2,907 CPU seconds and the simulations 1,118 s.

The two top-level builds serve well over a hundred tests, and their evaluation code is
compiled at ``-O1``. Every unit testbench is compiled at ``-Og``, which costs about as much
compile time as ``-O0`` and runs nearly as fast as ``-O1``. The slow path (constructors and
initial values) is never optimized. We built ``fm_control_tb`` and 12 other unit tests at
all three levels, one at a time with coverage, without the compiler cache and pinned to 2
cores (``taskset``):

.. list-table::
   :header-rows: 1

   * - level
     - 12 unit tests, build and run (CPU s)
     - ``fm_control_tb``, build and run (CPU s)
   * - ``-O1``
     - 1,575 and 37
     - 228 and 25
   * - ``-O0``
     - 1,048 and 208
     - 127 and 93
   * - ``-Og``
     - 1,156 and 44
     - 147 and 26

Single builds on the shared machine scatter by up to a fifth, so only the totals mean
much. At ``-O0`` some tests run far longer (the RLS twin test 99 s instead of 9 s, the SOVA
window test 32 s instead of 5 s). For the large top-level build ``-Og`` is the wrong trade,
because four long tests ran 1.4 to 1.7 times as long as at ``-O1``. ``-O2`` does not pay
either. It took 1,852 CPU seconds to build against 634 s at ``-O1``, and the same four tests
ran only about 5 % faster.

Review findings
---------------

.. list-table::
   :header-rows: 1

   * - finding
     - top-level tests
   * - R1 trained start at the largest D
     - ``top_trained_max_d_large``, ``top_trained_max_d_small``
   * - R2 reconfiguration between bursts
     - ``top_reconfigure_while_running``, ``top_frozen_write``
   * - R3 pool ranges and overlap
     - ``top_config_refused_large``, ``top_config_refused_small``, ``top_rls_pool_refused``
   * - R4 disable, reset and enable in mid-burst
     - ``top_disable_mid_burst``, ``top_reset_context_mid_burst``, ``top_enable_mid_burst``
   * - R5 reset in mid-traffic, access right after reset, random initial state
     - ``top_reset_mid_traffic``, ``top_interleaved_8ctx_reset``,
       ``top_reset_first_cycle_large``, ``top_reset_first_cycle_small``,
       ``top_reset_context_first_cycle``, ``top_reset_output_waiting_large``,
       ``top_reset_output_waiting_small``, and every test
   * - R6 conflict-free columns at the target configuration
     - ``top_throughput_large_8ctx``
   * - R7 butterflies over several issue cycles
     - ``top_qam16_256state`` and every small-build test
   * - R9 traceback rate for one-cycle steps
     - ``top_throughput_large_tcm4``
   * - R10 code table size
     - ``top_config_refused_large``, ``top_config_refused_small`` (refusal),
       ``top_tcm_tables_large``, ``top_small_tcm_tables`` (full-size tables)
   * - S1 coded tail termination
     - ``top_tcm8psk_phase``, ``top_small_tcm8psk_k0``
   * - L1 range moved while the context runs
     - none, the order is driven by ``fm_regs_tb`` and ``fm_regs_small_tb``
       (``test_pool_union``)
   * - S4 pool check at enable
     - ``top_config_refused_large``, ``top_config_refused_small``
   * - S5 one full queue must not block the others
     - the room check in every test, ``top_interleaved_8ctx_ignore_room``
   * - I3 status records wait for room under output backpressure
     - ``top_status_room_large``, ``top_status_room_small``
   * - R8 filter error in the filter frame
     - ``top_ff_survivor_large``, ``top_ff_survivor_small``, and the model check that the
       large case decodes
   * - S3 filter and channel taps adapting together
     - ``top_ff_gain_hold``, and the model run of 10,000 symbols at 10 dB on a one-tap
       channel with both steps at 0.01 in ``model_selftest``, which requires f_0 to stay at
       1.0 and the gain of filter and channel together to stay within 0.15 of it
   * - R11 and S2 SOVA per-bit competitors
     - ``fm_sova_tb``, ``fm_sova_small_tb``, ``fm_sova_win_tb`` and ``fm_sova_win_small_tb``
       (units), ``top_sova_worked_example``, ``top_sova_tcm8psk_phase``,
       ``top_sova_window_1``, ``top_sova_coded_k2``, ``top_sova_rsse_bpsk``
   * - SOVA windows of blocks that start at N - 1
     - ``top_sova_w64_n40``, ``top_sova_w33_n50``
   * - C3 FINAL of a burst aborted before its first symbol step
     - ``top_sova_final_hold_abort``, and the hold itself in ``fm_control_tb`` and
       ``fm_control_small_tb``
   * - V3 round-robin walkers with full blocks between short jobs
     - ``top_throughput_walker_mix``
   * - I4 tail length 16 in the small build's queue
     - ``top_small_tail16``, ``top_timing_small_tail16``, ``top_tail_refused_small``
   * - Q1 and Q7 disable with one burst current and the next one open, and the counters
       of its drops
     - ``top_drops_example_small``, ``top_disable_queued_burst_small``
   * - Q2 room counted in places
     - ``top_queue_room_small``, ``top_queue_reset_small``
   * - Q4 reset with no current burst, and reset with an open burst behind the current one
     - ``top_queue_reset_small``, ``top_reset_open_burst_small``
   * - A1 P restored with restarted taps after a change of antenna count
     - ``top_ant2_reconfigure_large``
   * - A2 saved antenna count before any FINAL and after a context reset
     - ``top_ant2_saved_before_final_large``, ``top_ant2_saved_before_final_small``
   * - B1 a context reset keeps the saved antenna count, so a one-antenna burst never
       takes a two-antenna tap list
     - ``top_ant2_saved_before_final_large``, ``top_ant2_saved_before_final_small``,
       ``top_ant2_saved_reset_mid_burst_large``, ``top_ant2_saved_reset_mid_burst_small``
   * - B5 filter taps of a two-antenna list after a context reset
     - ``top_ant2_saved_filter_large``, ``top_ant2_saved_filter_small``
   * - A3 second filter output and timing sample per slot
     - ``top_ant2_ff_survivor_large``, ``top_ant2_ff_shared_large``,
       ``top_ant2_ff_survivor_small``, ``top_ant2_ff_shared_small``,
       ``top_ant2_timing_large``, ``top_ant2_timing_small``

Cover points
------------

The cover points are ``cover property`` statements in the checkers and in ``fm_tb``. A
build with ``--coverage-user`` counts them in ``coverage.dat``.

.. list-table::
   :header-rows: 1

   * - cover point
     - where
     - event
   * - ``c_held``
     - every channel
     - valid waits for ready
   * - ``c_back_to_back``
     - every channel
     - transfers in two consecutive cycles
   * - ``c_address_before_data``, ``c_data_before_address``, ``c_address_with_data``
     - AXI4-Lite
     - the three write orders
   * - ``c_write_slverr``, ``c_read_slverr``
     - AXI4-Lite
     - SLVERR responses
   * - ``c_write_first_cycle``, ``c_read_first_cycle``, ``c_sample_first_cycle``
     - ``fm_tb``
     - a write, a read or a sample offered in the first cycle after reset
   * - ``c_sample_held``
     - ``fm_tb``
     - ``s_axis_tready`` low for an offered sample outside reset
   * - ``c_status_end``
     - ``fm_tb``
     - last status beat of a burst
   * - ``c_reset_with_output_waiting``
     - ``fm_tb``
     - reset while an output beat waits
   * - ``c_irq``
     - ``fm_tb``
     - interrupt raised

Formal
------

The properties that simulation misses most easily are checked with SymbiYosys at small
sizes. Each check has a wrapper in ``dv/formal`` that drives the unit from free inputs,
constrains them to what the neighbouring units may legally do, and keeps a small shadow
model of the property. Every assumption carries a comment that names the contract it comes
from. Each property is written twice: once as an immediate or one-expression clocked
assertion, which is the form that SymbiYosys reads through ``read_slang``, and once as
concurrent SVA that runs in Verilator. The scheduler, ingress and survivor buffer checks
have their concurrent form in the unit itself. The ownership and spread checks keep both
forms in ``dv/formal``, selected by ```ifdef FORMAL``, because the RTL of the units they
watch is still changing, and their concurrent form runs in the twin tests below.

``make formal`` runs every check in parallel, each in ``build/formal/<name>``, and prints
one line per check with its result and kind. A check in prove mode is unbounded and
passes only when the engine proves it. A bounded check holds for every input sequence up
to its depth in cycles from reset. A failing or unfinished check stays in the list, and
the target then exits non-zero. Use ``FORMAL_JOBS`` to limit the parallel runs
(``make formal FORMAL_JOBS=2``).

Copy-on-select is checked against one source that the solver chooses. The wrapper records
the state presented for that source at ``InStage`` and the source's place in its butterfly
group (the column when G is at least U, otherwise the digit y). In every select cycle of
that group, each lane whose ``win_pos`` names the place must return the recorded state one
cycle later. The buffer only moves the state, so most tasks give it 2 bits, but
``survivor_buf_timing_small_full`` carries the whole 224-bit source record of ``fm_timing``
(see Results). The queue order check works the same way on one written pair and the pop at
which the pair must come back. The beat accounting check keeps a balance per context:
accepted beats, less the samples written in pairs and the dropped samples, must equal the
beats held in the skid register and as first halves.
The same task keeps its own record of each handshake, taken at the ports: whether the
beat's context accepted samples then, and whether the beat leaves its context in mid-burst.
A beat must count for DROP_COUNT exactly when its context refused it at the handshake,
however long it waits in the skid register. A disable or enable must drop the open burst
exactly when the record shows the context in mid-burst, unless the open burst is the current
one and goes with it.

Legal traffic
~~~~~~~~~~~~~

The ownership and spread checks share ``fm_formal_traffic``, which plays the scheduler and
the ACS for two contexts. The configurations are taken while reset is low and must pass
the subset of the build check that the units rely on (legal M, n, k, Z and ν, taps within
the build, slot ranges inside the pool and disjoint). The estimator is LMS or fixed and the
front filter is off, except in the RLS and filter harnesses, which also take RLS contexts
(forgetting factor in range, RLS ranges inside the RLS pool and disjoint) or filter
contexts (per-survivor filters in distinct blocks, or the shared filter). The antenna
count of every record is free, and the per-antenna limits of reason 17 are not assumed,
so the tasks also take two-antenna records that the build check would refuse. After that every input is a choice that the model masks into a legal step, so
no further assumption is needed and a random generator drives the same model. The model
issues steps as the pipeline contract of the architecture allows: INIT first, then TRAIN,
DATA, TAIL and FINAL steps in any order (TRAIN only before the first DATA or TAIL step
when a task asks for it) and INIT again after FINAL, sources from ``fm_source``, ``fm_column`` and
``fm_row``, banks alternating per step, a context's next step no earlier than StWrite plus
its select cycles after its last issue cycle (23 cycles later for an RLS context and one
cycle later for a per-survivor filter, as ``fm_sched`` spaces them), and a step's first group ending no earlier
than the last select cycle already claimed. The sample and the known symbol are fixed for
a step. Reset may come back at any cycle, and a new configuration is taken then. With
``FreeBank`` an INIT step and a context's first step after reset take either bank.

The model also keeps the select schedule. A group leaves StSel cycles after its last issue
cycle and holds 2^out select cycles, and each of them is owned by the group's context and
carries its write bank, ring row and a step tag. For units that take the select bus, the
model drives it from this schedule: every lane names a destination of the owning context
(any state of its trellis), its row from ``fm_row`` and a winner position that the group
has filled. The other fields are free.

Slot ownership
~~~~~~~~~~~~~~

``fm_formal_owner`` watches the write port of one memory as the RAM wrapper sees it. A
write that comes L cycles after a select cycle belongs to the owner of that cycle, where L
is the unit's write delay. The row must lie in the owner's range and the bank (or, for the
decision ring, the ring row) must be the owner's. A context owns the rows
slot_base .. slot_base + S/G - 1 of the slot pool, and a decision ring address is the row
followed by the ring row of the step. A write with no owner fails.

.. list-table::
   :header-rows: 1

   * - memory
     - unit
     - write delay L
     - tag
   * - metric and valid flag
     - ``fm_acs``
     - 0
     - bank
   * - taps
     - ``fm_est``
     - 3
     - bank
   * - phase and frequency
     - ``fm_phase``
     - 5
     - bank
   * - epoch, drift, detector, and each antenna's sample and derivative
     - ``fm_timing``
     - 5
     - bank
   * - tail
     - ``fm_smu``
     - 2
     - bank
   * - decision ring
     - ``fm_smu``
     - 1
     - ring row, TRAIN, DATA and TAIL steps only
   * - RLS entries
     - ``fm_est_rls``
     - 24
     - bank
   * - front-filter slots
     - ``fm_ffe``
     - 6
     - bank
   * - best error of the shared filter
     - ``fm_ffe_shared``
     - 5
     - none

An RLS context owns the rows rls_base .. rls_base + S/G - 1 of every lane's RLS memory, and
a context that does not run RLS owns none. A per-survivor filter context owns the first S
slots of its block, ff_base·16 .. ff_base·16 + S - 1. The best-error memory of the shared
filter has one row per context, and a context owns its own row when it runs the shared
filter.

Two filter memories are written from the issue side, so their owner is the context of the
issue cycle L cycles earlier instead of a select cycle. A context that runs either filter
owns its row of the two sample histories of ``fm_ffe`` (L = 2), and a context that runs the
shared filter owns its row of the filter records of ``fm_ffe_shared`` (L = 11).

The timing harness takes the timing epoch on or off per context from the free records, so
both kinds of context meet in the pool. The filter-frame errors that ``fm_phase`` hands over
are free in every cycle. The history samples of ``fm_ffe`` are free as well, but the harness
holds them for a whole step and zeroes them for INIT, as ``fm_ffe`` does. Neither reaches a
write enable or address, but a source that spans several issue cycles must interpolate the
same sample in each of them, or the copy check inside ``fm_survivor_buf`` fails. A first
version of the harness drew new samples in every cycle, and its twin test failed on
``a_copy_on_select`` at 200,920 ps.

The small build has no RLS estimator, so the RLS harness builds the small configuration
with RLS switched on for the proof only. Its RLS pool has 64 slots (16 rows per lane), far
shorter than the large build's 1,024, so the checks also cover the row width that
``fm_est_rls`` derives from the pool. The bank bit of an entry address sits just above the
row, at bit log2(rls_slots/4). The saved-P memory of ``fm_est_rls`` is written by burst
control per context and is not checked.

Metric spread
~~~~~~~~~~~~~

The ACS harness keeps a shadow of every metric memory row with the step tag of its last
write. When a valid metric is written, it is compared with every valid entry of the same
context and the same step. The modulo distance must be at most D·4095, with D = ceil(n/k),
which is the stored-spread bound of the architecture and well below 2^17. The candidate
bound (D + 1)·4095 is checked by the assertions inside ``fm_acs_compare`` (``a_spread_level1``,
``a_spread_level2``, ``a_spread_group``), which run in every Verilator test that contains
the unit.

With one column a row is a state, and the harness checks a finer bound that carries over
from step to step. Two states that agree in all but their newest j digits (their j·k low
bits) share every ancestor j steps back, so their metrics may differ by at most j·4095
(``a_metric_spread``). For example, in a 4-state trellis with k = 1, states 0 and 1 have
the same two predecessors and must lie within 4095, while states 0 and 3 only have to lie
within 8190. The levels hold after a step if they held before it and the valid states are
closed under mixing: for valid states u and v, the state with the oldest j digits of u and
the newer bits of v must be valid too (``a_valid_closure``). Both follow by induction over
steps, because every valid destination b can be reached from the predecessor that agrees
with the winner of any other destination a in its oldest digit.

The argument needs each stored metric to be the least sum of a valid source metric and an
allowed branch metric. The harness checks that as well (``a_metric_update``). It keeps the
source metrics that the ACS read for the step and the branch metrics that it drove, forms
the least sum per destination, and compares it and the valid flag with every write. An INIT
step must write metric 0, valid for the initial state or for every state when blind.

Branch metrics are free in 0 .. 4095. Whether a branch is allowed follows the branch lanes:
every branch in a DATA step, in a TRAIN step the branches whose subset holds the known
symbol, and in a TAIL step the branch with the known label. The closure holds while the
allowed set depends on the label x alone, which is true in DATA and TAIL steps and in
TRAIN steps of uncoded contexts. In a TRAIN step of a coded context it also depends on the
code state, and with free branch metrics a table can keep two groups of states valid that
never merge. For example n = 2, ν = 2, Z = 1 with the table 0, 1, 1, 1, 1, 1, 1, 0 keeps
states 0 and 3 valid under the known symbol 0, so their spread could grow by 4095 per step.
The spread tasks therefore issue no TRAIN steps to coded contexts.

In a real burst TRAIN steps come only between INIT and the first DATA step. Every valid
survivor then holds the same estimator, phase and history, so it sees the same branch
metric for the known symbol, and every valid metric stays equal. The TRAIN check
(``a_train_equal``, option ``TrainEqual``) states this for the ACS. The traffic model
issues TRAIN steps only after INIT or TRAIN, every allowed branch of a TRAIN step gets one
metric, and every valid metric that a TRAIN step stores must equal the other valid metrics
of that step. With a free start, the valid entries that a TRAIN step reads first are
assumed equal. That the per-survivor units really give equal branch metrics in those steps
is taken from their design and is not checked here.

Once the TRAIN steps end, the valid set may be open under mixing, but the levels still
hold. Every valid metric was equal to some m, so after t DATA steps every metric lies in
m .. m + t·4095, and two states that agree in all but their newest j ≤ t digits still share
their ancestors j steps back. The harness therefore skips ``a_valid_closure`` for a context
from its first coded TRAIN step to its next INIT and keeps checking ``a_metric_spread`` and
``a_metric_update``.

A run from reset needs about 21 cycles per step of a 2-state context, and more for larger
trellises, so we check one step of the induction. In the spread tasks a context may start
with any step, so its first step reads whatever the metric memory holds. The harness
assumes that the entries read that way keep the levels and the closure, and checks every
write. With the INIT step as the base case, every later step keeps them.

The spread tasks also fix when that step runs (option ``SingleStep``). Reset is asserted
in the first cycle only, and the step issues in cycle 2, the first cycle that the traffic
model allows. A step that issued later would meet the same empty pipeline and the same
free memory, and only the phase of the free-running ring pointers of ``fm_acs`` would
differ, so the solver no longer searches copies of one step shifted in time. Reset in
mid-traffic and the ring phases are covered by the ownership tasks and the twin tests.
For each task we checked with a scratch copy of the harness that a whole step fits in the
depth. An extra assertion that a coded 4-state step with M = 2 never writes its last select
cycle fails at step 21, both for a DATA step and for a TRAIN step after INIT.

The tasks run one context in a 4-row pool:

- ``spread_step_coded``: 2-state trellises (n = k = 1, so D = 1), coded (ν = 1) or
  uncoded, every step kind, with no TRAIN steps for coded contexts, M up to 8 (depth 21).
  Uncoded contexts take TRAIN steps at any point, so this task also holds everything that
  the former uncoded-only task checked.
- ``spread_step_four_states``: trellises of up to 4 states (n = 2 and k = 1 gives D = 2),
  coded or uncoded, with no TRAIN steps for coded contexts, in a build with M up to 2
  (``-G MMax=2``). Such a step issues four cycles and selects over four, so its last write
  comes by cycle 21 and depth 22 holds it. With M = 8 it would need depth 28.
- ``train_step_coded``: the same trellises with TRAIN steps for every context, after INIT
  or TRAIN only, and ``a_train_equal`` added (depth 22).

Trellises with D = 3 (8 states) and 4-state trellises with M above 2 are checked in
simulation only, by the twin test below.

Results
~~~~~~~

The table gives the result of every check in the last complete ``make formal
FORMAL_JOBS=2``, with its wall-clock time and, in parentheses, its process time from the
SymbiYosys summary. The shared machine carried other jobs during the run (a load of about 5
on its 8 cores), so the wall-clock figures are above what an idle machine gives. The run
took 7 min 55 s of wall time, and its tasks took 936 s in all, which ``make formal`` prints
as its last line. Their process times add up to 962 s, and the longest task is
``acs_spread_step_four_states`` (122 s of process time). In the
last ``.ci/run`` in a fresh clone, before the memories were widened for two antennas,
``make formal`` took 4 minutes on 8 cores shared with other runs, and 12 minutes with the run
pinned to 2 cores (``taskset``).
The run was made on the two-antenna units with the antenna count free. The tasks
``timing_owner``, ``ffe_owner``, ``ffe_owner_two_columns``, ``est_owner`` and
``est_rls_owner`` thus cover the 176-bit timing slot, the filter slots, histories, records
and best errors with antenna 1's part, the 768-bit RLS entry, and in ``fm_est`` antenna 1's
ISI and LMS paths beside the tap memory, whose width did not change. The ingress tasks take
48-bit beats, and ``a_queue_order`` compares both antennas of the popped sample.
``make formal`` starts the longest tasks first, gives every task a limit of 30 minutes
(``FORMAL_TIMEOUT``) and a listed task one of 5 minutes (``FORMAL_KNOWN_TIMEOUT``). Every
configuration is the small build's, with the pool shortened as stated. The table predates
the changes of version 1.1.1 to ``fm_ingress`` and ``fm_sched``, so the rows of their tasks give
runs of one task at a time on the changed RTL, where the row says so, and otherwise the
earlier run. Every task of the table passed again in the ``.ci/run`` at commit ``3a46ba5``
(1,009 s of task time in all) and at ``6eaddb2``.

.. list-table::
   :header-rows: 1

   * - task
     - property
     - configuration
     - kind
     - engine
     - result, time
   * - ``acs_owner``
     - ``a_write_owner``, metric memory
     - 2 contexts, 16-row pool, INIT first
     - bounded, depth 40
     - ``abc dc2; bmc3``
     - pass, 102 s (105 s)
   * - ``acs_owner_two_columns``
     - ``a_write_owner``, metric memory
     - the same with two columns, free start, free first bank
     - bounded, depth 32
     - ``abc dc2; bmc3``
     - pass, 78 s (83 s)
   * - ``acs_spread_step_coded``
     - ``a_metric_spread``, ``a_valid_closure``, ``a_metric_update``
     - one context, 2-state coded or uncoded trellises, M up to 8, free start, one step
     - bounded, depth 21
     - ``abc dc2; bmc3``
     - pass, 58 s (67 s)
   * - ``acs_spread_step_four_states``
     - the same
     - one context, up to 4 states coded or uncoded, M up to 2, free start, one step
     - bounded, depth 22
     - ``abc dc2; bmc3``
     - pass, 114 s (122 s)
   * - ``acs_train_step_coded``
     - the same and ``a_train_equal``
     - the same with TRAIN steps after INIT on every context
     - bounded, depth 22
     - ``smtbmc bitwuzla``
     - pass, 98 s (104 s)
   * - ``survivor_buf_small``
     - ``a_copy_on_select``
     - small build, ``InStage`` 2, R above 1 included
     - bounded, depth 30
     - ``smtbmc bitwuzla``
     - pass, 73 s (72 s)
   * - ``survivor_buf_ram_small``
     - ``a_copy_on_select``
     - as ``survivor_buf_small``, with the butterfly buffers in the RAM (``RamBuffers``)
     - bounded, depth 30
     - ``abc dc2; bmc3``
     - pass, 6 s (6 s)
   * - ``survivor_buf_two_columns``
     - ``a_copy_on_select``
     - small build with two columns, ``InStage`` 6
     - bounded, depth 26
     - ``smtbmc bitwuzla``
     - pass, 26 s (26 s)
   * - ``survivor_buf_timing_small_full``
     - ``a_copy_on_select``
     - as ``survivor_buf_ram_small``, with ``InStage`` 11 and the 224-bit source record of
       ``fm_timing``
     - bounded, depth 34
     - ``smtbmc bitwuzla``
     - pass, 83 s (83 s)
   * - ``sched_fairness_small``
     - ``a_round_robin_bound``
     - small build, 8 contexts
     - proof
     - ``abc dc2; pdr``
     - pass, 15 s (15 s)
   * - ``sched_spacing_small``
     - ``a_select_spacing``
     - small build, 8 contexts
     - bounded, depth 16
     - ``smtbmc bitwuzla``
     - pass, 21 s (20 s)
   * - ``sched_spacing_tiny``
     - ``a_select_spacing``
     - 4 contexts, 4 states, two columns
     - bounded, depth 20
     - ``smtbmc bitwuzla``
     - pass, 29 s (29 s)
   * - ``ingress_accounting``
     - ``a_occupancy``, ``a_ready``, ``a_beat_accounting``, ``a_refused_at_handshake``,
       ``a_open_burst_by_handshake``
     - 2 contexts, 4 pairs each
     - bounded, depth 18
     - ``abc dc2; bmc3``
     - pass, 44 s (43 s), run alone with ``make formal.ingress_accounting`` after the two
       handshake checks were added
   * - ``ingress_order``
     - ``a_queue_order``
     - 2 contexts, 4 pairs each
     - bounded, depth 16
     - ``abc dc2; bmc3``
     - pass, 32 s (31 s)
   * - ``est_owner``
     - ``a_write_owner``, tap memory
     - 2 contexts, 16-row pool
     - proof
     - ``abc dc2; pdr``
     - pass, 13 s (13 s)
   * - ``phase_owner``
     - ``a_write_owner``, phase memory
     - 2 contexts, 16-row pool
     - proof
     - ``abc dc2; pdr``
     - pass, 17 s (16 s)
   * - ``timing_owner``
     - ``a_write_owner``, epoch memory
     - 2 contexts, 16-row pool, timing epoch on or off per context
     - proof
     - ``abc dc2; pdr``
     - pass, 16 s (16 s)
   * - ``smu_owner``
     - ``a_write_owner``, tail memory and ring
     - 2 contexts, 16-row pool
     - proof
     - ``abc dc2; pdr``
     - pass, 16 s (16 s)
   * - ``est_rls_owner``
     - ``a_write_owner``, RLS entries
     - 2 contexts, one column, 64-slot RLS pool
     - proof
     - ``abc dc2; pdr``
     - pass, 40 s (40 s)
   * - ``est_rls_owner_four_lanes``
     - ``a_write_owner``, RLS entries
     - 2 contexts, four columns, 64-slot RLS pool
     - bounded, depth 64
     - ``abc dc2; bmc3``
     - pass, 30 s (31 s)
   * - ``ffe_owner``
     - ``a_write_owner``, filter slots, histories, records, best errors
     - 2 contexts, 16-row pool, two filter blocks
     - proof
     - ``abc dc2; pdr``
     - pass, 11 s (11 s)
   * - ``ffe_owner_two_columns``
     - the same
     - the same with two columns
     - proof
     - ``abc dc2; pdr``
     - pass, 13 s (12 s)

Most tasks run on ``abc`` after a ``dc2`` rewrite of the AIG (``abc dc2; bmc3`` and
``abc dc2; pdr`` in the engine lines), which cut their run time by half or more. The tap
ownership proof, for example, went from 198 s of ``pdr`` to 9 s. The TRAIN,
copy-on-select and scheduler spacing tasks run on ``smtbmc`` with bitwuzla, which was as
fast or faster there. The table below gives the single runs that chose the engines and
options, made while up to two other runs of ours and other jobs shared the machine, as
wall-clock time and, in parentheses, process time. Rows that name a make target were run
that way, and the others ran ``sby`` on a copy of the task's file under ``build`` with the
engine or option changed.

.. list-table::
   :header-rows: 1

   * - task
     - run
     - result, time
   * - ``acs_spread_step_four_states``
     - ``abc bmc3``, step issued at any cycle
     - frame 19 of 22 after 144 s of the engine, stopped
   * - ``acs_spread_step_four_states``
     - ``abc bmc3``, ``SingleStep``
     - pass, 259 s (246 s)
   * - ``acs_spread_step_four_states``
     - ``smtbmc bitwuzla``, ``SingleStep``
     - pass, 213 s (195 s)
   * - ``acs_spread_step_four_states``
     - ``abc dc2; bmc3``, ``SingleStep``
     - pass, 153 s (152 s)
   * - ``acs_train_step_coded``
     - ``abc bmc3``, ``SingleStep``
     - pass, 446 s (385 s)
   * - ``acs_train_step_coded``
     - ``smtbmc bitwuzla``, ``SingleStep``
     - pass, 203 s (159 s)
   * - ``acs_train_step_coded``
     - ``abc dc2; bmc3``, ``SingleStep``
     - pass, 202 s (202 s)
   * - 2-state uncoded spread task
     - ``smtbmc bitwuzla``, ``SingleStep``
     - pass, 172 s (144 s)
   * - 2-state uncoded spread task
     - ``smtbmc yices``, ``SingleStep``
     - step 19 of 21 after 127 s, against 96 s for bitwuzla, stopped
   * - ``acs_spread_step_coded``
     - ``smtbmc bitwuzla``, ``SingleStep``
     - pass, 156 s (144 s), ``make formal.acs_spread_step_coded``
   * - ``acs_spread_step_coded``
     - ``abc dc2; bmc3``, ``SingleStep``
     - pass, 94 s (95 s)
   * - ``acs_owner``
     - ``abc bmc3``
     - pass, 310 s (245 s), ``make formal.acs_owner``
   * - ``acs_owner``
     - ``smtbmc yices``
     - step 30 of 40 after 255 s, stopped
   * - ``acs_owner``
     - ``abc bmc3``, first step issued in cycle 2
     - no faster than without, frame for frame, stopped at frame 31
   * - ``acs_owner``
     - ``abc dc2; bmc3``
     - pass, 167 s (161 s)
   * - ``acs_owner_two_columns``
     - ``abc bmc3``, depth 40
     - frame 35 of 40 after 543 s of the engine, stopped
   * - ``acs_owner_two_columns``
     - ``abc bmc3`` with Glucose or CaDiCaL, depth 40
     - 1.7 and 13 times the time of the default solver at frames 23 and 20, stopped
   * - ``acs_owner_two_columns``
     - ``scorr`` then ``abc pdr``
     - ``scorr`` removed 38 of 2,004 latches, ``pdr`` at frame 18 after 334 s, stopped
   * - ``acs_owner_two_columns``
     - ``abc bmc3``, n up to 3
     - no faster frame for frame, stopped
   * - ``acs_owner_two_columns``
     - ``abc bmc3``, depth 32, free start and bank
     - pass, 178 s (165 s), ``make formal.acs_owner_two_columns``
   * - ``acs_owner_two_columns``
     - ``abc dc2; bmc3``, depth 40, free start and bank
     - frame 38 of 40 after 353 s of the engine, stopped
   * - ``acs_owner_two_columns``
     - ``abc dc2; bmc3``, depth 32, free start and bank
     - pass, 125 s, ``make formal.acs_owner_two_columns``
   * - ``survivor_buf_small``
     - ``abc bmc3``
     - frame 28 of 30 after 144 s of the engine, stopped
   * - ``survivor_buf_small``
     - ``abc dc2; bmc3``
     - frame 27 of 30 after 94 s of the engine, stopped
   * - ``survivor_buf_small``
     - ``smtbmc bitwuzla``
     - pass, 116 s (113 s)
   * - ``survivor_buf_two_columns``
     - ``smtbmc bitwuzla``
     - pass, 44 s (45 s)
   * - ``sched_spacing_tiny``
     - ``abc bmc3``
     - pass, 227 s (196 s), ``make formal.sched_spacing_tiny``
   * - ``sched_spacing_tiny``
     - ``smtbmc bitwuzla``
     - pass, 52 s (47 s)
   * - ``sched_spacing_small``
     - ``smtbmc bitwuzla``
     - pass, 20 s (19 s)
   * - ``sched_fairness_small``
     - ``smtbmc bitwuzla``
     - pass, 21 s (20 s), slower than ``abc bmc3``
   * - ``sched_fairness_small``
     - ``abc dc2; pdr``, prove mode
     - pass, 15 s (14 s)
   * - ``sched_spacing_small``
     - ``abc dc2; pdr``, prove mode
     - no result after 5 minutes, stopped
   * - ``ingress_accounting``
     - ``abc bmc3``
     - pass, 136 s (116 s), ``make formal.ingress_accounting``
   * - ``ingress_accounting``
     - ``smtbmc bitwuzla``
     - pass, 101 s (98 s)
   * - ``ingress_accounting``
     - ``abc dc2; bmc3``
     - pass, 53 s (53 s)
   * - ``ingress_order``
     - ``smtbmc bitwuzla``
     - step 15 of 16 after 48 s, slower than ``abc bmc3``, stopped
   * - ``ingress_order``
     - ``abc dc2; bmc3``
     - pass, 24 s (24 s)
   * - ``est_rls_owner_four_lanes``
     - ``abc bmc3``
     - pass, 83 s (75 s), ``make formal.est_rls_owner_four_lanes``
   * - ``est_rls_owner_four_lanes``
     - ``abc dc2; bmc3``
     - pass, 42 s (42 s)
   * - ``est_rls_owner``
     - ``abc dc2; pdr``, prove mode
     - pass, 59 s (56 s)
   * - ``est_rls_owner_four_lanes``
     - ``abc dc2; pdr``, prove mode
     - three of the four column assertions proved, the fourth open after 7 minutes, stopped
   * - ``survivor_buf_two_columns``
     - ``abc dc2; pdr``, prove mode
     - no result after 5 minutes, stopped
   * - ``ingress_order``
     - ``abc dc2; pdr``, prove mode
     - no result after 5 minutes, stopped
   * - ``acs_owner``
     - ``abc dc2; pdr``, prove mode
     - at frame 21 after 7 minutes, stopped
   * - ``acs_spread_step_four_states``
     - ``abc dc2; bmc3``, ``SingleStep``, M up to 8, depth 28
     - frame 22 of 28 after 469 s of the engine, stopped
   * - ``est_owner``
     - ``abc dc2; pdr``
     - pass, 18 s (18 s), where ``pdr`` alone took 198 s of the engine in the earlier
       complete run
   * - ``fm_timing``'s stage with a 2-bit state
     - ``abc dc2; pdr``, prove mode
     - at frame 18 after 10 minutes, stopped
   * - ``survivor_buf_timing_small_full``
     - ``smtbmc bitwuzla``, without the intermediate steps, depth 30
     - step 27 after 249 s, stopped at 330 s
   * - ``survivor_buf_timing_small_full``
     - ``smtbmc yices``, without the steps, depth 30
     - step 21 after 223 s, stopped at 330 s
   * - ``survivor_buf_timing_small_full``
     - ``smtbmc bitwuzla``, without the steps, one compared bit chosen by the solver, depth 30
     - step 25 after 288 s, stopped at 330 s
   * - ``survivor_buf_timing_small_full``
     - ``abc dc2; bmc3``, without the steps, one compared bit chosen by the solver, depth 30
     - frame 17 after 107 s of the engine, stopped at 330 s
   * - ``survivor_buf_timing_small_full``
     - ``smtbmc bitwuzla``
     - pass, 89 s (88 s), ``make formal.survivor_buf_timing_small_full``
   * - ``survivor_buf_timing_small_full``
     - ``smtbmc yices``
     - step 26 after 263 s, stopped at 330 s
   * - ``survivor_buf_timing_small_full``
     - ``smtbmc boolector``
     - step 24 after 276 s, stopped at 330 s
   * - ``survivor_buf_timing_small_full``
     - ``smtbmc --nomem bitwuzla`` (memories mapped to registers)
     - step 23 after 293 s, stopped at 330 s
   * - ``survivor_buf_timing_small_full``
     - ``btor btormc``
     - bound 20 after 218 s, stopped at 330 s
   * - ``survivor_buf_timing_small_full``
     - ``abc dc2; bmc3``
     - frame 16 after 189 s of the engine, stopped at 330 s
   * - ``survivor_buf_timing_small_full``
     - ``abc bmc3``
     - frame 16 after 181 s of the engine, stopped at 330 s

The ownership tasks of ``fm_acs``, ``fm_est``, ``fm_phase``, ``fm_timing``, ``fm_smu``,
``fm_est_rls`` and ``fm_ffe`` map the memories, flatten the words to bits and clean the
netlist before SymbiYosys prepares the model (``memory_map``, ``opt -full``, ``techmap``,
``opt -fast``).
The spread tasks skip this step, because their cone holds the whole metric datapath anyway
and ``opt -full`` spends many minutes on the harness's closure check.
SymbiYosys itself maps memories only after its own clean-up, so a memory or flop word that
the assertion reads in part stays whole in the AIG. In the two-column ``fm_acs`` ownership
task that kept the header ring (16 words of 1,022 bits), the route ring and the compare
tree, 25,831 latches in all, where the bit-level cone holds 1,991. ``abc bmc3`` unrolls
only the cone of the property in any case, so the bounded tasks gain little, but
``abc pdr`` gains a lot. The filter ownership proof went from 5.7 minutes of the engine to
under half a minute of process time.

The one-column ownership task of ``fm_acs`` runs 40 cycles. The second step of a context
can issue 20 cycles after its first at the earliest, and the step of a 2-state trellis
selects 14 cycles after it issues, so depth 40 holds two steps of each context for the
shortest steps, including back-to-back groups of the two. The two-column task took about
17 minutes of process time at depth 40, and with the ``dc2`` rewrite described under
Results it still had not finished after 6 minutes, so it runs 32 cycles. That holds the first step of
each context and their groups back to back, but not a context's second step, whose
selects start at cycle 36. So that these first steps still cover every step kind and both
banks, the task takes the free start of the spread tasks (a context may begin with any
step) and lets a context's first step and every INIT step pick its bank (option
``FreeBank``). An INIT step reads no bank, and a free first step stands for a step of a
burst already under way, so both are legal schedules. A scratch copy of the harness with
an assertion that column 1 never writes bank 0 in the last select cycle of a DATA step
fails at step 17. A context's second step in two columns is checked by
``fm_formal_acs_owner_twin`` in simulation only.

The spread tasks hold the whole first step of every configuration they take (21 cycles for
a 2-state step with M = 8, 21 for a 4-state step with M = 2), so with the INIT step as the
base case each is a complete induction step for those trellises. The scratch assertion
that a coded DATA step with M = 8 never writes its last select cycle fails at step 19 in
``spread_step_coded``.

Unbounded engines were tried on every new check. ``abc pdr`` proves the ownership of the
tap, phase, epoch, tail, ring and filter memories, and after a ``dc2`` rewrite the
round-robin bound of the scheduler and the one-column RLS ownership, so these run in prove
mode. On the ``fm_acs``
ownership tasks ``abc pdr`` ran for 50 minutes without a result on the word-level model,
and for 10 minutes without a result on the bit-level one. After a ``dc2`` rewrite it was
at frame 21 of the one-column task after 7 minutes and was stopped, so they stay bounded. For the
spread we ran ``abc bmc3`` from reset with one context of up to 4 states, which reached
depth 29 in 16 minutes while a step of one context takes about 21 cycles, and
``smtbmc yices`` on the same task, which had reached step 19 after 4.5 minutes when we
stopped it. The free-start task on 4-state trellises with M up to 8 finished frame 21 with
``abc bmc3`` in 4 minutes and then did not finish frame 22 in 18 minutes, and
``smtbmc bitwuzla`` was still on step 20 after 17 minutes, which is why the 4-state task
takes M up to 2. With ``SingleStep`` and bitwuzla the same task with M up to 8 (depth 28)
reached step 22 in 5 minutes and was stopped, so M stays at 2.

The RLS and spread tasks were also tried with ``abc pdr`` and with k-induction
(``smtbmc yices``, depth 32), each with a limit of 5 minutes unless stated:

- ``fm_ffe`` ownership: k-induction fails its induction step at depth 32 after 26 seconds
  (status unknown), so the property is not inductive at that depth without more
  invariants.
- ``fm_est_rls`` ownership, one column, 1,024-slot pool: ``abc pdr`` ran 24 minutes
  without a result on a model that still held the memories as flops and was stopped. With
  the memories cut out it ran 4.4 minutes without a result. k-induction passed the base
  case at depth 32 and did not finish the induction step.
- 2-state uncoded spread task, before ``SingleStep``: ``abc pdr`` ran 3 minutes after a
  conversion of 1.6 minutes without a result. k-induction reached step 18 of the base case
  and step 28 of the induction (counting down from 32) in 5 minutes and was stopped.

The RLS tasks cut the entry and saved-P memories out of the model and leave their read
data free, because no such data reaches a write enable or address. The cut names the two
memories. Cutting every memory of ``fm_est_rls`` also frees the address pipelines of the
update lanes, which Yosys keeps as memories, and the task then fails at once. With a
``dc2`` rewrite, ``abc pdr`` proves the one-column task, so every later step and the bank
alternation of the RLS pool are covered there. The four-column task stays bounded. Its
depth of 64 holds the first step of both contexts, whose writes start at about cycle 40,
including their back-to-back select cycles. A context's second step can issue no earlier
than about 45 cycles after its first, so its writes lie beyond the depth, and the bank
alternation with four RLS lanes is checked by the twin test only.

The round-robin check first failed at cycle 14 on a real starvation case: while the issue
window was busy, a short-burst pick moved the round-robin pointer past a context that waited
for the window, so that context could be passed over more than contexts - 1 times. Short
picks issue nothing and now leave the pointer alone, and the bound counts issued steps, as
the specification states it. The scheduler wrapper also holds ``a_step_spacing``, but a
context's second step can issue no earlier than about cycle 27, beyond both depths, so that
property is checked in simulation only.

A survivor that spans several issue cycles (R > 1, which the small build has whenever U·P
is above 4) is issued in every cycle of its span by ``fm_sched``. The copy-on-select
wrapper drives that case too. A position may come back within its group when R is above 1,
with the trellis state that first took it, and a repeat of the tracked source presents the
recorded state again, because it reads the same entry. The geometry (n, k, G and R) is
fixed within a group, as it is for one step of one context.

``fm_timing`` feeds its survivor buffer at ``InStage`` 11 and, in the small build, keeps the
butterfly buffers in the RAM. Its source line is then only two entries deep, a case that the
tasks at stages 2 and 6 never reach, so ``survivor_buf_timing_small_full`` runs the RAM task at
stage 11 with the 224-bit source record of ``fm_timing`` and compares all 224 bits. Followed
through the whole pipeline, a record that wide was too much for every engine we tried (see
the runs above), so the wrapper of a RAM task asserts three intermediate steps:

- at the fill, the line returns the tracked state (``a_line_state``);
- from the fill to the last select cycle of the group, the buffer entry at the tracked place
  holds it (``a_entry_state``);
- in the select cycles of the group, the read side is the buffer that the fill wrote
  (``a_read_buffer``).

These are checked like every other assertion, so they add no assumption. Once an assertion
has passed in a step, ``smtbmc`` assumes it in the later steps, so the solver follows the
record one cycle at a time, and a step no longer costs about twice the one before it, as in
the plain run. With the steps the task took 52 s of process time at depth 30, 76 s at depth
32 and 144 s at depth 40. The steps read ``line_out``, ``fill_buf_q``, ``read_buf`` and the
buffer RAM of ``fm_survivor_buf`` by hierarchical reference, so a renamed signal stops the
task at elaboration. They also shortened ``survivor_buf_ram_small`` on ``abc dc2; bmc3`` from
86 s to 8 s. The runs of ``survivor_buf_timing_small_full`` in the table of runs had a limit
of 330 s and shared the machine at loads between 5 and 35, so their times are a rough guide
only. Earlier, without the steps, ``abc bmc3`` had reached depth 18 of 30 in 365 s at 224
bits, and ``smtbmc bitwuzla`` 26 steps within a limit of 1,500 s.

The depth of 34 holds a whole turn of a buffer for the longest select window. The first
issue after reset is in cycle 1, a group's select cycles start StSel = 14 cycles after its last
issue cycle and last up to 16 cycles (k = 4), and each lane is checked one cycle after its
select. A one-cycle group issued in cycle 1 is therefore checked in cycles 16 to 31, after
which the group after next may fill its buffer again. With two one-cycle groups ahead of it,
the tracked group is the second user of its buffer, and its last check falls in cycle 33. A
cover run of a scratch copy of the wrapper reached those two checks in steps 31 and 33, and
did not reach the second one at depth 33. The former depth of 30 stopped before the last two
select cycles of a 16-cycle window.

Five one-line bugs, each planted in a copy of ``fm_survivor_buf`` under ``build``, make the
task fail:

.. list-table::
   :header-rows: 1

   * - planted bug
     - failing assertion, step
     - without the three steps
   * - the select cycles read the buffer being filled
     - ``a_entry_state``, 16
     - ``a_copy_on_select``, 18
   * - the line is read one entry late (``Delay`` for ``Delay - 1``)
     - ``a_line_state``, 14
     - ``a_copy_on_select``, 17
   * - only the low 128 bits of the record are written to the buffer RAM
     - ``a_entry_state``, 15
     - ``a_copy_on_select``, 17
   * - the fill buffer never changes
     - ``a_read_buffer``, 15
     - ``a_copy_on_select``, 17
   * - the RAM read takes the neighbouring entry
     - ``a_copy_on_select``, 17
     - not run

The 128-bit bug passes the former task with a 2-bit state (``abc dc2; bmc3``, depth 30),
which has no bit for it to lose.

The large build of ``fm_timing`` keeps eight columns of flop buffers at stage 11, and no task
covers that configuration. There the check is the concurrent ``a_copy_on_select`` inside
``fm_survivor_buf``, which runs in ``fm_timing_tb``. It also runs at the small build's
configuration in ``fm_timing_small_tb`` and ``fm_formal_timing_twin``.

``fm_ffe`` keeps its survivor buffer in one column with the RAM at stage 6, and its source
record has 496 bits in the small build. ``survivor_buf_ffe_stage_small`` runs that stage with
the RAM buffers at depth 34 and the three steps, but with the 2-bit state (37 s,
``make formal.survivor_buf_ffe_stage_small``), so the record's width is not checked. A scratch task at that stage with the 496-bit record,
the three steps and one more on each line entry was at step 29 of 34 after 334 s and was
stopped.

Twin tests
~~~~~~~~~~

Each new harness also runs in Verilator as a test of ``dv/tests.list``. The testbench
``fm_formal_twin_tb`` draws a legal configuration, holds reset for three cycles, and
drives every choice input of the harness from ``$urandom`` for 4,000 cycles. It does this
60 times with new configurations of up to 16 states (8 for the spread test), so reset
also falls in the middle of traffic. A run fails on any assertion, the harness's or the
units' own, and when it saw fewer than 600 steps or 600 checked writes. The filter test
also fails when one of its four memories was never written. The spread test uses the same
allowed rule as the formal tasks, coded and uncoded, and issues TRAIN steps to every
context right after INIT only, with one branch metric per TRAIN step (``TrainEqual``), so
it also runs ``a_train_equal`` and the levels after coded TRAIN steps. Its branch metrics
are 0 or 4095 in half of the draws so that the spread reaches its bound. The RLS test runs
four columns, so all four RLS lanes write, in a 64-slot RLS pool. The filter test runs two
columns, so shared-filter steps of a single issue cycle come back to back. The timing test
turns the timing epoch on in about half of the contexts, with random gains, and also fails
when no step of a timing context ran. Its run saw 9,377 steps, 5,191 of them of timing
contexts, and 32,024 checked writes.

.. list-table::
   :header-rows: 1

   * - test
     - harness
     - checks
   * - ``fm_formal_acs_spread_twin``
     - ``fm_acs_formal``, coded and uncoded, up to 8 states
     - ``a_metric_spread``, ``a_valid_closure``, ``a_metric_update``, ``a_train_equal``
   * - ``fm_formal_acs_owner_twin``
     - ``fm_acs_formal``, two columns, coded and uncoded
     - ``a_write_owner`` of the metric memories
   * - ``fm_formal_est_twin``
     - ``fm_est_formal``
     - ``a_write_owner`` of the tap memories
   * - ``fm_formal_phase_twin``
     - ``fm_phase_formal``
     - ``a_write_owner`` of the phase memories
   * - ``fm_formal_timing_twin``
     - ``fm_timing_formal``
     - ``a_write_owner`` of the epoch memories, and ``a_copy_on_select`` of the unit's
       survivor buffer
   * - ``fm_formal_smu_twin``
     - ``fm_smu_formal``
     - ``a_write_owner`` of the tail memories and the ring
   * - ``fm_formal_est_rls_twin``
     - ``fm_est_rls_formal``, four columns, 64-slot RLS pool
     - ``a_write_owner`` of the RLS entry memories
   * - ``fm_formal_ffe_twin``
     - ``fm_ffe_formal``, two columns
     - ``a_write_owner`` of the filter slots, sample histories, records and best errors

Each twin was shown to fail once. We planted one-line bugs with ``scripts/mutants.py run``
and a scratch table outside the repository, so every bug lived only in a copy under
``build/mutants``, and ran the twin on it. The same copies were also run through SymbiYosys.
The formal results of the two ``fm_acs`` faults that change a metric or a row come from the
current tasks, each run on a copy of ``fm_acs`` under ``build`` with the one line changed.

.. list-table::
   :header-rows: 1

   * - planted bug
     - twin test
     - twin result
     - formal result
   * - ``fm_phase`` takes the write address one stage early
     - ``fm_formal_phase_twin``
     - fails, ``a_write_owner``
     - fails at step 24 (``abc bmc3``, depth 40)
   * - ``fm_timing`` takes the write address one stage early
     - ``fm_formal_timing_twin``
     - fails at 120,890 ps, ``a_write_owner``
     - ``timing_owner`` fails at step 24 (``abc dc2; pdr``)
   * - ``fm_survivor_buf`` reads its source line one entry late (``Delay`` for
       ``Delay - 1``)
     - ``fm_formal_timing_twin``
     - fails at 215 ps, ``a_no_collision`` of the line RAM
     - ``survivor_buf_timing_small_full`` fails at step 14 on ``a_line_state``
       (``smtbmc bitwuzla``)
   * - ``fm_est`` writes the taps to the read bank
     - ``fm_formal_est_twin``
     - fails, ``a_write_owner``
     - fails at step 21 (``abc bmc3``, depth 40)
   * - ``fm_acs`` writes every metric one row up
     - ``fm_formal_acs_owner_twin``
     - fails, ``a_write_owner``
     - ``acs_owner_two_columns`` fails at step 17 (``abc bmc3`` with and without
       ``dc2``, depth 32)
   * - ``fm_smu`` writes the tails to the read bank
     - ``fm_formal_smu_twin``
     - fails, ``a_write_owner``
     - not run
   * - ``fm_smu`` takes the ring row from the select bus, one cycle late
     - ``fm_formal_smu_twin``
     - fails, ``a_write_owner``
     - fails at step 61 with ``abc pdr``, passes ``abc bmc3`` at depth 40
   * - ``fm_acs`` adds 16 times the branch metric
     - ``fm_formal_acs_spread_twin``
     - fails, first on ``a_spread_level1`` in ``fm_acs_compare``
     - ``acs_spread_step_four_states`` fails at step 18 on ``a_metric_update``
       (``abc dc2; bmc3`` and ``smtbmc bitwuzla``, depth 22)
   * - ``fm_acs`` adds the metric difference to every stored metric
     - ``fm_formal_acs_spread_twin``
     - fails at 475 ns, ``a_metric_update``
     - not run
   * - ``fm_acs`` adds 4095 to the stored metric of every odd row
     - ``fm_formal_acs_spread_twin``
     - fails, ``a_metric_spread``
     - not run
   * - ``fm_est_rls`` writes the entries to the read bank
     - ``fm_formal_est_rls_twin``
     - fails at cycle 52, ``a_write_owner``
     - not run
   * - ``fm_ffe_update`` writes the filter slots to the read bank
     - ``fm_formal_ffe_twin``
     - fails at cycle 8,043, ``a_write_owner`` of the slots
     - not run
   * - ``fm_ffe_shared`` takes the record row one stage early
     - ``fm_formal_ffe_twin``, two columns
     - fails at 1,935,315 ns, ``a_write_owner`` of the records
     - not run
   * - ``fm_est_rls`` forms its rows with the fixed 8-bit RLS row width
     - ``fm_formal_est_rls_twin``, 64-slot RLS pool
     - fails at 40,490 ns, ``a_write_owner`` of the entries
     - not run

The ring-row bug needs the decision steps of two contexts back to back. Each context
starts with an INIT step, which stores no decisions, so the first such pair of select
cycles comes at about cycle 45. A bounded run of 40 cycles misses it, and the unbounded
proof finds it.

The bug that adds the metric difference stores the runner-up instead of the winner. We
planted it as the difference of the two bit-0 rivals added to the write data of the metric
memory. Every stored metric then still lies within 4095 above the least candidate sum, so
in random traffic the spread seldom reaches its bound, and a twin that checked only the
spread passed with an earlier form of this bug. ``a_metric_update`` compares every stored
metric with the least candidate sum and fails at once. These bugs were planted by hand in
copies of the tree under ``build``, with the twin run there by ``scripts/run_test.sh``, and
so were the two bugs of ``fm_timing`` and ``fm_survivor_buf``.

The record row taken one stage early is harmless with one column. The context pipeline of
the shared filter holds its value between runs, so the early stage differs from the right
one only when runs of two contexts come in consecutive cycles. That needs a symbol step of
a single issue cycle (n equal to g_log), so a build with more than one column. The filter
harness and its twin therefore run two columns as well, and the twin catches it.

The RLS bug is the row width of ``fm_est_rls`` before it was derived from the pool. With
the 64-slot pool the 8-bit row pushes the bank bit out of the 5-bit entry address, so
writes land in the wrong bank.

Mutants
-------

``dv/mutants.tsv`` holds the deliberate test bugs. Each row is one line of RTL with its
old and new text and the test that must catch it, and ``make mutants`` applies every row
to a copy of the tree under ``build/mutants`` and runs that test there. The product is
never changed. Rows were drawn with ``scripts/mutants.py draw`` per unit as the unit's
own tests first passed: 30 rows over the first units, then four each for ``fm_ffe``,
``fm_sova``, ``fm_est_rls`` and the SOVA window unit, the second draw below (15 rows),
four rows for the timing epoch unit, two rows on the RLS lane after it gained its two
stages (``--seed-name third_draw_rls_lane_stages --files rtl/fm_est_rls_lane.sv:2``, M066
and M067, both caught by ``fm_est_tb``), and six rows on the lines that two-antenna
combining added to ``fm_branch``, ``fm_est`` and ``fm_phase`` (M068 to M073, drawn with
``--changed-since``). That makes 73 rows. Eight of them are marked removed because their
lines are gone, and the other 65 run:

.. list-table::
   :header-rows: 1

   * - rows
     - line that went
   * - M012
     - a saturation bound of the phase detector, rewritten for two-antenna combining
   * - M026
     - ``s_axil_arready`` of the register slave, now a register of its own
   * - M027, M028, M030
     - the per-context drop test of ``fm_regs_stats``, and the ``ErrRefused`` set and the
       ``reset_q`` clear of ``fm_regs``
   * - M041, M042
     - two rank-one products of the RLS lane, now split into halves
   * - M045
     - the declaration of ``win_label`` in ``fm_sova``, which changed its type

The unit name
``fm_sova`` also takes ``fm_sova_select`` and ``fm_sova_update``, so the four rows of
``rtl/fm_sova.sv`` (M043 to M046) were drawn with ``--root`` on a tree that holds only that
file, ``--seed-name fm_sova_win`` and ``--tests fm_sova=fm_sova_win_tb``.

Each row runs the quickest test that catches it, which is a unit test or a lint test of
its unit (``dv/mutant_tests.map`` gives the test of each unit, and of a file where the
unit's test does not fit). A row counts as caught when its test fails on a check, an
assertion or the cycle watchdog of the testbench. A build error, a wall-clock time-out or
a test that could not run is never a catch. Before the rows run, every test named in the
table must pass on the unchanged tree. When the last ``make test`` ran with coverage on this
same tree (its stamp in ``build/test/coverage.stamp`` matches, as for ``make coverage``), its
verdicts stand for these baselines and no test runs twice. The runner works on half the
cores by default (``MUTANT_JOBS`` sets another count), each row in its own copy, and
compiles through ``ccache`` when it is installed. A row builds its test exactly as ``make
test`` does in CI, with coverage and at the same optimization level, so the objects of the
unchanged tree are in the cache already and a row recompiles only the few C++ files that
hold the module it changed. That works because ``scripts/run_test.sh`` keeps Verilator from
merging the output of a unit testbench into a few large files. The top-level model, which
no row builds, stays merged, because that saves about a tenth of its compile time (509 and
525 CPU seconds against 590 and 556 s in two builds each of the large one, with coverage
and without the cache on 2 cores). The rows start longest first: the eqy proofs,
then the rows of the tests that ran longest on the unchanged tree.

We measured this on 16 rows of six tests (M001, M003, M017 to M023, M025, M031, M039,
M043, M047, M052 and M054) with ``scripts/mutants.py run --ids`` and 2 jobs pinned to 2
cores with ``taskset``, after ``scripts/run_tests.sh`` with ``VL_COVERAGE=1`` had run the six
tests. The rows took 464 s and 903 CPU seconds, and the baselines took none. The earlier
runner, which built every test at ``-O0`` without coverage and so started from an empty
cache, took 1,256 s and 2,385 CPU seconds on the same cores, 280 s of it for the baselines.
Most of the gain is in ``fm_control_tb``. M018 and M023 hang it until the cycle watchdog
ends the test, which took 474 and 556 s of simulation at ``-O0`` and takes 175 and 160 s
at ``-Og``. A row that changes which signals the model keeps, such as the loop bound of
M021, changes the class header that every C++ file includes through the precompiled
header, so the whole model recompiles (130 s). Unmerged output costs ``make test`` nothing
(982 against 990 CPU seconds for the coverage builds of the six tests).

When an edit elsewhere moves a line, the runner finds the row again by its old text,
provided exactly one line of the file holds it, and prints the row as moved with its new
line. Lines are compared without their comments and with every run of whitespace taken
as one space, so a Verible pass that realigns a line moves the row at most. ``draw`` keeps
only lines whose text stands once in the file under the same comparison.
``scripts/mutants.py run --mark`` writes the new line numbers into the table. A row
whose text is gone, or whose mutation no longer builds, is printed and does not fail the
run, and ``--mark`` records it as ``removed: line gone`` or ``removed: does not build``.
The runner never edits old or new text. Text that now stands on several lines of the file is reported as ambiguous and fails the
run until the row is settled by hand. M024 (``if (!rst_n) begin`` of the register slave)
is such a row. Its text stands on four lines, so it is found only on its own line, the
reset branch of the block that holds the ready and buffer flags (``git blame`` traces that
line to the one the row was drawn on). Once that line moves, the row must be renumbered
by hand. ``python3 scripts/mutants.py run --ids M024,M062 --jobs 2`` took 81 s. Assertion
``a_ready_low_in_reset`` of ``fm_regs_axil`` stops ``fm_regs_tb`` on M024, and the
``rot_valid`` check of ``fm_timing_small_tb`` catches M062.

One row is waived as equivalent with a written reason (M009, in the phase detector's
saturation). Six more are proved equivalent (M036, M038, M050, M061, M064 and M065).
For a row whose status begins with ``equivalent``, ``make mutants`` runs ``eqy`` with the
script ``dv/mutants/<file>.eqy`` of the row's RTL file, reading the unchanged tree as gold
and the mutated copy as gate, and the row passes only when eqy reports PASS. An eqy error
or time-out (20 minutes by default) is no proof. The runner reports a listed row that is
neither caught nor proved as known, and such a row does not fail the run. M033 widens a
register of ``fm_ffe_shared`` by two entries that nothing reads, so no simulation can see
it. It is caught by ``unit_lint_ffe``, which runs Verilator ``-Wall`` and slang on
``fm_ffe`` and fails on the width warning. The runner counts the waivers and fails on
more than two.

Later draws only add rows, and a draw is committed before its rows are ever run. The
second draw covered the register slave and the register block, both rewritten since the
first draw, and the files without a row, on the merged RTL, with ``--files``, which takes
each file with its own count and keeps half of the rows in control logic over the whole
draw:

.. code-block:: sh

   python3 scripts/mutants.py draw --seed-name second_draw_new_files --files \
     rtl/fm_regs_axil.sv:2,rtl/fm_regs.sv:2,rtl/fm_regs_stats.sv:1,rtl/fm_est_rls.sv:2,\
   rtl/fm_est_rls_recip.sv:1,rtl/fm_ffe_dot.sv:1,rtl/fm_ffe_update.sv:2,\
   rtl/fm_sova_select.sv:2,rtl/fm_smu_ring.sv:2

It added 15 rows (M047 to M061). Before that draw the rows whose lines had moved were
renumbered by their text (M011, M013, M043 to M046). Nine of the 15 new rows are caught.
Six are not:

.. list-table::
   :header-rows: 1

   * - row
     - change
     - why it survives
   * - M049
     - the global burst flag needs a short and an odd burst at once
     - ``fm_regs_tb`` never ends a burst that is only short or only odd and reads the flag
   * - M050
     - one bit more in the byte mask
     - equivalent, proved by eqy, the extra top bit is cut off by the 32-bit assignment
   * - M056
     - ``>`` to ``>=`` in a saturation
     - not equivalent, ``fm_ffe_tb`` has no tap update that ends exactly on the bound
   * - M058
     - a competitor-select stage leaves reset valid
     - no test checks the outputs in the cycles after reset
   * - M060
     - the collision rule of the small ring's walker hold copy inverted
     - no ``fm_smu_tb`` read meets a hold write of its own row
   * - M061
     - the zero of the low half of a small ring word moved
     - equivalent, proved by eqy, the low half comes from the hold copy

M036, M038, M050 and M061 are proved (see below). M049 is now caught by the burst flag case
of ``fm_regs_tb``, M056 by the edge bursts of ``fm_ffe_tb``, M058 by the valid monitor of
``fm_sova_tb`` and M060 by ``fm_smu_small_tb`` (see Tests). The row of M060 names
``fm_smu_small_tb``, because the large build of ``fm_smu_tb`` has eight columns and does
not contain the line. A row that is neither
caught nor proved is listed as ``mutant:<id>`` in ``dv/known_issues.list`` until it gets a new
check. A listed row that is marked equivalent
gets a 5-minute eqy limit (``--known-eqy-timeout``) instead of 20 minutes, and the
equivalent rows start first.

The timing epoch unit got its four rows once its tests passed, drawn with

.. code-block:: sh

   python3 scripts/mutants.py draw --files rtl/fm_timing.sv:3,rtl/fm_timing_interp.sv:1 \
     --seed-name timing_epoch_draw --tests fm_timing=fm_timing_small_tb

``dv/mutant_tests.map`` names ``fm_timing_small_tb`` for the unit and its interpolator,
because it built and ran in 28 s against 31 s for ``fm_timing_tb``, one run each from a
fresh build folder. The
rows were committed and then run with ``python3 scripts/mutants.py run --ids
M062,M063,M064,M065 --jobs 2``:

.. list-table::
   :header-rows: 1

   * - row
     - change
     - result
   * - M062
     - any read of the column raises the rotator valid (``||`` for ``&&``)
     - killed, ``rot_valid`` where the model expects none
   * - M063
     - the saturation event port leaves reset valid
     - survived, then killed by the reset check of ``fm_timing_tb``
   * - M064
     - ``stored_s3`` two entries longer
     - equivalent, proved by eqy in 32 s
   * - M065
     - the first operand of ``h1_sum`` one bit wider
     - equivalent, proved by eqy in 11 s

M063 raises ``sat_valid`` with a zero count while ``rst_n`` is low. The error flags and the
statistics of ``fm_regs`` both ignore an event with a zero count, but the unit must not
signal an event without a step. The first run (100 s) killed M062 and left the other three
standing. ``fm_timing_tb`` now checks in every reset cycle that ``sat_valid`` and
``rot_valid`` are low, and the second run (79 s) killed M062 and M063 and proved M064 and
M065. Both builds of ``fm_timing_tb`` pass with the new check. M064 adds two entries that
are never driven or read, and M065 widens an operand whose sum is cut back to the width of
``h1_sum``, so both are equivalent. Verilator ``-Wall`` flags both (``UNDRIVEN`` and
``WIDTHTRUNC`` in ``scripts/lint.sh small fm_timing`` on the mutated copies), so a unit lint
test like ``unit_lint_ffe`` would catch them too.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

Each eqy script proves only the module that holds the line, at one build's size. eqy
pairs the nets of gold and gate by name and proves each partition between paired nets.
Left to itself it cuts these modules into one partition per word, over a thousand in
``fm_sova_update``, and starting a solver for each takes longer than the row's limit. So
the scripts merge partitions (by pipeline stage in ``fm_sova_update``, and the active
configuration outputs in ``fm_regs``) and prove a merged partition with ``abc scorr;
pdr`` through SymbiYosys. ABC's signal correspondence pairs every register with its twin,
and pdr then closes the proof. The small partitions that are left go to eqy's ``sat``
strategy at depth 2, and scorr takes any that sat leaves undecided.

Submodules and RAMs are black boxes, and eqy compares every input pin of a black box. The
``fm_regs`` script keeps its seven submodules as black boxes. The ``fm_smu_ring`` script
reads the RAM wrapper with ``FM_SYNTH_MACROS`` and keeps ``fm_ram_1r1w_macro`` as a black
box. Because slang cannot set a type parameter from the command line,
``dv/mutants/fm_smu_ring_small.sv`` instantiates the ring with the small build's
configuration and entry width, as ``fm_smu`` does. The ring script also purges logic that
reaches no output or RAM pin, because the small build leaves the low half of the group
write data unused, and it reads a constant index past the end of an array as a warning,
as Verilator does.

The ``fm_timing`` script also reads the RAM wrapper with ``FM_SYNTH_MACROS`` and keeps
``fm_ram_1r1w_macro`` as a black box, together with the two interpolators. slang cannot
make a module with a type parameter a black box, so ``fm_ram_1r1w`` and
``fm_survivor_buf`` are read whole and flattened into the proof. Both timing scripts set
the small build's configuration (``-G CFG=fm_pkg::FM_CFG_SMALL``), so M064 and M065 are
proved with one column. The two lines are the same for every column count.

.. list-table:: Proved rows (``python3 scripts/mutants.py run --ids M036,M038,M050,M056,M061 --jobs 2``, 160 s in all at a load of about 12 on 8 cores)
   :header-rows: 1

   * - row
     - script
     - module and size
     - eqy time
   * - M036
     - ``fm_sova_update.eqy``
     - ``fm_sova_update``, large build
     - 98 s
   * - M038
     - ``fm_sova_update.eqy``
     - ``fm_sova_update``, large build
     - 93 s
   * - M050
     - ``fm_regs.eqy``
     - ``fm_regs``, small build, submodules as black boxes
     - 58 s
   * - M061
     - ``fm_smu_ring.eqy``
     - ``fm_smu_ring``, small build (the large build does not elaborate the line)
     - 6 s

In the last ``.ci/run`` (4 jobs on 8 cores) ``make mutants`` passed in 644 s with 49 rows
killed, 4 proved and 2 waived. In a complete ``make mutants MUTANT_JOBS=2``, which passed in
1141 s before M049, M056, M058 and M060 were caught, the same proofs took
82, 79, 68 and 6 s. M036 and M038 are proved for the large build only. M061 matters only
where the ring has one column, which is the small build.

Every script was also run on a planted change that is not equivalent, in a scratch copy
with the same gold and gate folders, and none of them passed:

.. list-table::
   :header-rows: 1

   * - script
     - planted change
     - outcome
   * - ``fm_sova_update.eqy``
     - ``bound < rel_s1[a][x]`` to ``bound > rel_s1[a][x]``
     - FAIL, partition ``lower`` not equivalent
   * - ``fm_sova_update.eqy``
     - the rank tie rule ``o < b`` to ``o <= b``
     - FAIL, partition ``select`` not equivalent
   * - ``fm_regs.eqy``
     - byte 0 of the byte mask taken from ``acc_wstrb[1]``
     - FAIL on ``err_next``, ``glb_clear`` and ``irq_en_q``
   * - ``fm_smu_ring.eqy``
     - the odd entry of a ring word inverted (``~wr_entry[0]``)
     - FAIL on the ``wr_data`` pins of all four ring RAMs
   * - ``fm_smu_ring.eqy``
     - the low half of a ring word taken from the group register instead of the hold copy
     - eqy stops with an error (conflicting matches), so no proof
   * - ``fm_timing.eqy``
     - the write address taken one stage early (``lane_s17`` for ``lane_s18``)
     - FAIL, partition ``g_col.0.u_mem.wr_addr.0`` not equivalent
   * - ``fm_timing_interp.eqy``
     - ``+`` to ``-`` in ``h1_sum``
     - FAIL, partition ``g_col.0.h1_sum.0`` not equivalent

Note that ``fm_regs`` reads only the low seven bits of ``byte_mask`` (the error and global
flag fields are 7 and 6 bits wide), so a change in bytes 1 to 3 of the mask is equivalent
as well. A first try of the negative check on byte 3 was proved for that reason.

M056 turned out not to be equivalent. With ``>=``, a tap update that lands exactly on
+32767 keeps its value but raises the saturation flag, so the mutant counts a saturation
event that the reference model does not. eqy on ``fm_ffe_update`` at the small build's
size fails on every ``tap_hit`` partition and proves the new taps equal. The edge bursts
of ``fm_ffe_tb`` now catch it (``python3 scripts/mutants.py run --ids M056 --jobs 1``).
The same change on the lower bound (``value < low`` to ``value <= low``) is caught as well,
by ``fm_ffe_tb`` and ``fm_ffe_small_tb``, and so is M056 by ``fm_ffe_small_tb``. In the
large build each edge burst catches both changes alone, and the testbench without the edge
bursts lets both pass. These checks ran from a table and testbench copies under ``build/``
that are not committed.

Coverage
--------

Coverage comes from the ordinary test run. With ``VL_COVERAGE=1`` set, ``make test``
builds every Verilator test with ``--coverage-line --coverage-user``, each test writes its
own ``coverage.dat``, and at the end the run leaves a digest of ``rtl``, ``dv``, ``syn``
and ``scripts`` in ``build/test/coverage.stamp``. ``make coverage`` then merges that data
with ``verilator_coverage`` instead of building every test again. CI runs the two targets
in that order. When the stamp is missing or the tree has changed since, ``make coverage``
builds and runs every Verilator test itself under ``build/coverage/run``. A test that
passed but left no data fails the target.

The instrumentation does not change what a test checks. A throughput test counts
simulated cycles, which are the same with and without it, so its figure and verdict stay
the same. Only the wall-clock time grows, and the run time-out of ``scripts/run_test.sh``
applies as before.

The data is merged three times: over the tests of the large build (``rtl/fm_large.f``),
over those of the small build (``rtl/fm_small.f``) and over all of them. A test of neither
file list, the RAM tiling test, counts for both. Line and branch coverage of ``rtl/`` is
reported per file and in total for each build, and each build must reach 90 % of its line
points and 90 % of its branch points. Cover points are counted over all tests, and every
one must be hit. A cover point that cannot be hit yet may be listed in
``dv/known_issues.list`` under the name ``cover:`` followed by its label as printed (for
example ``cover:fm_tb.u_axil_checker.u_read_data.c_back_to_back``). It is then reported as
known and does not fail the target. A listed label that is no cover point fails it.

A test listed in ``dv/known_issues.list`` that fails is reported, and its data is not
merged. The pytest tests carry no RTL and are left to ``make test``. Files below 90 % are
listed but do not fail the target alone. The script leaves the merged data of each build,
``build/coverage/coverage.info``, annotated sources in ``build/coverage/annotate`` and every
missed point in ``build/coverage/uncovered_large.txt`` and ``uncovered_small.txt``. After
an edit of the exclusions, ``python3 scripts/coverage.py --report`` reprints the figures
from the merged data.

We report what Verilator measures. A line point is one statement block, and every case
arm is one. A branch point is one arm of an ``if`` or of a ``?:``. A point of a module
with several instances counts as hit when any of them hit it. Continuous assignments carry
no points, and code in a generate branch that a build does not elaborate has none there.
Toggle coverage is not collected because it is not part of sign-off and it roughly
doubled the run time of the ACS unit test.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.list`` holds every exclusion with its reason, and the script
fails on an exclusion that no longer matches a point.

.. list-table::
   :header-rows: 1

   * - excluded
     - points
     - reason
   * - ```ifndef SYNTHESIS`` regions without an ```else``, every RTL file
     - 107
     - assertions, cover properties and their bookkeeping flops, which are not taped out
   * - arms that only ``return``, in functions
     - 1068
     - Verilator 5.052 never counts such a point, even when the arm runs. This holds the
       case arms of ``fm_trig_table`` (1,024 points when measured, 256 since the table holds a
       quarter wave), the record masks of ``fm_regs_pending`` and the early returns of the
       saturation and compare functions.
   * - the read-write collision arm of ``fm_ram_1r1w``
     - 2
     - simulation model of the macro. The design never reads an address in the cycle it
       writes it (``a_no_collision``).
   * - ``default`` arms of the state machines in ``fm_egress``, ``fm_regs`` and
       ``fm_regs_check``
     - 3
     - the state register is reset and only written with declared states

Note that the ``return`` exclusion hides real holes as well as tool noise. A missed arm of
the trig table or of a saturation function will not show up here, and a test that needs
one must check it directly. The trig table has such a test (``fm_trig_table_tb``), which
compares the cosine and sine of all 1,024 indices with values computed in real arithmetic.

Results
~~~~~~~

The figures per build come from ``.ci/run`` in a fresh clone of the merged design with an
empty ``HOME`` on 8 cores. Its ``make test`` with ``VL_COVERAGE=1`` passed all 131 tests then
in ``dv/tests.list``, and ``make coverage`` merged their data. Every cover point of the test
plan was hit, among them ``c_back_to_back`` on all four AXI4-Lite channels (55 on the address
channels, 36 on write data, 177 on write responses and 14 on read data), because the
back-to-back driver now drops bready and rready in 7 of every 16 cycles. Verilator merges the
two AXI4-Lite address channels into one point (``u_*_address``).

.. list-table::
   :header-rows: 1

   * - build
     - line points
     - branch points
     - files below 90 %
   * - large
     - 832/839 (99.2 %)
     - 990/1,002 (98.8 %)
     - ``fm_est_rls_recip``, ``fm_trig_table`` (3/4 branches)
   * - small
     - 831/839 (99.0 %)
     - 988/1,004 (98.4 %)
     - the same two, ``fm_acs`` and ``fm_acs_best``

An earlier ``.ci/run`` of the CI changes alone, with ``JOBS=3`` on a machine with a load of
35 to 70, gave 99.1 % and 99.3 % for the large build and 99.0 % and 98.8 % for the small
one, with the two response points not yet hit.

Statistical figures
-------------------

The statistical targets of the requirements are measured on the bit-exact and
floating-point models, not on the RTL, because the acquisition figures need the
estimator state after every step. ``make stats`` runs ``dv/model/stats.py`` over every
figure and fails on a miss or on a figure it could not measure. ``make stats
STATS_ARGS=--quick`` runs fewer bursts in a few minutes. Neither is part of CI. The two
models share the decisions and the traceback and differ only in arithmetic, and the
matching of the RTL to the bit-exact model is left to the sampled bursts of ``make test``.

An acquisition figure is the mean over bursts of the first symbol after which the error
is below its threshold. Every burst must acquire in the floating-point model, or the
figure is not measured, because a mean over bursts cut off at the end of the burst says
nothing about the two models. A bit-exact burst that never acquires is a miss.

LMS acquisition
~~~~~~~~~~~~~~~

The setup is the first acquisition example of section V-C of "Per-Survivor Processing: A
General Approach to MLSE in Uncertain Environments": 16-QAM over the static channel
(0.218, 0.43, 0.54, 0.43, 0.218), DFSE with K = 2 (256 states, L = 4), every survivor's
estimate started at (0, 0, 1, 0, 0), blind start, Es/N0 30 dB, and step 0.01, which is
register value 583. The error is the mean over the five taps of the squared difference
between the best survivor's taps and the channel, taken after every step, and the
threshold is 0.0015. We read the paper's "mean square difference" as this mean over the
taps. The figure is the mean over 100 bursts.

The earlier figure compared means of bursts that were cut off. Bursts were 3,000 symbols
long, but at this step the estimate takes between about 1,800 and 34,000 symbols to
acquire. Within the first few hundred symbols it reaches a plateau where the taps are
turned by 0.1 to 0.2 rad and scaled by a few percent, with an error between 0.004 and
0.01, and it leaves the plateau at a random time. Only a tenth of the bursts acquired within 3,000
symbols, so both means were close to the burst length.

The step is normalized to points of magnitude 24, so 16-QAM, whose mean energy is 640,
sees an effective step of 0.011. The paper gives QPSK as ±1 ± j, and its 16-QAM on the
same odd-integer grid makes its step 0.01 about 0.09 in our normalization. We tried
register value 5243 for that reading on 50 bursts. 26 of them had not acquired after
5,000 symbols, and seven of those had locked to the channel turned by a quarter turn,
which 16-QAM cannot tell apart blind. We keep 583.

Each burst is now 60,000 symbols long, and a burst leaves the run once it has
acquired, so the run costs little more than the sum of the acquisition times. In the run of
``make stats STATS_ARGS="--only lms_acquisition"`` under Measured figures the slowest of the
100 bursts acquired at symbol 33,624, and every burst acquired in both models. The
samples of a burst do not depend on its length, so a longer run extends the same bursts.

Blind phase acquisition
~~~~~~~~~~~~~~~~~~~~~~~

The setup is the second example of the same section: 4-state TCM 8-PSK on the Wiener
phase of section V-B, a phase offset of 60 degrees at the start, Es/N0 15 dB, step 0.1
and threshold π/8, over 100 bursts of 6,000 symbols. The error is the phase of the best
survivor minus the channel phase, taken after every step.

A blind receiver can only find the carrier phase up to the rotations that take every
code sequence onto another code sequence, because the samples look the same under them.
For this code that is the half turn and nothing smaller. A half turn adds 4 to every
8-PSK label, which flips only the uncoded bit, so the rotated sequence is the same code
path with the other parallel branches. A quarter turn, for example, would have to flip
z1 = u(k) xor u(k-2) on every symbol while z0 = u(k-1) stays the same, and no input
sequence does that. We therefore measure the phase error modulo a half turn. It is
brought into the range from -π/2 to π/2 before it is compared with π/8, and a burst that
locks half a turn away counts as acquired. The modulus is not typed in.
``invariant_rotations`` in ``dv/model/gen_cases.py`` searches the code trellis for the
invariant rotations, and ``test_tcm_code_is_invariant_to_a_half_turn_only`` checks that
it returns exactly the half turn for this code. The threshold, Es/N0, step, burst count
and 20 % margin of the requirements are unchanged, and so is the rule that every
floating-point burst must acquire.

In our run 20 floating-point and 19 bit-exact bursts of the 100 lock half a turn away.
Before the phase error was taken modulo the half turn, such bursts never came within π/8,
so the figure was not measured.

Most of the acquisition time is spent at a false lock. With the loop held open at a fixed
channel phase offset between 0 and 90 degrees, the mean detector output of the best
survivor has stable zeros not only at the channel phase but also at offsets of about 37
and 67 degrees, where a code path through the rotated symbols fits almost as well as the
true one. The pull back toward such a point is under 2 degrees of detector output, against
17 degrees at 20 degrees from the true lock. A start 60 degrees off lies in the reach of
the 67-degree point, so most bursts settle there first and leave after a random time,
pushed by the noise and the Wiener phase. The acquisition times therefore have a long tail. ``make stats
STATS_ARGS="--only phase_detector_curve"`` prints the detector curve of both models from 0
to 90 degrees, and the two differ by at most 0.03 degrees.

The figure used to be measured on bursts of 1,500 symbols and was a miss. The slowest
floating-point burst acquired at symbol 1,491, and one bit-exact burst (``FALSE_LOCK_BURST``
of ``dv/model/gen_cases.py``) stayed at the 67-degree point to its end, while the same
burst in floating point left it at symbol 1,284. The other 99 bit-exact bursts averaged
356.3 symbols against 379.3. We ran that burst in both models side by side and looked for
a part of the loop arithmetic that holds still where floating point moves. There is none:

- The two phases agree within 0.14 degrees over the first 22 symbols. After that, the
  rounding of y', of the table index and of φ now and then turns a close decision the
  other way, so the two loops drift a few degrees apart at times and come back together.
- The detector output φ never exceeds 219 in magnitude over the whole run, far from its
  16-bit limit, and one unit of φ moves θ by γ1/4 = 1,854 units of 2^-24 turn (0.04
  degrees), so the θ update has no dead zone.
- γ2 is 0 in this setup, so ω stays 0 and the frequency word takes no part.
- Near symbol 1,200 the channel phase rose by about 55 degrees in 150 symbols. The
  bit-exact loop followed it at the false lock. The floating-point loop fell behind and
  slipped back to the lock half a turn from the channel phase.
- We continued the burst with eight different sets of fresh data and phase. The bit-exact
  loop left the false lock at symbols 1,580 to 2,478 of them.

The miss came from the burst length, not from the fixed-point loop, so the loop
arithmetic was left as it was. On two other seeds, 2,000 bursts of 4,000 symbols (seed 7)
and 2,000 bursts of 5,000 symbols (seed 8) gave bit-exact means of 365.9 and 354.2
symbols against 370.2 and 362.1 in floating point, and 48 bit-exact and 46
floating-point bursts of the 4,000 needed more than 1,500 symbols. The slowest of them
took 2,716 symbols, so the bursts are now 6,000 symbols long, and the figure is reported
as not measured if the slowest floating-point burst needs more than half the burst. By
that rule both of these runs were too short (their slowest floating-point bursts took
2,491 of 4,000 and 2,654 of 5,000 symbols), but every burst acquired in both models, so
their means still compare the two. These runs call ``phase_acquisition`` of
``dv/model/stats.py`` with the burst count, length and seed.

``top_phase_false_lock`` replays the 1,500-symbol burst that held the false lock on the
RTL, bit for bit. Its generator checks in the bit-exact model that the phase stays more
than π/8 from the channel phase modulo a half turn after every one of the 1,500 steps, so
the case covers the whole false lock.


Timing epoch
~~~~~~~~~~~~

The timing figures decode QPSK with 4-state DFSE and LMS (step 0.01) through the timing
loop at the specification's example gains (γ_t1 = 362, γ_t2 = 1851). The channel has three
static raised-cosine paths (roll-off 0.35) one symbol apart with the DFSE workload's
decaying profile and random phases, sampled at T/2 instants that drift by up to ±0.002
T/2 samples per symbol (``drifting_multipath`` in ``dv/model/channels.py``). The SER bursts
start at the true epoch and taps with the drift unknown. The acquisition bursts start at
epoch 0 against a true start within ±1 sample, with 32 training symbols, and a burst has
acquired once the best survivor's epoch is within 0.1 T/2 sample of the true one. The
requirements set no target for the timing acquisition, so the figure is held to the 20 %
rule of the phase and LMS figures.

Comparisons
~~~~~~~~~~~

Two more figures are printed for comparison and have no target. The RLS figure runs
100 bursts of 64-state QPSK DFSE (L = 3) over static channels of four taps with the
magnitudes (0.8, 0.45, 0.3, 0.2), scaled to unit energy, and random phases, at 20 dB. Each
burst starts from a single tap with 64 training symbols, and RLS (δ = 0.01, forget
0xFC00) and LMS (step 0.01) run on the same samples. The filter figure decodes 16-state
QPSK (L = 2) over two raised-cosine paths, (0, 1.0) and (0.7 T, 0.4j), sampled 0.3 symbol
late, once with the 16-tap per-survivor filter adapting at a normalized step of 0.02 and
once in bypass, where only the even samples are used.

The LLR calibration prints the bit error rate of the bit-exact model against the LLR magnitude in bins
of four, with SOVA window 32 and the channel known to the receiver (fixed taps). It runs
100 bursts of 300 symbols of 16-state 16-QAM DFSE (K = 1, L = 2, llr_shift 3) over the
taps (0.9 + 0.1j, 0.35 - 0.15j, 0.15j) at 12, 14 and 16 dB, and of 16-state QPSK DFSE
(K = 2, L = 4, llr_shift 6) over the five taps of the throughput cases at 5, 7 and 9 dB.
Decisions and reliabilities come from the block traceback and the windows of the
interface specification. Note that an LLR is a scaled metric difference with no noise
estimate in it, so the error rate at one magnitude falls as the SNR rises, and a decoder
downstream must scale the LLRs by its own SNR estimate.

Replays on the RTL
~~~~~~~~~~~~~~~~~~

Six top-level cases tie the statistical workloads to the RTL. Each draws a few bursts
from the setup functions of ``dv/model/stats.py`` with a named seed of one point of the
statistical run, sends them through the burst model, and checks while it is generated
that the model's data beats carry exactly the decisions of the batch decode that the
statistics use, and in the LLR case also its reliabilities. The testbench then requires
every beat bit for bit. Symbol-spaced samples
go on the even T/2 places with zero on the odd ones, which the bypass ignores, and a
per-burst start value (true phase, true taps) is committed before the burst that takes it.

.. list-table::
   :header-rows: 1

   * - case
     - workload
     - bursts
   * - ``stats_tcm_wiener``
     - 4-state TCM 8-PSK, Wiener phase, step 0.2, 9 dB
     - 4 of 300 symbols
   * - ``stats_dfse_rayleigh``
     - 4-state DFSE QPSK, three Rayleigh taps, LMS step 0.125, 25 dB
     - 12 of 61 symbols
   * - ``stats_lms_acquisition``
     - blind 256-state 16-QAM DFSE, step 0.01, center-tap start, 30 dB
     - first 250 symbols of 2 bursts
   * - ``stats_rls_against_lms``
     - 64-state QPSK on four static taps, 20 dB, once with RLS and once with LMS
     - 2 of 300 symbols on each estimator
   * - ``stats_llr_calibration``
     - window 32, 16-state 16-QAM at 14 dB and 16-state QPSK on five taps at 7 dB
     - 3 of 300 symbols on each setup
   * - ``stats_timing_ramp``
     - timing epoch, 4-state DFSE QPSK over the drifting multipath channel, 10 dB
     - the first bursts of the SER workload

Measured figures
~~~~~~~~~~~~~~~~

The SER rows are the full mode of ``make stats STATS_ARGS="--only tcm_ser --only dfse_ser"``,
which took 21 minutes. The TCM figure runs 3,000 bursts of 300 symbols at every point, so the
point at 10 dB holds 761 and 754 symbol errors. The DFSE figure runs 20,000 bursts of 61
symbols at nine points from 22 to 32 dB, between 6,400 and 830 errors a point and 1,224 and
1,190 at 30 dB. On Rayleigh fading the DFSE curve falls only about a decade per 10 dB, and
the two points next to SER 1e-3 differ by less than their scatter (1.02e-3 and 9.92e-4 at
30 dB, 1.09e-3 and 1.12e-3 at 31 dB), so interpolating between neighbouring points put the
two models 1.25 dB apart in one run and -0.41 dB in another. ``stats.py`` therefore takes the
crossing from a least-squares line through log10 SER of every point within a factor of 20 of
the target and holds the gap to 0.3 dB either way. The crossings between neighbouring points
are printed beside it. The phase row is
``make stats STATS_ARGS="--only phase_acquisition"``, which runs the same 100 bursts in
both modes and took 28 seconds, and the detector curve row is ``make stats
STATS_ARGS="--only phase_detector_curve"`` (33 seconds). The LMS row is the full run of ``make stats
STATS_ARGS="--only lms_acquisition"``, and the two comparisons are the full run of
``make stats STATS_ARGS="--only rls_against_lms --only filter_against_bypass"``. The LLR
row is the full run of ``make stats STATS_ARGS="--only llr_calibration"``, which took under
a minute.
The timing rows are ``make stats STATS_ARGS="--only timing_ser"`` (406 seconds) and
``make stats STATS_ARGS="--only timing_acquisition"``.
The quick run took 3 minutes, and 15 minutes when the shared machine was heavily loaded,
most of it in the LMS figure. The full LMS run took 24 minutes under that load.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - SER 1e-3, 4-state TCM 8-PSK, Wiener phase, step 0.2
     - bit-exact within 0.3 dB of floating point
     - 10.05 dB against 10.05 dB (line through 9, 10 and 11 dB)
   * - SER 1e-3, 4-state DFSE QPSK, Rayleigh multipath
     - bit-exact within 0.3 dB of floating point
     - 30.00 dB against 29.93 dB, +0.07 dB (line through nine points)
   * - blind phase acquisition to π/8 modulo a half turn, 100 bursts of 6,000 symbols
     - bit-exact mean at most 20 % above floating point, every burst acquiring
     - 354.6 against 355.7 symbols (0.3 % below), every burst acquired in both models, the
       slowest floating-point burst at symbol 1,273
   * - phase detector with the loop open, 200 bursts of 300 symbols, offsets 0 to 90 degrees
     - none
     - stable zeros at 0 and at about 37 and 67 degrees in both models, which differ by at
       most 0.03 degrees
   * - LMS acquisition to 0.0015, 100 bursts
     - bit-exact mean at most 20 % above floating point
     - 6,154.9 against 6,196.9 symbols, every burst acquired in both models
   * - LMS acquisition, quick run of 20 bursts
     - the same
     - 6,464.1 against 5,459.4 symbols (18 % above)
   * - RLS against LMS, 100 bursts
     - none
     - RLS 11.3 symbols (bit-exact) and 11.2 (floating point), every burst. LMS 317.5 and
       334.6 symbols, 43 and 44 of 100 bursts within 2,000 symbols
   * - filter against bypass, SER at 10, 13 and 16 dB, 60 bursts of 300 symbols
     - none
     - filter 6.0e-2, 2.5e-2, 7.3e-3 (floating point 6.0e-2, 2.4e-2, 7.4e-3), bypass
       8.0e-2, 4.3e-2, 2.2e-2
   * - LLR calibration, 16-QAM at 12, 14 and 16 dB, bit error rate for magnitudes 0 to 3, 12
       to 15 and 31
     - none
     - 3.5e-1, 2.1e-2, 0 at 12 dB; 2.4e-1, 2.2e-3, 0 at 14 dB; 1.3e-1, 2.1e-4, 0 at
       16 dB
   * - LLR calibration, QPSK over five taps at 5, 7 and 9 dB, the same bins
     - none
     - 3.5e-1, 1.6e-2, 0 at 5 dB; 2.6e-1, 1.2e-3, 0 at 7 dB; 1.7e-1, 0, 0 at 9 dB
   * - SER 1e-3, timing epoch, 4-state DFSE QPSK over drifting multipath, 5,000 bursts of
       300 symbols a point
     - bit-exact within 0.3 dB of floating point
     - 10.16 dB against 10.15 dB, +0.00 dB (line through 8 to 12 dB)
   * - timing acquisition to 0.1 T/2 sample at 15 dB, 100 bursts of 600 symbols
     - bit-exact mean at most 20 % above floating point (no requirement)
     - 21.2 against 21.2 symbols, every burst acquired in both models

The spread of the quick LMS figure comes from the acquisition times themselves, which
range over more than a factor of ten from burst to burst, so 20 bursts are a smoke check
and the requirement's figure is the run of 100.
