# Fennimore-MLSE

Fennimore-MLSE is a multi-context per-survivor-processing sequence detector in
SystemVerilog. Every survivor of the Viterbi recursion carries its own channel estimate
(LMS or RLS), phase loop and, for small trellises, T/2 front filter. Each new state copies
its winning predecessor's state and updates it with the winning branch's error, and up to
64 carriers share one fixed-latency pipeline step by step. The algorithm follows
"Per-Survivor Processing: A General Approach to MLSE in Uncertain Environments" (Raheli,
Polydoros and Tzou).

Version 1.1.1 is the RTL of commit `cc464f2`, with every feature below, two-antenna
combining included, and the synthesis figures of the table below describe it. It is version
1.1 (commit `f8e55ba`) with four faults of burst control, ingress and scheduling mended: an
aborted burst keeps the traceback blocks that were due, a beat waiting in the input register
is judged by its handshake, a filter-mode-1 context no longer loses a step period at a
traceback block, and an assertion that fired on a legal record was restated. Version 1.0, the
RTL of commit `9c4d802`, had every feature but two-antenna combining.

```
 s_axis: T/2 samples of 1 or 2 antennas, context in tuser    m_axis: symbols, LLRs, status
        |                                                                   ^
        |                                                              +---------+
        |                                                              | egress  |
        v                                                              +---------+
   +---------+    +---------+   issue bus   +--------+ +-------+            ^
   | ingress |--->|  sched  |-------------->|  ffe,  |>| phase |   +--------------------+
   | queues  |    |  burst  |<-- done --+   | timing | +-------+   |        smu         |
   +---------+    +---------+           |   +-----------------+   | tails, banked ring |
        ^              ^  traceback jobs ---| est (LMS, RLS)  |-->| four walkers       |
        |              |                |   +-----------------+   +--------------------+
   +---------+         |                |   +-------------+                      ^
   |  regs   |<--------+                |   | branch lanes|        reliabilities |
   | AXI-Lite|                          |   +-------------+                +-----------+
   +---------+                          +------+-------------+             |   sova    |
                                               |     ACS     |-- rivals -->| windows   |
                                               +-------------+             +-----------+
                                                  |
                                                  +-- select bus --> ffe, timing, phase, est, smu, sova
```

## Features

| feature | state |
|---|---|
| two builds: `fm_mlse_large` (256 states, M up to 16, 8 taps, 16-tap front filter, 64 contexts, 32 lanes) and `fm_mlse_small` (16 states, M up to 8, 4 taps, 8-tap front filter, 8 contexts, 4 lanes, no RLS) | in place |
| uncoded DFSE and RSSE, coded contexts with code tables up to the build's size (256 entries large, 64 small) | in place |
| per-survivor LMS channel estimator with copy-on-select | in place |
| per-survivor RLS estimator (large build, up to 4 taps and 64 survivors, own pool) | in place |
| T/2 front filter: per survivor up to 16 survivors, shared and decision-directed above, or bypass | in place |
| per-survivor timing epoch: four-point cubic interpolation of the T/2 samples, second-order loop from each survivor's own decisions, copy-on-select, both builds and every state count, with the front filter bypassed | in place |
| per-survivor phase rotator and second-order loop | in place |
| trained and blind start, preamble, tail termination by branch label, saved state | in place |
| block traceback with four walkers reading two ring steps per cycle | in place |
| registers with pending, frozen and active copies, build check, statistics, interrupt | in place |
| per-context queues of 64 samples in both builds, input room signal, drop rules for disable, reset and enable, output backpressure | in place |
| SOVA soft output: per-bit competitors, windows of 1 to 64 symbols, 6-bit LLRs scaled by `llr_shift` | in place |
| two-antenna combining: 48-bit input beats, per-antenna channel taps (LMS or RLS with one shared P) and front filters, one phase loop and one timing epoch per survivor, branch metric summed over both antennas, up to 4 taps per antenna (2 in the small build) and 8 filter taps per antenna (4 in the small build) | in place (`make test`, `top_ant2_*`) |

