#!/usr/bin/env bash
# Verilator and slang lint of one top of one build
set -euo pipefail

build=$1
top=$2
filelist=rtl/fm_$build.f
out=build/lint/$build
mkdir -p "$out"

if ! verilator --lint-only -Wall --top-module "$top" rtl/fm_lint.vlt -f "$filelist" \
  >"$out/$top.verilator.log" 2>&1; then
  cat "$out/$top.verilator.log"
  echo "lint $build $top: verilator FAILED"
  exit 1
fi

if ! slang -Werror --top "$top" -f "$filelist" >"$out/$top.slang.log" 2>&1; then
  cat "$out/$top.slang.log"
  echo "lint $build $top: slang FAILED"
  exit 1
fi

echo "lint $build $top: clean"
