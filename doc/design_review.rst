Design review
=============

The plan was reviewed twice, independently of the design work and from the requirements
and the plan alone. Each finding below has its failing case, its severity, the fix now in
the design or the reason there is none, and the test or run that covers it.
A test name refers to an entry of ``dv/tests.list``. The status column says whether that
test runs and passes on the current design.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - R1
     - A trained start stored a large metric in every unknown state. With 128-state BPSK
       a wrong path's metric wraps the modulo compare within a few steps and wins. The
       first width rule also ignored the candidate add.
     - high
     - Per-state valid flags replace the large initial metric. The width rule is
       (D_max + 1)·4095 < 2^17 with an 18-bit metric.
     - ``fm_acs_tb`` and ``fm_acs_small_tb`` (maximum branch metrics at the largest D),
       the candidate-difference assertion in ``fm_acs``, ``top_trained_max_d_large``,
       ``top_trained_max_d_small``
     - passes
   * - R2
     - A new configuration taken at INIT while the previous burst's last traceback still
       waits decodes the old burst with the new trellis. A half-written pending copy could
       also be taken.
     - high
     - Commit freezes the pending copy (writes refused with SLVERR until INIT takes it).
       INIT waits until every traceback job of the previous burst has started, and every
       job carries its own geometry.
     - ``fm_regs_tb`` (frozen write), ``top_frozen_write``,
       ``top_reconfigure_while_running``
     - passes
   * - R3
     - RLS and front-filter memories smaller than the slot pool aliased between contexts.
     - high
     - Separate RLS and filter bases, each checked against its own pool and for overlap.
       The filter pool is cut into blocks of 16 slots, one per per-survivor filter context.
     - ``fm_regs_tb`` (pool end and overlap refusals, filter blocks), ``top_ff_pool_refused``,
       ``top_rls_pool_refused``
     - passes for the slot, filter and RLS pools
   * - R4
     - A context reset in mid-burst turned the rest of the burst into a phantom burst, or
       a flush deleted the next burst's preamble.
     - high
     - Samples are dropped up to and including the interrupted burst's TLAST, later ones
       are kept, and the drop is counted.
     - ``fm_control_tb``, ``top_disable_mid_burst``, ``top_enable_mid_burst``,
       ``top_reset_context_mid_burst``
     - passes
   * - R5
     - Queue pointers and burst state in RAM survived a reset, and X reached the ports at
       power-up.
     - high
     - Every per-context control field is a flop reset by ``rst_n``. RAMs hold data only.
     - ``fm_control_tb`` (reset in mid-traffic), ``top_reset_mid_traffic``,
       ``top_interleaved_8ctx_reset``, ``top_reset_first_cycle_large``,
       ``top_reset_first_cycle_small``, ``top_reset_output_waiting_large``,
       ``top_reset_output_waiting_small``, every test runs from random initial state
     - passes
   * - R6
     - The digit-sum column map was not conflict-free (64-state QPSK, 4-state TCM).
     - high
     - ``fm_column`` and ``fm_source`` in ``fm_pkg`` (XOR map with butterfly pairing).
     - ``fm_pkg_tb`` (exhaustive over every legal S, U and G of both builds),
       ``top_throughput_large_8ctx``
     - passes
   * - R7
     - The select bus carried only a winning column, so units could not tell which source
       of a multi-cycle butterfly won, and the estimator lacked the winner's tail.
     - high
     - The select bus carries ``win_pos`` and y. ``fm_survivor_buf`` holds a whole
       butterfly group, and the estimator buffers each source's tail with its taps.
     - ``fm_est_tb`` and ``fm_est_small_tb`` (G < U in both builds),
       ``top_qam16_256state``, ``top_small_qpsk16``
     - passes
   * - R8
     - The front-filter update used the rotated-frame error and diverged past π/2.
     - high
     - The filter gradient uses ε = e·e^(jθ), formed by ``fm_phase`` from the winner's
       own table entry and sent three cycles behind the select bus.
     - ``fm_phase_tb`` (ε of every lane), ``fm_ffe_tb`` (updates from ε),
       ``top_ff_survivor_large`` and ``top_ff_survivor_small`` (carrier offset 3π/4 and a
       frequency offset)
     - passes
   * - R9
     - A one-step-per-cycle ring read caps traceback below the ingress rate for one-cycle
       steps.
     - medium
     - The ring is banked by step parity, and four traceback walkers in two pairs read
       two ring steps per cycle, at most 1.54 cycles per symbol for every legal
       configuration. The ring's ports are registered per group of tiles.
     - ``fm_smu_tb`` and ``fm_smu_small_tb`` (walker rate at the largest depth),
       ``top_throughput_large_tcm4``
     - passes
   * - R10
     - The code table could not hold every legal C·U.
     - medium
     - C·U is capped at 256 (large) and 64 (small) by the build check (reason 13). The
       whole table is read once per step, and each issue cycle carries the code row of
       each column's source.
     - ``fm_regs_tb`` (table-size refusal), ``top_config_refused_large``,
       ``top_config_refused_small``, ``top_tcm_tables_large``, ``top_small_tcm_tables``
     - passes
   * - R11
     - SOVA could not follow the competitor for U > 2, and the parallel metric difference
       was never stored.
     - medium
     - The specification's Soft output rule gives each label bit its own competitor, the
       best candidate whose key differs in that bit, which covers the runner-up and the
       parallel symbols. The ACS and the branch lanes supply these per bit.
     - ``fm_acs_tb``, ``fm_sova_tb``, ``top_sova_worked_example``, ``top_sova_coded_k2``
     - passes

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - S1
     - In a coded burst a TAIL step that forced one symbol invalidated every candidate
       leaving the state in which the data ended, so the correct path was deleted.
     - high
     - TAIL steps force the branch label x and leave the parallel symbol free. TRAIN
       steps still force the symbol.
     - ``top_tcm8psk_phase``, ``top_small_tcm8psk_k0``
     - passes
   * - S2
     - With U > 2 one stored runner-up leaves some label bits with saturated LLRs.
     - medium
     - The specification's SOVA rule keeps, for each label bit, the best losing candidate
       that differs in that bit.
     - ``fm_acs_tb``, ``top_sova_worked_example``, ``top_sova_qam16_256state``
     - passes
   * - S3
     - A front filter and channel taps adapting together decay toward zero.
     - high
     - While the filter adapts, f_0 keeps the value INIT wrote and is left out of the
       LMS and RLS updates.
     - ``fm_est_tb`` (LMS with the rule), ``top_ff_gain_hold``, ``top_ff_with_rls``
     - passes
   * - S4
     - Two disabled contexts committed on the same rows and then enabled overwrite each
       other, and a disabled context's waiting traceback read another context's rows.
     - high
     - The pool check runs at commit and again at enable, against every context that is
       enabled, frozen or still busy. A disabled context keeps its rows until its last
       write and traceback job have finished.
     - ``fm_regs_tb`` (enable re-check)
     - passes
   * - S5
     - A full ingress queue held the shared input and starved every other context.
     - high
     - ``s_axis_room`` reports per-context room, and a sender that respects it never sees
       ``s_axis_tready`` low.
     - ``fm_control_tb`` (one full queue), ``top_interleaved_8ctx``,
       ``top_interleaved_8ctx_ignore_room``
     - passes

