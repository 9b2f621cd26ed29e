#!/usr/bin/env bash
# Start from X on the RTL or a netlist of the flow, and gate-level runs of a unit laid out alone
set -euo pipefail

mode=$1
build=$2
unit=${3:-}
netlist=${4:-}
top=fm_mlse_$build
out=build/gate/$build${unit:+_$unit}
run_timeout=${GATE_TIMEOUT:-7200}
memory_limit=${GATE_MEMORY_MB:-6144}
xstart_only=${GATE_XSTART_ONLY:-0}
label="$mode $build${unit:+ $unit}"
mkdir -p "$out"

fail() {
  echo "$label: FAILED ($1)"
  exit 1
}

case $build in
  small | large) ;;
  *) fail "unknown build $build" ;;
esac
[[ $mode == netlist || -z $unit ]] || fail "a unit runs on its netlist only"
[[ $xstart_only == 0 || $xstart_only == 1 ]] || fail "GATE_XSTART_ONLY must be 0 or 1"
[[ $xstart_only == 0 || -n $unit ]] || fail "GATE_XSTART_ONLY applies to a unit only"

command -v iverilog >/dev/null || fail "iverilog not found"

# Run one step in a session of its own, so that it can be stopped whole at the time or memory
# limit. Memory is the sum of the resident sets of the session's processes, sampled every 2 s.
step_seconds=0
step_peak=0
step_error=
run_step() {
  local log=$1
  shift
  local start
  local pid
  local rss
  local rc=0
  local stopped=
  start=$(date +%s)
  step_peak=0
  setsid "$@" >"$log" 2>&1 &
  pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    rss=$(ps -o rss= -s "$pid" | awk '{ sum += $1 } END { print int(sum / 1024) }')
    ((rss > step_peak)) && step_peak=$rss
    if ((rss > memory_limit)); then
      stopped="stopped at $rss MB, above the limit of $memory_limit MB"
    elif (($(date +%s) - start > run_timeout)); then
      stopped="timeout after $run_timeout s"
    fi
    if [[ -n $stopped ]]; then
      ps -o pid= -s "$pid" | xargs -r kill -KILL 2>/dev/null || true
      break
    fi
    sleep 2
  done
  wait "$pid" || rc=$?
  step_seconds=$(($(date +%s) - start))
  if [[ -n $stopped ]]; then
    echo "$stopped" >>"$log"
    step_error=$stopped
    return 1
  fi
  step_error="exit $rc, see $log"
  return "$rc"
}

