#!/usr/bin/env bash
# usage: prove.sh PROOF.sby WORK_DIR TIMEOUT_SECONDS
set -uo pipefail

sby_file=$1
work_dir=$2
time_limit=$3

name=$(basename "$sby_file" .sby)
sby_dir=$(cd "$(dirname "$sby_file")" && pwd)
mkdir -p "$(dirname "$work_dir")"
work_dir=$(cd "$(dirname "$work_dir")" && pwd)/$(basename "$work_dir")

# PROOF SETTINGS
section() {
  awk -v want="[$1]" '/^\[/ { inside = ($0 == want); next } inside && NF { print }' "$sby_file"
}
mode=$(section options | awk '$1 == "mode" { print $2 }')
depth=$(section options | awk '$1 == "depth" { print $2 }')
engine=$(section engines | head -n 1)

# RUN
# A long temporary path makes abc hang on some hosts.
start=$(date +%s)
(cd "$sby_dir" && TMPDIR=/tmp timeout "$time_limit" sby -f "$name.sby" -d "$work_dir") \
  > "$work_dir.log" 2>&1
code=$?
seconds=$(($(date +%s) - start))

status=$(grep -o 'DONE ([A-Z]*' "$work_dir.log" | tail -n 1 | sed 's/DONE (//')
if [ "$code" -eq 124 ]; then
  verdict="FAIL (time-out after ${time_limit} s)"
elif [ "$code" -eq 0 ] && [ "$status" = PASS ]; then
  verdict=PASS
else
  assertion=$(grep -o 'failed assertion [^ ]*' "$work_dir.log" | head -n 1 | sed 's/failed assertion //')
  if grep -q 'failed assertion.*step\|BMC failed\|FAIL for basecase' "$work_dir.log"; then
    verdict="FAIL (counterexample, ${assertion:-see log})"
  elif grep -q 'induction' "$work_dir.log" && [ -n "$assertion" ]; then
    verdict="FAIL (undecided, induction step fails on ${assertion})"
  else
    verdict="FAIL (${status:-error}, exit $code)"
  fi
fi

# RESULT LINE
case "$mode" in
  prove)
    reach="proved unbounded"
    # k-induction states its depth, PDR has none
    case "$engine" in smtbmc*) reach="$reach, induction depth ${depth:-20}" ;; esac
    ;;
  bmc) reach="bounded to depth ${depth:-20}" ;;
  cover) reach="covered within depth ${depth:-20}" ;;
  *) reach="mode ${mode:-unknown}" ;;
esac
[ "$verdict" = PASS ] || reach=${reach/proved unbounded/unbounded proof}
printf '%-24s %-16s %-34s %5s s  %s\n' "$name" "$engine" "$reach" "$seconds" "$verdict"