Code table review
-----------------

The full-size code tables (the Code tables section of the architecture document, the
SUBSET register and the Features table) were reviewed independently of the design work.
The cases worked were the row rule for every U from 1 to 16 and every C·U up to
256, the example of source 37, the table and bus sizes, every step geometry (G at least
U, a butterfly over U/G cycles, one survivor over R cycles), back-to-back one-cycle steps
of different contexts, a take that meets a row read of another context, and the small
build's SUBSET window. No fault was shown.

Front-filter review
-------------------

The front filter (the Front filter sections of the architecture and interface documents,
the filter pool and the status beats) was reviewed in the same way. The look-ahead
output, the scales of every product, the size of c_j, the step size example, the history
depth and its write timing, and the mode-1 step length were recomputed and hold.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - F1
     - Context X runs in mode 1 on filter block 0 and commits a mode-2 record, which owns
       no block and freezes while the burst continues. Y then commits and enables mode 1
       on block 0. A check that used only X's frozen record would pass both, and Y's INIT
       would overwrite X's filters.
     - high
     - A context owns the blocks of its active record while it is enabled or has work in
       flight, and of its frozen record. ``fm_regs_check`` already compared both owner
       copies of every other context, and the specification now states the union rule
       for every pool.
     - ``fm_regs_check`` owner copies, ``top_ff_pool_refused`` for the overlap at commit
       and enable
     - no directed test of this order yet
   * - F2
     - The f_0 rule of the filter text and the RLS active set disagreed for mode 2 with a
       filter step of 0.
     - medium
     - Both texts hold f_0 only in mode 1 or 2 with a filter step above 0 (L2 of the RLS
       review).
     - ``fm_est_tb``, ``top_ff_with_rls``
     - passes
   * - F3
     - The estimator's saturation events were merged with the filter events of the same
       select cycle after a fixed delay. RLS events leave the estimator 21 cycles later and
       would have met another context's events there.
     - medium
     - RLS events reach burst control and the registers on their own port with their own
       context, so no event is merged across contexts.
     - ``fm_est_tb`` (RLS saturation events), ``top_rls_with_lms``
     - fixed, no top-level case with a saturating RLS context next to a mode-1 context
   * - F4
     - The interface bounded the last survivor write by 22 cycles after the last issue
       cycle, which is wrong for mode 1 with U above 4 (16-state 16-QAM writes last at 35).
     - low
     - The Scheduling section gives the gap as 19 + 2^out cycles, plus one in mode 1 and
       23 for RLS, with the 16-QAM example.
     - ``top_ff_throughput_large_1ctx`` (step spacing of mode 1)
     - passes

Window read and ring packing review
-----------------------------------

Two area changes were reviewed before their RTL was merged, from the requirements and the
changed architecture text alone: the SOVA window read at stage 5 without
the FINAL hold memory, and the paired decision ring with free-walker traceback and the
registered soft-output select. The review worked one-cycle steps back to back, 128-cycle
steps, R = 2 in the small build, contexts interleaved every cycle, INIT right after FINAL,
FINALs of different contexts in consecutive cycles, a reset with a step in flight, every
row-pairing geometry (g ≤ k, g > k, G = 1, 256 states, RLS, TRAIN and TAIL steps) and
deadlock with block buffers full of younger blocks, and found no fault in the late read
itself, the pairing or the bank reads.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - W1
     - The late read halves the source delay line in bits (197,632 to 98,816 in the
       large build), but the reliability line of a column (8 × 1,284 bits, or 8 × 1,260
       with the 63 ages built) is still
       tiled onto register files at least 32 words deep, so it takes as many tiles as a
       16-word line (21 to 28 tiles per column) and saves no macro. The label line
       becomes 16,640 flops.
     - medium
     - Not fixed. The Cost table gives bits, and no area saving is claimed until
       ``make synth`` includes SOVA. A flop shift line or a second read port are the
       options.
     - ``make synth FM_BUILD=large FM_UNIT=fm_sova`` (large build only)
     - open, listed
   * - W2
     - The small build's butterfly buffers have 16 positions, but its build check allows
       U ≤ 8 with G = 1, so entries 8 to 15 (19,968 of 39,936 flops) are never used.
     - low
     - The SOVA buffers (``fm_sova_buf``) have as many positions as the build can name,
       8 in the small build, and keep only the 63 ages that the update reads. With one
       column the reliability buffers are one RAM of 24 × 945 bits. ``make storage
       FM_BUILD=small`` gives 12,474 flop bits for ``u_sova`` instead of 48,861.
     - ``make storage`` (counts only), ``fm_sova_win_small_tb``, ``top_sova_small``,
       ``top_sova_throughput_small_16state``, ``top_sova_reset_mid_burst_small``
     - fixed, passes
   * - P1
     - The text ordered an empty job only against the two output stages. A context
       reset while block 0 still walks would then let the burst's empty end job retire
       and send the status record ahead of block 0's data beats.
     - high
     - The built design starts every job on a walker, empty ones included, and pushes it
       into the order queue, so an empty job retires only at the head of the queue with
       both output stages empty. The architecture text now says so, and
       ``a_order_head_owned`` in ``fm_smu_trace`` checks that the head owns its buffer.
     - ``top_reset_context_mid_burst``, ``top_sova_disable_mid_burst``,
       ``top_sova_reset_mid_burst_large``, ``fm_smu_tb``
     - fixed, passes
   * - P2
     - A mix of full blocks at d = 64 and one-symbol jobs of other contexts still runs at
       about 3.3 cycles per symbol, because short blocks that finished behind a walking
       full block hold the idle walkers' two buffers.
     - low
     - Not fixed. Keeping the order per context, which the specification leaves free
       between contexts, or four buffers per walker would lift it. No throughput target
       is affected.
     - ``fm_smu_tb`` (mix), ``top_throughput_walker_mix``
     - open, listed
   * - P3
     - The reason given for leaving the small ring unpacked holds for three entries per
       word but not for two.
     - low
     - The small ring now keeps two ring rows of a bank in one word, with a hold
       memory for the even entry, 64 tiles instead of 128.
     - ``fm_smu_small_tb``, every small-build top-level case
     - fixed, passes

