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
   * - ``fm_burst_job``, ``fm_burst_status``
     - traceback job register, and status records with the FINAL read-out, inside
       ``fm_burst``
   * - ``fm_regs_core``, ``fm_regs_err``
     - register access sequencer and read multiplexer, and ERR, GLB_ERR and interrupt,
       inside ``fm_regs``
   * - ``fm_ffe``
     - T/2 front filter, per survivor (mode 1) or shared per context (mode 2)
   * - ``fm_phase``
     - per-survivor rotation and second-order phase loop, ε for the front filter
   * - ``fm_timing``
     - per-survivor timing epoch and drift, interpolated sample and derivative for the
       rotator, timing loop
   * - ``fm_est``
     - per-survivor channel taps, residual ISI, LMS update
   * - ``fm_est_rls``
     - RLS memory of taps and P, copy-on-select and RLS update, saved P
   * - ``fm_branch``
     - candidate errors, branch metrics, subset minimum, best parallel symbol with one
       parallel-index bit flipped
   * - ``fm_acs``
     - path metrics and valid flags, folded add-compare-select, select bus, best state,
       SOVA rivals of every destination
   * - ``fm_acs_compare``
     - add stage, two-level compare tree and group accumulator of winners and SOVA rivals,
       inside ``fm_acs``
   * - ``fm_acs_select``
     - select bus, drain of groups wider than G over several select cycles, SOVA competitor
       bus, inside ``fm_acs``
   * - ``fm_sova_select``
     - per-bit SOVA competitor and its scaled difference, inside ``fm_acs_select``
   * - ``fm_sova``
     - per-survivor soft-output windows, competitor windows, window write, terminal
       window at FINAL
   * - ``fm_sova_update``
     - register-exchange update of one select lane's window, inside ``fm_sova``
   * - ``fm_sova_buf``
     - source delay line and butterfly buffers of the SOVA windows, inside ``fm_sova``
   * - ``fm_smu``
     - survivor tails, decision ring with reliabilities, terminal reliabilities, block
       traceback
   * - ``fm_survivor_buf``
     - source delay line and butterfly buffer used by every copy-on-select unit except
       ``fm_sova``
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

Code tables
-----------

A coded context keeps its SUBSET table of C·U labels in ``fm_regs``, one RAM row per
context holding every entry: 256 entries (1,024 bits) in the large build and 64 entries
(256 bits) in the small build. The pending RAM and the active RAM have the same shape, so a
take copies the whole table in one cycle, together with the known symbols and the initial
values. A software write to SUBSET reads the pending row, merges its word and writes the
row back. Valid flags per group of four words make words that were never written read as
zero, because reset does not clear the RAM.

``fm_sched`` reads the active row once per step, in the same cycle as the known symbol,
and loads it with the step into a table register beside the cycle sequencer. The RAM's
output register holds the table of the next step while the sequencer works through the
current one, so the two form a double buffer and the table never costs an issue cycle.

An issue cycle does not carry the whole table. The entries of a source s are
c·U .. c·U + U - 1 with c = s mod C, and since U divides 16 they all lie in one code row
of 16 entries, the row (c·U) >> 4. In the sequencer stage each source position selects
its code row from the table register (16 rows in the large build, 4 in the small). The
row is registered with the source state and placed in the source's column, and the issue
bus carries it as ``code_row``, 16 labels for each of the 8 columns (512 bits, in place of
the 32-entry ``code_table``). ``fm_branch`` then takes entry (c·U + x) mod 16 of its
column's row for each lane, in the stage after issue, and delays the per-lane subset
labels to StFwd instead of the table.

For example, a 64-state 8-PSK code with U = 4 runs two butterflies per cycle. Cycle 0
holds sources 0, 16, 32, 48, 5, 21, 37 and 53, whose code states are the states
themselves. Source 37 needs entries 148 .. 151, which sit in code row 9 at offsets 4 .. 7.

The step geometry, the step lengths, the pick-to-issue latency and the recursion loop stay
those of an uncoded context, so every configuration keeps its throughput. The cost is the wider table RAMs (64 × 1,024 bits twice in the large build),
the 1,024-bit table register with eight 16-way row selects in the scheduler, and a wider
issue register.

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
   * - select + 2 (``StSova``)
     - ``fm_acs`` drives the competitor bus ``fm_sova_sel_t`` of that select cycle, and
       ``fm_sova`` reads the winners' and the competitors' windows from its buffers
   * - select + 4 (``StRel``)
     - ``fm_sova`` writes the new windows and drives the leaving reliabilities
       (``fm_rel_t``), and ``fm_smu`` loads the ring entries of that select cycle into
       the group registers
   * - select + 5 (``StWrite``)
     - every unit has written each destination of that select cycle to bank
       ``sel.bank``, the ring included

The select bus carries ``win_pos``, the winner's place in the butterfly group: the
source's column when G is at least U, and the predecessor digit y otherwise.
``fm_survivor_buf`` keeps the source states of a group from the read stage until the last
select cycle of the group and returns the winner's state for each select lane.
A group fills one butterfly buffer while the select cycles of the group before it read the
other. With one column (``fm_ffe`` in both builds, ``fm_est`` in the small build) the two
buffers are one 1R1W RAM of 32 words, written at StSel - 1 and read at StSel, and the winner's
state comes out at StSel + 1 as it does from the flop buffers of the other instances.
``fm_sova`` has a buffer of its own, ``fm_sova_buf``, with later reads and extra reads per
lane (see Soft output).

The select bus repeats only the record fields that a unit reads after selection, because
``fm_acs`` carries them from issue to select in its header ring. These are m_log, z, nu, l,
est, mu, g1, g2, ff_mode, ff_len, ff_mu, from_saved, sova_win, slot_base, ff_base,
llr_shift and two_antennas, plus forget and rls_base in a build with RLS, and of the INIT values the channel
taps of the build, the phase and the frequency. Every other field of ``sel.cfg`` and
``sel.init`` is zero. A unit that needs another field after selection must add it to the
header ring.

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
follows the last write. For 64-state QPSK the next step's first issue cycle then comes
7 + 20 = 27 cycles after the previous step's first, or 11.85 Msym/s at 320 MHz alone.

INIT steps use the same issue pattern as an ordinary step, and every unit writes its
initial value for each destination on the select bus. A FINAL step is one issue cycle
with the best state as its only source.

RLS estimator
-------------

