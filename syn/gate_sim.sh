#!/usr/bin/env bash
# Icarus runs of dv/gate/fm_gate_tb.sv from X: on the RTL (rtl) or on a netlist of the flow (netlist)
set -euo pipefail

mode=$1
build=$2
netlist=${3:-}
top=fm_mlse_$build
out=build/gate/$build
run_timeout=${GATE_TIMEOUT:-7200}
mkdir -p "$out"

fail() {
  echo "$mode $build: FAILED ($1)"
  exit 1
}

command -v iverilog >/dev/null || fail "iverilog not found"

# Context count of the build, from its configuration in fm_pkg
config=FM_CFG_${build^^}
contexts=$(awk -v config="$config" '
  $0 ~ "localparam fm_cfg_t " config " " { inside = 1 }
  inside && /contexts:/ { sub(/.*contexts: *[0-9]*'"'"'d/, ""); sub(/[^0-9].*/, ""); print; exit }
' rtl/fm_pkg.sv)
[[ -n $contexts ]] || fail "no $config in rtl/fm_pkg.sv"

defines=(-DFM_GATE_TOP="$top" -DFM_GATE_BUILD="\"$build\"" -DFM_GATE_CONTEXTS="$contexts")
plusargs=()

# The top-level case of the build, from the bit-exact model. The layout configuration has none,
# so its start from X on the RTL runs without one.
case $build in
  small) case_file=dv/tests/cases/gate_small_qpsk.vec ;;
  large) case_file=dv/tests/cases/one_ctx_qpsk64_lms_phase.vec ;;
  *) case_file= ;;
esac

case $mode in
  rtl)
    # Icarus cannot read the RTL itself (type parameters and assignment patterns), so Yosys
    # elaborates it and writes a flattened netlist of its word-level cells. Memories stay
    # arrays, and pmuxtree turns case statements into ?: so that an unknown select stays X.
    command -v yosys >/dev/null || fail "yosys not found"
    design=$out/${top}_rtl.v
    yosys -q -l "$out/rtl_netlist.log" -p "
      read_slang -DSYNTHESIS -f rtl/fm_$build.f --top $top
      hierarchy -check -top $top
      proc
      flatten
      opt_clean
      memory -nomap
      pmuxtree
      opt_clean
      write_verilog -noattr $design" >/dev/null 2>&1 || fail "yosys, see $out/rtl_netlist.log"
    sources=("$design" "$(yosys-config --datdir)/simlib.v")
    iverilog_args=()
    if [[ -n $case_file ]]; then
      [[ -f $case_file ]] || fail "missing $case_file"
      plusargs=("+case=$case_file")
    fi
    ;;
  netlist)
    # Netlist of the flow, the routed one when it exists
    if [[ -z $netlist ]]; then
      results=build/orfs/$build/results/asap7/$top/base
      netlist=$results/6_final.v
      [[ -f $netlist ]] || netlist=$results/1_2_yosys.v
    fi
    [[ -f $netlist ]] || fail "no netlist at $netlist, run make synth or make pnr first"
    [[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
    cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
    compgen -G "$cells/*RVT*.v" >/dev/null || fail "no ASAP7 cell models in $cells"

    [[ -n $case_file ]] || fail "no case file for the $build build"
    [[ -f $case_file ]] || fail "missing $case_file"
    plusargs=("+case=$case_file")

    # Timing checks of the cell models are off, because the netlist has no delays. SYNTHESIS
    # leaves out the concurrent assertions of the macro models, which Icarus cannot parse.
    sources=("$netlist" "$cells"/*RVT*.v "$cells/empty.v" syn/models/fm_fakeregfile_model.sv
      syn/models/fm_fakeram_model.sv syn/models/fakeregfile_*.sv syn/models/fakeram7_*.sv)
    iverilog_args=(-gno-specify -DSYNTHESIS)
    ;;
  *)
    fail "unknown mode $mode"
    ;;
esac

# Build and run
iverilog -g2012 "${iverilog_args[@]}" -s fm_gate_tb -o "$out/$mode.vvp" "${defines[@]}" \
  dv/gate/fm_gate_tb.sv "${sources[@]}" >"$out/$mode.build.log" 2>&1 ||
  fail "iverilog, see $out/$mode.build.log"
start=$(date +%s)
rc=0
timeout --kill-after=10 "$run_timeout" vvp -n "$out/$mode.vvp" "${plusargs[@]}" >"$out/$mode.log" 2>&1 || rc=$?
took=$(($(date +%s) - start))
[[ $rc -eq 124 || $rc -eq 137 ]] && fail "timeout after $run_timeout s"
[[ $rc -eq 0 ]] || fail "vvp exit $rc, see $out/$mode.log"
grep -E '^(FAIL|gate:)' "$out/$mode.log" | head -25
if grep -q '^FAIL' "$out/$mode.log" || ! grep -q '^gate: PASS' "$out/$mode.log"; then
  fail "see $out/$mode.log"
fi
echo "$mode $build: passed in $took s"