Found during integration
------------------------

These cases came up while the units were put together. They are kept here because each
one changed the design.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - I1
     - A step whose butterfly groups leave the ACS over several select cycles (G < U)
       was followed at once by another context's step with shorter groups, and both
       drove the select bus in the same cycle.
     - high
     - The scheduler starts the next step no earlier than
       1 + max(0, 2^out_prev - 2^grp_next) cycles after the previous step's last issue
       cycle. The round-robin winner waits instead of being overtaken.
     - ``a_select_free`` in ``fm_acs_select``, ``fm_control_tb``, ``top_interleaved_8ctx``
     - passes
   * - I2
     - Software enabled a context and started sending at once. The enable waited for its
       pool check, so the first samples were dropped as if the context were disabled and
       the rest of the burst was discarded as a mid-burst enable.
     - high
     - The write response of a CTRL write that sets enable comes after the check.
     - ``top_one_ctx_qpsk64_lms_phase`` and every top-level case that enables a context
     - passes
   * - I3
     - Under long output backpressure a third status record of one context could
       overwrite one whose end-of-burst marker was still waiting in egress.
     - medium
     - Egress reports per-context room for status records, and burst control issues FINAL
       only while there is room.
     - ``a_record_not_overwritten`` in ``fm_egress``, ``top_status_room_large``,
       ``top_status_room_small``
     - passes
   * - I4
     - In the small build a tail of 16 symbols needs 17 queued symbol pairs, but the queue
       holds 16, so such a burst waited forever. Refusing tail_len 16 was not enough,
       because a sender that waits for room stops at 15 pairs and tail_len 15 needs 16.
     - medium
     - The small build's queue holds 64 samples like the large build's, and both builds
       refuse tail_len above 16 with reason 12.
     - ``fm_regs_small_tb`` (tail_len 16 passes), ``fm_control_small_tb`` (tail_len 16
       with a sender that waits for room), ``top_timing_small_tail15``
     - passes
   * - I5
     - A short-burst pick moved the round-robin pointer past a context that waited for
       the issue window, so that context could wait longer than contexts - 1 steps.
       Found by the bounded fairness proof.
     - medium
     - Short picks, which issue nothing, leave the round-robin pointer alone.
     - ``make formal`` (``sched_fairness_small``), ``a_round_robin_bound`` in ``fm_sched``
     - passes
   * - I6
     - With the filter history written after a step's last issue cycle, the first select
       cycles of a 16-cycle step read the history before the write and the later ones
       after it, so one step updated with two different regressors.
     - high
     - The history is written from the step's first issue cycle and held for the rest of
       the step on the issue side.
     - ``fm_ffe_tb``, ``a_no_collision`` of the history memory
     - passes
   * - I7
     - A traceback that finished in the same cycle as a symbol step of its context returned
       no ring rows, so the ring of that context filled and it hung. A bypass context next
       to a per-survivor filter context met the coincidence.
     - high
     - The symbol step counts its row on top of the rows already returned in that cycle.
     - ``top_ff_bypass``, ``top_small_ring_release``, ``top_small_tcm_tables``,
       ``top_tcm_tables_large``
     - passes
   * - I8
     - Large build. Every context runs a burst with tail_len 16 that has sent 35 samples
       without TLAST, so 33 wait for their look-ahead. Contexts 0 to 62 are disabled, a
       sender keeps sending to disabled context 0, and context 63 is enabled, refilled and
       disabled 16 times. Queue drops are counted only in cycles without an arrival drop,
       lower context first, so context 63 owed 528 samples. Its 8-bit owed counter stopped
       at 255, and DROPPED read 271 instead of 544.
     - medium
     - Owed and held samples together never exceed contexts × (queue depth + 1), so each
       owed counter is sized for that (13 bits large, 10 small) and no longer saturates.
       The counting seen at the registers is unchanged.
     - ``top_owed_drops_large``, ``a_owed_bounded`` and ``a_owed_no_overflow`` in
       ``fm_ingress``
     - fixed, passes

Decision ring and SOVA review
-----------------------------