An RLS context keeps its taps f_0 .. f_3 and its P matrix together in the RLS memory of
``fm_est_rls``, one entry of 768 bits per survivor (ten P entries of up to two 32-bit
components, stored as 16 words, four taps, and antenna 1's four taps at the top). At issue
both memories are read, and ``fm_est`` takes taps 0 to 3 for the ISI sum, f_0 and the FINAL
read-out from the RLS memory when the record selects RLS, and in a two-antenna context
antenna 1's taps (slot taps 4 to 7) as well. The LMS path still copies every winner's taps
in the ordinary tap memory with a zero gradient, which keeps taps 4 to 7 of a one-antenna
context as the specification requires. The RLS source entries travel through a
``fm_survivor_buf`` of their own (a delay line of 32 entries of 768 bits per lane), so
P and taps of one survivor always move together, and each destination on the select bus
takes its winner's entry, updates it and writes it to the other bank. No other
survivor's P can reach a destination.

The RLS datapath has four lanes, so ``fm_geometry`` limits an RLS context to
G = 4 survivors per issue cycle (``RlsGLog`` in ``fm_pkg``). The RLS memory is four
column memories of 2 banks × 256 rows, and ``fm_column`` places states in them as it does
for the slot memories. A survivor's RLS row is rls_base + (state >> g), which the unit
forms as rls_base + row - slot_base from the select bus. 64-state QPSK RLS therefore takes
16 issue cycles per step instead of 8.

The update writes 26 cycles after the select cycle, against 3 for LMS, because the gain
needs the reciprocal of w + aᴴPa. Each stage holds one multiply or two adds. The wide
products û·y, k·ûᴴ and m·v are each formed as two products with one half of y, û or v, and
the next stage adds the two with its rounding constant. The sums are exact, so the written
entry is the same as with whole products. The table counts cycles after the select cycle.

.. list-table::
   :header-rows: 1

   * - stages after select
     - work
   * - 1 .. 3
     - winner entry from the butterfly buffer, regressor, P·a by shift-and-add (b-by-m)
   * - 4
     - rounding of P·a to û, terms of aᴴPa
   * - 5 .. 6
     - aᴴPa, first in pairs of terms, then whole
   * - 7
     - d = w + max(aᴴPa, 0)
   * - 8 .. 17
     - leading one and normalization, table seed, two Newton steps of two multiplies each
   * - 18 .. 19
     - gain k, products with the halves of y, then their sum and the variable rounding shift
   * - 20 .. 21
     - rank-one products k·ûᴴ with the halves of û and tap products e·kᴴ (b-by-b) of each
       antenna, then the rounded sums
   * - 22
     - subtraction from P, new taps of both antennas and their saturation
   * - 23 .. 24
     - scaling by 1/w, products with the halves of v, then their sum
   * - 25
     - rounding and clamps, choice of updated or copied entries
   * - 26
     - write to the other bank

1/w is formed once per select cycle by a fifth reciprocal pipeline from the record's
forgetting factor, and it leaves that pipeline 22 cycles after the select cycle. Each lane
takes it into 16 registers, one per scaling product, so that a bit of 1/w drives one
multiplier rather than the 16 of the lane. These registers carry the ``keep`` attribute,
because synthesis would otherwise merge registers that load the same value.

The scheduler keeps a per-context flag for RLS taken from the active record at take time
and adds ``StWriteRls - StWrite`` = 23 cycles to the context's step timer, so the next step
of an RLS context reads only after its last write. The select cycle is StSel, so the last
write of a step with one select cycle per group lands 40 cycles after the step's last issue
cycle and the next step issues 43 cycles after it, which leaves two cycles of margin. Other
contexts issue in between as usual. Because the RLS memory is written only by this pipeline, its late writes never meet
the tap memory's writes.

Everything that waits for the last RLS write of a step waits for this timer. A FINAL step
issues after it, so it reads the written entry of the best survivor for the saved P, and
the last saturation event of the burst (one cycle after the write) reaches ``fm_burst``
before the FINAL step's status record takes the saturated flag. The bank of each write is
taken at its select cycle and travels with it.

The pools are kept apart by the build check. A commit or enable of an RLS context checks
its RLS range against the end of the 256-row pool and against the RLS ranges of every
other context that is enabled, frozen or still owns rows, exactly as for the slot pool.
A context keeps its RLS rows until its last RLS write, because the step timer covers it.

The saved P lives in ``fm_est_rls`` in a 64-entry memory, one per context, with a
per-context flag in flops that tells whether the last saved state came from an RLS burst.
The terminal survivor's P read by a FINAL step is delayed to the cycle in which
``fm_burst`` writes the saved state and written with it. At INIT the select cycles read
it back when ``from_saved`` is set and the flag is set.

Front filter
------------

``fm_ffe`` sits ahead of the rotator and stays out of the recursion loop. In mode 1 every
survivor slot of the filter pool holds the survivor's taps and its next output z (one per
antenna), so the rotator of step j takes z straight from the slot read at issue, just as it takes the
sample in bypass. While step j runs, ``fm_ffe`` forms each source's look-ahead sum P on
the pair of symbol j + 1 and keeps it with the source in its own ``fm_survivor_buf``.
After selection a destination needs only its winner's P, one product α·ε·c_j with the
step's lag product, and the LMS update of the winner's taps. This is the copy-on-select
of the channel estimator, with the filter state in place of the channel taps.

.. list-table::
   :header-rows: 1

   * - stage
     - what ``fm_ffe`` does (mode 1)
   * - 0
     - reads the source's slot {bank, ``FF.base``, state} and the context's sample history
   * - 1 .. 3
     - sends the stored z to ``fm_phase`` as the sample of the column, forms x_(j+1) from
       the history and the look-ahead pair on the issue bus
   * - 2 .. 6
     - P of the source and c_j of the step (products, then two adds per stage)
   * - 6
     - P, c_j and the source taps enter the survivor buffer
   * - StSel + 1 .. 2
     - the winner's taps, P and c_j leave the buffer, and α multiplies conj(x_j[i]) and c_j
   * - StSel + 3
     - ε of the select lane arrives from ``fm_phase`` and multiplies those products
   * - StSel + 4 .. 5
     - rounded sums, then saturation
   * - StSel + 6
     - writes taps and z of the destination to the other bank

The filter write lands one cycle after StWrite, so the scheduler lets a mode-1 context
issue its next step StWrite + 1 + 2^out cycles after its last issue cycle. The history
of a step is written from its first issue cycle, because a long step's first select
cycles come before its last issue cycle. Later issue cycles of the step reuse the value
read at the first.

Geometry and rate
~~~~~~~~~~~~~~~~~

A mode-1 context carries one survivor per issue cycle (``fm_geometry`` gives g = 0 for
it in both builds), so one filter datapath of N_f complex taps serves every issue cycle.
A step of a 16-state QPSK context then takes 16 issue cycles, and its slot-pool range is
slot_base .. slot_base + S - 1. Alone, such a context starts a step every 15 + 19 + 4 + 1
cycles (the last issue cycle, StWrite, 2^out = 4 and the later filter write), 8.2 Msym/s at
320 MHz. ``make test`` measured 7.69 Msym/s for one 16-state
QPSK context with a 16-tap filter in the large build (``top_ff_throughput_large_1ctx``,
which counts the preamble and the pipeline fill).

Filter pool
~~~~~~~~~~~

The filter slot memory is one ``fm_ram_1r1w`` of two banks, each of 256 slots in the
large build and 128 in the small build. Banks alternate with the step exactly as the
slot pool does. A slot holds the build's filter taps (16 or 8 complex, 16 bits per
component) and the next output z of each antenna (24 bits each), 560 bits in the large
build and 304 in the small build. The pool is cut into blocks of 16 slots, since a mode-1
context never has more than 16 survivors. ``FF.base`` names the context's block, and the
slot of state s is 16·base + s. The build check refuses a block beyond the pool, and a
block that another mode-1 context owns while it is enabled, frozen or still has work in
flight, at commit and again at enable (reason 14), which gives 16 filter contexts in the
large build and 8 in the small build.

Sample history and look-ahead
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In filter modes the queue read of a symbol step moves to the pair after the popped one,
and INIT reads the first pair of the burst without popping it. A burst of one sample, or
a burst aborted before its INIT, reads no pair and gets zeros. The pair travels on the
issue bus (``ahead``) beside the bypass sample. ``fm_burst`` issues a symbol step in a
filter mode only when the next pair is queued or the burst's TLAST is, and for the last
symbol it reads the popped pair instead and the scheduler zeroes ``ahead``. ``fm_ffe``
keeps the N_f + 2 newest samples of each antenna in a history row per context, read and
rewritten once per step, and in a second copy that the select side reads for x_j. The two
oldest samples serve mode 2, which updates with x_(j-1). A row holds F + 4 samples (480
bits in the large build, 288 in the small build). A two-antenna context keeps antenna 0 in
samples 0 .. F/2 + 1 and antenna 1 from sample F/2 + 2, and a one-antenna context uses up
to F + 2 samples for antenna 0.

Shared filter
~~~~~~~~~~~~~

In mode 2 ``fm_ffe`` keeps one record per context with the taps and the output z_j of the
next step for each antenna (560 bits in the large build, 304 in the small build), and
beside it ε* of the last finished step for each antenna (64 bits). The record is read at every issue cycle of step j and
z_j goes to every column. The update starts at the step's last issue cycle and rewrites
the record with b^(j+1) and z_(j+1) eleven cycles later, long before the context's next
step. ε* comes from a running best-state reduction over the select lanes that follows
the ACS rule, and the end-of-step record of the ACS closes it. The best state of step
j - 1 is known before step j issues, so the update needs no extra cycle.

Error in the filter frame
~~~~~~~~~~~~~~~~~~~~~~~~~

``fm_phase`` keeps the C and S of each source's rotation with the source in its survivor
buffer. At the select stage it multiplies the winning error by C + jS and sends ε for
every select lane three cycles behind the select bus. Because ε comes last, ``fm_ffe``
applies α to the regressor and to c_j first, which keeps its write one cycle behind
StWrite. ε serves every destination in mode 1 and the best state in mode 2.

Saturation events
~~~~~~~~~~~~~~~~~

Saturation counts reach the registers and burst control on one event port. ``fm_ffe``
delays the estimator's events by three cycles, so that they meet the filter events of
the same select cycle, which always belong to the same context, and adds the counts. A
mode-2 step reports its update with its last select cycle.

Start, saved state and readback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The initial-value record ``fm_init_t`` carries the filter start taps with the channel
taps, so ``FF_INIT_TAPS`` and the saved filter taps take the same path from the registers
to the INIT step. A FINAL step reads the terminal survivor's filter (mode 1) or the
context's record (mode 2) onto the final bus, and the status record and saved state take
them from there. Egress appends F filter beats to the status record of a context in a
filter mode.

Traceback and output
--------------------

