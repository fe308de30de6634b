#!/bin/sh
# usage: summary.sh RESULT...
passed=0
failed=0
for result in "$@"; do
  cat "$result"
  if grep -q '^PASS ' "$result"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