The banked ring, the traceback walkers, the ring entry and the SOVA plan were reviewed
the same way. The parity argument, the walker figures, the ring sizes in data bits and
the worked example of the specification were recomputed and hold.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - V1
     - The plan gave the terminal window only to the last block. With pre_len =
       tail_len = 0, N = 40, tb_depth = 32 and W = 64, block 0 has e = 39 < t + W - 1,
       so its walk reads the reliabilities of symbols before the burst.
     - high
     - Every block with e = N - 1 takes its symbols above N - W from the terminal
       window, which is kept until the last such block is walked. The specification
       names these blocks and gives the case as an example.
     - ``top_sova_w64_n40``, ``top_sova_w33_n50``
     - passes
   * - V2
     - Each ring group is tiled onto 64-bit macros whatever the entry width, so the
       8-bit entry uses the same 4,096 tiles (33,554,432 macro bits) as the former
       40-bit entry and saves no area.
     - medium
     - Two entries share each word, written whole. The large build pairs the lanes 2p and
       2p + 1 of a select cycle, which always carry one row (2,048 tiles, 16,777,216 macro
       bits, 88% filled). The small build has one lane, so it pairs two ring rows of a
       bank through a hold memory (64 tiles, 524,288 bits, 66%). Three small entries per
       word are not built (``dv/known_issues.list``).
     - ``fm_smu_tb``, ``fm_smu_small_tb``, ``a_pair_same_row``, ``a_pair_lanes`` and
       ``a_skipped_read_held`` in the top-level cases, ``make synth FM_BUILD=large
       FM_UNIT=fm_smu``
     - passes, small-build tile count not synthesized
   * - V3
     - Round-robin walkers: full blocks of one 4-state TCM context that always land on
       the same walker between short jobs of other contexts give 5.6 cycles per symbol.
     - low
     - A job goes to a free walker, and an order queue sends the blocks in job order.
       The mix now runs at 3.3 cycles per symbol, limited by the two block buffers per
       walker (``dv/known_issues.list``).
     - ``fm_smu_tb`` and ``fm_smu_small_tb`` (mix of full blocks and one-symbol jobs)
     - passes

RLS review
----------

The RLS change (specification, pool and step gap) was reviewed in the same way. The
review reran the reciprocal over every mantissa, the worked example, the width bounds
and the stage table, and found them as stated.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - L1
     - Context X runs on RLS rows 0 to 15 and commits a new record on rows 16 to 31,
       which freezes while the burst continues. Y then commits and enables on rows 0 to
       15. The specification said that the check uses only the frozen range of a context
       that has one, so both checks would pass and the two contexts would share P and taps.
     - high
     - A context owns the union of its active and frozen ranges until the take and its
       last write, in the slot pool and in the RLS pool. The check in ``fm_regs_check``
       and the model already compared both ranges, and the specification sentence now
       says so.
     - ``fm_regs_check`` owner and candidate ranges, ``top_rls_pool_refused`` for the
       overlap at commit and enable, ``fm_regs_tb`` and ``fm_regs_small_tb`` for this order
     - passes
   * - L2
     - f_0 was held whenever the front filter was in mode 1 or 2, even with a filter step
       of 0, where the filter does not adapt.
     - low
     - f_0 is held and left out of the RLS update only in mode 1 or 2 with a front-filter
       μ above 0.
     - ``fm_est_tb``
     - passes

Soft output connection review
-----------------------------

The plan to connect SOVA (competitors in the ACS and the branch lanes, the window unit,
the ring entry with reliabilities and the terminal window) was reviewed before it was
built, from the requirements and the changed design documents and buses alone. The window
and ring sizes, the register-exchange argument, the windows of W = 1
and W = 64 and the stage budget of ``fm_sova_select`` and ``fm_sova_update`` were
recomputed and hold.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - C1
     - The butterfly buffer kept a group only until its last select cycle, but the
       competitors' label windows are read two cycles later at StSova. With 64-state QPSK
       groups back to back the read found the group issued two cycles later, possibly of
       another context, and with G below U the last two select cycles read the next
       group. R was lowered from another survivor's labels.
     - high
     - Three label buffers rotate, so a group stays until its competitor reads, and the
       winners are read one cycle after the select cycle, so that winner and competitors
       meet at StSova. ``a_read_copy`` in ``fm_sova_buf`` checks every extra read.
     - ``fm_sova_win_tb``, ``fm_sova_win_small_tb``
     - fixed, passes
   * - C2
     - Jobs of blocks with e = N - 1 were made from the end-of-step record of step N - 1,
       long before FINAL delivers the terminal window under round robin. With eight
       interleaved 64-state QPSK contexts, N = 40, tb_depth 32 and W = 64, both blocks
       took R from the previous burst's window.
     - high
     - ``fm_burst`` hands over the blocks that reach the terminal window only after FINAL
       has written the status record, and the output side reads the terminal window as
       each such symbol leaves.
     - ``top_sova_w64_n40``, ``top_sova_w33_n50``
     - fixed, passes
   * - C3
     - The next FINAL of the same context could overwrite the terminal window while a
       block of the previous burst still needed it, for example a CTRL.reset right after
       the next INIT, or a next burst of N = 1.
     - high
     - No change was needed. Every job of a burst is handed over before the next INIT,
       the next burst's first symbol step waits until those jobs are done (after their
       last beat is accepted), and a FINAL without a symbol step waits until the context
       has no open job. A held output beat keeps the window values it read.
       ``a_terminal_window_kept`` now checks every FINAL.
     - ``a_terminal_window_kept`` in ``fm_burst``, ``fm_smu_tb`` (capture during a
       stalled read-out), ``top_sova_terminal_overwrite``, ``top_sova_terminal_reset``,
       ``top_sova_final_hold_abort`` (a burst aborted before its first symbol step),
       ``fm_control_tb`` (the hold at the ports of ``fm_control``)
     - passes
   * - C4
     - With the ring written at StRel, nothing showed that a walker's first read of a step
       follows the write of that step's last select cycle.
     - medium
     - The entry is stored at the end of StSel + 5 and the earliest read reaches the RAM
       pins at StSel + 7, two cycles later. The architecture document gives the chain.
     - ``a_read_after_write`` in ``fm_smu``
     - fixed
   * - C5
     - A walker that took W from the context's active configuration used the next
       burst's window once the next INIT had taken it (W = 64 followed by W = 8, or
       W = 0 followed by W above 0).
     - medium
     - The traceback job carries ``sova_win`` of its burst in ``fm_tb_req_t``.
     - ``top_sova_window_changes``
     - fixed
   * - C6
     - Reading the windows at StRead puts them on the source delay line up to the
       butterfly buffers, although no earlier stage uses them.
     - medium
     - The window memory is read at stage 5 with only the address carried from the issue
       cycle, and the FINAL hold memory is gone. The windows still wait seven stages in
       the line, 98,816 bits in the large build and 9,280 in the small build (197,632 and
       18,560 before), counted from the widths before the unused age was dropped (97,024
       and 9,096 with the 63 ages built). A read just before the buffer stage would
       clash with the read of a FINAL, whose window must reach ``fm_smu`` at StFinal.
     - ``fm_sova_win_tb``, ``fm_sova_win_small_tb``, the ``top_sova_*`` cases,
       ``a_read_not_written`` in ``fm_sova``, ``make synth FM_BUILD=large
       FM_UNIT=fm_sova`` (large build only)
     - partly fixed, listed
   * - C7
     - The traceback figures depended on tb_depth alone. With SOVA a block walks d + 32
       steps with d = max(tb_depth, W - 1), so tb_depth 16 with W = 64 costs 1.52 cycles
       per symbol and not 0.79.
     - medium
     - The architecture document states the walker figures in terms of d.
     - documentation
     - fixed
   * - C8
     - The plan sent LLR = ±R for every label bit, but the specification gives 0 for bits
       at or above log2 M, so a QPSK beat with W = 8 would carry +31 in bits 21:16 and
       27:22.
     - medium
     - The walker output sets the LLRs of bits at or above the job's m_log to 0, for soft
       and hard contexts alike.
     - ``top_sova_qpsk_uncoded``
     - fixed, passes
   * - C9
     - d = max(tb_depth, sova_win - 1) wraps for sova_win = 0 if the subtraction is done
       first, so every hard-output context would walk from N - 1 beyond the ring.
     - low
     - ``fm_burst`` takes sova_win - 1 only where it exceeds tb_depth, so W = 0 gives
       d = tb_depth.
     - the hard-output top-level cases
     - fixed, no assertion of d ≤ 64
   * - C10
     - The Memories table left out the window memory and the terminal store, and the
       competitor reads per select cycle were not stated.
     - low
     - The architecture document lists the window memory, the FINAL hold and the terminal
       reliabilities, and gives the competitor reads (up to 8,192 bits per select cycle in
       the large build).
     - documentation
     - fixed

