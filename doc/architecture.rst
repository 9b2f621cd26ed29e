Fennimore-MLSE architecture
===========================

The engine runs one per-survivor Viterbi recursion for many contexts through a single
pipeline. Every unit that holds per-survivor state owns a ping-pong memory, reads its
source states when a step issues, and at the select stage copies each new state's
winning predecessor, updates it and writes it to the other bank. The pipeline has a
fixed latency and never stalls. All flow control happens before issue.

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``fm_regs``
     - AXI4-Lite slave, pending, frozen and active configuration, build check, tables,
       status, statistics, interrupt
   * - ``fm_ingress``
     - AXI4-Stream input, skid register, per-context sample-pair queues, drops, room
   * - ``fm_sched``
     - round-robin step issue over ready contexts, issue cycle sequencing, source
       addresses
   * - ``fm_burst``
     - per-context burst state, step types, traceback jobs, status records, saved state
   * - ``fm_phase``
     - per-survivor rotation and second-order phase loop
   * - ``fm_est``
     - per-survivor channel taps, residual ISI, LMS update
   * - ``fm_est_rls``
     - RLS memory of taps and P, copy-on-select and RLS update, saved P
   * - ``fm_branch``
     - candidate errors, branch metrics, subset minimum
   * - ``fm_acs``
     - path metrics and valid flags, folded add-compare-select, select bus, best state
   * - ``fm_smu``
     - survivor tails, decision ring, block traceback
   * - ``fm_survivor_buf``
     - source delay line and butterfly buffer used by every copy-on-select unit
   * - ``fm_egress``
     - output FIFO, data and status beats
   * - ``fm_mlse``
     - top level with the build configuration as a parameter
   * - ``fm_mlse_large``, ``fm_mlse_small``
     - the two shipped builds

Step geometry
-------------

A step of a context has S·U·P candidates. An issue cycle carries up to LANES of them,
taken source by source, so it holds G = 2^g survivors, or one survivor spans R = 2^r
cycles when U·P is above LANES. ``fm_geometry`` in ``fm_pkg`` derives g, r and the
rest from the configuration record and the build. A step takes 2^(n - g + r) issue
cycles.

Sources of butterfly t are y·2^(n-k) + t and its destinations are t·U + x. When G is at
least U, one cycle holds 2^(g - k) whole butterflies, paired by ``fm_source``. When G is
below U, a butterfly spans U/G cycles (times R) and its destinations leave the ACS G at
a time over U/G select cycles. ``fm_column`` places every state in one of G column
memories so that the sources of a cycle and the destinations written in one select
cycle always fall in distinct columns. ``fm_row`` gives the state's row inside the
context's slot range. The test ``fm_pkg_tb`` checks both functions exhaustively for
every legal configuration of both builds.

.. list-table:: Examples (large build)
   :header-rows: 1

   * - configuration
     - G
     - cycles per step
   * - 64-state QPSK DFSE
     - 8 (two butterflies)
     - 8
   * - 16-state QPSK DFSE
     - 4
     - 4
   * - 4-state TCM 8-PSK (U = 2, P = 2)
     - 4
     - 1
   * - 256-state 16-QAM DFSE
     - 2
     - 128

Pipeline contract
-----------------

Stage numbers are counted from the issue cycle and live in ``fm_pkg``.

.. list-table::
   :header-rows: 1

   * - stage
     - what happens
   * - 0 (``StIssue``)
     - ``fm_sched`` drives the registered issue bus ``fm_issue_t``. Every unit presents
       its read address {bank, row} for each valid column.
   * - 1 (``StRead``)
     - read data of every column memory
   * - 2
     - ``fm_smu`` drives the source tails (``fm_tail_t`` per column) to ``fm_est``
   * - 6 (``StFwd``)
     - forward bus ``fm_fwd_t`` per column: y' from ``fm_phase``, ISI and f_0 from
       ``fm_est``. A FINAL cycle instead drives the terminal survivor's values
       (``fm_final_t``)
   * - 11 (``StBm``)
     - ``fm_branch`` drives ``fm_bm_t`` results, result index col·2^xc + (x - x_base)
   * - 14 (``StSel``)
     - ``fm_acs`` drives the select bus ``fm_sel_t`` for a butterfly group whose last
       cycle issued 14 cycles earlier, one select cycle per G destinations
   * - select + 5 (``StWrite``)
     - every unit has written each destination of that select cycle to bank
       ``sel.bank``

The select bus carries ``win_pos``, the winner's place in the butterfly group: the
source's column when G is at least U, and the predecessor digit y otherwise.
``fm_survivor_buf`` keeps the source states of a group from the read stage until the
last select cycle of the group and returns the winner's state for each select lane.

``fm_acs`` sends the end-of-step record ``fm_done_t`` two cycles after the select cycle
that carries ``step_last``, because the best-state reduction over eight lanes and the
running merge take two stages at 320 MHz.

Steps of different contexts share the select bus, so a step whose groups leave over
several select cycles must not be overtaken by the next step's first group. The
scheduler therefore issues the next step's first cycle at least
1 + max(0, 2^out_prev - 2^grp_next) cycles after the previous step's last issue cycle,
where out_prev is the previous step's ``out_log`` and grp_next the next step's
``grp_log``. Steps of the same
geometry follow each other without a gap. ``fm_acs`` asserts that no two groups meet on
the select bus.