# ASAP7 cell models of the platform and our macro models. Icarus reads a copy under build/ that
# gives every flop and latch output 10 ps: without it, a flop on a leaf of the routed clock tree
# that lies a buffer deeper than another would take that flop's new output in the same clock
# edge. Verilator reads the combinational models as they are and our two-state flop models
# (dv/gate/fm_asap7_flops.v), which update in the nonblocking region. It expands the PDK's flop
# tables into more code than the largest unit can be built from in 6 GB.
prepare_cells() {
  [[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
  local platform=$FLOW_HOME/platforms/asap7/verilog/stdcell
  local file
  local sequential
  local macros=(syn/models/fm_fakeregfile_model.sv syn/models/fm_fakeram_model.sv
    syn/models/fakeregfile_*.sv syn/models/fakeram7_*.sv)
  compgen -G "$platform/*RVT*.v" >/dev/null || fail "no ASAP7 cell models in $platform"
  [[ -f $platform/empty.v ]] || fail "no empty.v in $platform"
  sequential=$(grep -lE '^\s+altos_(dff|latch)\w* \(' "$platform"/*RVT*.v || true)
  [[ $(wc -w <<<"$sequential") -eq 1 ]] || fail "no single file of flop models in $platform"
  cells=$out/cells
  mkdir -p "$cells"
  for file in "$platform"/*RVT*.v; do
    sed -E 's/^(\s*)buf \((QN?), /\1buf #0.01 (\2, /' "$file" >"$cells/$(basename "$file")"
  done
  grep -q 'buf #0.01 (Q' "$cells"/*RVT*.v || fail "no flop outputs found in $platform"
  ! grep -qE '^\s*buf \(QN?, ' "$cells"/*RVT*.v || fail "a flop output in $platform kept no delay"
  printf '%s\n' "$cells"/*RVT*.v "$platform/empty.v" "${macros[@]}" >"$cells/models.f"
  {
    echo "--timescale 1ns/1ps"
    printf '%s\n' "$platform"/*RVT*.v | grep -vxF "$sequential"
    printf '%s\n' "$platform/empty.v" dv/gate/fm_asap7_flops.v "${macros[@]}"
  } >"$cells/verilator.f"
  awk '$1 == "module" { sub(/\(.*/, "", $2); print $2 }' "$sequential" |
    sort >"$cells/sequential.txt"
}
# Block: start from X and one top-level case
block_run() {
  local contexts
  local case_file
  local design
  local results
  local sources=()
  local iverilog_args=()
  local defines=()
  local plusargs=()

  # Context count of the build, from its configuration in fm_pkg
  local config=FM_CFG_${build^^}
  contexts=$(awk -v config="$config" '
    $0 ~ "localparam fm_cfg_t " config " " { inside = 1 }
    inside && /contexts:/ { sub(/.*contexts: *[0-9]*'"'"'d/, ""); sub(/[^0-9].*/, ""); print; exit }
  ' rtl/fm_pkg.sv)
  [[ -n $contexts ]] || fail "no $config in rtl/fm_pkg.sv"
  defines=(-DFM_GATE_TOP="$top" -DFM_GATE_BUILD="\"$build\"" -DFM_GATE_CONTEXTS="$contexts")

  # Top-level case of the build, from the bit-exact model
  case $build in
    small) case_file=dv/tests/cases/gate_small_qpsk.vec ;;
    large) case_file=dv/tests/cases/one_ctx_qpsk64_lms_phase.vec ;;
  esac
  [[ -f $case_file ]] || fail "missing $case_file"
  plusargs=("+case=$case_file")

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
      ;;
    netlist)
      # Netlist of the flow, the routed one when it exists
      if [[ -z $netlist ]]; then
        results=build/orfs/$build/results/asap7/$top/base
        netlist=$results/6_final.v
        [[ -f $netlist ]] || netlist=$results/1_2_yosys.v
      fi
      [[ -f $netlist ]] || fail "no netlist at $netlist, run make synth or make pnr first"
      prepare_cells

      # Timing checks of the cell models are off, because the netlist has no delays. SYNTHESIS
      # leaves out the concurrent assertions of the macro models, which Icarus cannot parse.
      sources=("$netlist" -c "$cells/models.f")
      iverilog_args=(-gno-specify -DSYNTHESIS)
      ;;
    *)
      fail "unknown mode $mode"
      ;;
  esac

  # Build and run
  run_step "$out/$mode.build.log" iverilog -g2012 "${iverilog_args[@]}" -s fm_gate_tb \
    -o "$out/$mode.vvp" "${defines[@]}" dv/gate/fm_gate_tb.sv "${sources[@]}" ||
    fail "iverilog: $step_error"
  echo "iverilog: $step_seconds s, peak $step_peak MB"
  run_step "$out/$mode.log" vvp -n "$out/$mode.vvp" "${plusargs[@]}" || fail "$step_error"
  grep -E '^(FAIL|gate:)' "$out/$mode.log" | head -25
  if grep -q '^FAIL' "$out/$mode.log" || ! grep -q '^gate: PASS' "$out/$mode.log"; then
    fail "see $out/$mode.log"
  fi
  echo "$mode $build: passed in $step_seconds s, peak $step_peak MB"
}

