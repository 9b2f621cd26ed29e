# Fennimore-MLSE

Fennimore-MLSE is a multi-context per-survivor-processing sequence detector in
SystemVerilog. Every survivor of the Viterbi recursion carries its own channel estimate
and phase loop, each new state copies its winning predecessor's state and updates it with
the winning branch's error, and up to 64 carriers share one fixed-latency pipeline step by
step. The algorithm follows "Per-Survivor Processing: A General Approach to MLSE in
Uncertain Environments" (Raheli, Polydoros and Tzou).

```
 s_axis: T/2 samples, context in tuser                      m_axis: symbols, LLRs, status
        |                                                                  ^
   +---------+    +---------+    issue bus     +-------+ +-------+ +-------------+
   | ingress |--->|  sched  |----------------->| phase | |  est  | |     smu     |
   | queues  |    |  burst  |<-- done --+      +-------+ +-------+ | tails, ring |
   +---------+    +---------+           |          y' \   / isi    | traceback   |
        ^              ^   traceback jobs ------------------------>+-------------+
        |              |                |       +-------------+           |
   +---------+         |                |       | branch lanes|      +---------+
   |  regs   |<--------+                |       +-------------+      | egress  |
   | AXI-Lite|                          |              | bm          +---------+
   +---------+                          +------+-------------+
                                               |     ACS     |-- select bus --> phase, est, smu
                                               +-------------+
```

## Features

| feature | state |
|---|---|
| two builds: `fm_mlse_large` (256 states, M up to 16, 8 taps, 64 contexts, 32 lanes) and `fm_mlse_small` (16 states, M up to 8, 4 taps, 8 contexts, 4 lanes) | in place |
| uncoded DFSE and RSSE, coded contexts with up to 32 table entries | in place |
| per-survivor LMS channel estimator with copy-on-select | in place |
| per-survivor phase rotator and second-order loop | in place |
| trained and blind start, preamble, tail termination by branch label, saved state | in place |
| block traceback with hard LLRs | in place |
| registers with pending, frozen and active copies, build check, statistics, interrupt | in place |
| per-context input room signal, mid-burst drop rules, output backpressure | in place |
| RLS estimator, T/2 front filter, SOVA soft output | not built, refused by the build check |

The ports, registers, stream formats and the exact arithmetic are specified in
`doc/interface.rst`. `doc/architecture.rst` describes the units and the pipeline,
`doc/design_review.rst` the review findings, and `doc/verification.rst` the testbench and
test plan. `sw/fm_mlse_regs.h` is the register header.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| large build, 64 states, M = 4, 5 taps, 8 contexts | at least 36 Msym/s | 36.35 Msym/s | `make test` (`top_throughput_large_8ctx`) |
| large build, same configuration, one context | at least 10 Msym/s | 11.01 Msym/s | `make test` (`top_throughput_large_1ctx`) |
| small build, 16 states, M = 4 | at least 18 Msym/s | 19.05 Msym/s | `make test` (`top_throughput_small_16state`) |

The figures count data symbols from the first accepted input beat to the last output beat
at a 320 MHz clock in simulation. The clock itself is not yet shown: `make synth` stops at
the flow's 4,096-bit memory limit on two arrays, and with that limit raised by hand the
small build synthesized with a setup slack of -2,851 ps at the WC corner before placement,
all on one unbuffered high-fanout net of the survivor ring (`syn/README.rst`). Placement
and routing have not been run.

## Running the checks

Everything runs from the repository root. The test command is `make test`.

| target | what it does | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on each build (waivers with reasons in `rtl/fm_lint.vlt`) | yes |
| `make elab` | Yosys reads each build and fails on a latch, loop, undriven or multiply driven net | yes |
| `make test` | every unit and top-level test in `dv/tests.list`, ending with `N passed, N failed` | yes |
| `make formal` | bounded SymbiYosys checks of copy-on-select, scheduler fairness and select spacing, and ingress accounting and order | yes |
| `make mutants` | the deliberate test bugs of `dv/mutants.tsv`, each applied to a copy | yes |
| `make coverage` | Verilator line and branch coverage of `rtl/` and the test plan's cover points | no, six cover points are never hit |
| `make synth`, `make pnr` | OpenROAD flow from `syn/` | not run in CI |

`make coverage` measured 100% of line points and 99.3% of branch points of `rtl/` after
the exclusions listed with their reasons in `dv/coverage_exclusions.list`. The statistical
targets are measured on the bit-exact and floating-point models by
`python3 dv/model/stats.py --quick` (not in CI), whose last run gave:

| figure | target | measured |
|---|---|---|
| SER 1e-3, 4-state TCM 8-PSK, Wiener phase, step 0.2 | within 0.3 dB of floating point | 0.00 dB |
| SER 1e-3, 4-state DFSE, Rayleigh multipath | within 0.3 dB of floating point | 0.14 dB |
| blind phase acquisition to π/8 at 15 dB, step 0.1, 100 bursts | at most 20% above floating point | 304 against 310 symbols |
| LMS acquisition to MSE 0.0015, center-tap start, step 0.01 | at most 20% above floating point | 2944 against 2974 symbols, only 10% of bursts acquire (listed as a known issue) |

The full mode of `stats.py` has not been run.

CI runs `.ci/run`, which installs the Python packages it needs and then runs the targets
marked above. Tests that fail for a known reason are listed with the reason in
`dv/known_issues.list` and do not fail CI.