``fm_burst`` turns end-of-step records (``fm_done_t``) into traceback jobs
(``fm_tb_req_t``) following the block rule of the interface specification, and every job
carries the geometry it needs. ``fm_smu_trace`` walks the decision ring back from the
job's start state, stores the decided labels of the block in a small buffer, and sends
them oldest first, with an end-of-burst marker after the last block, as ``fm_sym_t`` to
``fm_egress``. With a soft-output window the walk also collects the reliabilities of the
block (see Soft output). Egress adds the status beats from the record that ``fm_burst`` wrote at
FINAL. Output backpressure stalls only the traceback. The ring then fills and the
scheduler stops issuing for the contexts whose rows run out.

Burst control keeps its traceback job register in ``fm_burst_job``. When the register is
empty or being taken, it loads one due job, picked round robin from above the context it
loaded last, and holds the request to ``fm_smu`` until it is accepted. The status records
are built in ``fm_burst_status``. A FINAL read-out passes two register stages to the lock
decision and is then written as the status record and saved state, and a short burst's
record waits in a one-entry hold for a cycle that carries no FINAL record.

Decision ring
~~~~~~~~~~~~~

The ring keeps one entry per survivor slot and step for the last 128 steps of every
context. Inside a column the address is {row, ring row}, and the ring is split by step
parity into two banks, so even steps and odd steps sit in different RAMs and two walkers
can read two steps in one cycle. Inside a bank the address is {row, ring row >> 1}. The
ring is the module ``fm_smu_ring`` inside ``fm_smu``.

The ASAP7 register files are 64 bits wide and have no write mask, so a RAM word can only
hold entries that are written in the same cycle. In the large build the columns are
therefore paired: columns 2p and 2p + 1 share one RAM per bank, and a word holds the
entry of column 2p in its low 28 bits and the entry of column 2p + 1 above it (56 of 64
bits). One select cycle writes both halves, so every write is a whole word. This works
because the two lanes of a pair always carry destinations of the same row:

* With g ≤ k the G destinations of a select cycle are t·U + x for G consecutive x, so they
  all have row t·U/G + x/G.
* With g > k a select cycle holds 2^(g-k) whole butterflies. ``fm_column`` gives the U
  destinations of one butterfly an aligned block of U ≥ 2 columns with the same bits above
  k, and they share the row t >> (g - k).
* With G = 1 only lane 0 is valid. The word is written with a zero upper half, and
  column 1 of the context's rows is never read because every state of the context is in
  column 0.

A context owns its rows in every column, so a word never holds entries of two contexts,
and the zero half of a G = 1 context overwrites nothing that anybody reads. The assertions
``a_pair_same_row`` and ``a_pair_lanes`` in ``fm_smu`` check the pairing on every select
cycle.

The small build has a single column and one lane, so no two of its entries are written in
the same cycle. There a word holds two ring rows of one bank instead: within a bank the
ring row index i = ring row >> 1 runs from 0 to 63, and the word {row, i >> 1} keeps the
even index in its low half and the odd index above it. The entry of an even index is kept in a
hold memory of one entry per row and bank, and the odd index two steps later writes the
word with it. Until then walkers read the even entry from a second copy of the hold memory,
which also keeps its word address as a tag. A read of an even index takes the hold copy
when the tags match and the RAM word otherwise. Both hold copies are 128-entry
``fm_ram_1r1w`` memories per bank (2,688 and 3,328 bits, kept in flops).

This relies on the ring rows of a context running 0, 1, 2 and so on from the INIT of every
burst, so the indices of a row and bank come in order and the odd index always follows its
even one. A burst that ends on an even index leaves its entry in the hold, where the walks of
that burst still find it. The next burst of the context writes no ring entry before those
walks are done, because its first symbol step waits for them, and its first even index
replaces the hold. Two reads can meet a write on the same word:

* A walker reads index i while the word of i and i + 1 is written. The RAM read is dropped
  (the wrapper would return X), and the hold still holds i with the right tag.
  ``a_skipped_read_held`` in ``fm_smu_ring`` checks that the hold answers such a read.
* A walker reads index i of a row in the cycle the hold copy takes index i + 2. That hold
  read is dropped, and the RAM word of i and i + 1 was written at least a cycle before.

The hold copy for walkers is written in the same cycle as the RAM words, one cycle after
the copy used by the writes, which is what makes both cases hold.

A pair RAM of a bank is split in depth into groups of 2,048 words, each a
``fm_ram_1r1w`` of its own. Every RAM has one read and one write port, and in each cycle a
bank sees at most one read (one walker per bank, see below) and each pair RAM at most one
write. A read returns the word of the pair, and each column of the pair takes its own
half, so the walker's column select is the same as before.

Every group has its own read address, write address, write data and enables, each loaded
one cycle before the RAM sees it. No logic sits between these registers and the RAM pins.
The address and data registers load only in the cycles where their own group is read or
written, so every copy has its own enable and synthesis cannot merge the copies into one
flop driving every tile of the ring (the small netlist showed one write address bit with
132 loads before this). A group of the large build is 16 ``fakeregfile_128x64`` tiles, so
each copy drives 16 macro pins plus the tile row decode. The write side keeps
``ring_wr_addr`` (column, {row, ring row}) as the logical address of each column's write,
one stage ahead of the group registers.

An entry is written once, when the reliabilities of its select cycle arrive from
``fm_sova`` at StRel (StSel + 4). Until then the decisions of the select cycle wait in a
four-stage delay line, and the group registers add one more cycle, so the RAM stores the
entry at the end of cycle StSel + 5. Every context takes this path, also those with
``sova_win`` = 0, because a write stage that depended on the context would let the
writes of two contexts meet in one column RAM.

A walk can read a step only after the step's end-of-step record. ``fm_acs`` sends
``fm_done_t`` in cycle StSel + 2 of the step's last select cycle, ``fm_burst`` marks the
job due (StSel + 3) and loads its job register (StSel + 4), ``fm_smu_trace`` queues the
job and reads it back as the head (StSel + 5 and 6), and the first read address is at the
RAM pins in cycle StSel + 7. A read therefore follows the last write of its step by two
cycles. The assertion ``a_read_after_write`` in ``fm_smu`` compares every read at the
RAM pins with every write still on its way, from the select bus to the group registers.
Pairing adds no case to this, because both halves of a word come from the same select
cycle of one context, so a read of either column waits for that step's record like
before. The RAM wrapper's ``a_no_collision`` also fires if a read and a write ever meet
on one word.

Traceback walkers
~~~~~~~~~~~~~~~~~

A walk is a loop through the RAM: the read data gives the predecessor digit, the digit
gives the next state, and the state gives the next column, row and bank. With the
registered group addresses this loop takes two cycles, so one walker advances one step
every other cycle. ``fm_smu_trace`` therefore runs four walkers in two pairs. The pairs
take turns: in one cycle the first pair's addresses are at the RAMs while the second
pair works out its next addresses from the data it read, and in the next cycle they swap.
The two walkers of a pair always read opposite banks. Every walk changes parity at each
step, so once a walker has started on the other parity than its partner it never meets
it again, and a walker that would start on its partner's parity waits one turn (two
cycles). Together the four walkers read two ring steps per cycle and no bank ever sees
two reads in a cycle.

A job goes to a walker that is free. The head job starts on a walker of the pair in
turn that is idle, whose next block buffer is empty and whose first read does not hit its
partner's bank, taking member 0 before member 1. If neither member of that pair can take
it, the head waits one cycle for the other pair. Each walker fills its own two block
buffers alternately. When a job starts, the number of its walker is pushed into an order
queue of eight entries (four walkers with two buffers each), and the output side reads
the buffer of the walker at the head of that queue, each walker's buffers in the order
they were filled. Blocks therefore leave in job order whatever the walk lengths, so the
blocks of every context stay in order and the done pulses stay in job order. The oldest
job never waits for a younger one, so the output side cannot deadlock.

A job of skip s and count c walks s + c steps, which take 2·(s + c) cycles on one walker
plus three cycles to start and at most two cycles of parity wait. The block rule walks
d + 32 steps for a full block of 32 symbols, where d = max(tb_depth, sova_win - 1) is
at most 64. The walker cycle count does not
depend on S, U, P, G or the column map, because every step is one read whatever the
state, so the cost per symbol depends only on d:

.. list-table:: Traceback cycles per data symbol, four walkers, every legal configuration
   :header-rows: 1

   * - d
     - steps walked per block
     - walker cycles per block
     - cycles per symbol
   * - 16
     - 48
     - at most 101
     - 0.79
   * - 32
     - 64
     - at most 133
     - 1.04
   * - 64 (largest)
     - 96
     - at most 197
     - 1.54

