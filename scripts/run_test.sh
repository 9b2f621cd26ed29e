#!/usr/bin/env bash
# Build and run one test of dv/tests.list, leaving its verdict in build/test/<name>/result
set -uo pipefail

name=$1
kind=$2
top=$3
sources=$4
shift 4
plusargs=("$@")

root=${TEST_ROOT:-build/test}
dir=$root/$name
rm -rf "$dir"
mkdir -p "$dir"
# The register testbench takes over 20 minutes to compile on a loaded machine
build_timeout=${BUILD_TIMEOUT:-2400}
run_timeout=${TEST_TIMEOUT:-600}

verdict() {
  echo "$1" >"$dir/result"
  exit 0
}

# Sources column: .f lists, +define+ options and files, comma-separated
filelists=()
files=()
defines=()
IFS=',' read -ra items <<<"$sources"
for item in "${items[@]}"; do
  case $item in
    +define+*) defines+=("$item") ;;
    *.f) filelists+=("$item") ;;
    *) files+=("$item") ;;
  esac
  # A pytest entry may name one test of its file (file::test)
  [[ $item == +define+* || -e ${item%%::*} ]] || verdict "fail (missing $item)"
done

# Compiler cache, so a rebuild recompiles only the C++ that changed. The sloppiness settings let
# ccache take Verilator's precompiled headers, and the base directory makes paths inside
# mutant copies relative.
if [[ -z ${OBJCACHE+set} ]] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
  export CCACHE_NOHASHDIR=1
fi

# Seed fixed per test so that a failure reproduces
seed=$(printf '%s' "$name" | cksum | cut -d' ' -f1)

# Coverage variant for make coverage, with its own build key
coverage_args=()
coverage_file=()
variant=
if [[ ${VL_COVERAGE:-0} == 1 ]]; then
  coverage_args=(--coverage-line --coverage-user)
  coverage_file=("+verilator+coverage+file+$dir/coverage.dat")
  variant=" coverage"
fi

case $kind in
  verilator)
    # The top-level tests share two builds and simulate for long, so they get -O1. A unit
    # testbench compiles at -Og in about the time of -O0 and runs nearly as fast as at -O1.
    # Mutants rebuild unit testbenches only, so only those keep Verilator from merging its
    # C++ into as many files as it has jobs. Then a one-line RTL change misses the cache on
    # just the few files that hold the changed module. Merged, the large top-level model
    # compiles in about a tenth less CPU time.
    if [[ $top == fm_tb ]]; then
      opt=-O1
      split=()
    else
      opt=-Og
      split=(--output-groups 0)
    fi

    # Tests with the same top and sources share one build, made by whichever runs first
    key=$(printf '%s %s %s' "$top" "$sources" "${VL_OPT:-}$variant" | cksum | cut -d' ' -f1)
    bindir=$root/_sim/$top-$key
    mkdir -p "$bindir"
    exec 9>"$bindir/lock"
    flock 9
    if [[ ! -x $bindir/obj/sim && ! -e $bindir/failed ]]; then
      build_start=$(date +%s)
      vl_args=()
      for list in "${filelists[@]}"; do vl_args+=(-f "$list"); done
      # The slow path keeps Verilator's default of no -O flag, which is unoptimized. With -O0
      # on both paths, the two precompiled headers of an -O0 build would share one compile
      # command, run side by side and differ byte for byte, and the cache would keep a header
      # that the cached objects were not compiled against.
      timeout "$build_timeout" verilator --binary --timing --assert -Wno-fatal \
        --x-assign unique --x-initial unique -j "${VL_JOBS:-$(nproc)}" "${split[@]}" "${coverage_args[@]}" \
        -MAKEFLAGS "OPT_FAST=${VL_OPT:-$opt}" \
        --top-module "$top" --Mdir "$bindir/obj" -o sim "${defines[@]}" \
        rtl/fm_lint.vlt "${vl_args[@]}" "${files[@]}" >"$bindir/build.log" 2>&1
      build_rc=$?
      if [[ $build_rc -eq 124 ]]; then
        echo "timeout after $build_timeout s" >"$bindir/failed"
      elif [[ $build_rc -ne 0 ]]; then
        echo "error" >"$bindir/failed"
      fi
      # Only the simulator is kept: the object files of one top-level build take up to 270 MB,
      # and a CI run on a machine with little free disk must not fill it
      if [[ -x $bindir/obj/sim ]]; then
        find "$bindir/obj" -mindepth 1 -maxdepth 1 ! -name sim -exec rm -rf {} +
      fi
      echo $(($(date +%s) - build_start)) >"$bindir/build_seconds"
      # CPU seconds of the build with its children. times must run in this shell, because a
      # subshell has no children of its own.
      times >"$bindir/times"
      awk 'NR == 2 { split($1 " " $2, t, /[ms ]+/); print int(t[1] * 60 + t[2] + t[3] * 60 + t[4]) }' \
        "$bindir/times" >"$bindir/build_cpu_seconds"
    fi
    flock -u 9
    cp "$bindir/build.log" "$dir/build.log" 2>/dev/null || true
    if [[ -e $bindir/failed ]]; then
      grep -q '^timeout' "$bindir/failed" && verdict "fail (build timeout after $build_timeout s)"
      verdict "fail (build, see $bindir/build.log)"
    fi
    run_start=$(date +%s)
    timeout --kill-after=10 "$run_timeout" "$bindir/obj/sim" +verilator+rand+reset+2 \
      "+verilator+seed+$((seed % 1000000 + 1))" "${coverage_file[@]}" "${plusargs[@]}" >"$dir/run.log" 2>&1
    rc=$?
    echo $(($(date +%s) - run_start)) >"$dir/run_seconds"
    ;;
  icarus)
    iv_args=()
    for list in "${filelists[@]}"; do iv_args+=(-c "$list"); done
    for define in "${defines[@]}"; do iv_args+=("-D${define#+define+}"); done
    timeout "$build_timeout" iverilog -g2012 -s "$top" -o "$dir/sim.vvp" "${iv_args[@]}" \
      "${files[@]}" >"$dir/build.log" 2>&1 || verdict "fail (build, see $dir/build.log)"
    timeout --kill-after=10 "$run_timeout" vvp -n "$dir/sim.vvp" "${plusargs[@]}" \
      >"$dir/run.log" 2>&1
    rc=$?
    ;;
  pytest)
    timeout --kill-after=10 "$run_timeout" python3 -m pytest -q -p no:cacheprovider \
      "${files[@]}" >"$dir/run.log" 2>&1
    rc=$?
    [[ $rc -eq 124 || $rc -eq 137 ]] && verdict "fail (timeout after ${run_timeout} s)"
    # Exit 5 means the entry collected nothing, so the listed check did not run
    [[ $rc -eq 5 ]] && verdict "fail (pytest collected no tests)"
    [[ $rc -eq 0 ]] || verdict "fail (pytest exit $rc)"
    verdict pass
    ;;
  *)
    verdict "fail (unknown kind $kind)"
    ;;
esac

# Simulation verdict from exit code and log
[[ $rc -eq 124 || $rc -eq 137 ]] && verdict "fail (timeout after ${run_timeout} s)"
[[ $rc -eq 0 ]] || verdict "fail (exit $rc, see $dir/run.log)"
[[ -s $dir/run.log ]] || verdict "fail (no log)"
if grep -qE 'FAIL|Error|Assertion failed' "$dir/run.log"; then
  verdict "fail (error in $dir/run.log)"
fi
grep -q '^TEST PASSED' "$dir/run.log" || verdict "fail (no TEST PASSED line)"
verdict pass