The ports, registers, stream formats and the exact arithmetic are specified in
*Fennimore-MLSE interface specification*. *Fennimore-MLSE architecture* describes the units
and the pipeline, *Design review* gives the review findings, and *Verification* the
testbench and the test plan. `sw/fm_mlse_regs.h` is the register header.

## Measured results

| figure | bursts | target | measured | make target |
|---|---|---|---|---|
| large build, 64 states, M = 4, 5 taps, 8 contexts | one of 300 symbols per context, pre_len 12, tail_len 3 (285 data symbols) | at least 36 Msym/s | 36.54 Msym/s | `make test` (`top_throughput_large_8ctx`) |
| large build, same configuration, one context | one of 300 symbols per context, pre_len 12, tail_len 3 (285 data symbols) | at least 10 Msym/s | 10.92 Msym/s | `make test` (`top_throughput_large_1ctx`) |
| small build, 16 states, M = 4 | one of 300 symbols per context, pre_len 8, tail_len 2 (290 data symbols) | at least 18 Msym/s | 19.05 Msym/s | `make test` (`top_throughput_small_16state`) |
| large build, 4-state TCM 8-PSK, 16 contexts at full input rate | one of 300 symbols per context, pre_len 4, tail_len 2 (294 data symbols) | above the one-step traceback limit of 107 Msym/s | 132.99 Msym/s | `make test` (`top_throughput_large_tcm4`) |
| large build, 12 contexts of 4-state TCM 8-PSK with one-symbol bursts of 4 more between their traceback blocks | one of 400 symbols on each of the 12 contexts, pre_len 4, tail_len 2 (394 data symbols), and 100 of one data symbol on each of the other 4, pre_len 0, tail_len 0 | above the one-step traceback limit of 107 Msym/s | 118.56 Msym/s | `make test` (`top_throughput_walker_mix`) |
| large build, 64 states, M = 4, 4 taps with RLS, one and 8 contexts | one of 300 symbols per context, pre_len 12, tail_len 3 (285 data symbols) | none set | 5.18 and 18.74 Msym/s | `make test` (`top_throughput_rls_1ctx`, `top_throughput_rls_8ctx`) |
| large build, 16-state QPSK with a 16-tap per-survivor filter, one context | one of 300 symbols per context, pre_len 12, tail_len 2 (286 data symbols) | none set | 7.69 Msym/s | `make test` (`top_ff_throughput_large_1ctx`) |
| large build, 64 states, M = 4, 5 taps, 8 contexts, SOVA window 32 | one of 300 symbols per context, pre_len 12, tail_len 3 (285 data symbols) | at least 36 Msym/s | 36.55 Msym/s | `make test` (`top_sova_throughput_large_8ctx`) |
| large build, same configuration, one context, SOVA window 32 | one of 300 symbols per context, pre_len 12, tail_len 3 (285 data symbols) | at least 10 Msym/s | 10.92 Msym/s | `make test` (`top_sova_throughput_large_1ctx`) |
| small build, 16 states, M = 4, SOVA window 32 | one of 300 symbols per context, pre_len 8, tail_len 2 (290 data symbols) | at least 18 Msym/s | 19.04 Msym/s | `make test` (`top_sova_throughput_small_16state`) |
| large build, 4-state TCM 8-PSK, 16 contexts at full input rate, SOVA window 32 | one of 300 symbols per context, pre_len 4, tail_len 2 (294 data symbols) | above the one-step traceback limit of 107 Msym/s | 132.83 Msym/s | `make test` (`top_sova_throughput_large_tcm4`) |
| large build, 64 states, M = 4, 5 taps, one context, timing epoch on | one of 300 symbols per context, pre_len 12, tail_len 3 (285 data symbols) | at least 10 Msym/s | 10.92 Msym/s | `make test` (`top_timing_throughput_large_1ctx`) |
| large build, 64 states, M = 4, two antennas of 4 taps, 8 contexts | one of 300 symbols per context, pre_len 12, tail_len 3 (285 data symbols) | at least 36 Msym/s | 36.55 Msym/s | `make test` (`top_ant2_throughput_large_8ctx`) |
| large build, same configuration, one context | one of 300 symbols per context, pre_len 12, tail_len 3 (285 data symbols) | at least 10 Msym/s | 10.92 Msym/s | `make test` (`top_ant2_throughput_large_1ctx`) |
| small build, 16 states, M = 4, two antennas of 2 taps | one of 300 symbols per context, pre_len 8, tail_len 2 (290 data symbols) | at least 18 Msym/s | 19.06 Msym/s | `make test` (`top_ant2_throughput_small_16state`) |