The cycles per symbol are the walker cycles per block divided by four walkers and by 32
symbols. This bound holds for a steady mix of full blocks. With round-robin assignment a
mix of full blocks of one 4-state TCM context and short jobs of other contexts (for
example bursts of one DATA symbol) put every full block on the same walker, and a round
of 35 symbols took 197 cycles (5.6 cycles per symbol). With the free-walker rule a full
block starts on whichever walker is idle, so several full blocks walk at once. What limits
such a mix now is the buffering. Blocks leave in job order, so the short jobs keep their
buffers until the full block ahead of them has been sent, and with eight buffers a full
block can start only once the full block two rounds ahead has left. Two rounds then take
one walk (197 cycles at d = 64), the output of one round (35 cycles) and a few cycles to
hand the buffers back. ``fm_smu_tb`` runs 16 such rounds with three one-symbol jobs each
and checks them against 16/2 · (197 + 35 + 8) cycles plus the drain of the last blocks
(2,088 cycles). ``make test`` measured 1,850 cycles in the large build and 1,851 in the
small build, 3.3 cycles per symbol. Four buffers per walker would let four full blocks walk
at once, for 6,144 more flops.

The worst-case step rate of any configuration is set by the input, because a
symbol takes two T/2 beats of the one input stream, so no configuration delivers more
than one symbol every two cycles (160 Msym/s). Contexts with one-cycle steps (4-state TCM
8-PSK in the large build) reach that rate when enough of them run together. At 1.54
cycles per symbol the walkers stay ahead of it for every d. The output side sends
one symbol per cycle and adds one cycle per end-of-burst marker, which is below both.
``fm_smu_tb`` checks the walker rate (16 full blocks at depth 64 in 908 cycles against a
bound of 956), and ``top_throughput_large_tcm4`` runs the 4-state TCM case at full input
rate over 16 contexts, where ``make test`` measured 132.99 Msym/s. Where the rest of the
gap to 160 Msym/s goes has not been analysed.

Ring entry
~~~~~~~~~~

An entry holds only what cannot be rebuilt from the state and the job: the winning
predecessor digit y, the winner's label, and the final reliabilities of the symbol that
leaves the survivor's soft-output window at this step (see Soft output below), one 5-bit
value per label bit. Contexts with ``sova_win`` = 0 write reliabilities that nothing
reads.

.. list-table:: Decision ring entry (bits)
   :header-rows: 1

   * - field
     - large build
     - small build
     - content
   * - y
     - 4
     - 3
     - winning predecessor digit
   * - label
     - 4
     - 3
     - symbol label of the winner
   * - reliabilities
     - 4 × 5
     - 3 × 5
     - R of each label bit of symbol j - W + 1 on this survivor's path, for step j
   * - entry
     - 28
     - 21
     - all fields

.. list-table:: Ring size
   :header-rows: 1

   * - bits
     - large build (4,096 slots × 128 steps)
     - small build (128 slots × 128 steps)
   * - data
     - 14,680,064
     - 344,064
   * - words
     - 4 column pairs × 2 banks × 16 groups × 2,048 words × 56 bits
     - 1 column × 2 banks × 2 groups × 2,048 words × 42 bits
   * - macro
     - 16,777,216 (2,048 tiles)
     - 524,288 (64 tiles)
   * - macro filled
     - 88%
     - 66%
   * - hold memories (flops)
     - none
     - 12,032

With one entry per 64-bit word the ring took 4,096 tiles (33,554,432 macro bits, 44%
filled) in the large build and 128 tiles (1,048,576 bits, 33%) in the small build. The tile
counts follow from the shape rule of the RAM wrapper. The large build's count is in the unit
run of ``fm_smu`` (``make synth FM_BUILD=large FM_UNIT=fm_smu``, 2,132 macros in all), and the
small build's netlist has 285 macros in all (``make synth FM_BUILD=small``). Three 21-bit entries would fit a word of the small
build, but the 64 indices of a bank do not split into threes, and every row would need two
hold entries.

The entry holds no runner-up digit or metric difference. One runner-up per state cannot
give every label bit its own competitor, and the register exchange has already used the
differences by the time a symbol leaves the window. Every difference is scaled and
clamped to the five bits that an LLR magnitude can use before it is stored anywhere. A
clamp and a floor shift keep order, so the minimum of stored values equals the stored
value of the minimum and nothing is lost.

The label is kept although it could be rebuilt. In an uncoded context it is the state's
low digit and the parallel index, but in a coded context it needs the code table, and
every walker would need its own table lookup per step.

Soft output
-----------

SOVA follows the rule of the interface specification (Soft output). We finish the
reliabilities by register exchange next to the recursion, and the ring and the walkers
only carry them to the output. The work is split three ways. ``fm_acs`` finds the
competitor of every label bit of every destination, ``fm_sova`` keeps a window of labels
and reliabilities for every survivor and updates it with copy-on-select, and ``fm_smu``
stores the reliabilities that leave the window in the ring and takes the last symbols of
a burst from the terminal window.

Following the competitors back from the traceback does not keep up. A competitor path
needs one ring read per step, and the merged competitors of a 64-state context need every
state of every step of the window, which is 8 rows of 8 columns per step. A walker that
reads whole steps from both banks spends about 12 cycles per symbol against the 8.9 that
36 Msym/s allows, before any window bookkeeping.

Competitors
~~~~~~~~~~~

Every candidate (y, p) of a destination can be a competitor. It counts when its source
p_y is a valid survivor and the symbol is allowed (in a TRAIN step its label is the known
symbol, in a TAIL step its branch label is the known label), and its metric is
c = (m(p_y) + bm(y, p)) mod 2^18. INIT steps have no candidates. The key of a candidate
is its label subset | p << z in a coded context. In an uncoded context the key bits below
z are the digit y and the bits from z up are the parallel index.

Beside the winner, the ACS compare tree keeps a rival for every label bit b and bit value
v, which is the best counted candidate whose key bit b equals v, ordered by metric, then
y, then p. The rivals travel with the winner through the slot tree and the
per-destination accumulator, so every issue cycle of a group takes part, whether one
survivor spans R cycles, a butterfly drains over U/G select cycles or a cycle holds whole
butterflies. The competitor of bit b is the rival on the side opposite the winner's key
bit, so it is never the winner itself.

The compare tree orders by metric and not by the difference Δ of the specification. The
two orders agree because every counted candidate lies within the spread bound above
c_win. They differ only among candidates whose Δ is clamped to 4095, and those give
D_b = 31 whichever is taken.

A branch result stands for its subset minimum, which is enough for every bit except the
parallel-index bits. For each parallel-index bit t = 0 .. 2 (label bit z + t),
``fm_branch`` also finds the best allowed parallel symbol whose bit z + t differs from the
subset minimum's and sends it with the result as ``flip_valid``, ``flip_bm`` and
``flip_label`` in ``fm_bm_t``. Within one source a parallel bit therefore offers the
subset minimum on its own side and the flipped symbol on the other, and no other parallel
symbol of that source can be the best on either side.

``fm_sova_select`` turns the rivals of each select lane into competitors in the two
stages after the select bus. The first stage takes the competitor and its difference
Δ = min(4095, (c_comp - c_win) mod 2^18), and the second scales and clamps it to
D_b = min(31, Δ >> llr_shift), with ``llr_shift`` from the context record (OUTPUT bits
18:16). D_b is 31 when bit b has no competitor, for bits at or above m_log, and on INIT.
The competitor bus ``fm_sova_sel_t`` leaves ``fm_acs`` at StSova = StSel + 2 with, per lane
and label bit, the competitor's place in the butterfly group (``pos``, in the ``win_pos``
convention), its label subset(y_b) | p_b << z at this step, and D_b.

For example, in the uncoded QPSK example of the specification the surviving state's
candidates y = 0 .. 3 have the differences 0, 136, 340 and 204, and y = 0 wins. The key is
the digit y, so the rival for bit 0 with value 1 is y = 1 and the rival for bit 1 with
value 1 is y = 3. With llr_shift = 3 they give D_0 = 17 and D_1 = 25.

Window unit
~~~~~~~~~~~

``fm_sova`` holds, for every survivor slot, the labels and the 5-bit reliabilities of the
last 64 symbols on its path, 64 × (4 + 20) = 1,536 bits in the large build and
64 × (3 + 15) = 1,152 bits in the small build. The window memory is one ``fm_ram_1r1w``
per column with both banks in it, addressed {bank, row} like the other slot memories.

Only the read enable and the address {bank, row} of each column leave the issue cycle.
They wait in flops until stage 5 (StFinal - 1), where the window memory is read, so every
window comes out at StFinal. The windows of an ordinary cycle then enter the source delay
line of ``fm_sova_buf``, wait seven stages in its line RAMs of eight words and fill the
butterfly buffers at StSel - 1, with the timing of ``fm_survivor_buf`` in the other units.
The line and the buffers carry ages 0 to 62 only. The update never reads age 63, because
that symbol is shifted out, and the leaving symbol of W = 64 is lowered from age 62.
A FINAL cycle reads the terminal survivor's window the same way, and the read data leaves
on ``fm_sova_final_t`` with its context at StFinal. Every FINAL cycle has its own read
cycle, so FINAL cycles that follow each other closely need no hold memory.

