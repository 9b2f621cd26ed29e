#!/usr/bin/env bash
# Run every test of dv/tests.list in parallel and print the summary
set -euo pipefail

list=${TESTS_LIST:-dv/tests.list}
known=${KNOWN_ISSUES:-dv/known_issues.list}
jobs=${JOBS:-$(nproc)}
root=${TEST_ROOT:-build/test}
mkdir -p "$root"
rm -rf "$root/_sim"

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

# Plusargs column: - when empty
printf '%s\n' "$entries" | sed -E 's/[[:space:]]+-[[:space:]]*$//' |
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

echo "known issues: $known_failing failing (listed)"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
