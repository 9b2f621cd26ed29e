Fennimore-MLSE interface specification
======================================

Fennimore-MLSE takes T/2-spaced complex samples of up to 64 carriers (contexts), from one
or two receive antennas, on one AXI4-Stream input, runs a per-survivor-processing Viterbi
recursion for each burst of each context, and sends hard symbols with bit LLRs and a burst
status record on one AXI4-Stream output. Software configures every context through
AXI4-Lite. Everything the block does is visible at these ports, and this document defines
it exactly enough to build a bit-exact model. The algorithm follows "Per-Survivor Processing: A General Approach to MLSE in
Uncertain Environments" (Raheli, Polydoros and Tzou), sections III and IV.

Builds
------

Two builds are shipped. Both have the same ports except for the widths that depend on the
number of contexts.

.. list-table::
   :header-rows: 1

   * - parameter
     - large build (``fm_mlse_large``)
     - small build (``fm_mlse_small``)
   * - trellis states S
     - up to 256
     - up to 16
   * - constellation M
     - 2, 4, 8, 16
     - 2, 4, 8
   * - channel taps (L + 1)
     - up to 8
     - up to 4
   * - T/2 front-filter taps
     - up to 16
     - up to 8
   * - contexts
     - 64
     - 8
   * - branch lanes
     - 32
     - 4
   * - column memories G_max
     - 8
     - 1
   * - RLS estimator
     - yes (up to 4 taps, 64 states)
     - no
   * - survivor slots per bank
     - 4096
     - 128
   * - code table entries (C·U)
     - 256
     - 64
   * - ingress queue per context
     - 64 samples
     - 64 samples
   * - receive antennas per context
     - 1 or 2
     - 1 or 2
   * - CTX_W
     - 6
     - 3

Ports
-----

One clock drives the block. ``rst_n`` is asserted asynchronously and released
synchronously inside the block.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 320 MHz target
   * - ``rst_n``
     - in
     - 1
     - active-low reset
   * - ``s_axil_awaddr``, ``s_axil_awvalid``, ``s_axil_awready``
     - slave
     - 20
     - AXI4-Lite write address
   * - ``s_axil_wdata``, ``s_axil_wstrb``, ``s_axil_wvalid``, ``s_axil_wready``
     - slave
     - 32, 4
     - AXI4-Lite write data
   * - ``s_axil_bresp``, ``s_axil_bvalid``, ``s_axil_bready``
     - slave
     - 2
     - AXI4-Lite write response
   * - ``s_axil_araddr``, ``s_axil_arvalid``, ``s_axil_arready``
     - slave
     - 20
     - AXI4-Lite read address
   * - ``s_axil_rdata``, ``s_axil_rresp``, ``s_axil_rvalid``, ``s_axil_rready``
     - slave
     - 32, 2
     - AXI4-Lite read data
   * - ``s_axis_tdata``
     - in
     - 48
     - one T/2 instant, two's complement: antenna 0 with I in bits 11:0 and Q in bits
       23:12, antenna 1 with I in bits 35:24 and Q in bits 47:36
   * - ``s_axis_tuser``
     - in
     - CTX_W
     - context of the sample
   * - ``s_axis_tlast``, ``s_axis_tvalid``, ``s_axis_tready``
     - slave
     - 1
     - end of burst and handshake
   * - ``s_axis_room``
     - out
     - contexts
     - per-context queue room, see Ingress flow control
   * - ``m_axis_tdata``
     - out
     - 32
     - data or status beat
   * - ``m_axis_tdest``
     - out
     - CTX_W
     - context of the beat
   * - ``m_axis_tuser``
     - out
     - 1
     - 0 for a data beat, 1 for a status beat
   * - ``m_axis_tlast``, ``m_axis_tvalid``, ``m_axis_tready``
     - master
     - 1
     - last status beat of a burst and handshake
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(GLB_ERR & GLB_IRQ_EN)``

All AXI channels follow the AXI4 handshake rules: a source holds valid and payload until
ready, and ready may depend on valid.

Both antennas of a beat are sampled at the same T/2 instant. A one-antenna context ignores
bits 47:24, so its outputs are exactly those it gives with zeros there. A beat is one
sample in every rule of flow control, drops and bursts, whatever the antenna count. For
example, antenna 0 at (3, -2) and antenna 1 at (-1, 4) make the beat 0x004FFFFFE003.

Reset
-----

While ``rst_n`` is low and for two cycles after it is sampled high, every ready output
(``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axis_tready``) is low,
``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axis_tvalid`` and ``irq`` are low, and
``s_axis_room`` is zero. A transfer offered in the first cycle after reset is therefore
held by the sender and accepted once the block leaves reset. After reset every register
holds its reset value, every context is disabled with no pending, frozen or active
configuration, every queue is empty and no saved state exists. Memory contents are not
cleared. Every survivor value is rewritten by the INIT step of the next burst before it
is read, so stale memory never reaches an output.

Trellis model
-------------

A context's trellis has S = 2^n states and U = 2^k branches per state. A state holds the
last branch labels, newest in the low bits. The successor of state s on branch label x is
d = ((s << k) | x) mod S, and the predecessors of d are p_y = (d >> k) | (y << (n - k))
for the predecessor digit y = 0 .. U-1.

Each branch selects a subset of the constellation. The subset label is x itself for an
uncoded context (ν = 0), and ``SUBSET[c·U + x]`` for a coded context, where c = s mod 2^ν
is the code state of the source s. A subset holds every symbol whose low Z label bits
equal the subset label, so it has P = M / 2^Z parallel symbols, and parallel symbol p
has the label ``subset | (p << Z)``.

.. list-table:: Typical settings
   :header-rows: 1

   * - use
     - k
     - Z
     - ν
     - S
   * - DFSE, uncoded
     - log2 M
     - log2 M
     - 0
     - M^K
   * - RSSE, uncoded
     - J
     - J
     - 0
     - 2^(J·K)
   * - TCM, no ISI state (4-state 8-PSK: k = 1, Z = 2)
     - coded bits
     - partition depth
     - log2 C
     - C
   * - TCM with ISI state
     - coded bits
     - partition depth
     - log2 C
     - 2^max(ν, K·k)

Constellations
--------------

Points are small integers with Ungerboeck set-partition labels.

.. list-table::
   :header-rows: 1

   * - M
     - point of label l
   * - 2 (BPSK)
     - l = 0: (24, 0), l = 1: (-24, 0)
   * - 4 (QPSK)
     - l = 0: (17, 17), 1: (-17, 17), 2: (-17, -17), 3: (17, -17)
   * - 8 (8-PSK)
     - angle l·45 degrees: (24, 0), (17, 17), (0, 24), (-17, 17), (-24, 0), (-17, -17),
       (0, -24), (17, -17)
   * - 16 (16-QAM)
     - with i = 2·l3 + l1 and q = 2·(l2 xor l3) + (l0 xor l1), the point is
       (8·(2i - 3), 8·(2q - 3))

Here l0 is the low label bit. The points are listed as (I, Q).

Arithmetic
----------

All arithmetic is integer. ``rnd(x, s)`` is ``floor((x + 2^(s-1)) / 2^s)``, which is an
arithmetic right shift by s after adding half an LSB. ``sat_w(x)`` clamps x to the signed
w-bit range. Complex products are formed exactly before any rounding.

.. list-table:: Stored and exchanged quantities
   :header-rows: 1

   * - quantity
     - format
   * - input sample r
     - 12-bit signed integer per component
   * - rotated sample y', error e, reconstructed ŝ
     - 16-bit signed per component, 2 fraction bits
   * - channel tap f_i
     - 16-bit signed per component, 13 fraction bits (1.0 is 8192)
   * - front-filter tap b_i
     - 16-bit signed per component, 14 fraction bits (1.0 is 16384)
   * - front-filter output z
     - 12-bit signed integer per component, like r
   * - ISI sum
     - 26-bit signed per component, 13 fraction bits
   * - summed squared distance d2_0 + d2_1 (two antennas)
     - 33-bit unsigned, exact
   * - branch metric
     - 12-bit unsigned, saturating at 4095
   * - path metric
     - 18-bit modulo
   * - metric difference
     - 12-bit unsigned, saturating at 4095
   * - phase θ
     - 24-bit unsigned fraction of a turn
   * - frequency ω
     - 24-bit signed, same unit per symbol
   * - gains μ, γ1, γ2
     - 16-bit unsigned register values
   * - RLS matrix entry p_ij
     - 32-bit signed per component, 36 fraction bits
   * - RLS gain k
     - 32-bit signed per component, 28 fraction bits
   * - forgetting factor w
     - 16-bit unsigned, 16 fraction bits, 0xE000 .. 0xFFC0
   * - LLR
     - 6-bit signed, -31 .. 31
   * - bit reliability R and scaled difference D
     - 5-bit unsigned, 0 .. 31
   * - timing epoch τ and drift δ
     - 24-bit signed, 22 fraction bits, in T/2 samples (τ from -2 up to but not including 2)
   * - timing detector φ_t
     - 16-bit signed
   * - interpolated derivative r'
     - 16-bit signed per component, 1 fraction bit

Symbol-spaced input
~~~~~~~~~~~~~~~~~~~

The samples of a burst are numbered s(0), s(1), ... in arrival order, and symbol j owns
the pair s(2j), s(2j + 1). With the front filter bypassed (mode 0) and the timing epoch
off, r_j = s(2j) and s(2j + 1) is not used. In filter modes 1 and 2, r_j is the filter output z_j of the next
section, and with the timing epoch enabled r_j is the interpolated sample of Timing epoch
below. The rotator treats either exactly like a sample.