The targets give no burst length, so each row names the bursts of its measurement. The
figures count data symbols only, which leaves out every preamble and tail symbol, from the
first accepted input beat to the last output beat at a 320 MHz clock in simulation. With
one burst per context the rate of all symbols is the figure times the burst length over
its data symbols, for example 36.54 · 300/285 = 38.46 Msym/s for the first row.

## Synthesis and layout

The synthesis figures of the table are those of version 1.1.1. Only `fm_control` changed
from version 1.1, and its row gives its runs at `cc464f2` (*Synthesis and layout*, section
Runs of version 1.1.1). The other rows give the runs of version 1.1, which that section and
section Runs of version 1.1 give in full. `fm_sova` was not synthesized again in
either build, because its files did not change and it reads none of the new bus fields, so its
row gives the runs of release 1.0, and so do the small build's `fm_egress`, `fm_reset_sync` and
`fm_smu`. The small `fm_acs`, `fm_est`, `fm_ffe`, `fm_phase` and `fm_timing` give their runs of
commit `dde3b38`, whose synthesized RTL is that of version 1.1. The layouts were made before two-antenna combining, on the release 1.0 RTL
(commit `9c4d802`) or on the older commit that the table names.

The whole large build does not fit through synthesis on this machine, so `make synth
FM_UNIT=<unit>` synthesizes each unit of `fm_mlse` alone at the configuration of `FM_BUILD`
with the same flow settings and constraints. The table gives each unit's cells and its worst
slack at the WC corner after the buffering that OpenROAD adds ahead of placement (`make
timing-buffered`, run by `make synth`), with ideal clocks and the 3,125-ps clock. A unit run
gives every port an external delay of 1,000 ps, and `make boundary-check` then times every
connection between the units from the units' own port reports.

| unit | large build cells | large build slack | small build cells | small build slack | layout (small build) |
|---|---|---|---|---|---|
| `fm_acs` | 522,465 | +1,422.6 ps | 126,646 | +1,455.0 ps | not laid out, both runs stopped in global routing (134 overflows at 40% utilization, 48 at 25%, commits `0d2aaa6` and `dd65922`) |
| `fm_branch` | 454,999 | +100.0 ps | 56,385 | +416.9 ps | passes `make pnr-check` and `make gatesim` (commit `2718816`) |
| `fm_control` | 252,455 | +302.0 ps | 59,171 | +952.8 ps | not run |
| `fm_egress` | 19,058 | +1,645.8 ps | 17,331 | +1,671.7 ps | large build: passes `make pnr-check` (commit `8e42d91`) |
| `fm_est` | 3,534,943 with its four RLS lanes | +140.9 ps | 63,493 | +589.5 ps | passes `make pnr-check` (setup +410.22 ps, hold +18.18 ps) and `make gatesim` |
| `fm_ffe` | 794,184 | +325.6 ps | 472,659 | +690.3 ps | not run |
| `fm_phase` | 453,419 | +241.8 ps | 74,020 | +433.3 ps | routed with 0 DRC violations and setup +276.48 ps, but hold -2.64 ps on one path, so `make pnr-check` fails; passes its testbench in `make gatesim` |
| `fm_regs` | 254,119 | +1,210.1 ps | 118,965 | +1,360.1 ps | not run |
| `fm_reset_sync` | 5 | +2,023.3 ps | 5 | +2,023.3 ps | not run |
| `fm_smu` | 389,316 | +1,236.5 ps | 139,944 | +1,591.1 ps | not run |
| `fm_sova` | 1,573,793 (release 1.0) | +1,294.7 ps | 79,679 (release 1.0) | +1,586.5 ps | not run |
| `fm_timing` | 546,799 | +470.5 ps | 67,717 | +801.9 ps | not run |

