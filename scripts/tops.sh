#!/usr/bin/env bash
# Lint and elaboration tops of one build
set -euo pipefail

build=$1
filelist=rtl/fm_$build.f
top=fm_mlse_$build

# The build top once it exists, otherwise every module of the file list
if [[ -f rtl/$top.sv ]]; then
  echo "$top"
  exit 0
fi

grep -vE '^[[:space:]]*($|#|//)' "$filelist" | while read -r file; do
  [[ -f $file ]] || { echo "tops.sh: $filelist names missing $file" >&2; exit 1; }
  sed -nE 's/^module[[:space:]]+([A-Za-z_][A-Za-z0-9_]*).*/\1/p' "$file"
done