A context with ``EST.two_antennas`` set combines two antennas. Beat m of its burst gives
the samples s_0(m) (bits 23:0) and s_1(m) (bits 47:24), and antenna a has its own sample
r_(a,j), formed from s_a by exactly the rule of its mode. Both antennas carry the same
symbols and share one survivor's tail, phase, timing epoch and path metric, while each
antenna has its own channel taps f_(a,i) and, in filter modes, its own filter. The
sections below give the two-antenna form of each rule beside the one-antenna form. A
one-antenna context uses antenna 0 alone (s_0, f_(0,i) and so on are s, f_i of the
one-antenna rules), and nothing in its results depends on antenna 1.

Front filter
~~~~~~~~~~~~

The filter has N_f T/2 taps b_0 .. b_(N_f - 1), where N_f is ``FF.taps`` (2 .. 16 in the
large build, 2 .. 8 in the small build). A tap is 16-bit signed per component with 14 fraction
bits, so 1.0 is 16384. In a one-antenna context, taps from N_f up to the build's filter
length are 0 and never change. The regressor of symbol j holds the N_f newest samples up
to s(2j + 1):

- x_j[i] = s(2j + 1 - i) for i = 0 .. N_f - 1, with s(m) = 0 for m < 0

So tap 1 weighs s(2j), tap 0 the later sample s(2j + 1), and the filter uses no sample
beyond the symbol's own pair. The output is a sample in the input format:

- z_j = sat_12(rnd(Σ_{i<N_f} b_i·x_j[i], 14)) per component

with the exact form of each mode given below. Because the filter of a survivor changes at
every step, its next output is formed while the current step runs. This needs the pair of
symbol j + 1 while step j runs, so in filter modes a symbol step issues only when the
queue also holds the next pair, or the burst's TLAST is queued (see Bursts). For the
last symbol of a burst (j = N - 1, see Bursts), the samples s(2j + 2) and s(2j + 3) are
taken as 0. They never reach a symbol decision, but
the outputs formed from them still count saturation.

Two quantities of a step are shared by every survivor of the step:

- the lag product c_j = rnd(Σ_{i<N_f} x_(j+1)[i]·conj(x_j[i]), 8) per component, formed
  exactly and never saturated (it fits 21 bits)
- the filter step size α, which is the register value ``MU[31:16]``

The filter is adapted with the winner's error taken back to the frame of the filter,
before the rotator. With C and S looked up from the winner's θ exactly as for its
rotation in the same step:

- ε.re = sat_16(rnd(e.re·C - e.im·S, 14))
- ε.im = sat_16(rnd(e.im·C + e.re·S, 14))

ε has two fraction bits like e. Its saturation is not counted, because it needs an error
near full scale, where the branch metric has already saturated.

In a two-antenna context ``FF.taps`` gives N_f for each antenna's filter (see reason 17 of
the build check). Antenna a has its own taps b_(a,i), its own regressor
x_(a,j)[i] = s_a(2j + 1 - i), its own output
z_(a,j) = sat_12(rnd(Σ_{i<N_f} b_(a,i)·x_(a,j)[i], 14)) and its own lag product c_(a,j),
formed from x_(a,j+1) and x_(a,j) by the rule above. The step size α is shared. Every
antenna's error e_a is taken back to the filter frame with the same C and S, which gives
ε_a. The filter taps are stored, loaded and reported as one list of the build's F taps
(F = 16 large, 8 small), in which antenna a's tap i is entry a·F/2 + i. Entries N_f to
F/2 - 1 of each antenna are 0 and never change. Antenna 1's start taps in ``FF_INIT_TAPS``
therefore begin at 0x0E0 in the large build and at 0x0D0 in the small build.

Per-survivor filter (mode 1)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Mode 1 is legal for S ≤ 16. Every survivor s holds its own taps b(s) and its next output
z(s). Step j rotates z(s), the value stored in the slot, as its r_j. While step j runs,
every source also forms its look-ahead sum

- P(s) = Σ_{i<N_f} b_i(s)·x_(j+1)[i], exact