Reading five stages late is safe because no window that a step reads is written before the
same context's next step. A step writes only the other bank, its next step issues at least
StWrite + 2^out cycles after its last issue cycle, and that step's first write comes at
StRel of its first select cycle, long after stage 5 of the last read. A FINAL issues after
the last write of the burst's last step, so it also reads the finished window. The rows of
different contexts never overlap, so their reads and writes never meet on one word. The
delay is the same for every issue cycle, so one-cycle groups that follow each other fill
the buffers in the same order and in the same cycles as before. A survivor that spans
R > 1 issue cycles is read in each of them and fills the same buffer entry R times with
the same window, as it did when the read was at StRead.

The read stays at stage 5 and does not move up to StSel - 2, where the windows could go
straight into the buffers. The terminal window must reach ``fm_smu`` at StFinal, because
``fm_burst`` can send a block that reads it a few cycles later
(``a_terminal_window_captured`` in ``fm_smu``). With the ordinary reads at StSel - 2, a
FINAL would have to share a column's read port with the read of a cycle issued seven
cycles earlier. At full load every read cycle of a column is taken, and a second FINAL
close behind the first pushes the clash further, so there is no free cycle to give it.
Moving the read further would need a second read port on the window memory or a later
terminal write in ``fm_smu`` and ``fm_burst``.

The buffers keep labels and reliabilities apart. Each has as many positions as the build
can name, which is the larger of G and the largest U that the build check accepts
(``fm_buffer_positions`` in ``fm_pkg``): 16 in the large build and 8 in the small build.
Labels go to three buffers that rotate, reliabilities to two. The
competitors' label windows are read at StSova, two cycles after the select cycle, and when
one-cycle groups follow each other the buffer of a group is already being refilled by then,
so a third label buffer keeps it. A competitor needs only its labels, because it lowers the
winner's reliabilities and never passes on its own. The winner's labels are read with the
competitors' at StSova and go straight into the update. The winner's reliabilities are read
one cycle after the select cycle into a register, so both meet the competitors at StSova.
Each lane reads up to one competitor window per label bit, which in the large build is up
to 32 windows of 252 bits (8,064 bits) per select cycle, and 3 windows of 189 bits in the
small build. The assertions ``a_win_captured`` and ``a_read_captured`` of ``fm_sova_buf``
check that every read names an entry filled by the group being read, and ``a_copy_label``,
``a_copy_rel`` and ``a_read_copy`` follow one source at a time from its issue cycle and
check that every read of its position returns its windows.

In the large build the buffers stay in flops. Every lane can take its winner and its four
competitors from any of the 16 positions in the same cycle, and up to eight positions are
filled per cycle. A RAM per position would answer every lane that names the position with
one word, but its words (two or three windows, at most 2,520 bits) stay below the 4,096
bits at which the RAM wrapper uses a macro, so it would keep the same flops and the same
read multiplexers.

With one column (small build) one entry is filled and one winner is read per
cycle, so the reliability buffers are one ``fm_ram_1r1w`` of 3 × 8 words, addressed
{label buffer, position}. It follows the rotation of three label buffers, because a read
one cycle after the select cycle could meet the fill of the same word by the next group
but one in a rotation of two, which the wrapper does not allow. Its read data goes to the
update without a winner register, and the 24 words fit the same 32-word tiles as 16 would.
The label buffers stay in flops, because the winner and three competitors read them in the
same cycle.

In each lane the new symbol takes, for every bit x, the smallest D_b of the competitors
whose label at this step differs from the winner's in bit x, or 31 when there is none.
``fm_sova_update`` shifts it into the winner's window, compares every competitor's label
window with the winner's over the rest of the window and lowers each differing bit to D_b
where that is smaller. It sorts the competitors by D_b once, so each bit of each symbol
takes its first differing competitor instead of a minimum over all of them. The update
takes two stages. At StRel (StSel + 4), one cycle ahead of StWrite, ``fm_sova`` writes the
new window to the other bank and sends the reliabilities of symbol j - W + 1, which leaves
the window at step j, to ``fm_smu`` on ``fm_rel_t``. Bits at or above m_log leave as 31.

INIT writes label 0 with every reliability 31, so the places before the burst never
differ between paths and lower nothing. Contexts with ``sova_win`` = 0 neither read nor
write the window memory, and their lanes of ``fm_rel_t`` carry 31.

Ring and terminal window
~~~~~~~~~~~~~~~~~~~~~~~~

This computes exactly the rule of the specification. The window of the state on the
surviving path at step i + W - 1 holds every competitor of symbol i that started at
steps i .. i + W - 1, so the ring entry of that step holds the final reliabilities of
symbol i. ``fm_burst`` starts a block at e = min(t + d, N - 1) with
d = max(tb_depth, W - 1), so every block with e < N - 1 passes step t + W - 1 and finds
the reliabilities of all its symbols on the walk. ``fm_burst`` takes W - 1 only where it
exceeds tb_depth, so W = 0 gives d = tb_depth and never wraps. The traceback job carries
``sova_win`` of its burst, so a block walks with the window it was decoded with even after
the next burst's INIT has taken a new configuration.

A walker reads the label of step j and the reliabilities of symbol j - W + 1 from the
same entry and writes them to two block buffers, each at its own place: the label at
j - f and the reliabilities at j - W + 1 - f when that symbol belongs to the block.
Reliabilities are therefore also taken while the walk still skips (j > t).

A symbol i with i + W - 1 > e has no entry on the walk. That happens only in blocks with
e = N - 1, and such a symbol takes its reliabilities from the terminal window at age
e - i. FINAL reads the window of the terminal state, which is the best state after step
N - 1 and also the start state of those blocks. ``fm_smu`` keeps its reliabilities per
context for 63 ages in one RAM word (1,260 bits in the large build), because the oldest
age (symbol N - W) is also in the entry of step N - 1. The window's labels repeat the
walked path and are not kept. The output side reads the terminal window as each such
symbol leaves, so the walkers never wait for it. For example, with
pre_len = tail_len = 0, N = 40, W = 64 and tb_depth 32, both blocks start at e = 39 and
every symbol takes the terminal window: symbols 0 to 31 at ages 39 to 8 and symbols 32
to 39 at ages 7 to 0.

The output side has two stages. The first holds the symbol fields while the block
buffers and the terminal window are read. The second is the ``sym`` register towards
egress, loaded with the label, the age picked from the 63 of the terminal word (or the
block reliabilities) and the signed LLRs. The second stage loads whenever it is empty or
egress takes its beat, and the first stage moves on only when the second takes its
symbol, so no RAM is read again while its data waits. The done pulse of a job follows the
acceptance of its last beat from the second stage. A job without symbols (the end of
a burst that has no block left) also starts on a walker and takes a block buffer and an
entry of the order queue, so it retires only at the head of the queue, and then only when
both stages are empty. Done pulses therefore keep job order, and the status record of an
aborted burst never overtakes a block of that burst that is still walking.

The terminal window of a context must stay until the last block that reads it has been
sent. Those blocks leave after the burst's status record, and the first symbol step of
the next burst waits until every block of the burst has been sent, so the next FINAL
comes later still. Only a burst aborted before its first symbol step could issue its
FINAL sooner, so ``fm_burst`` holds such a FINAL until the context has no traceback job
left. The assertion ``a_terminal_window_kept`` in ``fm_smu`` checks this.

A data beat carries LLR = R for a decided 0 and -R for a decided 1, ±31 when
``sova_win`` = 0, and 0 for bits at or above m_log.

Cost
~~~~

The figures below are counted from the register and memory widths in the RTL. They are
not synthesis results. The large build's unit run of ``fm_sova`` (``make synth
FM_BUILD=large FM_UNIT=fm_sova``) and the whole small build (``make synth FM_BUILD=small``)
contain SOVA. In ``make synth`` the
RAM wrapper keeps an array of up to 4,096 bits in flops and tiles a larger one onto
register-file macros, so each column's label line (8 × 256 bits large, 8 × 192 small) is
flops and its reliability line (8 × 1,260 bits large, 8 × 945 small) is macros, like the
reliability buffer RAM of the small build (24 × 945 bits).