Butterfly buffer review
-----------------------

Two memory changes were reviewed in the same way before they were built: the SOVA buffers
sized by the build (a buffer unit of their own, 63 ages, the winner's labels read with the
competitors, and a reliability RAM in one-column builds) and the butterfly buffers of
``fm_survivor_buf`` in a 1R1W RAM where the unit has one column. The review checked the
position bound, the age count, the tile counts, the line addressing, back-to-back groups of
one and several cycles, R > 1 refills and a reset in mid-traffic, and found those sound.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - B1
     - The check on the RAM option allowed a late winner read. With the SOVA reliability
       settings (two buffers, winner read one cycle late) in a one-column build, group A's
       second winner read at cycle 17 names word {0, 0} in the cycle in which group C fills
       it, and returns X.
     - low
     - No instance uses that setting. ``fm_survivor_buf`` no longer has late or extra
       reads, and its elaboration check requires one column for ``RamBuffers``.
     - ``make lint`` (elaboration check)
     - fixed
   * - B2
     - Small build, 4-state TCM 8-PSK. A context is aborted after INIT, so its FINAL is
       issued at cycle f, and another context's first TRAIN group follows at f + 1. With
       both buffer pointers reset to 0, the FINAL lane reads reliability RAM word {0, 0}
       at f + 14 while the first fill writes the same word, so the RAM returns X.
     - medium
     - The label read pointer resets one buffer behind the fill pointer, so the fill buffer
       always follows the read buffer and a read never meets the fill on one word.
       ``a_label_rotation`` in ``fm_sova_buf`` checks it in every cycle.
     - ``a_label_rotation`` and the wrapper's ``a_no_collision`` in every SOVA test,
       ``top_sova_final_hold_abort``
     - fixed, passes
   * - B3
     - The reliability RAM of step 5 was counted with no flops, but a RAM read at the
       select cycle needs the wrapper's 945-bit read register and a winner register as well.
     - low
     - The RAM follows the three-buffer label rotation and is read one cycle after the
       select cycle, so its read data serves as the winner register.
     - ``make storage FM_BUILD=small``
     - fixed
   * - B4
     - The note claimed that every buffer read keeps its cycle, but the winner's labels move
       from StSel + 1 to StSel + 2 and the reliability read moves with the RAM.
     - low
     - The architecture document gives the read cycles as built, and the three label
       buffers are what keep the later read clear of the next fill.
     - documentation
     - fixed

Timing epoch review
-------------------