A context's next step may issue StWrite + 2^out cycles after the last issue cycle of
its previous step (``out`` is ``geom.out_log``), so the read of the new bank always
follows the last write. For 64-state QPSK that gives 8 + 20 = 28 cycles per step alone,
or 11.4 Msym/s at 320 MHz.

INIT steps use the same issue pattern as an ordinary step, and every unit writes its
initial value for each destination on the select bus. A FINAL step is one issue cycle
with the best state as its only source.

RLS estimator
-------------

An RLS context keeps its taps and its P matrix together in the RLS memory of
``fm_est_rls``, one entry of 640 bits per survivor (ten P entries of up to two 32-bit
components, stored as 16 words, and four taps). The ordinary tap memory is not read or
written for such a context. At issue both memories are read, and ``fm_est`` takes the
source taps for the ISI sum and f_0 from the RLS memory when the record selects RLS. The
source entries then travel through a ``fm_survivor_buf`` of their own, so P and taps of
one survivor always move together, and each destination on the select bus takes its
winner's entry, updates it and writes it to the other bank. No other survivor's P can
reach a destination.

The RLS datapath has four lanes, so ``fm_geometry`` limits an RLS context to
G = 4 survivors per issue cycle (``RlsGLog`` in ``fm_pkg``). The RLS memory is four
column memories of 2 banks × 256 rows, and ``fm_column`` places states in them as it does
for the slot memories. A survivor's RLS row is rls_base + (state >> g), which the unit
forms as rls_base + row - slot_base from the select bus. 64-state QPSK RLS therefore takes
16 issue cycles per step instead of 8.

The update runs in 24 stages after the select stage, against 5 for LMS, because the gain
needs the reciprocal of w + aᴴPa. Each stage holds one multiply or two adds.

.. list-table::
   :header-rows: 1

   * - stages after select
     - work
   * - 1 .. 2
     - winner entry from the butterfly buffer, regressor, P·a by shift-and-add (b-by-m)
   * - 3 .. 5
     - aᴴPa, rounding of P·a, d = w + max(aᴴPa, 0)
   * - 6 .. 15
     - leading one and normalization, table seed, two Newton steps of two multiplies each
   * - 16 .. 17
     - gain k, product and variable rounding shift
   * - 18 .. 22
     - rank-one products k·ûᴴ and tap products e·kᴴ (b-by-b), subtraction, scaling by 1/w,
       rounding and clamps
   * - 23
     - write to the other bank

1/w is formed once per select cycle by a fifth reciprocal pipeline from the record's
forgetting factor. The scheduler keeps a per-context flag for RLS taken from the active
record at take time and adds ``StWriteRls - StWrite`` = 19 cycles to the context's step
timer, so the next step of an RLS context reads only after its last write. Other contexts
issue in between as usual. Because the RLS memory is written only by this pipeline, its
late writes never meet the tap memory's writes.

The pools are kept apart by the build check. A commit or enable of an RLS context checks
its RLS range against the end of the 256-row pool and against the RLS ranges of every
other context that is enabled, frozen or still owns rows, exactly as for the slot pool.
A context keeps its RLS rows until its last RLS write, because the step timer covers it.

The saved P lives in ``fm_est_rls`` in a 64-entry memory, one per context, with a
per-context flag in flops that tells whether the last saved state came from an RLS burst.
The terminal survivor's P read by a FINAL step is delayed to the cycle in which
``fm_burst`` writes the saved state and written with it. At INIT the select cycles read
it back when ``from_saved`` is set and the flag is set.

Traceback and output
--------------------

``fm_burst`` turns end-of-step records (``fm_done_t``) into traceback jobs
(``fm_tb_req_t``) following the block rule of the interface specification.
``fm_smu`` walks the decision ring one step per cycle, reverses each block and sends
symbols and an end-of-burst marker (``fm_sym_t``) to ``fm_egress``, which adds the
status beats from the record that ``fm_burst`` wrote at FINAL. Output backpressure
stalls only the traceback. The ring then fills and the scheduler stops issuing for the
contexts whose rows run out.

Memories
--------

Memories hold data only. Every per-context control field sits in flops reset by
``rst_n``. Every memory is a ``fm_ram_1r1w`` or ``fm_ram_1p`` wrapper.

.. list-table::
   :header-rows: 1

   * - memory
     - owner
     - organisation (large build)
   * - metric and valid
     - ``fm_acs``
     - 8 columns × 2 banks × 512 rows
   * - tail
     - ``fm_smu``
     - 8 columns × 2 banks × 512 rows × 28 bits
   * - taps
     - ``fm_est``
     - 8 columns × 2 banks × 512 rows × 8 complex taps
   * - RLS taps and P
     - ``fm_est_rls``
     - 4 columns × 2 banks × 256 rows × 640 bits
   * - saved P
     - ``fm_est_rls``
     - 64 contexts × 512 bits
   * - phase and frequency
     - ``fm_phase``
     - 8 columns × 2 banks × 512 rows × 48 bits
   * - decision ring
     - ``fm_smu``
     - 8 columns × 512 rows × 128 steps
   * - sample-pair queues
     - ``fm_ingress``
     - 64 contexts × 32 pairs
   * - pending configuration and tables
     - ``fm_regs``
     - per context