At the select stage, destination d with winner w and winning error e (so ε from w's θ)
writes:

- b_i(d) = sat_16(b_i(w) - rnd(α·(ε·conj(x_j[i])), 16)) for i < N_f, per component
- z(d) = sat_12(rnd(P(w)·2^8 - α·(ε·c_j), 22)) per component

z(d) is a look-ahead output. It equals the output of the updated taps on x_(j+1) up to
the rounding of the tap update and of c_j, and a model must form it with this rule rather
than from b(d). Every product is formed
exactly before the one rounding. With α = 0 the taps are copied and z(d) is
sat_12(rnd(P(w), 14)).

With two antennas every survivor holds b_a(s) and z_a(s) of both antennas and forms
P_a(s) = Σ_{i<N_f} b_(a,i)(s)·x_(a,j+1)[i] for each. Destination d applies the two update
rules to each antenna, with b_a, ε_a, x_(a,j), P_a(w) and c_(a,j) in place of b, ε, x_j,
P(w) and c_j.

Shared filter (mode 2)
^^^^^^^^^^^^^^^^^^^^^^

Mode 2 is legal for any S. The context holds one filter b^(j) that every survivor of
step j uses, so r_j = z_j = sat_12(rnd(Σ_{i<N_f} b_i^(j)·x_j[i], 14)) for every source.
The filter is adapted decision-directed from the best survivor. Let d*_j be the best
state after step j (see Best state), and ε*_j the ε of its winning branch. One update is
made per step, and it reaches the output two symbols later:

- b^(0) = b^(1) = the start taps
- b_i^(j) = sat_16(b_i^(j-1) - rnd(α·(ε*_(j-2)·conj(x_(j-2)[i])), 16)) for j ≥ 2

Step j forms b^(j+1) and z_(j+1), so the filter that a burst reports after its last step
j is b^(j+1). The delay lets the output of symbol j + 1 be formed while step j runs,
because the best state of step j - 1 is known by then. The channel estimator and the
phase loop stay per survivor.

With two antennas the context holds one filter b_a^(j) per antenna. Each is updated by
the rule above from ε*_(a,j-2), the ε_a of the best state's winning branch, over
x_(a,j-2), and gives z_(a,j) for every source.

Filter counting and f_0
^^^^^^^^^^^^^^^^^^^^^^^

Saturation is counted as for the channel taps. In mode 1 each destination whose tap
update saturates any component counts one event, and each destination whose z(d)
saturates counts one more. In mode 2 each b^(j) whose update saturates any component
counts one event, and each z_j that saturates counts one. Outputs written at INIT count
in the same way (S events in mode 1 when the start output saturates, one in mode 2).

A two-antenna context counts the two antennas together. In mode 1 a destination counts
one event when any tap component of either antenna saturates, and one more when z_0(d) or
z_1(d) saturates. In mode 2 a step counts one event when the update of b_0^(j) or b_1^(j)
saturates, and one when z_(0,j) or z_(1,j) saturates. At INIT the start outputs count one
event per survivor in mode 1, and one in mode 2, when either antenna's start output
saturates.

While the filter adapts (mode 1 or 2 with α > 0), the channel tap f_0 keeps the value
that INIT wrote: the LMS update copies f_0 and updates f_1 .. f_L only, and RLS leaves
f_0 out of its regressor. Otherwise the filter and f_0 would both shrink toward zero
together. With α = 0 or the filter bypassed, every channel tap adapts as usual. In a
two-antenna context the same holds for f_(0,0) and f_(1,0).

Rotation
~~~~~~~~

Every source survivor s rotates r_j by its own phase θ(s). With the table index
``idx = ((θ + 2^13) >> 14) mod 1024``, ``C = COS[idx]`` and ``S = SIN[idx]``, where
``COS[i] = floor(16384·cos(2πi/1024) + 0.5)`` and ``SIN[i] = floor(16384·sin(2πi/1024) + 0.5)``:

- y'.re = rnd(r.re·C + r.im·S, 12)
- y'.im = rnd(r.im·C - r.re·S, 12)

In a two-antenna context both samples r_(0,j) and r_(1,j) of the source are rotated by
these lines with the same C and S, which gives y'_0 and y'_1.

Timing epoch
~~~~~~~~~~~~

With ``TIMING.enable`` set, every survivor s keeps its own sampling instant. It holds the
epoch τ(s), the drift δ(s) (the change of τ per symbol) and the timing detector value
φ_t(s) of its last step, and the sample r(s) and derivative r'(s) that its next step will use. Step j
rotates r(s) as its r_j, and the interpolated sample stands for s(2j + τ(s)). The timing
epoch works with the front filter bypassed only (see the build check reasons).

A two-antenna survivor has one τ(s), δ(s) and φ_t(s), and the sample r_a(s) and derivative
r'_a(s) of each antenna. Both antennas are interpolated at the same point by the same
rules, each from its own samples s_a.

**Samples.** Samples are taken as s(m) = 0 for m < 0 and for m ≥ 2N, where N is the burst's
symbol count (see Bursts), so the dropped last sample of an odd count and every sample of
a later burst read as 0.

**Predicted epoch.** In every TRAIN, DATA and TAIL step j, each source s first applies the
loop update of its last step and then predicts its next epoch:

- δ' = sat_24(δ(s) - rnd(γ_t2·φ_t(s), 8))
- t = τ(s) + δ' - γ_t1·φ_t(s), formed exactly
- τ' = t clamped to -2^23 .. 2^23 - 1

Here γ_t1 and γ_t2 are the two fields of ``TIMING_GAIN``. A source whose δ' saturates or
whose t is clamped counts one saturation event for the context. Every source of the step
counts, valid or not, and exactly once per step, also when its candidates span several
issue cycles.

**Interpolator.** The sample of step j + 1 is interpolated at the point 2(j + 1) + τ'. Its
integer part is i = 2j + 2 + (τ' >> 22), an arithmetic shift, so i runs from 2j to 2j + 3,
and its fraction is μ = (τ' >> 10) mod 4096, a 12-bit unsigned value (μ/4096 of a sample).
With x_m = s(i + m) for m = -1 .. 2, per component, the cubic is the four-point
Catmull-Rom interpolator, whose coefficients are twice the usual ones:

- a_3 = -x_(-1) + 3·x_0 - 3·x_1 + x_2
- a_2 = 2·x_(-1) - 5·x_0 + 4·x_1 - x_2
- a_1 = x_1 - x_(-1)
- a_0 = 2·x_0

The sample and its derivative in τ are evaluated by Horner's rule in μ, per component:

- h_2 = a_2 + rnd(a_3·μ, 12), h_1 = a_1 + rnd(h_2·μ, 12), h_0 = a_0 + rnd(h_1·μ, 12)
- r_next = sat_12(rnd(h_0, 1))
- g_1 = 2·a_2 + rnd(3·a_3·μ, 12), g_0 = a_1 + rnd(g_1·μ, 12)
- r'_next = sat_16(g_0)

r'_next is twice the derivative of the interpolated sample in sample units per T/2 sample,
so it has one fraction bit. Neither saturation is counted. At μ = 0 the sample is exactly
s(i). Because the coefficients depend only on the integer part, the block forms four sets
per step (for τ' >> 22 = -2, -1, 0 and 1) from the seven samples s(2j - 1) .. s(2j + 5),
and every source evaluates the set of its own integer part. With two antennas each antenna
has its own four sets, and a source evaluates both antennas with the same i and μ.

**Loop update.** Destination d of step j, with winner w and the winner's error ε in the
frame ahead of the rotator (exactly as ε of Front filter, from w's θ), stores:

- φ_t(d) = sat_16(rnd(ε.re·r'(w).re + ε.im·r'(w).im, 2)), with the derivative r'(w)
  that came with the sample that w rotated in this step
- τ(d) = τ'(w), δ(d) = δ'(w), and r(d), r'(d) from r_next and r'_next of w

The saturation of φ_t is not counted.

With two antennas the detector sums both antennas exactly before its one rounding:

- φ_t(d) = sat_16(rnd(Σ_a (ε_a.re·r'_a(w).re + ε_a.im·r'_a(w).im), 2))

and r_a(d), r'_a(d) are r_next and r'_next of w for each antenna. For example, ε_0 = (6, -8)
with r'_0(w) = (-35, 14) and ε_1 = (5, 6) with r'_1(w) = (21, 9) give the terms -322 and
159, so φ_t(d) = rnd(-163, 2) = -41. Rounding each antenna's term first would give
-80 + 40 = -40.

So the destination's next step uses the winner's predicted sample, and the correction of
this step's error acts one symbol later through φ_t(d). φ_t is the gradient of \|ε\|²/2 in
τ, scaled, and the loop descends it. Written per step, the drift takes
δ ← δ - rnd(γ_t2·φ_t, 8) and the epoch τ ← τ + δ - γ_t1·φ_t with the new δ, a
second-order loop like the phase loop, and each update reaches the sample one symbol
after the error it comes from. For a timing error Δτ in T/2 samples the detector gives
about φ_t ≈ 2·\|r'\|²·Δτ, where \|r'\| is the magnitude of the signal's derivative in sample
units per T/2 sample. For example, \|r'\|² = 290 makes γ_t1 = 362 a proportional step of
0.05 of the error (362·580/2^22 of a T/2 sample per unit of Δτ) and γ_t2 = 1851 an
integral step of 0.001 (1851·580/2^30). With two antennas \|r'\|² is the sum over both, so
antennas of equal power double the detector slope and the same loop needs half the gains.

**INIT.** INIT writes τ = τ_0 and δ = δ_0 (see INIT values) and φ_t = 0 in every slot, and
the first sample and derivative r_0 and r'_0 by the interpolator above at the point τ_0,
that is with j = -1 and τ' = τ_0 (no prediction and no count). These use s(-3) .. s(3),
which are 0 and the samples of symbols 0 and 1. Every survivor of a burst therefore starts
with the same values. A two-antenna context forms r_(a,0) and r'_(a,0) of both antennas in
the same way.

**FINAL.** The terminal survivor reports its stored τ, which is the epoch of the sample its
next step would have used, and δ' = sat_24(δ - rnd(γ_t2·φ_t, 8)), the drift after the last
update. This saturation is not counted. A burst whose INIT wrote the slots but whose first
step has not run (short, or aborted early) reports τ_0 and δ_0.

Branch error and metric
~~~~~~~~~~~~~~~~~~~~~~~

The source's tail holds its last seven symbol labels (three in the small build), label 1
being the newest. â_i is the point of tail label i. The residual ISI of source s is
``isi = Σ_{i=1..L} f_i(s)·â_i`` in Q.13. For a candidate symbol a:

- e = sat_16(rnd(y'·2^11 - isi - f_0(s)·a, 11)) per component
- d2 = e.re² + e.im²
- bm = min(4095, d2 >> bm_shift)

In a two-antenna context every antenna has its own residual ISI over the same tail,
isi_a = Σ_{i=1..L} f_(a,i)(s)·â_i, and a candidate has one error per antenna. Here the
subscript a names the antenna and a alone is the candidate symbol:

- e_a = sat_16(rnd(y'_a·2^11 - isi_a - f_(a,0)(s)·a, 11)) per component, for a = 0 and 1
- d2_a = e_a.re² + e_a.im²
- bm = min(4095, (d2_0 + d2_1) >> bm_shift), with the sum formed exactly before the shift

The subset minimum, the ACS and the soft output take this bm wherever they use a branch
metric, and the error of a candidate is the pair e_0, e_1. As for one antenna, a saturated
e_a or bm is not counted. With antennas of equal power the sum is about twice the d2 of
one antenna, so bm_shift one higher keeps the metric scale of a one-antenna context. When
both antennas get the same samples and the same taps, the sum is exactly 2·d2 and
(2·d2) >> (bm_shift + 1) equals d2 >> bm_shift, so with the phase and timing gains at 0
such a context gives exactly the symbols, LLRs and taps (in both halves) of the one-antenna
context.

For example, take a two-antenna QPSK context with L = 1 and bm_shift = 4, a source whose
tail label 1 is 2 (â_1 = (-17, -17)) and the candidate with label 0 (a = (17, 17)). The
taps are about 0.9 + 0.15j and 0.3 - 0.1j on antenna 0 and -0.3 + 0.7j and 0.2 + 0.2j on
antenna 1. Values are (re, im) in their stored units.

.. list-table::
   :header-rows: 1

   * - antenna
     - f_(a,0)
     - f_(a,1)
     - y'_a
     - isi_a
     - f_(a,0)·a
     - e_a
     - d2_a
   * - 0
     - (7373, 1229)
     - (2458, -819)
     - (30, 50)
     - (-55709, -27863)
     - (104448, 146234)
     - (6, -8)
     - 100
   * - 1
     - (-2458, 5734)
     - (1638, 1638)
     - (-63, 6)
     - (0, -55692)
     - (-139264, 55692)
     - (5, 6)
     - 61

For antenna 0, e.re = rnd(30·2048 + 55709 - 104448, 11) = rnd(12701, 11) = 6. The sum is
d2_0 + d2_1 = 161, so bm = 161 >> 4 = 10. Shifting each antenna before the sum would give
6 + 3 = 9, which is not the rule.

The sum weighs the two antennas alike. It is maximal-ratio combining only when both
antennas carry the same noise power, so the channelizer upstream must scale each antenna
to the same noise power.

Candidate validity
~~~~~~~~~~~~~~~~~~

A candidate (source s, branch label x, parallel index p) is allowed in a DATA step. In a
TRAIN step only the candidate whose symbol label equals the known preamble symbol is
allowed. In a TAIL step only candidates with branch label x equal to the known tail label
are allowed, and p is free. Forcing the branch label rather than a symbol lets a coded
burst terminate from whatever state its data ended in.

Subset minimum
~~~~~~~~~~~~~~

For each source and branch label, the P candidates are ordered by (allowed first, bm
ascending, p ascending). The first one gives bm, p, e and the symbol label of the branch,
and the branch is allowed when it is (with two antennas, e is the pair e_0, e_1 of that
candidate). The other parallel symbols take no part in the
recursion, but Soft output below uses their own branch metrics.

Add, compare, select
~~~~~~~~~~~~~~~~~~~~

Destination d has U candidates, one from each predecessor p_y with branch label
x = d mod U. Candidate y is valid when p_y is a valid survivor and its branch is allowed,
and its metric is c_y = (m(p_y) + bm) mod 2^18. Metric a precedes metric b when
``(a - b) mod 2^18 >= 2^17``.

- When at least one candidate is valid, the winner is the first valid candidate in the
  order (metric, then lower y). The runner-up is the next valid one. The new survivor is
  valid.
- When no candidate is valid, the winner is y = 0 and the new survivor is invalid.

The new metric m(d) is c_win. The path metric width follows the rule
(D_max + 1)·4095 < 2^17 with D_max = ceil(n/k) ≤ 8, so the candidates of valid survivors
always compare correctly.

Best state
~~~~~~~~~~

After each step, the best state is the first valid destination in the order (metric,
then lower state number). When no destination is valid, the best state is 0.

Survivor update
~~~~~~~~~~~~~~~

Destination d copies the state of its winning predecessor s = p_win and updates it with
the winning symbol a (label l) and error e:

- tail(d) = (tail(s) << 4) | l, keeping seven labels (three in the small build)
- LMS estimator: for i = 0 .. L, with â_0 = a,
  ``f_i(d) = sat_16(f_i(s) + rnd(μ·(e·conj(â_i)), 14))`` per component. Taps above L are
  copied. With the estimator set to fixed, every tap is copied. While the front filter
  adapts, i starts at 1 (see Filter counting and f_0).
- front filter in mode 1: b(d) and z(d) as in Per-survivor filter
- ŝ = y'(s) - e, formed exactly in 17 bits, and φ = sat_16(rnd(y'.im·ŝ.re - y'.re·ŝ.im, 6))
- θ(d) = (θ(s) + ω(s) + rnd(γ1·φ, 2)) mod 2^24
- ω(d) = sat_24(ω(s) + rnd(γ2·φ, 10))
- timing epoch, when enabled: φ_t(d), τ(d), δ(d), r(d) and r'(d) as in Timing epoch

A tap update that saturates any component counts one saturation event for the context,
and every destination counts, valid or not. The saturation of φ and ω is not counted.
Register values for a normalized LMS step μ_n are about ``μ = μ_n·2^25/576``, so 0.01 is
583. With points of magnitude 24 the detector gives φ ≈ 144·Δθ for a phase error Δθ in
radians, so the gains are γ1 ≈ γ1_n·74168 and γ2 ≈ γ2_n·18986000 for normalized loop
gains, and γ1_n = 0.1 gives 7417. For the front filter, α ≈ μ_n·2^28/(N_f·P) for a
sample power P per component pair (576 for a unit channel), so μ_n = 0.01 with 16 taps
gives 291.

In a two-antenna context the T taps of a survivor (T = 8 large, 4 small) hold both
antennas. Antenna a's tap i is tap a·T/2 + i of the list, which is also the order of
``INIT_TAPS``, ``SAVED_TAPS`` and the status beats (see Status beats for an example), so
antenna 1's taps begin at ``INIT_TAPS`` 0x050 in the large build and 0x048 in the small
build. The taps of an antenna above L are copied, like the taps above L of one antenna. The
destination updates both antennas from the same winning symbol and tail, with the errors
of the winning candidate:

- LMS estimator: for a = 0 and 1 and i = 0 .. L,
  ``f_(a,i)(d) = sat_16(f_(a,i)(s) + rnd(μ·(e_a·conj(â_i)), 14))`` per component, with i
  from 1 while the front filter adapts
- ŝ_a = y'_a(s) - e_a, formed exactly, and
  φ = sat_16(rnd(Σ_a (y'_a.im·ŝ_a.re - y'_a.re·ŝ_a.im), 6)), the sum formed exactly before
  the rounding
- θ(d) and ω(d) from this φ by the rules above
- front filter in mode 1 and timing epoch as in their sections

A destination counts one saturation event when any tap component of either antenna
saturates. The phase detector of a two-antenna context with antennas of equal power gives
about twice φ, so the same loop needs half the gains, while μ and α keep their meaning per
antenna.

For example, let the candidate of the example in Branch error and metric win, with
μ = 583 (0.01). Its errors e_0 = (6, -8) and e_1 = (5, 6) update the taps of each antenna
over the same regressor â_0 = (17, 17) and â_1 = (-17, -17):

.. list-table::
   :header-rows: 1

   * - tap
     - old value
     - e_a·conj(â_i)
     - rnd(μ·(e_a·conj(â_i)), 14)
     - new value
   * - f_(0,0)
     - (7373, 1229)
     - (-34, -238)
     - (-1, -8)
     - (7372, 1221)
   * - f_(0,1)
     - (2458, -819)
     - (34, 238)
     - (1, 8)
     - (2459, -811)
   * - f_(1,0)
     - (-2458, 5734)
     - (187, 17)
     - (7, 1)
     - (-2451, 5735)
   * - f_(1,1)
     - (1638, 1638)
     - (-187, -17)
     - (-7, -1)
     - (1631, 1637)

The phase detector takes ŝ_0 = (30, 50) - (6, -8) = (24, 58) and ŝ_1 = (-63, 6) - (5, 6) =
(-68, 0). Its terms are 50·24 - 30·58 = -540 and 6·(-68) - (-63)·0 = -408, so
φ = rnd(-948, 6) = -15. Rounding each antenna's term first would give -8 - 6 = -14.

RLS estimator
~~~~~~~~~~~~~

A context with the RLS estimator keeps, next to its taps, one Hermitian 4 × 4 matrix P
per survivor. We store the upper triangle: four real diagonal entries p_ii and six complex
entries p_ij (i < j), each component a 32-bit signed integer with 36 fraction bits, so
P = p·2^-36. Entries below the diagonal are conj(p_ji). The channel model is
y' = Σ f_i·a_i, and destination d takes its winner s's taps and P and updates them with the
winning symbol and error, exactly as an LMS destination does, but with the gain
k = P·a / (w + aᴴ·P·a) in place of μ·a.

The active set A holds the taps i = 0 .. L that adapt. It is every such tap when the front
filter is bypassed. While the front filter adapts (FF mode 1 or 2 with a front-filter μ
above 0), f_0 is held and tap 0 is left out of A. The regressor is a_i = â_i of the LMS rule (a_0 the winning symbol's
point, a_i the point of the winner's tail label i) for i in A, and 0 otherwise. Every
sum below runs over A only. All values are exact integers until a rounding is named.

1. u_i = Σ_j p_ij·a_j for i in A, complex, using p_ij = conj(p_ji) for j < i.
2. s = Σ_i (a_i.re·u_i.re + a_i.im·u_i.im), which is aᴴ·P·a with 36 fraction bits.
3. d = forget·2^20 + max(s, 0). The forgetting factor w = forget/2^16 appears here with
   36 fraction bits. A negative s can only come from a P that has lost positive
   definiteness in fixed point, and it is replaced by 0, so d ≥ w and the reciprocal is
   always defined.
4. (y, t) = RECIP(d), defined below. 1/d is y·2^(12-t) in units of 2^-36.
5. û_i = rnd(u_i, 8) per component, which is P·a with 28 fraction bits.
6. k_i = rnd(û_i·y, t - 12) per component, the gain with 28 fraction bits.
7. For every i ≤ j in A, per stored component (only the real part on the diagonal):

   - t_ij = k_i·conj(û_j), so t_ij.re = k_i.re·û_j.re + k_i.im·û_j.im and
     t_ij.im = k_i.im·û_j.re - k_i.re·û_j.im
   - m_ij = p_ij - rnd(t_ij, 20)
   - p_ij(d) = rnd(m_ij·v, 23), where v is the reciprocal of w below

   A diagonal result is then clamped to 0 .. 2^31 - 1, and an off-diagonal component to the
   signed 32-bit range. Entries with i or j outside A are copied.
8. For i in A, ``f_i(d) = sat_16(f_i(s) + rnd(e·conj(k_i), 17))`` per component, with
   (e·conj(k)).re = e.re·k.re + e.im·k.im and (e·conj(k)).im = e.im·k.re - e.re·k.im.
   Taps outside A are copied.

In a two-antenna context both antennas share the regressor, so steps 1 to 7 run once per
destination and P, u, s, d, k and the P update are shared. Step 8 runs for each antenna
with its own error, ``f_(a,i)(d) = sat_16(f_(a,i)(s) + rnd(e_a·conj(k_i), 17))`` for i in
A, and A is the same set for both antennas (f_(0,0) and f_(1,0) are both left out while
the front filter adapts).

RECIP(d) takes a positive integer d and returns a mantissa y with 24 fraction bits and the
exponent t, where t is the bit position of the leading one of d (2^t ≤ d < 2^(t+1)):

- x = floor(d / 2^(t-23)), so 2^23 ≤ x < 2^24 (for the d above t is at least 35)
- seed y_0 = 2^8·T[floor(x / 2^17) - 64] from the 64-entry table
  ``T[i] = floor(2^23 / (129 + 2i) + 1/2)``, which is 2^16 over the middle of the index
  interval (T[0] = 65028, T[63] = 32897)
- two Newton steps, for n = 0 and 1: h = rnd(x·y_n, 23) and
  y_(n+1) = rnd(y_n·(2^25 - h), 24)
- the result is y = y_2. It is within 2^-23 of 2^47/x.

The reciprocal of the forgetting factor is v = y from RECIP(forget·2^20), for which t is
always 35 and x = forget·2^8, so v is 1/w with 23 fraction bits (v = 9586981 for forget =
0xE000, 8396808 for 0xFFC0). It depends only on the record and is the same for every
destination of a step.

Per destination, a tap that saturates or a P entry that is clamped counts one saturation
event, the same single event that an LMS tap update counts, and with two antennas this
is one event for the taps of both antennas and P together. The forgetting factor must lie
in 0xE000 .. 0xFFC0 (w from 0.875 to 0.99902), and a commit with an RLS record outside
that range is refused with reason 10. The upper limit keeps the steady-state P, about
(1 - w)/\|a\|² on each axis, above 2^15 in stored units. Because every stored entry is
in range and d ≥ 0.875·2^36, u, s, k and m fit in 40, 48, 32 and 45 signed bits, so no
intermediate value wraps and k needs no saturation.

At INIT every survivor's P is δ·I, with p_ii = MU[15:0]·2^15 and every off-diagonal entry
0, so δ = μ·2^-21 and μ = 20972 gives δ = 0.01. P is restored instead from the saved
state only when the taps come from the saved state (see INIT values) and the burst that
last wrote the saved state of the context ran RLS. Otherwise it starts from δ·I, also
when the taps come from a saved state of a burst without RLS. A converged P is therefore
never paired with taps that restart from ``INIT_TAPS``, which would keep its small gain
and slow the taps' return to the channel. The FINAL step saves the best survivor's P
together with its taps, phase and frequency, under the same rule as the taps.

For example, a 2-tap BPSK context (L = 1) with P = δ·I, δ = 0.01 (p_ii = 687,210,496),
forget = 0xF800 and a = (24, -24) gives u = (16,493,051,904, -16,493,051,904), s =
791,666,491,392 and d = 858,238,484,480. RECIP gives t = 39 and y = 10,746,863, so
û_0 = 64,425,984 and k_0 = rnd(64,425,984·10,746,863, 27) = 5,158,612, which is 0.0192,
the floating-point δ·24/(w + 11.52).

With two antennas the same k_0 and k_1 = -5,158,612 serve both. Say antenna 0 starts from
f_(0,0) = (8192, 0) with the error e_0 = (40, -12), antenna 1 from f_(1,0) = (4096, 2048)
with e_1 = (-20, 32), and both f_(a,1) from 0. Then rnd(e_0·conj(k_0), 17) = (1574, -472)
and rnd(e_1·conj(k_0), 17) = (-787, 1259), so f_(0,0) becomes (9766, -472) and f_(1,0)
becomes (3309, 3307). Because k_1 = -k_0, f_(0,1) becomes (-1574, 472) and f_(1,1)
becomes (787, -1259). P is updated once, exactly as for one antenna.

INIT values
~~~~~~~~~~~

The INIT step writes every slot of the context. Metrics are 0. With a trained start only
``init_state`` is valid, and with a blind start every state is valid. Tails are label 0.
θ and ω come from the saved state when ``from_saved`` is set and a saved state exists
for the context, and otherwise from ``INIT_PHASE`` and ``INIT_FREQ``. The taps come from
the saved state when, in addition, the saved state was written with the context's own
antenna count, that is when ``SAVED_ANTENNAS`` bit 0 equals ``EST.two_antennas``, and
otherwise from ``INIT_TAPS``. An RLS context also writes P as described under RLS
estimator, so P comes from the saved state only together with the taps.

With the timing epoch enabled, τ_0 and δ_0 come from the saved state when ``from_saved``
is set, a saved state exists and it holds an epoch (``SAVED_TIMING`` bit 0), and otherwise
from ``INIT_EPOCH`` and ``INIT_DRIFT``. The antenna count plays no part in this rule, nor
in the rule for θ and ω.

In filter modes 1 and 2 the INIT step also writes the filter. The start taps are the saved
filter taps when ``from_saved`` is set, the saved state holds filter taps and its antenna
count matches as for the channel taps, otherwise ``FF_INIT_TAPS`` when ``FF.init`` is set,
and otherwise a unit tap: b_1 = 1.0 (16384, 0) and every other tap 0, so an untrained
filter passes s(2j) as the bypass does. In mode 1 every slot gets the start taps and the
first output z_0 = sat_12(rnd(Σ_{i<N_f} b_i·x_0[i], 14)) of those taps, and in mode 2 the
context's filter is set the same way. x_0 holds s(1) and s(0), and zeros. In a
two-antenna context the unit tap is b_(a,1) = 1.0 on each antenna, which is entries 1 and
F/2 + 1 of the filter list (1 and 9 in the large build, 1 and 5 in the small build), and
every antenna gets its own first output z_(a,0) from x_(a,0), which holds s_a(1) and
s_a(0).

The FINAL step of a burst that is neither short nor aborted writes the saved state from
the terminal survivor: its channel taps, θ and ω, and in filter modes its filter taps (in
mode 2 the context's filter b^(N)) with ``SAVED_FF`` set. A burst in bypass saves zero
filter taps with ``SAVED_FF`` clear, so a later burst that starts from it takes its
filter from ``FF_INIT_TAPS`` or the unit tap. In the same way a burst with the timing epoch
saves the terminal survivor's τ and δ' with ``SAVED_TIMING`` set, and a burst without it
saves τ = δ = 0 with ``SAVED_TIMING`` clear. The same FINAL step sets ``SAVED_ANTENNAS``
bit 0 when the burst had two antennas and clears it when it had one. The saved taps and
filter taps keep the list order of the burst that wrote them.

``SAVED_ANTENNAS`` is cleared by ``rst_n`` and changes only when a FINAL step writes the
saved state. A CTRL write with bit 1 (reset) set keeps the saved state, and the count
stays with it, because it describes the order of the saved tap list. When the saved state
was last written by a two-antenna burst, a one-antenna burst with ``from_saved`` therefore
starts its channel taps from ``INIT_TAPS`` and its filter taps from ``FF_INIT_TAPS`` or the
unit tap, before and after a context reset alike, and never takes antenna 1's taps as its
own. θ, ω and the timing values follow their own rules, so they are restored even when the
taps restart. Software that changes the antenna count and wants the burst to start from
``INIT_PHASE`` as well clears ``from_saved`` for that burst.

Bursts
------

A burst is every sample of one context up to and including the beat with TLAST. The
number of symbols is N = floor(samples / 2). The burst runs one step per symbol after an
INIT step and ends with a FINAL step.

.. list-table::
   :header-rows: 1

   * - step
     - symbols
     - what it does
   * - INIT
     - none
     - writes every survivor slot as above
   * - TRAIN
     - 0 .. pre_len - 1
     - forces the known preamble symbol
   * - DATA
     - pre_len .. N - tail_len - 1
     - ordinary step, the only symbols that are output
   * - TAIL
     - N - tail_len .. N - 1
     - forces the known tail label
   * - FINAL
     - none
     - reads the best survivor for the status beats and the saved state

A burst starts once its context accepts samples (see Ingress flow control), the traceback
of every block of the context's previous burst has started (a walker has taken it, see
Traceback), and the first place of the
burst is queued. From then until its FINAL step issues, or until it ends as a short burst,
it is the context's current burst. A sample counts as queued once the place that holds it
has been written into the context's queue, as Ingress flow control describes.

A step is issued only when the queue holds the samples of the symbol and of the next
tail_len symbols (the next max(tail_len, 1) symbols in filter modes 1 and 2, and the next
max(tail_len, 2) symbols with the timing epoch), or the burst's TLAST is queued. INIT
waits for samples only with the timing epoch, and then in the same way for the samples of
symbols 0 and 1 or the burst's TLAST. INIT in filter mode 1 or 2 reads the samples of
symbol 0 (x_0 of Front filter), which are queued when the burst starts, and INIT in bypass
reads none. In every mode INIT takes the samples at or beyond 2N as 0, so a burst of one
sample starts its filter from x_0 = 0, and an INIT that issues after its burst was aborted
takes every sample as 0. Whether a burst has the timing epoch is decided by the
configuration that its INIT takes, the frozen one when a commit is waiting. The type of
every step is therefore known when it is issued.

A burst with N < pre_len + tail_len + 1 is short. Once its TLAST is queued no further step
issues, its remaining samples are removed from the queue, and it sends no data beats.
Because a short burst may have run some TRAIN steps before its end was known, its status
beats carry metric 0, the phase, frequency and taps that its INIT step wrote (filter taps,
τ_0 and δ_0 included), lock 0 and the short flag, and it does not change the saved state.
Its saturation flag (bit 28) is 0 as well, because the saturation events of its last TRAIN
steps can still be on their way when its end is known. Those events still count in
SATURATION and set ERR bit 5.
A burst with an odd sample count never uses its last sample, which is removed when the
burst ends, and carries the odd flag. The samples removed in either case are not dropped
samples and count in no drop counter. Neither case hangs the context.

Because a burst starts only after every traceback block of the previous burst of the same
context has started, and a frozen configuration becomes active exactly at INIT, a burst is
decoded and output entirely with the configuration that was active at its INIT.

Output
------

Data beats
~~~~~~~~~~

Every DATA symbol produces one data beat with ``tuser = 0`` and ``tlast = 0``.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - symbol label (unused high bits are 0)
   * - 9:4
     - LLR of label bit 0
   * - 15:10
     - LLR of label bit 1
   * - 21:16
     - LLR of label bit 2
   * - 27:22
     - LLR of label bit 3
   * - 31:28
     - 0

An LLR is positive when the bit is more likely 0. LLRs of bits beyond log2 M are 0. With
``sova_win = 0`` every LLR has magnitude 31 and the sign of the decided bit. With
``sova_win`` above 0 the magnitude is the bit's reliability from Soft output below.

Traceback
~~~~~~~~~

The decided symbols come from block traceback. The DATA symbols of a burst are split into
blocks of 32 (the last one may be shorter). Symbols are counted from 0 at the first TRAIN
step. The traceback of a block starts at step e = min(j_last + d, N - 1), where j_last is
the block's last symbol and d = max(tb_depth, sova_win - 1), from the best state after
step e. A block is due once step e has issued and, when its start is clamped
(j_last + d > N - 1), the burst's TLAST is queued. Its traceback starts when a traceback walker takes it, which can be later while
the output is held and every walker's buffers are full. At every step j on the way back,
the path's state d_j gives the stored winner of that step: the symbol label of the winning
candidate is the decided symbol of step j, and d_(j-1) is the winning predecessor p_y.
Blocks of a context leave in order, and each block is sent in symbol order.

Soft output
~~~~~~~~~~~

With W = ``sova_win`` above 0, every data symbol gets a 5-bit reliability R per label bit
from a soft-output Viterbi update along the traceback. The decided labels do not change.

**Per-bit differences.** Take destination d of step j, its winner (y_w, p_w) and the
winner's label l_w. Every candidate (y, p) of d, including the parallel symbols that the
subset minimum passed over, has the metric c(y, p) = (m(p_y) + bm(y, p)) mod 2^18, where
bm(y, p) is that candidate's own branch metric. A candidate counts when p_y is a valid
survivor and the candidate itself is allowed (see Candidate validity). Its difference is

- Δ(y, p) = min(4095, (c(y, p) - c_win) mod 2^18)

Each candidate has a key κ(y, p). In an uncoded context (ν = 0) the key is y | (p << k),
and in a coded context it is the candidate's symbol label ``subset | (p << Z)``. The
winner's key is κ_w. For every label bit b below log2 M, the competitor of bit b is the
first counted candidate other than the winner with κ[b] ≠ κ_w[b] in the order (Δ, then
lower y, then lower p). Its scaled difference is

- D_b = min(31, Δ >> llr_shift)

and D_b = 31 when no candidate qualifies, in which case bit b has no competitor path.
``llr_shift`` is a field of the OUTPUT register (0 .. 7). Because a floor shift and a
clamp keep order, scaling before the minimum below gives the same result as scaling
after it.

The runner-up of Add, compare, select and the parallel difference are special cases of
this rule. With U = 2 and P = 1 the runner-up is the only other candidate, so every bit in
which its key differs has it as competitor with D_b = min(31, Δ_ru >> llr_shift), where
Δ_ru = min(4095, (c_ru - c_win) mod 2^18), and D_b = 31 when there is no valid runner-up.
With P = 2 the winner's other parallel symbol differs in the parallel bit, so when that
symbol is allowed the bit's difference is at most its branch metric minus the winner's.

In an uncoded context the low k key bits are the digit y, which is the branch label of
the earlier symbol that the decision settles (step j - n/k when k divides n). The bits
above k are the parallel index, which belongs to symbol j itself. In a coded context the
key is the label of symbol j.

**Competitor paths.** The competitor of bit b at step j on the surviving path has the
label λ_j = label(y_b, p_b) at step j and the state c_(j-1) = p_(y_b) before it. At every
earlier step i its label λ_i is the winner label that state c_i stored at step i, and
c_(i-1) is that winner's predecessor. The competitor path is therefore the traceback
from p_(y_b). A parallel competitor (y_b = y_w) rejoins the surviving path at once.

**Update.** Take a block with first symbol f, last symbol t and traceback start e as in
Traceback, with surviving states d_i and labels l_i. Every bit of every symbol i with
f ≤ i ≤ t starts at R_i[b] = 31. For every step j with f ≤ j ≤ e and every bit b below
log2 M, the competitor of bit b of entry (j, d_j) is compared with the surviving path at
every step i with max(f, j - W + 1) ≤ i ≤ min(j, t). Wherever λ_i and l_i differ in a bit
b', the update is R_i[b'] = min(R_i[b'], D_b). The data beat of symbol i carries
LLR_i[b] = R_i[b] when bit b of l_i is 0 and -R_i[b] when it is 1.

The update is a minimum, so the order of competitors does not matter. At step j itself a
competitor only lowers bits in which its own label differs, so it lowers bit b when the
key is the label (coded contexts, and parallel bits of uncoded ones) and nothing when b
is a digit bit of an uncoded context. Once a competitor path meets the surviving path
(c_i = d_i) it has the same labels and lowers nothing more.

**Special cases.**

- W = 1 takes only the competitors of the symbol's own step. In an uncoded context the
  digit bits then keep R = 31, because their competitors differ only at earlier steps, so
  W must exceed n/k for those bits to be soft.
- W = 64 follows each competitor over 64 steps, counting its start step.
- Competitors start only at steps up to e. A block with e < N - 1 has e ≥ t + W - 1 (see
  Traceback), so its windows are whole. In every block with e = N - 1, which can be up to
  three blocks of a burst when W is large, the windows of symbols above N - W are cut at
  N - 1, and competitors from the TAIL steps take part. For example, with pre_len =
  tail_len = 0, N = 40, tb_depth = 32 and W = 64, block 0 (symbols 0 to 31) has
  e = min(31 + 63, 39) = 39 and every one of its windows is cut.
- No path is followed below the block's first symbol f, which is at least pre_len. At
  the start of a burst and in a burst shorter than the window the window is simply cut
  there, and TRAIN steps never take part.
- A difference of 4095 gives D_b = 31 for every ``llr_shift``, so a saturated difference
  never lowers a reliability.
- A reliability of 0 gives LLR 0 whatever the decided bit.

**Example.** Uncoded QPSK with negligible ISI: n = 2, k = 2, Z = 2, L = 0, fixed taps
with f_0 = 1.0, θ = 0 with both loop gains 0, bm_shift = 4, llr_shift = 3 and W = 8. Data
symbol j - 1 receives 0.10+0.15j in units of the QPSK point component 17, that is the
sample (2, 3), and every other symbol is noiseless. The branch metrics of symbol j - 1 are 421, 557, 761 and 625 for
labels 0 to 3, so label 0 is decided. At step j the predecessor digit y is the label of
symbol j - 1, and the differences of the four candidates of the surviving state are 0, 136,
340 and 204. Bit 0 takes label 1 (D_0 = 17) and bit 1 takes label 3, the best label that
differs in bit 1 (D_1 = 25). Both competitor paths rejoin at step j - 2, and every
competitor of a noiseless step has D = 31. The data beat of symbol j - 1 therefore has
label 0 and LLRs +17 and +25. A rule that kept only the runner-up (label 1) would leave
bit 1 at 31.

Status beats
~~~~~~~~~~~~

After the last data beat of a burst the block sends 3 + T status beats, where T is the
build's tap count (8 large, 4 small). A context in filter mode 1 or 2 sends F more, where
F is the build's filter length (16 large, 8 small), and a context with the timing epoch
sends 2 more. They carry ``tuser = 1``, and the last has ``tlast = 1``.

.. list-table::
   :header-rows: 1

   * - beat
     - content
   * - 0
     - bits 17:0 final best metric, bit 24 lock, bit 25 short, bit 26 odd count, bit 27
       aborted, bit 28 saturation seen in the burst
   * - 1
     - bits 23:0 θ of the best survivor after the last step
   * - 2
     - ω of the best survivor, sign-extended to 32 bits
   * - 3 + i
     - tap f_i of the best survivor, re in bits 15:0, im in bits 31:16
   * - 3 + T + i
     - filter modes only: filter tap b_i, re in bits 15:0, im in bits 31:16. In mode 1
       it is the best survivor's own filter, and in mode 2 the context's filter b^(N)
       after the last step
   * - 3 + T, 4 + T
     - timing epoch only: τ and then δ' of the best survivor, sign-extended to 32 bits

Lock is asserted when tail_len > 0, every TAIL step ran, and the signed 18-bit difference
between the final best metric and the best metric after the last non-TAIL step is at most
``lock_thr·tail_len``. Short and aborted bursts report lock 0. An aborted burst reports
the best survivor after the last step that ran and does not change the saved state.

A two-antenna context sends the same number of status beats as a one-antenna context of
the same modes. Beat 3 + i carries tap i of the tap list and beat 3 + T + i entry i of the
filter list, in the order of Survivor update and Front filter. For example, a two-antenna
context of the large build with L = 2 in filter mode 1 with N_f = 6 sends 27 beats:

.. list-table::
   :header-rows: 1

   * - beats
     - content
   * - 3, 4, 5
     - f_(0,0), f_(0,1), f_(0,2)
   * - 6
     - antenna 0's tap 3, which keeps its start value (``INIT_TAPS`` at 0x04C or the
       saved tap 3)
   * - 7, 8, 9
     - f_(1,0), f_(1,1), f_(1,2)
   * - 10
     - antenna 1's tap 3, which keeps its start value (``INIT_TAPS`` at 0x05C or the
       saved tap 7)
   * - 11 .. 16
     - b_(0,0) .. b_(0,5)
   * - 17, 18
     - 0
   * - 19 .. 24
     - b_(1,0) .. b_(1,5)
   * - 25, 26
     - 0

In the small build (T = 4, F = 8) beats 3 and 4 carry antenna 0's taps 0 and 1 and beats
5 and 6 those of antenna 1. Because the count does not change, the output space that a
burst's FINAL step is granted does not change either.

Order
~~~~~

Beats of one context leave in symbol order, and the status beats of a burst follow its
last data beat. Beats of different contexts interleave in whole traceback blocks and
whole status records, and the order between contexts is free.

Ingress flow control
--------------------

Each context owns a queue of 32 places (64 samples) in both builds. A sample is one
48-bit beat, so a place holds both antennas' values of its two instants whatever the
context's antenna count. A place holds two consecutive samples of one burst, or alone the
last sample of a burst with an odd count.
Every accepted beat first enters one input register that all contexts share. The first
sample of a pair then waits beside the queue for its partner, and the beat that completes a
place (the second sample of a pair, or a TLAST beat) writes the place into the queue in the
cycle after its handshake. A sample is queued from the cycle after that write, which is the
second cycle after the handshake of the beat that completed its place unless that beat had
to wait in the input register for a free place. Each queue keeps its samples in arrival
order, and the steps of the context free places as they use them.

Room and ready
~~~~~~~~~~~~~~

``s_axis_room[c]`` is high in a cycle when P + K + 2 ≤ 32. P is the number of places of
context c in use in that cycle, and K is 1 while the input register holds a beat of context
c, whether that beat will be kept or dropped, and 0 otherwise. A first sample that waits
for its partner is not counted. Room is formed from registers alone, so a beat offered in a
cycle does not change the room of that cycle. A beat counts from the cycle after its
handshake, first in K and from the next cycle in P if it completed a place. Room therefore
falls in the cycle after the handshake of the beat that takes P + K + 2 above 32, and it can
rise again for a cycle when a first sample moves on from the input register.

``s_axis_tready`` is low only in reset and in a cycle in which the input register holds a
beat that completes a place of a context whose 32 places are all in use. A beat that is kept
waits there until a place of its context is freed. A beat that is dropped (see Drops)
leaves after that one cycle.

A sender that offers a beat for context c only in cycles in which ``s_axis_room[c]`` is
high, or was high in the cycle before (a sender that registers room), never sees
``s_axis_tready`` low outside reset, so one slow context never blocks the others. While
nothing leaves the queue of c, a sender that reads room in the same cycle stops with at most
31 places in use, and a sender that registers room with at most 32. Either of them gets 62
samples of one long burst into an empty queue before room stays low. The longest look-ahead
that the build check accepts (tail_len 16) needs 17 places, so a sender that waits for room
never keeps a step from issuing. A sender that ignores ``s_axis_room`` is still served
correctly, but a beat that waits in the input register holds back the beats of every
context behind it.

Drops
~~~~~

A context accepts samples while CTRL.enable is set and it has a frozen or an active
configuration. Every value of ``s_axis_tuser`` names a context of the build. The drop
rules use three terms:

- The current burst of a context is the burst that has started (see Bursts) and has not
  yet issued its FINAL step or ended as a short burst. Its INIT may still be waiting.
- The input of a context is in mid-burst from the handshake of a beat of that context
  without TLAST to the handshake of its next beat with TLAST, whether these beats are kept
  or dropped. The burst whose beats arrive then is the open burst. It is either the current
  burst or a later one.
- An aborted burst stops at the next step boundary and runs its FINAL step, and its status
  beats carry the aborted flag.

.. list-table::
   :header-rows: 1

   * - event
     - dropped
     - kept
   * - a beat arrives for a context that does not accept samples
     - the beat
     - nothing else changes
   * - disable: the context stops accepting samples because CTRL.enable is cleared
     - The current burst, if there is one, is aborted, and the rest of it is dropped: its
       samples in the queue, a first sample that waits for its partner and, when its TLAST
       has not arrived, every beat up to and including TLAST. Once its last symbol step has
       issued, the rest is at most the last sample of an odd count. When the input is in
       mid-burst with a burst other than the current one, that burst is dropped whole in
       the same way.
     - Every burst behind the current burst whose TLAST beat has arrived, also while that
       beat still waits for a place in the queue. These stay queued while the context is
       disabled and run once it accepts samples again.
   * - reset: CTRL is written with bits 0 and 1 set
     - The current burst, if there is one, is aborted, and the rest of it is dropped as
       for a disable.
     - Every other sample, the open burst included when it is not the current burst.
       With no current burst the reset changes nothing.
   * - enable: the context starts accepting samples, when CTRL.enable is set with a
       configuration present or when a commit passes for an enabled context that had none
     - When the input is in mid-burst, the rest of the open burst up to and including its
       TLAST.
     - The bursts that stayed queued through the disable.

A CTRL write with bit 1 set and bit 0 clear is a disable, and the reset adds nothing to it.
A reset while the context is disabled changes nothing in the queue. No write of bit 1
changes ``SAVED_ANTENNAS`` (see INIT values).

For example, take context 0 of the small build in bypass with pre_len = tail_len = 0 and
``m_axis_tready`` held low, so that its steps have stopped. Its queue holds the last 20
samples of burst A, TLAST included, and the first 40 samples of burst B. Clearing
CTRL.enable aborts A and drops these 60 samples. The last 30 beats of B, sent while the
context is disabled, are dropped on arrival. When enable is set again the input is no
longer in mid-burst, so burst C that follows is decoded on its own. DROPPED grows by 90 and
DROP_COUNT by 30. Once ``m_axis_tready`` rises, the output carries the data beats of the
blocks of A that were due when the disable took effect and the status beats of A with the
aborted flag,
then every beat of C, and nothing of B.

Every dropped sample counts once in DROPPED of its context and sets ERR bit 6 of the
context. A beat dropped because its context does not accept samples also counts in
DROP_COUNT and sets GLB_ERR bit 1, which includes the later beats of a burst that a disable
cut.

.. list-table::
   :header-rows: 1

   * - sample
     - DROPPED, ERR bit 6
     - DROP_COUNT, GLB_ERR bit 1
   * - beat that arrives while its context does not accept samples
     - yes
     - yes
   * - sample in the queue or first sample waiting for its partner, dropped by a disable,
       reset or enable (the last sample of an odd count included)
     - yes
     - no
   * - beat that arrives while its context accepts samples and that a disable, reset or
       enable rule drops
     - yes
     - no
   * - sample that a short burst leaves unused, or the last sample of an odd count removed
       when its burst ends
     - no
     - no

An aborted burst never carries the odd flag. A beat dropped on arrival is counted within
four cycles of its handshake. The samples that one disable, reset or enable drops from the
queue are counted one per cycle after it, in cycles in which no beat is dropped on arrival,
and the lower context number goes first when samples of several contexts wait.

A CTRL write acts in one cycle before its write response. A beat handshaked no later than
the later of the write's address and data handshakes arrives before that cycle, a beat
handshaked once the write response is valid arrives after it, and a beat in between can
fall on either side. An enable by a passing commit acts when its check passes. A disable or
reset that meets the FINAL step or the short end of the current burst either aborts the
burst or finds it finished, and its status beats show which.

Scheduling
----------

Ready contexts are served round-robin, one step at a time, with no idle cycle between
steps of different contexts. A context is ready when its next step's samples are queued
(see Bursts), it has no step in flight, its decision ring has a free row and its output
space is granted. A ready context waits for at most contexts - 1 steps of other contexts.
A step takes 2^(n - g + r) issue cycles, where g and r come from the build's lane count
(see the architecture document). A context with the RLS estimator has at most four
survivors per issue cycle (g ≤ 2), and a context in filter mode 1 has one (g = 0). A
context's next step issues after its previous step's last survivor write. The last write
lands 19 + 2^out cycles after the step's last issue cycle, where 2^out is the number of
select cycles of a butterfly group (U/G when G is below U, otherwise 1). The RLS update
takes 23 cycles longer, so an RLS context waits 23 cycles more between steps. The filter
writes of a mode-1 context land one cycle after the other units' writes, so its next step
issues one cycle later. For example, 16-state 16-QAM in filter mode 1 has G = 1 and
2^out = 16, so its next step can issue 36 cycles after its last issue cycle. A
two-antenna context has the same issue cycles per step as a one-antenna context of the
same configuration, and its writes land in the same cycles.

Registers
---------

Global registers sit at the bottom of the address space, and context c has a 1 KiB block
at ``0x1000 + c·0x400``. Every register is 32 bits wide and honours ``wstrb`` bytewise.
Every address names a 32-bit word, and the low two address bits are ignored. Reads of
unused addresses inside a block return 0 with OKAY. Writes to RO registers and to unused
addresses are answered OKAY and change nothing, and bits that no field names read 0.
Accesses to a context that the build does not have, or above the last block, return
SLVERR, and writes there have no effect.

.. list-table:: Global registers
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 0x464D4C01
   * - 0x004
     - BUILD0
     - RO
     - 15:0 states, 23:16 contexts, 31:24 lanes
   * - 0x008
     - BUILD1
     - RO
     - 3:0 taps, 8:4 filter taps, 20:16 M_max, 24 RLS, 25 timing epoch, 26 two-antenna
       combining
   * - 0x00C
     - GLB_ERR
     - W1C
     - 0 commit refused, 1 beat dropped for a context that does not accept samples,
       2 burst error, 3 abort, 4 saturation, 5 frozen write refused
   * - 0x010
     - GLB_IRQ_EN
     - RW
     - same bits as GLB_ERR
   * - 0x014
     - DROP_COUNT
     - RO
     - beats dropped because their context did not accept samples, saturating

.. list-table:: Context registers (offset inside the context block)
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - CTRL
     - RW / W
     - 0 enable, 1 reset (self-clearing), 2 commit (self-clearing)
   * - 0x004
     - STATUS
     - RO
     - 0 frozen, 1 active configuration present, 2 in burst, 3 check busy, 17:8 reasons
       of the last refused commit or enable
   * - 0x008
     - ERR
     - W1C
     - 0 commit or enable refused, 1 frozen write refused, 2 short burst, 3 odd count,
       4 aborted, 5 saturation, 6 sample dropped (any sample that DROPPED counts)
   * - 0x010
     - TRELLIS
     - pending
     - 2:0 log2 M, 7:4 n, 10:8 k, 14:12 Z, 19:16 ν, 22:20 L, 31:24 init_state
   * - 0x014
     - EST
     - pending
     - 1:0 estimator (0 fixed, 1 LMS, 2 RLS), 7:4 bm_shift, 8 blind, 9 from_saved,
       10 two_antennas (0 one antenna, 1 two), 31:16 forgetting factor (RLS only)
   * - 0x018
     - MU
     - pending
     - 15:0 μ (LMS step, or the RLS start value δ), 31:16 front-filter μ
   * - 0x01C
     - PHASE
     - pending
     - 15:0 γ1, 31:16 γ2
   * - 0x020
     - FF
     - pending
     - 1:0 mode (0 bypass, 1 per survivor, 2 shared), 8:4 taps N_f, 21:16 base (blocks
       of 16 filter slots), 24 init (start from ``FF_INIT_TAPS``)
   * - 0x024
     - BURST
     - pending
     - 6:0 pre_len, 12:8 tail_len, 22:16 tb_depth, 30:24 sova_win
   * - 0x028
     - OUTPUT
     - pending
     - 11:0 lock_thr, 18:16 llr_shift
   * - 0x02C
     - POOL
     - pending
     - 8:0 slot base (rows), 23:16 RLS base (rows of the RLS pool)
   * - 0x030
     - INIT_PHASE
     - pending
     - 23:0 θ
   * - 0x034
     - INIT_FREQ
     - pending
     - 23:0 ω
   * - 0x038
     - TIMING
     - pending
     - 0 enable (per-survivor timing epoch)
   * - 0x03C
     - TIMING_GAIN
     - pending
     - 15:0 γ_t1, 31:16 γ_t2 of the timing loop
   * - 0x040 .. 0x05C
     - INIT_TAPS
     - pending
     - tap i at 0x040 + 4i, re 15:0, im 31:16
   * - 0x060
     - INIT_EPOCH
     - pending
     - 23:0 τ_0
   * - 0x064
     - INIT_DRIFT
     - pending
     - 23:0 δ_0
   * - 0x080 .. 0x0A4
     - KNOWN
     - pending
     - eight 4-bit labels per word, entry j in bits 4(j mod 8)+3 : 4(j mod 8). Entries
       0 .. 63 are preamble symbols and 64 .. 79 are tail labels. TRAIN symbol j uses
       entry j, and TAIL step t, counted from 0 at symbol N - tail_len, uses entry 64 + t
   * - 0x0C0 .. 0x0FC
     - FF_INIT_TAPS
     - pending
     - filter start tap i at 0x0C0 + 4i, re 15:0, im 31:16 (taps 0 .. 15 large, 0 .. 7
       small)
   * - 0x100 .. 0x17C
     - SUBSET
     - pending
     - entries c·U + x, eight 4-bit subset labels per word as for KNOWN. The small build
       has entries 0 .. 63 (0x100 .. 0x11C), and the rest of its window is unused
   * - 0x200
     - BURSTS
     - RO
     - bursts ended, including short and aborted ones
   * - 0x204
     - SYMBOLS
     - RO
     - data beats sent
   * - 0x208
     - DROPPED
     - RO
     - samples dropped for this context (Ingress flow control, section Drops)
   * - 0x20C
     - SATURATION
     - RO
     - saturation events
   * - 0x210
     - LAST_METRIC
     - RO
     - final metric of the last burst
   * - 0x214
     - LAST_FLAGS
     - RO
     - bits 31:24 of the last status beat 0
   * - 0x280
     - SAVED_PHASE
     - RO
     - θ of the saved state
   * - 0x284
     - SAVED_FREQ
     - RO
     - ω of the saved state in bits 23:0, bits 31:24 read 0
   * - 0x288 .. 0x2A4
     - SAVED_TAPS
     - RO
     - saved taps, as INIT_TAPS
   * - 0x2A8
     - SAVED_FF
     - RO
     - 0 the saved state holds filter taps
   * - 0x2AC
     - SAVED_EPOCH
     - RO
     - τ of the saved state in bits 23:0, bits 31:24 read 0
   * - 0x2B0
     - SAVED_DRIFT
     - RO
     - δ of the saved state in bits 23:0, bits 31:24 read 0
   * - 0x2B4
     - SAVED_TIMING
     - RO
     - 0 the saved state holds an epoch and a drift
   * - 0x2B8
     - SAVED_ANTENNAS
     - RO
     - 0 the saved state was written by a two-antenna burst (cleared by ``rst_n``, written
       by every FINAL that writes the saved state, unchanged by CTRL, see INIT values)
   * - 0x2C0 .. 0x2FC
     - SAVED_FF_TAPS
     - RO
     - saved filter taps, as FF_INIT_TAPS

Counters are 32 bits and saturate. Every register but ID, BUILD0 and BUILD1 resets to 0.

SUBSET entries must be below 2^Z, KNOWN preamble labels below M and init_state below S,
and the build check does not test them. A tail label of U or more allows no candidate.

Configuration life cycle
~~~~~~~~~~~~~~~~~~~~~~~~

Registers marked pending form the pending copy. Writing CTRL.commit runs the build check
on the pending copy. When it passes, the copy is frozen (STATUS.frozen) and every write
to a pending register of that context is refused with SLVERR and sets ERR bit 1, until
the frozen copy is taken. It is taken at the context's next INIT and becomes the active
configuration. When the check fails, ERR bit 0 and GLB_ERR bit 0 are set, STATUS 17:8
gives the reasons and nothing else changes. A write whose response is formed in the same
cycle as the take is refused. The check takes at most 80 cycles, during which STATUS bit 3
is set and a second commit is ignored.

CTRL.enable is live and is not part of the pending copy. Setting it runs the pool check
again against every other context that is enabled, frozen or still owns rows, and a
failure leaves enable clear with ERR bit 0 and GLB_ERR bit 0. The write response of a
CTRL write that sets enable comes once this check has finished, so samples sent after the
response find the context enabled. A write that sets commit and enable together runs the
commit's check first and then the enable's. A context owns the union of its frozen range
and its active range, and both are compared on each side: the ranges of the context under
check with every range of each other context that is frozen, enabled or still has work in
flight. CTRL.reset aborts the current burst and drops what is left of it (see Ingress
flow control). Written with bit 0 set it leaves the context enabled, and it keeps every
configuration copy and the saved state with ``SAVED_ANTENNAS`` (see INIT values). Every
reason that applies is set in STATUS 17:8. A context enabled with no frozen or active
configuration drops its samples as a disabled context does.

.. list-table:: Build check reasons (STATUS 17:8)
   :header-rows: 1

   * - bit
     - refused when
   * - 8
     - log2 M is 0 or above the build, n above the build, k is 0 or above min(n, 4),
       Z above log2 M or below k, ν above n, or ν = 0 with Z ≠ k
   * - 9
     - L + 1 above the build's taps
   * - 10
     - estimator 3, or RLS with no RLS in the build, more than 4 taps, more than 64
       states or a forgetting factor outside 0xE000 .. 0xFFC0
   * - 11
     - front-filter mode 3, more taps than the build, fewer than 2 taps in mode 1 or 2, or
       mode 1 with S > 16
   * - 12
     - pre_len > 64, tail_len > 16, tb_depth of 0 or above 64, sova_win > 64
   * - 13
     - C·U above the build's table size
   * - 14
     - a pool range passes the end of its pool or overlaps a range owned by another
       context that is enabled, frozen or still has work in flight. When reason 8 is set,
       reason 14 may or may not be set.
   * - 15
     - a feature that this release does not contain is selected (see Features)
   * - 16
     - the timing epoch together with front-filter mode 1 or 2
   * - 17
     - two antennas with L + 1 above half the build's taps (4 large, 2 small), or two
       antennas in front-filter mode 1 or 2 with N_f above half the build's filter taps
       (8 large, 4 small)

Reason 17 is the only check that depends on the antenna count. A two-antenna RLS context
keeps the limits of reason 10, and a two-antenna context in bypass keeps those of reason
11 for ``FF.taps``. For example, a two-antenna context of the large build passes with
L = 3 and is refused with reason 17 alone with L = 4. In filter mode 1 or 2 it passes with
N_f = 8 and is refused with reason 17 with N_f = 9, and in bypass ``FF.taps`` up to 16
passes. In the small build the same limits are L = 1 and N_f = 4.

A context owns rows slot_base .. slot_base + S/G - 1 of the slot pool, where G is the
survivors per issue cycle of its geometry. The pool has 512 rows in the large build and
128 in the small build. A context whose record selects RLS also owns rows
rls_base .. rls_base + S/G - 1 of the RLS pool, which has 256 rows in the large build.
The small build has no RLS pool and checks no RLS range, so a record there that selects
RLS is refused with reason 10, and its RLS base never sets reason 14. Both ranges are
checked at commit and at enable in the same way, each against the ranges of its own pool. For example, a 64-state QPSK RLS context
has G = 4, so it owns 16 rows of each pool, and at most 16 such contexts fit the RLS
pool. A disabled context keeps its rows until its last survivor write has finished and
the walk of its last traceback block has ended, and it may keep them until that block's
last data beat has been sent.

A context in filter mode 1 also owns block ``FF.base`` of the filter pool, which holds 16
filter slots per bank. The pool has 16 blocks in the large build and 8 in the small
build. Reason 14 is set when the block is beyond the pool or another context in mode 1
that is enabled, frozen or still has work in flight owns the same block, at commit and
again at enable, like the slot range. Modes 0 and 2 own no block, and their ``FF.base``
is ignored.

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - configuration beyond the build, or a feature that this release does not contain
       (STATUS reasons 8 to 17)
     - commit refused, ERR bit 0, GLB_ERR bit 0, active configuration unchanged
   * - beat for a context that does not accept samples
     - beat accepted and dropped, DROP_COUNT, DROPPED and ERR bit 6 of the context,
       GLB_ERR bit 1
   * - short burst or odd sample count
     - status flag, ERR bit 2 or 3, GLB_ERR bit 2, no hang, no sample counted as dropped
   * - disable or reset during a burst
     - burst aborted at the next step boundary, a FINAL step runs, status beats with the
       aborted flag, ERR bit 4, GLB_ERR bit 3, samples dropped and counted as Ingress flow
       control (section Drops) gives
   * - write to a frozen configuration
     - SLVERR, ERR bit 1, GLB_ERR bit 5, configuration unchanged
   * - saturation of a counted quantity (see the sections)
     - saturates, SATURATION counter, ERR bit 5, GLB_ERR bit 4

An aborted burst sends the data beats of every block that was due when the abort took
effect, whether or not its traceback had started, and no data beat for any other block.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - register write and take of the frozen copy in one cycle
     - write refused with SLVERR
   * - write to a pending register while the check of a commit or enable of its context
       runs (STATUS bit 3)
     - write refused with SLVERR, ERR bit 1, GLB_ERR bit 5, as a frozen write is
   * - commit while the check of an earlier commit runs
     - ignored
   * - software write of GLB_ERR or ERR and a hardware event on the same bit
     - the event wins, the bit stays set
   * - CTRL.enable cleared while a step of the context is in flight
     - the step completes, the burst aborts at the next step boundary
   * - samples of two contexts
     - served in stream order, each context's queue in its own order
   * - saturation events of several units for one context in one cycle (for example the
       channel taps and the timing epoch)
     - every event counts
   * - CTRL.commit while the first samples of a burst arrive, before its INIT has issued
     - the burst may run with either configuration, so software commits between bursts
   * - read of a counter while it changes
     - either value
   * - CTRL.reset of a context and the FINAL step of its current burst
     - When the status beats carry the aborted flag, the saved state and
       ``SAVED_ANTENNAS`` are unchanged. Otherwise the FINAL step wrote the saved state,
       and ``SAVED_ANTENNAS`` gives the burst's antenna count.
   * - read of ``SAVED_ANTENNAS`` while a burst of the context is current or queued
     - The FINAL of that burst may still write it, so the value predicts the INIT choice
       of a later burst only when no burst of the context is current or queued.

Features
--------

.. list-table::
   :header-rows: 1

   * - feature
     - this release
   * - uncoded DFSE and RSSE, LMS estimator, per-survivor phase
     - contained
   * - coded contexts (ν > 0) with C·U up to the build's table size
     - contained
   * - RLS estimator
     - contained in the large build
   * - front filter modes 1 and 2
     - contained
   * - SOVA (sova_win > 0)
     - contained
   * - per-survivor timing epoch (``TIMING.enable``)
     - contained
   * - two-antenna combining (``EST.two_antennas``)
     - contained, BUILD1 bit 26 reads 1
