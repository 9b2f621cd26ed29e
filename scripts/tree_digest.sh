#!/usr/bin/env bash
# Digest of the sources that a test run depends on, so coverage data is never merged stale
set -euo pipefail

list=${1:-dv/tests.list}
{
  echo "list $list"
  find rtl dv syn scripts -type f ! -name '*.pyc' -print0 | sort -z | xargs -0 sha1sum
} | sha1sum | cut -d' ' -f1
