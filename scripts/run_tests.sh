#!/usr/bin/env bash
# Run every test of dv/tests.list in parallel and print the summary
set -euo pipefail

list=${TESTS_LIST:-dv/tests.list}
known=${KNOWN_ISSUES:-dv/known_issues.list}
jobs=${JOBS:-$(nproc)}
root=${TEST_ROOT:-build/test}
mkdir -p "$root"
rm -rf "$root/_sim" "$root/coverage.stamp"

# Registry lines: name kind top sources plusargs...
entries=$(grep -vE '^[[:space:]]*($|#)' "$list" || true)
names=()
while read -r name kind top sources rest; do
  [[ -z ${name:-} ]] && continue
  if [[ -z ${sources:-} ]] || [[ ! $kind =~ ^(verilator|icarus|pytest)$ ]]; then
    echo "$list: cannot parse the line for '$name'"
    exit 1
  fi
  names+=("$name")
done <<<"$entries"

if [[ ${#names[@]} -eq 0 ]]; then
  echo "$list: no tests"
  exit 1
fi

# Start order: the first test of each Verilator build, most shared build first, then the rest.
# Tests that share a build wait for it on a lock, so a slot given to one of them early would
# sit idle while other builds could go ahead.
order=$(printf '%s\n' "$entries" | awk '
  $2 == "verilator" { key = $3 " " $4; users[key]++; if (!(key in first)) { first[key] = NR; lead[NR] = 1 } }
  { line[NR] = $0; build[NR] = ($2 == "verilator") ? $3 " " $4 : "" }
  END {
    for (n = 1; n <= NR; n++) {
      if (lead[n]) rank = sprintf("0 %06d %06d", 999999 - users[build[n]], n)
      else rank = sprintf("1 000000 %06d", n)
      print rank "\t" line[n]
    }
  }' | sort | cut -f2-)

# Plusargs column: - when empty
start=$(date +%s)
printf '%s\n' "$order" | sed -E 's/[[:space:]]+-[[:space:]]*$//' |
  xargs -P "$jobs" -L 1 scripts/run_test.sh || true

passed=0
failed=0
known_failing=0
for name in "${names[@]}"; do
  result=$(cat "$root/$name/result" 2>/dev/null || echo "fail (no result)")
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' "$known")
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    if [[ -n $reason ]]; then
      echo "PASS   $name (listed as a known issue, take it off the list)"
    else
      echo "PASS   $name"
    fi
  elif [[ -n $reason ]]; then
    known_failing=$((known_failing + 1))
    echo "KNOWN  $name: $result. Listed: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL   $name: $result"
  fi
done

# Build and run times, slowest first
echo "slowest builds (seconds):"
for file in "$root"/_sim/*/build_seconds; do
  if [[ -e $file ]]; then printf '%6d  %s\n' "$(cat "$file")" "$(basename "$(dirname "$file")")"; fi
done | sort -rn | head -8
echo "slowest runs (seconds):"
for file in "$root"/*/run_seconds; do
  if [[ -e $file ]]; then printf '%6d  %s\n' "$(cat "$file")" "$(basename "$(dirname "$file")")"; fi
done | sort -rn | head -8
cpu=$({ cat "$root"/_sim/*/build_cpu_seconds 2>/dev/null || true; } | awk '{ s += $1 } END { print s + 0 }')
echo "build CPU $cpu s in all, wall time $(($(date +%s) - start)) s with $jobs jobs"

# Coverage data of this run, which make coverage merges instead of building every test again
if [[ ${VL_COVERAGE:-0} == 1 ]]; then
  scripts/tree_digest.sh "$list" >"$root/coverage.stamp"
fi

echo "known issues: $known_failing failing (listed)"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
