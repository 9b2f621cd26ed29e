# Fennimore-MLSE

Fennimore-MLSE is a multi-context per-survivor-processing sequence detector in
SystemVerilog. Every survivor of the Viterbi recursion carries its own channel estimate
and phase loop, and up to 64 carriers share one fixed-latency pipeline step by step. The
algorithm follows "Per-Survivor Processing: A General Approach to MLSE in Uncertain
Environments" (Raheli, Polydoros and Tzou).

```
 s_axis (T/2 samples, ctx in tuser)                               m_axis (symbols, LLRs, status)
        |                                                                  ^
   +---------+    +---------+    issue bus    +-------+  +--------+  +---------+
   | ingress |--->|  sched  |---------------->| phase |  |  est   |  |  smu    |
   | queues  |    |  burst  |<-- done --+     +-------+  +--------+  | ring,   |
   +---------+    +---------+           |         \  y'   / isi,f0   | tb      |
        ^              ^                |      +----------------+    +---------+
        |              |                |      | branch lanes   |        |
   +---------+         |                |      +----------------+    +---------+
   |  regs   |<--------+                |               | bm          | egress  |
   | AXI-Lite|                          +------+----------------+    +---------+
   +---------+                                 |      ACS       |-- select bus --> phase, est, smu
                                               +----------------+
```

## Status

This repository holds the specification, the shared definitions and the build flow.
The units land one by one, and this file lists only what runs.

| item | state |
|---|---|
| `doc/interface.rst`, `doc/architecture.rst`, `doc/design_review.rst` | written |
| `rtl/fm_pkg.sv`: build configurations, buses, column map, stage numbers | in place, column map tested exhaustively (`fm_pkg_tb`) |
| RAM and reset-synchronizer wrappers | in place |
| datapath, control and I/O units, top level | not yet in this repository |

## Running the checks

Everything runs from the repository root. The test command is `make test`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build (waivers with reasons in `rtl/fm_lint.vlt`) |
| `make elab` | Yosys reads each build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every test in `dv/tests.list`, ending with `N passed, N failed` |
| `make mutants` | the deliberate test bugs of `dv/mutants.tsv`, each on a copy |
| `make synth`, `make pnr` | OpenROAD flow from `syn/`, not run in CI |

CI runs `.ci/run`, which installs the Python packages it needs and then runs
`make lint elab` and `make test`. Tests that fail for a known reason are listed in
`dv/known_issues.list` and do not fail CI.
