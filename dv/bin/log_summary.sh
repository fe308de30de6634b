#!/usr/bin/env bash
# Adds up the closing "N passed, M failed" line of every test log given.
set -euo pipefail
passed=0
failed=0
for log in "$@"; do
  line=$(grep -E '^([A-Za-z_-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -1 || true)
  if [[ -z "$line" ]]; then
    echo "no result line in $log"
    failed=$((failed + 1))
    continue
  fi
  p=$(sed -E 's/^([A-Za-z_-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$line")
  f=$(sed -E 's/^([A-Za-z_-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$line")
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "$passed passed, $failed failed"
((failed == 0))