.. list-table:: SOVA storage
   :header-rows: 1

   * - part
     - unit
     - large build
     - small build
   * - window memory, 2 banks
     - ``fm_sova``
     - 8 columns × 1,024 rows × 1,536 bits = 12,582,912 bits
     - 1 column × 256 rows × 1,152 bits = 294,912 bits
   * - read enable and address, issue to stage 5
     - ``fm_sova``
     - 8 columns × 5 stages × 11 bits = 440 flops
     - 1 column × 5 stages × 9 bits = 45 flops
   * - windows on the source delay line, StFinal to StSel - 1
     - ``fm_sova_buf``
     - 8 columns × 8 words × (256 + 1,260) bits = 97,024 bits
     - 1 column × 8 words × (192 + 945) bits = 9,096 bits
   * - butterfly buffers (three label, two reliability)
     - ``fm_sova_buf``
     - 16 positions × (3 × 252 + 2 × 1,260) bits = 52,416 flops
     - 8 positions × 3 × 189 bits = 4,536 flops, and a RAM of 24 × 945 = 22,680 bits
   * - buffer read multiplexers, per lane
     - ``fm_sova_buf``
     - 16 to 1, winner reliabilities of 1,260 bits, labels of the winner and four
       competitors of 252 bits
     - 8 to 1, labels of the winner and three competitors of 189 bits
   * - winner reliability register
     - ``fm_sova_buf``
     - 8 × 1,260 = 10,080 flops
     - none, the RAM output
   * - window update, every lane
     - ``fm_sova_update``
     - about 33,400 flops
     - about 2,900 flops
   * - rivals, competitor pick and parallel flips
     - ``fm_acs``, ``fm_branch``
     - about 22,000 flops
     - not counted
   * - terminal reliabilities
     - ``fm_smu``
     - 64 × 1,260 = 80,640 bits
     - 8 × 945 = 7,560 bits
   * - reliabilities in the ring entries
     - ``fm_smu``
     - 20 of 28 bits per entry
     - 15 of 21 bits per entry

Reading at StRead, the line held 16 words per column (197,632 bits large, 18,560 small),
and FINAL windows waited in an 8-word hold memory (12,288 bits large, 9,216 small) that
the read at stage 5 no longer needs. Before the buffers were sized by the build, both
builds kept 64 ages and 16 positions in them, 53,248 buffer flops in the large build and
39,936 in the small one, with winner output registers of 12,288 and 1,152 flops.
``make storage FM_BUILD=large`` counts 138,095 flop bits in ``u_sova`` and
``make storage FM_BUILD=small`` 12,474, against 142,063 and 48,861 before.

Timing epoch
------------

``fm_timing`` gives every survivor its own sampling instant, the first item of the
requirements' later work. It is built like ``fm_phase``: a ping-pong slot memory of its own
with the slot pool's rows and columns, a source delay line in ``fm_survivor_buf``, and
copy-on-select from the select bus. A slot holds τ, δ, the detector value φ of the
survivor's last step, and for each antenna the sample r and derivative r' that the
survivor's next step rotates, 24 + 24 + 16 + 2 × (24 + 32) = 176 bits. The large build has
8 columns × 2 banks × 512 rows of it and the small build 1 × 2 × 128. In timing mode the rotator of ``fm_phase``
takes r from ``fm_timing`` at stage 3 instead of the bypass sample, so the branch lanes,
the ACS and every other unit see an ordinary sample.

Everything that depends on the new epoch is formed on the forward side of the next step,
so nothing but the detector follows selection:

