#!/usr/bin/env bash
# Yosys elaboration of one top of one build, failing on latches, loops, undriven or multiply driven nets
set -euo pipefail

build=$1
top=$2
filelist=${3:-rtl/fm_$build.f}
out=build/elab/$build
mkdir -p "$out"

# Memories stay as $mem cells, so large RAMs cost nothing here.
script="read_slang -DSYNTHESIS -f $filelist --top $top
hierarchy -check -top $top
proc
flatten
write_rtlil $out/$top.il
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*"

if ! yosys -q -l "$out/$top.log" -p "$script" >/dev/null 2>&1; then
  grep -E 'ERROR|Warning|assertion' "$out/$top.log" || tail -20 "$out/$top.log"
  echo "elab $build $top: FAILED"
  exit 1
fi

# read_slang drives a variable that nothing assigns from an all-x buffer, which check does not flag.
undriven=$(awk '
  /^ *cell \$buf / { in_buf = 1; x_in = 0; next }
  in_buf && /connect \\A [0-9]+'"'"'x+$/ { x_in = 1 }
  in_buf && /connect \\Y / { if (x_in) { sub(/^ *connect \\Y /, ""); print } }
  /^ *end$/ { in_buf = 0 }
' "$out/$top.il")
if [[ -n $undriven ]]; then
  echo "undriven: $undriven"
  echo "elab $build $top: FAILED"
  exit 1
fi

echo "elab $build $top: clean"