# Unit: its own testbench in Verilator and a start from X in Icarus, both on the netlist
unit_run() {
  local test
  local wrapper=dv/gate/${unit}_gate.sv
  local renamed=$out/${unit}_netlist.v
  local entry
  local kind
  local tb_top
  local sources
  local gate_sources
  local rest
  local plusargs=()
  local verdict
  local failures=0

  command -v verilator >/dev/null || fail "verilator not found"

  # Unit testbench of each unit, by build. The testbench runs with FM_GATE_CFG defined, which
  # leaves out its checks of signals inside the unit.
  test=
  case $build/$unit in
    large/fm_branch) test=fm_branch_tb ;;
    small/fm_branch) test=fm_branch_small_tb ;;
    large/fm_acs) test=fm_acs_tb ;;
    small/fm_acs) test=fm_acs_small_tb ;;
    large/fm_egress) test=fm_egress_tb ;;
    small/fm_egress) test=fm_egress_small_tb ;;
    large/fm_sova) test=fm_sova_win_tb ;;
    small/fm_sova) test=fm_sova_win_small_tb ;;
    large/fm_timing) test=fm_timing_tb ;;
    small/fm_timing) test=fm_timing_small_tb ;;
    large/fm_control) test=fm_control_tb ;;
    small/fm_control) test=fm_control_small_tb ;;
    large/fm_est) test=fm_est_tb ;;
    small/fm_est) test=fm_est_small_tb ;;
    large/fm_phase) test=fm_phase_tb ;;
    small/fm_phase) test=fm_phase_small_tb ;;
  esac
  if ((!xstart_only)); then
    [[ -n $test ]] || fail "no unit testbench runs on a netlist of $unit in the $build build"
    [[ -f $wrapper ]] || fail "no wrapper $wrapper"
  fi

  # Routed netlist of the unit's layout unless another is named
  if [[ -z $netlist ]]; then
    netlist=build/orfs/${build}_$unit/results/asap7/$unit/base/6_final.v
    [[ -f $netlist ]] || fail "no netlist at $netlist, run make pnr FM_UNIT=$unit first"
  fi
  [[ -f $netlist ]] || fail "no netlist at $netlist"
  echo "$label: netlist $netlist"
  prepare_cells

  # The netlist's top becomes <unit>_netlist, so that the wrapper can take the RTL name
  awk -v unit="$unit" '
    $0 ~ "^module " unit "([ (]|$)" { sub("^module " unit, "module " unit "_netlist"); renamed++ }
    { print }
    END { exit renamed != 1 }
  ' "$netlist" >"$renamed" || fail "no single module $unit in $netlist"

  # Every flop of the netlist needs a two-state model for Verilator
  local missing
  missing=$(awk '$1 ~ /^[A-Za-z]/ && $2 ~ /^[\\_A-Za-z]/ { print $1 }' "$renamed" | sort -u |
    comm -12 - "$cells/sequential.txt" | while read -r cell; do
      grep -q "^module $cell " dv/gate/fm_asap7_flops.v || echo "$cell"
    done)
  [[ -z $missing ]] || fail "no model in dv/gate/fm_asap7_flops.v for $(echo $missing)"

  # Ports of the netlist's top: direction, name and width
  awk -v unit="$unit" '
    $0 ~ "^module " unit "_netlist" { inside = 1; next }
    inside && /^endmodule/ { exit }
    inside && $1 ~ /^(input|output)$/ {
      width = 1
      name = $2
      if ($2 ~ /^\[[0-9]+:[0-9]+\]$/) {
        split(substr($2, 2), range, /[:\]]/)
        width = range[1] - range[2] + 1
        name = $3
      }
      sub(/;$/, "", name)
      print $1, name, width
    }
  ' "$renamed" | sort >"$out/netlist_ports.txt"
  grep -qx 'input clk 1' "$out/netlist_ports.txt" || fail "the netlist has no clk input"
  grep -qx 'input rst_n 1' "$out/netlist_ports.txt" || fail "the netlist has no rst_n input"

  # Port roles of the unit from its RTL types (dv/gate/fm_gate_ports.sv)
  rm -rf "$out/ports"
  verilator --binary -Wno-fatal -DFM_GATE_CFG="FM_CFG_${build^^}" -DFM_GATE_UNIT="\"$unit\"" \
    --top-module fm_gate_ports --Mdir "$out/ports" -o sim rtl/fm_pkg.sv dv/gate/fm_gate_ports.sv \
    >"$out/ports.build.log" 2>&1 || fail "port roles, see $out/ports.build.log"
  "$out/ports/sim" >"$out/ports.log" 2>&1 || fail "port roles, see $out/ports.log"
  grep -qx end "$out/ports.log" || fail "port roles, see $out/ports.log"
  grep -E '^(input|output) ' "$out/ports.log" >"$out/port_roles.txt"
  {
    echo 'input clk 1'
    echo 'input rst_n 1'
    awk '{ print $1, $2, $3 }' "$out/port_roles.txt"
  } | sort | diff - "$out/netlist_ports.txt" >"$out/ports.diff" ||
    fail "the netlist's ports differ from those of $unit (< RTL, > netlist), see $out/ports.diff"

  # Include file of the start from X: the netlist on slices of two vectors, the masks, the valid
  # that qualifies each flag and the output names for the messages
  awk -v unit="$unit" '
    $1 == "input" { name_in[++inputs] = $2; width_in[inputs] = $3; held_in[inputs] = $4 }
    $1 == "output" {
      name_out[++outputs] = $2; width_out[outputs] = $3
      known_out[outputs] = $4; flags_out[outputs] = $5; valid_out[outputs] = $6
    }
    END {
      printf "%s_netlist u_dut (\n    .clk(clk),\n    .rst_n(rst_n)", unit
      low = 0
      for (i = 1; i <= inputs; i++) {
        base_in[i] = low
        printf ",\n    .%s(inputs[%d:%d])", name_in[i], low + width_in[i] - 1, low
        low += width_in[i]
      }
      low = 0
      for (i = 1; i <= outputs; i++) {
        base_out[i] = low
        printf ",\n    .%s(outputs[%d:%d])", name_out[i], low + width_out[i] - 1, low
        low += width_out[i]
      }
      printf "\n);\n\ntask automatic load_masks;\n"
      for (i = 1; i <= inputs; i++) {
        range = sprintf("[%d:%d] = %d\047h", base_in[i] + width_in[i] - 1, base_in[i], width_in[i])
        printf "  held_low%s%s;\n", range, held_in[i]
      }
      for (i = 1; i <= outputs; i++) {
        range = sprintf("[%d:%d] = %d\047h", base_out[i] + width_out[i] - 1, base_out[i],
          width_out[i])
        printf "  checked%s%s;\n  flagged%s%s;\n", range, known_out[i], range, flags_out[i]
      }
      printf "endtask\n\nfunction integer valid_index(input integer index);\n  begin\n"
      printf "    valid_index = -1;\n"
      for (i = 1; i <= outputs; i++) {
        if (valid_out[i] < 0) continue
        printf "    if (index >= %d && index < %d) valid_index = %d;\n", base_out[i],
          base_out[i] + width_out[i], base_out[i] + valid_out[i]
      }
      printf "  end\nendfunction\n\nfunction [8*64-1:0] output_name(input integer index);\n"
      printf "  reg [8*64-1:0] text;\n  begin\n    text = \"?\";\n"
      for (i = 1; i <= outputs; i++) {
        printf "    if (index >= %d && index < %d) $sformat(text, \"%s[%%0d]\", index - %d);\n",
          base_out[i], base_out[i] + width_out[i], name_out[i], base_out[i]
      }
      printf "    output_name = text;\n  end\nendfunction\n"
    }
  ' "$out/port_roles.txt" >"$out/fm_xstart_ports.vh"
  local input_width
  local output_width
  input_width=$(awk '$1 == "input" { sum += $3 } END { print sum + 0 }' "$out/port_roles.txt")
  output_width=$(awk '$1 == "output" { sum += $3 } END { print sum + 0 }' "$out/port_roles.txt")

  # A unit without a valid, ready or interrupt output (fm_phase) has no start from X
  local xstart=1
  awk '$1 == "output" && ($4 $5) ~ /[1-9a-f]/ { found = 1 } END { exit !found }' \
    "$out/port_roles.txt" || xstart=0
  ((xstart || !xstart_only)) || fail "$unit has no output that the start from X checks"

  # Unit testbench on the netlist: the registry entry with the build's file list replaced by the
  # package, the models, the netlist and the wrapper. GATE_XSTART_ONLY=1 leaves it out.
  local checks=$((1 + xstart))
  if ((xstart_only)); then
    checks=1
    echo "${test:-unit testbench} on the netlist: not run (GATE_XSTART_ONLY=1)"
  else
    entry=$(awk -v name="$test" '$1 == name' dv/tests.list)
    [[ -n $entry ]] || fail "no $test in dv/tests.list"
    read -r _ kind tb_top sources rest <<<"$entry"
    [[ $kind == verilator ]] || fail "$test is not a Verilator test"
    [[ ,$sources, == *,rtl/fm_$build.f,* ]] || fail "$test does not read rtl/fm_$build.f"
    [[ -z $rest || $rest == - ]] || read -ra plusargs <<<"$rest"
    gate_sources=rtl/fm_pkg.sv,+define+FM_GATE_CFG=FM_CFG_${build^^},$cells/verilator.f
    sources=${sources/rtl\/fm_$build.f/$gate_sources,$renamed,$wrapper}
    rm -rf "$out/test"
    if run_step "$out/unit.log" env TEST_ROOT="$out/test" VL_JOBS="${VL_JOBS:-2}" \
      BUILD_TIMEOUT="$run_timeout" TEST_TIMEOUT="$run_timeout" \
      scripts/run_test.sh "$test" verilator "$tb_top" "$sources" "${plusargs[@]}"; then
      verdict=$(cat "$out/test/$test/result" 2>/dev/null || echo "fail (no result)")
    else
      verdict="fail ($step_error)"
    fi
    local build_seconds
    build_seconds=$(cat "$out"/test/_sim/*/build_seconds 2>/dev/null || echo "?")
    grep -E '^FAIL' "$out/test/$test/run.log" 2>/dev/null | head -10 || true
    echo "$test on the netlist: $verdict ($step_seconds s with a build of $build_seconds s," \
      "peak $step_peak MB)"
    [[ $verdict == pass ]] || failures=$((failures + 1))
  fi

  # Start from X in Icarus
  local compile_seconds
  local compile_peak
  if ((!xstart)); then
    echo "start from X: not run, $unit has no valid, ready or interrupt output"
  elif run_step "$out/xstart.build.log" iverilog -g2012 -gno-specify -DSYNTHESIS \
    -s fm_unit_xstart_tb -o "$out/xstart.vvp" -I "$out" -DFM_XSTART_INPUTS="$input_width" \
    -DFM_XSTART_OUTPUTS="$output_width" dv/gate/fm_unit_xstart_tb.sv "$renamed" \
    -c "$cells/models.f"; then
    compile_seconds=$step_seconds
    compile_peak=$step_peak
    if run_step "$out/xstart.log" vvp -n "$out/xstart.vvp"; then
      grep -E '^(FAIL|xstart:)' "$out/xstart.log" | head -25
      if grep -q '^FAIL' "$out/xstart.log" || ! grep -q '^xstart: PASS' "$out/xstart.log"; then
        verdict="fail (see $out/xstart.log)"
      else
        verdict=pass
      fi
    else
      verdict="fail ($step_error)"
    fi
    ((step_peak > compile_peak)) || step_peak=$compile_peak
    echo "start from X: $verdict ($((compile_seconds + step_seconds)) s with a build of" \
      "$compile_seconds s, peak $step_peak MB)"
  else
    echo "start from X: fail (iverilog: $step_error)"
    verdict=fail
  fi
  ((!xstart)) || [[ $verdict == pass ]] || failures=$((failures + 1))

  ((failures == 0)) || fail "$failures of $checks checks failed"
  echo "$label: passed"
}

if [[ -n $unit ]]; then
  unit_run
else
  block_run
fi