.. list-table::
   :header-rows: 1

   * - stage
     - what ``fm_timing`` does
   * - 0 .. 1
     - reads the source's slot, and r goes to ``fm_phase`` at stage 3
   * - 2 .. 4
     - γ1·φ and γ2·φ of the source, then δ', and the predicted epoch τ' with its clamp and
       saturation event
   * - 2 .. 4
     - the four coefficient sets of the step, from the seven samples s(2j - 1) .. s(2j + 5),
       with additions only
   * - 4 .. 10
     - Horner's rule in μ for each antenna: three multiply and add steps for the sample and
       two for the derivative, then r_next and r'_next enter the survivor buffer with τ', δ'
       and the source's own r'
   * - StSel + 1
     - the winner's values leave the buffer
   * - StSel + 3
     - ε of the select lane arrives from ``fm_phase`` for each antenna, and the products of
       Re{conj(ε_a)·r'_a} are formed, two per antenna
   * - StSel + 4
     - the four products and the rounding constant are summed exactly, and φ is rounded and
       saturated into the write register
   * - StSel + 5 (StWrite)
     - φ is written with the winner's τ', δ', r_next and r'_next

The plan had the destination store the updated drift and a correction c = -γ_t1·φ_t after
selection. ε reaches the select side only two stages before StWrite, and the two gain
products after φ_t would move the write to StWrite + 2, so a timing context would wait
two more cycles between steps. We store φ_t instead and apply both gains when the slot is
read by the next step (δ' and t of the specification), which gives the same epochs and
drifts one stage group later. The stored drift is therefore one step behind, and a FINAL
step applies the last drift update when it reads the terminal survivor. The write lands
at StWrite as in every other per-survivor unit, so the recursion loop and the scheduler's
spacing do not change. INIT cycles read slots whose φ_t is stale, so they count no event,
store φ_t = 0, and carry τ_0 and δ_0 from the issue bus through the survivor buffer,
because the select bus does not carry them. FINAL counts no event either. A source whose candidates
span several issue cycles is predicted in each of them, and only its first cycle counts
an event.

The coefficient sets need the seven samples around the symbol's next pair. Timing and the
front filter are never on together (build check reason 16), so ``fm_ffe`` keeps its sample
history per context in timing mode as it does in filter modes, and sends s(2j + 1), s(2j)
and s(2j - 1) to ``fm_timing`` at stage 2 (``StBehind``). ``FF.taps`` is not checked in
bypass and may be 0, so in timing mode the history keeps at least its three newest
samples whatever ``FF.taps`` says. The four samples ahead,
s(2j + 2) .. s(2j + 5), are the pairs of symbols j + 1 and j + 2, which the issue bus
carries as ``ahead`` and ``ahead2``. INIT is step -1 of this rule. It reads the pairs of
symbols 0 and 1 from the queue, the history is empty, and every slot gets τ_0, δ_0, φ = 0
and the sample and derivative at τ_0.

The queue of ``fm_ingress`` must therefore give two consecutive pairs in one read, for an
INIT and for every symbol step in timing mode. It is split into two banks by bit 0 of the
queue slot pointer, each a ``fm_ram_1r1w`` of half the depth, so the slots p and p + 1
always sit in different banks whatever burst they belong to. Writes go to one bank per
pair as before. A bank is read only for a pair that the mode uses and, once the burst's
TLAST is queued, only for a pair below its symbol count, and an INIT that issues after its
burst was aborted reads neither bank. A pair beyond that can belong to the next burst and
be written in the same cycle, which the RAM wrapper flags as a collision. Both builds keep
64 beats per context, so each bank holds 16 pair words per context. A word is 98 bits, the
two 48-bit beats of the pair and the last and odd flags. A bank of the large build is
1,024 words on 8 × 2 ``fakeregfile_128x64`` tiles, and a bank of the small build 128 words
on two tiles side by side, so the queues take 32 tiles in the large build and 4 in the
small build.

With timing, a symbol step issues when the queue holds max(2, tail_len) pairs after its
own or the burst's TLAST, and INIT when it holds pairs 0 and 1 or the TLAST. INIT's wait and
reads follow the record that INIT takes, the frozen one when a commit is waiting, because a
context can switch from bypass to timing between bursts. The largest
look-ahead is still the tail's. A context at tail length 16 needs 17 of the 32 pairs of
its queue, and a sender that waits for room keeps sending until at least 31 pairs are
queued (interface specification, section Ingress flow control), so the step always issues.
Pairs at or beyond the burst's symbol count are zeroed by the scheduler, as the filter's
look-ahead pair is for the last symbol.

Saturation events of ``fm_timing`` come from the forward side, one per source and step,
and not from the select side where ``fm_ffe`` merges the other events. They go to the
registers and burst control on a port of their own, like the RLS events. Events of several
ports can name one context in the same cycle (a 256-state step lasts 128 issue cycles, so
its forward events meet the select events of its own earlier cycles), and the registers add
them all.

A FINAL step reads the terminal survivor's slot, and ``fm_timing`` drives its τ and δ' on
the final bus at StFinal. The status record, the saved state (with its timing-valid flag)
and the two extra status beats take them from there. The longer record needs no larger
grant, because the egress FIFO holds one marker per record and its beats come from the
status memory, whose room (``status_room``) is counted in records of any length. ``fm_regs`` chooses τ_0 and δ_0 for the INIT values, from the saved
state only when its timing-valid flag is set.

Two-antenna combining
---------------------

A context can take two receive antennas, the second item of the requirements' later
work. The two antennas see different channels but the same symbols, and the phase noise,
Doppler and sampling clock all come from the terminal's one oscillator. So a survivor
keeps one set of channel taps per antenna, and in filter modes one front filter per
antenna, but only one tail, one phase loop, one timing epoch and one path metric. The
branch metric adds the two antennas' squared distances before its shift, which is
maximal-ratio combining with the survivor's own channel estimates as the weights. We take
the noise power as equal on both antennas, and the channelizer upstream scales them so.

Every input beat is 48 bits wide in both builds, antenna 0 in the low half and antenna 1
in the high half, both from the same T/2 instant. A beat stays one sample for the queues,
room, drops, TLAST and the tail rule, so none of those change. A one-antenna context must
give bit-identical results whatever the high half holds. Every antenna-1 value in the
datapath is therefore zeroed or ignored when ``two_antennas`` is clear, and the antenna-0
path is the one-antenna path unchanged.

The build's taps are split between the antennas instead of being doubled. Antenna a's
channel tap i sits in tap a·T/2 + i of the slot (T = 8 large, 4 small), and its filter
tap i in filter tap a·F/2 + i (F = 16 large, 8 small). The tap memories, ``INIT_TAPS``,
``FF_INIT_TAPS``, the saved taps, the final bus and the status beats thus keep their size
and order, and so does the output grant of a FINAL step. The price is that a two-antenna
context has at most half the build's taps and filter taps per antenna, which build check
reason 17 enforces.

Release gate
~~~~~~~~~~~~

The feature has a gate, the parameter ``TwoAntennaRelease`` of ``fm_regs``, which passes it
to ``fm_regs_check`` and to BUILD1 bit 26. It is 1 in this release, so BUILD1 bit 26 reads
1 and a commit with ``EST.two_antennas`` set is checked by the per-antenna limits of reason
17. With the parameter at 0, such a commit is refused with reason 15 (a feature that the
release does not contain) and BUILD1 bit 26 reads 0. The reference model has the same
switch in ``RELEASE_FEATURES``. ``fm_regs_tb`` builds the register block with the gate
closed and ``fm_regs_ant2_tb`` with it open, so both sides of it are tested.

What each unit adds
~~~~~~~~~~~~~~~~~~~

The shared fields are in ``fm_pkg``: ``Antennas`` and ``InBeatW`` (48), the
``two_antennas`` field of ``fm_ctx_cfg_t``, antenna 1's ``ant1_sample``, ``ant1_ahead``
and ``ant1_ahead2`` on the issue bus, ``ant1_y_rot``, ``ant1_isi`` and ``ant1_f0`` on the
forward bus, and ``ant1_e`` in ``fm_bm_t`` and in the select lane. The ports between units
that carry antenna 1 sit beside their antenna-0 twins at the same stage. In a one-antenna
context antenna 1's values are zero or ignored, and every unit that sends antenna-1 values
(``fm_sched``, ``fm_ffe``, ``fm_est``, ``fm_phase``, ``fm_timing``, ``fm_branch`` and
``fm_acs``) asserts that they are zero there.

.. list-table::
   :header-rows: 1

   * - unit
     - what it adds
   * - ``fm_ingress``
     - keeps the whole 48-bit beat in its skid register, in the waiting first half of each
       context and in the 98-bit queue words, and pops antenna 1's samples with antenna
       0's. Pairing, room, drops and the two-bank read do not change
   * - ``fm_sched``
     - puts antenna 1's popped sample and pairs on the issue bus by the rules of antenna
       0's, zeroed in the same cases and whenever ``two_antennas`` is clear
   * - ``fm_regs``
     - EST bit 10 in the pending, frozen and active copies (pending mask 0xFFFF_07F3),
       reason 17 and the gate in ``fm_regs_check``, BUILD1 bit 26, and the
       ``SAVED_ANTENNAS`` flag per context. INIT takes the saved channel and filter taps
       only when that flag matches the context's antenna count, and tells the estimator so
       with the ``taps_saved`` bit of the INIT values. Without ``FF.init`` each antenna's
       half of the filter taps starts from the unit tap b_1 = 1.0
   * - ``fm_ffe``
     - a second filter per survivor (mode 1) or per context (mode 2) in the other half of
       the filter taps, with its own look-ahead sum, lag product, next output and update.
       The sample history holds both antennas. Antenna 1's filter output goes to
       ``fm_phase`` as ``rot_in1`` beside ``rot_in``, and its history samples go to
       ``fm_timing`` as ``tim_behind1`` beside the antenna-0 samples at ``StBehind``
   * - ``fm_timing``
     - a second interpolator pair per column (``u_interp1_re``, ``u_interp1_im``) working
       at the same point as the first on antenna 1's window from ``ant1_ahead``,
       ``ant1_ahead2`` and ``tim_behind1``, antenna 1's next sample and derivative in the
       slot, and the timing detector summed over both antennas in stage 18, the stage of
       the write register. The sample goes to ``fm_phase`` as ``tim_rot1`` beside
       ``tim_rot``, under the shared ``tim_rot_valid``
   * - ``fm_phase``
     - a second rotator per column with the same C and S, ``ant1_y_rot`` on the forward
       bus, and the phase detector's four products and its rounding half summed in the
       existing adder stage 17, so the write stays at StWrite. Antenna 1's filter-frame
       error goes out as ``sel_eps1`` beside ``sel_eps`` at ``StEps``, and ``fm_ffe`` and
       ``fm_timing`` take it
   * - ``fm_est``
     - antenna 1's ISI from taps T/2 .. T/2 + L over the same tail, ``ant1_isi`` and
       ``ant1_f0`` on the forward bus, and antenna 1's LMS update from ``ant1_e`` over the
       same regressor. That is the same number of b-by-m products as one antenna with
       twice the taps. The LMS write stays 3 cycles after the select cycle
   * - ``fm_est_rls``
     - antenna 1's taps at the top of the RLS entry. P, u, s, the reciprocal and the gain k
       stay shared, because both antennas have the same symbol regressor, and only the tap
       products e·conj(k) are doubled, beside antenna 0's in stages 20 to 22 after the
       select cycle, so the write stays 26 cycles after it. A flop per context keeps the
       ``taps_saved`` bit of the last INIT. In a two-antenna RLS context ``fm_est`` reads
       antenna 1's taps for ``ant1_isi``, ``ant1_f0`` and the FINAL read-out from the RLS
       entry, as it reads antenna 0's, and the copies in the tap memory are not used
   * - ``fm_branch``
     - a second error per lane between stages 6 and 7, with the same column multiplexer and
       shift-and-add factors, four squares between stages 7 and 8 (antenna 1's are zeroed
       there in a one-antenna context), and their exact 33-bit sum between stages 8 and 9,
       followed by the shift and the clamp to 4095. The clamp is decided on the unshifted
       sum in parallel with the shift. ``ant1_e`` of the subset minimum goes out in
       ``fm_bm_t``
   * - ``fm_acs``
     - carries ``ant1_e`` of the winner to the select lane, and ``two_antennas`` in its
       header ring to ``sel.cfg``. The metric is already summed, so the metric width, the
       modulo rule and the spread bound do not change
   * - ``fm_burst``, ``fm_egress``
     - the saved-state write carries the burst's antenna count to ``fm_regs``. The status
       record has the same beats, so the grant is the same, and the final bus and saved
       taps keep the slot order

``fm_smu`` and ``fm_sova`` do not change. Neither does the step geometry, so a
two-antenna context takes the issue cycles of the same one-antenna configuration.

Saved state and INIT
~~~~~~~~~~~~~~~~~~~~

The saved antenna count is a flop per context beside the other saved-state flags (saved
state present, ``SAVED_FF``, ``SAVED_TIMING`` and the RLS flag of ``fm_est_rls``). It must
not sit in the saved-state memory, because reset does not clear that memory, and a
from_saved INIT before any FINAL would then pick saved or initial taps from whatever the
memory held at power-up. ``rst_n`` clears it, and every write of the saved state sets it
to the burst's antenna count. A context reset keeps the saved state and leaves the count
alone too, because the count tells how the saved tap list is ordered. Clearing it there
would let a one-antenna burst take a two-antenna list, antenna 1's taps included, as its
own (Design review, section Two-antenna design review, B1). The saved-state memory also
stores the count and ``taps_saved``, because both are fields of ``fm_init_t``, but
nothing reads them back from there.

At INIT the channel taps and filter taps come from the saved state only when the saved
count matches the context's, and otherwise from the initial registers (or the unit tap,
b_1 = 1.0 on each antenna). θ, ω, τ and δ follow their own rules whatever the count.
``fm_est_rls`` captures ``taps_saved`` at INIT and restores P only when from_saved is set,
the saved burst ran RLS and the taps came from the saved state. A P that a one-antenna
burst left converged would otherwise meet taps restarted from ``INIT_TAPS``, and its small
gain would hold the taps near the start for tens of symbols.

Memories that grow
~~~~~~~~~~~~~~~~~~

The channel tap memory, the saved taps and saved P, the tails, metrics, the phase slot
(48 bits), the decision ring and the soft-output windows keep their widths. The entries
below are wider in both builds, whatever the antenna count of the context.

.. list-table::
   :header-rows: 1

   * - entry
     - owner
     - bits (large, small)
     - antenna 1's part
   * - sample-pair queue word
     - ``fm_ingress``
     - 98, 98
     - the high half of both beats of the pair
   * - front-filter slot
     - ``fm_ffe``
     - 560, 304
     - z of antenna 1 (24 bits). The taps already hold both antennas' filters
   * - front-filter survivor buffer
     - ``fm_ffe``
     - 760, 496
     - antenna 1's look-ahead sum and lag product
   * - front-filter history row
     - ``fm_ffe``
     - 480, 288
     - two more samples, F + 4 in all
   * - shared filter record
     - ``fm_ffe_shared``
     - 560, 304
     - z of antenna 1
   * - shared filter best error
     - ``fm_ffe_shared``
     - 64, 64
     - ε* of antenna 1
   * - timing slot
     - ``fm_timing``
     - 176, 176
     - next sample (24 bits) and derivative (32 bits) of antenna 1
   * - timing survivor buffer
     - ``fm_timing``
     - 224, 224
     - the same and the source's own derivative of antenna 1
   * - phase survivor buffer
     - ``fm_phase``
     - 145, 145
     - antenna 1's y' and an antenna flag
   * - RLS entry and its lane delay line
     - ``fm_est_rls``
     - 768, none
     - antenna 1's taps f_(1,0) .. f_(1,3)

The queue words double the queue tiles, to 32 in the large build and 4 in the small build
(see Timing epoch). The skid register and the waiting first half of each context hold
48-bit beats.

Recursion loop
~~~~~~~~~~~~~~

Every addition sits beside the antenna-0 work of the same stage, and no stage constant of
``fm_pkg`` changed, so the recursion loop, the step spacing and the issue cycles of every
configuration are those of one antenna. The sums in series went into stages that had room
for them: the branch lanes add the squares of both antennas in their own stage ahead of
the shift, the phase detector sums its products in its existing adder stage 17, and the
timing detector sums its products in stage 18 beside its write register.

Ingress drops
-------------

``fm_ingress`` pairs the samples of each context beside its queue and keeps the pointers,
counts and burst lengths in flops, so a disable, reset or enable drops whole bursts in one
cycle by moving a pointer. The statistics see dropped samples one at a time on
``drop_ev``. A beat dropped on arrival is reported at once. The samples that a disable,
reset or enable takes from a queue are added to an owed count of their context, and one owed
sample is reported in every cycle without an arrival drop, from the lowest context that owes
any. A sender that keeps sending to a disabled context holds the owed counts back for as
long as it sends, while other contexts' queues can fill and be dropped again.

The owed counts still have a bound. Take every owed sample together with the samples held
in the queues and first halves of all contexts. A kept beat adds a held sample, but its
cycle has no arrival drop, so it also reports an owed sample whenever one is owed. A drop
moves samples from held to owed, and steps only remove held samples. The sum therefore grows
only in a cycle in which nothing is owed, and then it is at most what the queues and first
halves can hold, contexts × (queue depth + 1) samples. That is 4,160 in the large build and
520 in the small build, and each owed counter is sized for it (13 and 10 bits).
``a_owed_bounded`` checks the sum in every test. One context can owe nearly all of it,
because the lowest context is served first. In ``top_owed_drops_large`` context 63 comes to
owe 528 samples while lower contexts still owe theirs.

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
     - 4 columns × 2 banks × 256 rows × 768 bits
   * - saved P
     - ``fm_est_rls``
     - 64 contexts × 512 bits
   * - phase and frequency
     - ``fm_phase``
     - 8 columns × 2 banks × 512 rows × 48 bits
   * - timing epoch, drift, detector, next sample and derivative
     - ``fm_timing``
     - 8 columns × 2 banks × 512 rows × 176 bits
   * - decision ring
     - ``fm_smu_ring``
     - 4 column pairs × 2 step-parity banks × 16 groups × 2,048 words × 2 entries of 28 bits
   * - soft-output windows
     - ``fm_sova``
     - 8 columns × 2 banks × 512 rows × 1,536 bits
   * - terminal reliabilities
     - ``fm_smu``
     - 64 contexts × 63 ages × 4 × 5 bits
   * - traceback block buffers
     - ``fm_smu``
     - 4 walkers × 2 blocks × 32 symbols × (4 + 20) bits
   * - sample-pair queues
     - ``fm_ingress``
     - 2 banks by bit 0 of the slot pointer × 64 contexts × 16 pairs × 98 bits
   * - front-filter slots
     - ``fm_ffe``
     - 2 banks × 256 slots × 560 bits (16 complex taps and z of each antenna)
   * - front-filter history
     - ``fm_ffe``
     - 2 copies × 64 contexts × 20 samples (480 bits)
   * - shared front filter
     - ``fm_ffe``
     - 64 contexts × 560 bits (16 complex taps and z of each antenna), and 64 contexts ×
       64 bits (ε* of each antenna)
   * - pending configuration and tables
     - ``fm_regs``
     - per context, SUBSET as one row of 1,024 bits
   * - active tables
     - ``fm_regs``
     - per context, SUBSET as one row of 1,024 bits

Register storage
----------------

``fm_regs`` keeps each context's configuration in three copies. Software writes the
pending copy, a passing commit freezes it, and the take at the context's next INIT copies
it into the active copy. Pending writes are refused from the commit until the take, so
the frozen copy is the pending copy and needs no storage of its own. Every part that is
read one context at a time sits in a ``fm_ram_1r1w`` row per context: the pending record,
initial taps, known symbols and SUBSET words (``fm_regs_pending``), and the active known
symbols, code table, initial values and saved state (``fm_regs_active``). A take reads the
four pending rows of its context in one cycle and writes the active rows in the next.

Register accesses are decoded and sequenced in ``fm_regs_core``, which also holds the read
multiplexer and raises the one-cycle write pulses for CTRL, ERR, GLB_ERR and IRQ_EN.
``fm_regs_err`` holds the per-context ERR bits, GLB_ERR, IRQ_EN and the registered
interrupt. A software clear is applied before the events of the same cycle, so an event wins.

What stays in flops is either read for every context at once or small enough that the
wrapper would keep it in flops anyway, because ``fm_ram_1r1w`` maps only arrays above
4,096 bits onto macros. The table lists the per-context state by width.

.. list-table::
   :header-rows: 1

   * - state
     - bits per context
     - kept in
     - reason
   * - active record ``active_cfg``
     - 222
     - flops
     - a port of ``fm_regs``, and ``fm_burst`` reads several of its fields for every
       context in the same cycle
   * - enable, enable request, reset, frozen, active, saved-state flags (saved state
       present, saved antenna count), commit and enable requests of the check
     - 9
     - flops
     - read for every context at once (burst control, round-robin pick of the check)
   * - ERR and build check reasons
     - 17
     - flops
     - reset to 0, and several event ports set bits of different contexts in one cycle
   * - slot, RLS and filter ranges, active and frozen
     - 88
     - flops
     - written by the check and the take and read by the pool scan, 2,816 bits per
       copy in the large build
   * - statistics counters, last metric and flags
     - 151
     - flops
     - reset to 0, and the burst, symbol, drop and three saturation ports update
       different contexts in one cycle. Each counter array is 2,048 bits in the large
       build.
   * - pending row valid flags
     - 3 and one per four SUBSET words
     - flops
     - words never written since reset read as 0, because reset does not clear the RAMs
   * - pending record, taps, known symbols, SUBSET
     - 2,560 (large), 1,792 (small)
     - ``fm_ram_1r1w``
     - read one context at a time
   * - active known symbols, code table, initial values, saved state
     - 3,080 (large), 2,312 (small)
     - ``fm_ram_1r1w``
     - read one context at a time

Counted from these widths, the per-context state comes to 31,872 flops and 360,960 RAM
bits in the large build (64 contexts) and 3,936 flops and 32,832 RAM bits in the small
build (8 contexts). In the small build only the pending taps, the initial values and the
saved state exceed 4,096 bits per RAM, so the other five RAMs of the register block also
end up in flops after synthesis.

Every per-context register is written through an index (``err_q[acc_ctx]``,
``frozen_lo_q[check_ctx]``), one write per source and cycle, rather than in a loop over
contexts with a compare in each. The logic is the same, but Verilator turns a
per-context loop of non-blocking writes into a shadow variable per context and field,
which multiplied the C++ code that Verilator writes for the register block and slowed
every build that contains it.