The per-survivor timing epoch was planned after the first release and reviewed twice from
the requirements and the changed design alone. The first review (T1 to T4) read the plan,
and the second (T5 to T12) read the design as specified, with the two-bank queue, the stored
detector and INIT as step -1. The second review recomputed the forward and select stages,
the queue look-ahead of both builds and the detector scale, and found them as stated.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - T1
     - The next sample was to be formed after selection from the destination's new epoch.
       That puts a multiply for the detector, a gain multiply, two adds and three Horner
       steps behind the select stage, so one 64-state QPSK five-tap context would need about
       35 cycles per step, 9.1 Msym/s against 10.
     - high
     - The forward stages form each source's next sample and derivative at its predicted
       epoch and carry them in the survivor buffer, and the destination copies the winner's.
       Only the detector follows selection (see T9).
     - ``top_timing_throughput_large_1ctx`` at 10 Msym/s or more,
       ``top_timing_large_correction_large``, ``top_timing_large_correction_small``
     - passes
   * - T2
     - The cubic of step j + 1 uses samples down to s(2j - 1), which nothing kept. Holding
       them in the queue would hang the small build at tail length 15, and INIT could issue
       with only pair 0 queued and read stale queue words.
     - medium
     - The samples behind come from the front filter's sample history, idle in timing mode.
       A step waits for max(2, tail_len) pairs ahead and INIT for pairs 0 and 1, or TLAST.
     - ``top_timing_small_tail15``, ``top_timing_small_tail15_ignore_room``,
       ``top_timing_init_pause_large``, ``top_timing_init_pause_small``, ``fm_control_tb``,
       ``fm_control_small_tb``
     - passes, with the small build's queue of 64 samples (I4)
   * - T3
     - A burst without timing followed by a timing burst with from_saved would load an epoch
       and a drift that no burst wrote.
     - medium
     - The saved state has a timing-valid flag (``SAVED_TIMING``), and INIT takes τ and δ
       from it only when the flag is set.
     - ``top_timing_from_saved_large``, ``top_timing_from_saved_small``, ``fm_regs_tb``
     - passes
   * - T4
     - A timing status record is two beats longer, and a grant that counted the old length
       would let a nearly full output FIFO overrun and lose TLAST.
     - medium
     - Egress keeps one marker per record in its FIFO and the beats in the status memory,
       whose room counts records of any length, so the longer record needs no larger grant.
       The two beats are specified under Status beats.
     - ``top_timing_output_held_large``, ``top_timing_output_held_small``,
       ``fm_egress_tb``
     - passes
   * - T5
     - Every step read both queue banks. With tail length 0, or at the end of a timing burst,
       a read could name the slot of the next burst's pair in the cycle that pair is written,
       and the RAM wrapper returns X there.
     - medium
     - A bank is read only for a pair that the mode uses and that lies below the burst's
       symbol count once its TLAST is queued. Pairs beyond it are zero without a read.
     - the wrapper's ``a_no_collision`` in every test, ``fm_control_tb``,
       ``fm_control_small_tb``
     - passes
   * - T6
     - In a 256-state step the forward-side timing events of one context meet the
       select-side events of its own earlier cycles, so two saturation ports name the same
       context in one cycle and one count would be lost.
     - medium
     - The registers add the counts of every port that names the context. The
       specification lists the meeting under Requests that meet.
     - ``fm_regs_tb``, ``fm_regs_small_tb`` (three ports in one cycle)
     - passes
   * - T7
     - Small build, 8-state 8-PSK: every source spans two issue cycles, and a count per issue
       cycle would give 16 events per step where the specification gives 8.
     - medium
     - Only the first issue cycle of a source counts its event.
     - ``fm_timing_small_tb``
     - passes
   * - T8
     - A context switches from bypass to timing between bursts. Judged with the old record,
       INIT would issue on pair 0 alone and read pair 1 before it was written.
     - medium
     - INIT's wait and reads follow the record that INIT takes, the frozen one when a
       commit is waiting.
     - ``top_timing_reconfigure_large``, ``top_timing_reconfigure_small``,
       ``fm_control_tb``
     - passes
   * - T9
     - The error in the filter frame reaches the select side only two stages before the
       write, so the detector and both gain products after it would move the timing write
       two cycles behind every other unit and slow every timing context.
     - medium
     - The slot stores the detector, and the next read applies both gains, so the write
       lands at StWrite. FINAL applies the last drift update when it reads the terminal
       survivor.
     - ``fm_timing_tb``, ``fm_timing_small_tb``, ``top_timing_throughput_large_1ctx``
     - passes
   * - T10
     - Each queue bank of the small build was 3,200 bits, below the 4,096 bits at which the
       RAM wrapper maps onto a macro, so the queue moved into about 6,400 flops.
     - low
     - The small build's queue later grew to 64 samples per context (I4), so each bank is
       6,400 bits and maps onto one macro again.
     - ``make storage FM_BUILD=small`` (``u_ingress`` 1,792 RAM bits in flops and 12,800 in
       macros)
     - fixed
   * - T11
     - The loop was written two ways (τ + δ + c in the plan, δ' first in the
       specification), and φ, γ1 and γ2 named both the phase and the timing loop.
     - low
     - The specification gives one loop, with δ' formed first, and names the timing
       quantities φ_t, γ_t1 and γ_t2.
     - documentation, ``fm_timing_tb``
     - fixed
   * - T12
     - Points that two implementers would build differently: the bank of a pair (the slot
       pointer's bit 0, not the pair's number in its burst), an abort before a timing INIT,
       the history length when ``FF.taps`` is 0, and the path of τ_0 and δ_0 to the INIT
       write.
     - low
     - The architecture document fixes each: slot pointer bit 0, the INIT values reported
       with the aborted flag, at least three history samples, and τ_0 and δ_0 carried from
       the issue bus through the survivor buffer.
     - ``fm_control_tb``, ``fm_timing_tb``, ``top_timing_init_pause_large``
     - fixed

Ingress queue depth review
--------------------------