`make boundary-check FM_BUILD=small` passes on the runs of version 1.1.1: 134 connections, the
worst at +642.3 ps from `u_phase.sel_eps` to `u_ffe`. `make boundary-check FM_BUILD=large`
passed on the runs of version 1.1 (141 connections, worst +277.6 ps on the same connection,
with the release run's port report for `fm_sova`) and was not run with the new `fm_control`,
because the port reports of the other large units are not kept here and running them again
takes about eight hours. The large `fm_est` is synthesized
with its four RLS lanes as black boxes and timed with the lane's own netlist linked in, and with
them it meets with +140.9 ps. The whole small build with SOVA finished `make synth FM_BUILD=small` before the
timing epoch (1,073,442 cells, 132,076 flops, 285 macros) and met 3,125 ps after buffering with
+342.6 ps.

A whole build is far too large to route here (about 30,000 cells route in an hour), so layout
runs unit by unit (`make pnr FM_BUILD=<build> FM_UNIT=<unit>`), and `make pnr-check` reads the
result: every net routed, no router DRC violation, setup at WC and hold at BC met, the reset's
recovery and removal timed and every port constrained. `make gatesim FM_UNIT=<unit>` runs the
unit's own testbench on the routed netlist and starts it from X. Four units have been laid
out. `fm_est` of the small build, `fm_branch` of the small build and `fm_egress` of the large
build pass. `fm_phase` of the small build misses hold by 2.64 ps after its two runs, on the
write enable of one RAM tile whose clock pin sits on a long leaf wire; it has no output for the
start from X, and its routed netlist passes its own testbench. `fm_acs` of the small build did
not route after two runs. The small `fm_regs` netlist of the flow passes the start from X.
`make storage` counts the flop and RAM bits of every unit without technology mapping, and
`make xstart` starts the RTL from X in Icarus and replays a case of the small build.

## Running the checks

Everything runs from the repository root. The test command is `make test`.

| target | what it does | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on each build (waivers with reasons in `rtl/fm_lint.vlt`) | yes |
| `make elab` | Yosys reads each build and fails on a latch, loop, undriven or multiply driven net | yes |
| `make test` | every unit and top-level test in `dv/tests.list`, ending with `N passed, N failed` (CI sets `VL_COVERAGE=1`, so the same run gathers the coverage data) | yes |
| `make formal` | SymbiYosys checks: scheduler fairness (unbounded), copy-on-select, scheduler spacing, ingress accounting and order (bounded), the metric spread with its valid closure and metric update (bounded induction step on trellises of 2 and 4 states, coded and uncoded, and on TRAIN steps of coded trellises), and slot ownership of the metric, tap, phase, timing, tail, ring, RLS and front-filter memories (unbounded for taps, phase, timing, tails, ring, filter and one-column RLS, bounded for metrics and four-lane RLS) | yes |
| `make mutants` | the deliberate test bugs of `dv/mutants.tsv`, each applied to a copy and run against its test, rows in parallel; rows marked equivalent go to eqy, which proves all six of them, and every other row is caught by its test but for the one waived | yes |
| `make coverage` | Verilator line and branch coverage of `rtl/` per build (merged from the instrumented `make test` run) and the test plan's cover points | yes |
| `make stats` | statistical figures on the bit-exact and floating-point models | no |
| `make storage` | flop and RAM bits per unit of one build (`FM_BUILD`), read by Yosys without technology mapping | no |
| `make memories` | memories that Yosys infers in one build (`FM_BUILD`) outside the macros, checked by the flow's `mem_dump.py` against its 4,096-bit limit | no |
| `make synth`, `make pnr` | OpenROAD flow from `syn/` | no |
| `make boundary-check` | setup timing across the unit boundaries of one build (`FM_BUILD`) from the port reports of its unit runs, each connection's driver and receiver paths plus 100 ps within 3,125 ps | no |
| `make xstart`, `make gatesim`, `make pnr-check` | start from X in Icarus on the RTL and on the flow's netlist of a build (with one top-level case); with `FM_UNIT`, `make gatesim` runs a unit's own testbench on its routed netlist in Verilator and starts that netlist from X in Icarus (the routed `fm_egress` of the large build and `fm_branch` of the small build pass both); `make pnr-check` reads the sign-off figures of a finished `make pnr` (*Synthesis and layout*, sections Checks after synthesis and layout and Gate-level simulation of a unit) | no |

The statistical targets are measured on the models by `make stats`. The last runs gave:

| figure | target | measured |
|---|---|---|
| SER 1e-3, 4-state TCM 8-PSK, Wiener phase, step 0.2 | within 0.3 dB of floating point | 0.00 dB, 761 and 754 errors at 10 dB (`make stats STATS_ARGS="--only tcm_ser"`) |
| SER 1e-3, 4-state DFSE, Rayleigh multipath | within 0.3 dB of floating point | +0.07 dB, 1,224 and 1,190 errors at 30 dB (`make stats STATS_ARGS="--only dfse_ser"`) |
| blind phase acquisition to π/8 at 15 dB, step 0.1, 100 bursts of 6,000 symbols (error taken modulo the half turn that the code cannot see) | at most 20% above floating point, every burst acquiring | 354.6 against 355.7 symbols, every burst acquired in both models (`make stats STATS_ARGS="--only phase_acquisition"`) |
| LMS acquisition to MSE 0.0015, center-tap start, step 0.01, 100 bursts | at most 20% above floating point | 6,154.9 against 6,196.9 symbols, every burst acquired (`make stats STATS_ARGS="--only lms_acquisition"`) |
| SER 1e-3, QPSK 4-state DFSE with LMS and the timing epoch, multipath with a drifting sampling instant | within 0.3 dB of floating point | +0.00 dB, 10.16 dB against 10.15 dB (`make stats STATS_ARGS="--only timing_ser"`) |
| timing acquisition to 0.1 T/2 sample at 15 dB, 100 bursts (no target in the requirements, held to the 20% rule) | at most 20% above floating point | 21.2 against 21.2 symbols, every burst acquired (`make stats STATS_ARGS="--only timing_acquisition"`) |
| SER 1e-3, two antennas, 4-state DFSE on two independent Rayleigh multipath channels | within 0.3 dB of floating point | +0.01 dB, 14.12 dB against 14.11 dB per antenna, 15.64 dB better than one antenna (`make stats STATS_ARGS="--only ant2_dfse_ser"`) |
| SER 1e-3, two antennas, 4-state TCM 8-PSK, Wiener phase common to both | within 0.3 dB of floating point | -0.00 dB, 7.22 dB against 7.22 dB per antenna, 2.96 dB better than one antenna (`make stats STATS_ARGS="--only ant2_tcm_ser"`) |

The SER crossings come from a line through the points near SER 1e-3, because on Rayleigh
fading the neighbouring points differ by less than their scatter. *Verification*, section
Statistical figures, explains this and also gives RLS against LMS acquisition, the front
filter against bypass, the LLR calibration and the open-loop phase detector curve. A few
bursts of every statistical workload are replayed on the RTL bit for bit (`top_stats_*` in
`make test`).

The last `.ci/run`, in a fresh clone at commit `6eaddb2` on 8 cores with an empty HOME and `CI=true`, passed in 15 minutes: lint 11 s, elab 2 min, test 6 min with 256 passed, coverage 9 s (99.4% of lines and 98.4% of branches in the large build, 99.0% and 98.3% in the small build), formal 2 min with 23 tasks, mutants 4 min (58 killed, 6 proved equivalent, 1 waived), 5,478 CPU seconds, so about 45 minutes on two cores. The one later commit changes documents only. CI runs `.ci/run`, which installs `ccache` and the Python packages it needs, runs the six
targets marked above in the order lint, elab, test, coverage, formal, mutants, and prints
the time of each. Every target runs even when an earlier one fails, and any failure
fails CI. Verilator builds compile through `ccache`, so tests and mutants that share
unchanged modules reuse their objects. Tests that fail for a known reason, missed targets and features not yet
built are listed with the reason in `dv/known_issues.list`, and those tests do not fail CI.