After the small build's queue grew to 64 samples (I4), the ingress rules were reviewed from
the requirements and the design documents alone. The review worked a disable with two bursts
in the queue, the room rule at a nearly full queue, the counters of every kind of drop, a
reset while an INIT waits and the INIT of each filter mode. Q1 to Q7 are its findings, and Q8
and Q9 are statements of the architecture document that no longer held.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - Q1
     - Small build, context 0 in bypass with pre_len = tail_len = 0 and ``m_axis_tready``
       low, so its steps stop. The queue holds the last 20 samples of burst A and the first
       40 of burst B. Enable is cleared, the last 30 samples of B arrive, enable is set and
       burst C follows. Read literally, the text kept B's first 40 samples and dropped its
       later beats as beats of a disabled context, so B's start and C would have been decoded
       as one burst with no flag.
     - high
     - None in the design, because a disable already drops the open burst whole, its queued
       part at once and the rest up to TLAST on arrival. The specification now defines the current
       and the open burst, gives the rules of disable, reset and enable in a table, and uses
       this case as its example.
     - ``fm_control_tb``, ``fm_control_small_tb`` (disable with an open burst)
     - passes
   * - Q2
     - With 62 samples of an open burst queued and the input register empty, the text said
       room was high (two more beats fit in 64), while the block holds it low. It counts
       places of two samples, the input register as one place and a margin of two places.
     - low
     - The specification gives room as P + K + 2 ≤ 32 in places, leaves a first sample that
       waits for its partner out, forms room from registers and counts a beat from the cycle
       after its handshake. A sender that reads room in the same cycle stops at 31 places and
       one that registers room at 32 at most, and neither sees ``s_axis_tready`` low.
     - ``fm_control_tb``, ``fm_control_small_tb`` (a sender that registers room must never
       see ready low, tail length 16 with room reaches 31 of 32 places)
     - passes
   * - Q3
     - Samples flushed by a reset, the unused samples of a short burst and the last sample
       of an odd count could each be read as counted or not in DROP_COUNT, DROPPED, ERR bit 6
       and GLB_ERR bit 1.
     - medium
     - A table in Ingress flow control gives the counters of every kind of sample. DROPPED
       and ERR bit 6 count every dropped sample, DROP_COUNT and GLB_ERR bit 1 only beats that
       arrive for a context that does not accept samples, and the samples that a short or
       odd burst leaves unused count nowhere. The delay and order of the counts are given.
     - ``fm_control_tb``, ``fm_control_small_tb`` (each drop phase counts the two kinds of
       drop event apart)
     - passes
   * - Q4
     - A reset while no burst runs and the next burst is fully queued with its INIT waiting:
       the text did not say where the drop stops. Working it through the design showed a
       fault. A reset with no current burst, or with one whose last symbol step had issued,
       dropped the burst still arriving at the input. For example, burst A has issued its
       last step and waits for its FINAL while 5 samples of burst B have arrived, and the
       reset aborted A and dropped all 40 samples of B.
     - medium
     - A burst is current from its start until its FINAL step or short end, and a queued
       burst whose INIT waits is current. A reset aborts the current burst and drops only
       what is left of it, and ``fm_ingress`` no longer drops the open burst at a reset.
     - ``fm_control_tb``, ``fm_control_small_tb`` (reset after the last symbol step, reset
       before a burst starts, reset while a timing INIT waits)
     - fixed, passes
   * - Q5
     - A step could issue once the burst's last sample "has arrived" by one sentence and once
       its TLAST "is queued" by another, a cycle or more apart.
     - low
     - One term, queued, from the second cycle after the handshake of the beat that completes
       the place, as the design implements it.
     - ``fm_control_tb``, ``fm_control_small_tb`` (look-ahead checks of every step)
     - passes
   * - Q6
     - It was not stated whether the INIT of filter modes 1 and 2 waits for pair 0. It need
       not, because a burst starts only once its first place is queued. The design however
       read the head of the queue for a filter-mode INIT after an abort, which by then holds
       the next burst's first pair or a slot written in the same cycle (X from the RAM
       wrapper), and the INIT of a one-sample burst read its unused sample. The start output
       z_0 and its saturation count then came from the wrong samples.
     - low
     - INIT takes the samples at or beyond 2N as 0 in every mode and reads nothing after an
       abort, as the timing INIT already did.
     - ``fm_control_tb``, ``fm_control_small_tb`` (filter INIT after an abort)
     - fixed, passes
   * - Q7
     - "Beats for a disabled context are accepted, dropped and counted" and "arriving samples
       up to TLAST are dropped and counted" gave the later beats of a burst cut by a disable
       two different sets of counters.
     - low
     - A beat that arrives while its context does not accept samples always counts in
       DROP_COUNT and GLB_ERR bit 1 as well, and the rest of the burst after the next enable
       only in DROPPED and ERR bit 6.
     - ``fm_control_tb``, ``fm_control_small_tb`` (disable with an open burst: 30 beats on
       arrival, 60 from the queue)
     - passes in the unit tests. The reference model still counts those beats in DROPPED
       only
   * - Q8
     - The Memories table of the architecture document placed the queue banks by pair parity,
       against the bank rule of bit 0 of the slot pointer (T12).
     - low
     - The table names bit 0 of the slot pointer.
     - documentation
     - fixed
   * - Q9
     - The architecture document read a queue bank only for a pair below the burst's symbol
       count, which the filter-mode INIT of Q6 did not follow.
     - low
     - The change of Q6 makes the statement hold, and the text names the INIT after an abort.
     - the RAM wrapper's ``a_no_collision`` in every test, ``fm_control_tb``
     - fixed

RLS latency review
------------------

The RLS update lane gained two stages for timing, so its write moved from 24 to 26 cycles
after the select cycle and an RLS context waits 23 cycles more between steps instead of 21.
The change was reviewed from the requirements and the design documents alone. The review
worked an RLS context at its fastest rate alone and among LMS, filter-mode and other RLS
contexts, the last step and the FINAL read of the terminal P, the next INIT from the saved
state, saturation at a normal, aborted and short burst end, a disable, reset or
reconfiguration with writes in flight and the reuse of the freed rows, and a switch between
RLS and LMS. It found no fault in these beyond the three rows below, and no target of the
requirements involves RLS.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - D1
     - 64-state QPSK with RLS alone (G = 4, 16 issue cycles, 2^out = 1). With the write
       at 24 cycles after the select cycle the gap of 21 already left the next step two
       cycles after the write, and with the write at 26 a gap of 21 would suffice. The text
       did not say which cycles are margin. At 23 a step takes 58 cycles instead of 56.
     - low
     - The gap stays at 23, which keeps the two cycles of margin between the last RLS write
       and the next step's read, and the specification gives the figure once (section
       Scheduling).
     - ``top_rls_step_spacing`` (58 cycles per step within 1 cycle, measured at the input
       and at the output)
     - passes
   * - D2
     - An RLS burst with pre_len 12 and tail_len 3 ends short after its TRAIN steps, and its
       last TRAIN step saturates. The short burst's status record waits only for a free
       cycle, not for the step timer, so the saturation events of that step could reach
       the per-burst flag after the record took it. The flag of a short burst was not
       specified.
     - low
     - A short burst's status carries the saturation flag as 0, and its events still count
       in SATURATION and set ERR bit 5. The next burst clears the flag at its INIT, which
       issues after the step timer.
     - ``top_short_saturation`` (RLS and LMS, last one or two TRAIN steps saturating, a
       normal burst right after)
     - fixed, passes
   * - D3
     - 1/w is formed once per select cycle from that cycle's forgetting factor. Two RLS
       contexts with 0xE000 and 0xFFC0 in neighbouring select cycles would scale each
       other's P if 1/w did not move with the extra stage.
     - check
     - 1/w leaves its reciprocal 22 cycles after the select cycle and each lane takes it
       into its own registers, one per scaling product (*Fennimore-MLSE architecture*,
       section RLS estimator).
     - ``top_rls_forget_mix`` (four RLS contexts with four forgetting factors, steps
       interleaved), ``fm_est_tb``
     - passes

Two-antenna combining review
----------------------------

Two-antenna combining was planned after the timing epoch and reviewed from the
requirements and the changed plan alone. The review looked for faults in ordinary
operation, at the limits, at mode changes and against the budgets, and found the three
below.
Every test named in the table is a line of ``dv/tests.list`` and passes in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - A1
     - A 64-state QPSK RLS context (L + 1 = 4, forgetting factor 0.98, from_saved) runs
       burst A with one antenna and is then committed to two. At the INIT of burst B the
       antenna counts differ, so the taps restart from ``INIT_TAPS``, but the converged P
       of burst A is restored. The gain is then near (1 - w)·R⁻¹·a, and the taps take
       about 50 symbols instead of about 8 to reach the channel, so the first data symbols
       are decided on a center-tap channel.
     - high
     - RLS restores P only together with the taps. When the taps come from the initial
       registers, P starts from δ·I (interface specification, sections RLS estimator and
       INIT values).
     - ``top_ant2_reconfigure_large`` (one to two antennas in one context while the others
       run, from_saved across the change, this RLS sequence, and an LMS one-antenna burst
       followed by an RLS two-antenna burst)
     - passes
   * - A2
     - The saved antenna count, and with it the choice between saved and initial taps,
       could sit in the saved-state memory, which reset does not clear. A from_saved INIT
       before any FINAL would then start from random taps or a random epoch, depending on
       what the memory held at power-up.
     - medium
     - The saved antenna count is a flop per context beside the other saved-state flags,
       cleared by ``rst_n`` and set at every FINAL that writes the saved state
       (``SAVED_ANTENNAS``). The plan also cleared it at a context reset, which B1 below
       took back.
     - ``top_ant2_saved_before_final_large``, ``top_ant2_saved_before_final_small``
       (two-antenna from_saved INIT before any FINAL from random initial state, and after
       a context reset), ``top_ant2_block_reset_large``, ``top_ant2_block_reset_small``
       (the same INIT after ``rst_n`` in mid-burst)
     - passes
   * - A3
     - A 16-state QPSK context with two antennas in filter mode 1 (N_f = 8 per antenna)
       must keep two precomputed next outputs per destination, but the filter slot entry
       and its delay line had room for one. The timing slot must likewise hold a second
       sample and derivative.
     - low
     - Every filter slot entry and its delay line hold a second next output, the shared
       filter record a second output and ε*, and every timing slot and its delay line both
       antennas' sample and derivative (*Fennimore-MLSE architecture*, section Two-antenna
       combining, Memories that grow).
     - ``top_ant2_ff_survivor_large``, ``top_ant2_ff_shared_large``,
       ``top_ant2_ff_survivor_small``, ``top_ant2_ff_shared_small``,
       ``top_ant2_timing_large``, ``top_ant2_timing_small``, the ownership checks of the
       filter and timing memories at the new widths (``ffe_owner``,
       ``ffe_owner_two_columns``, ``timing_owner``) and the copy-on-select check of the
       timing survivor buffer with its 224-bit source record
       (``survivor_buf_timing_small_full``). The filter's survivor buffer is checked at its own
       stage with RAM buffers but a 2-bit state (``survivor_buf_ffe_stage_small``), not at
       its 496-bit width.
     - passes

Two-antenna design review
-------------------------

Once the feature was built, one more reviewer read the requirements and the changed design
alone (the two-antenna parts of the interface specification and the architecture) and
worked cases through it. It found three faults and three ambiguities. The budgets it
recomputed (widths of the grown memories, the 33-bit sum of squared distances, the status
beat counts and the step rates) held.

.. list-table::
   :header-rows: 1
   :widths: 4 34 6 30 16 10

   * - #
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - B1
     - A two-antenna burst (L = 3) saves taps 0 to 7 with ``SAVED_ANTENNAS`` set. A context
       reset clears the count but keeps the saved state, so a later one-antenna burst with
       L = 7 and from_saved takes antenna 1's taps as its own taps 4 to 7, and in filter
       mode with N_f = 16 antenna 1's filter as its taps 8 to 15. This is the mix-up the
       count exists to prevent.
     - medium
     - The reset leaves the count as it is, so the count always describes the saved tap
       list. This takes back the plan's rule that a context reset clears it. A third value
       (no count) was not taken, because it would make a one-antenna context start from
       ``INIT_TAPS`` after a reset where it took the saved taps before the feature. The
       expected values of ``top_ant2_saved_before_final_*`` changed with the rule.
     - ``top_ant2_saved_before_final_large``, ``top_ant2_saved_before_final_small``,
       ``top_ant2_saved_reset_mid_burst_large``, ``top_ant2_saved_reset_mid_burst_small``,
       ``fm_regs_ant2_tb``
     - fixed
   * - B2
     - The architecture did not say where a two-antenna RLS context reads antenna 1's taps.
       Read from the tap memory, antenna 1's ISI would use taps the RLS update never
       changes.
     - medium
     - The RTL reads them from the RLS entry, as for antenna 0, and the architecture now
       says so.
     - ``top_ant2_rls_large`` (bit-exact status taps and decisions)
     - passes
   * - B3
     - The interface allowed a two-antenna context's last write to land one cycle after the
       figures of Scheduling, but the scheduler adds no cycle for it, so the next step could
       read a row in the cycle it is written.
     - medium
     - No stage changed for two antennas, so the interface now says the writes land in the
       same cycles as for one antenna.
     - ``top_ant2_throughput_large_1ctx`` and every bit-exact two-antenna case
     - passes
   * - B4
     - Ambiguity: whether a reset of a disabled context clears ``SAVED_ANTENNAS``, where
       section Drops said such a reset changes nothing.
     - low
     - Every write of CTRL bit 1 cleared it, and section Drops said so. Since the fix of
       B1 no write of bit 1 changes it, enabled or not.
     - ``fm_regs_ant2_tb``
     - passes
   * - B5
     - Ambiguity: filter taps above N_f of a saved two-antenna list after a reset, read by a
       one-antenna burst. It follows B1.
     - low
     - Gone with the fix of B1, because a one-antenna burst never takes a two-antenna list.
     - ``top_ant2_saved_filter_large``, ``top_ant2_saved_filter_small``
     - fixed
   * - B6
     - Ambiguity: the architecture's release gate section still described the gate as
       closed.
     - low
     - The section now describes ``TwoAntennaRelease`` as open.
     - ``fm_regs_tb`` (closed) and ``fm_regs_ant2_tb`` (open)
     - passes
