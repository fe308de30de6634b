#!/bin/sh
# usage: verdict.sh EXIT_CODE LOG NAME
code=$1
log=$2
name=$3
counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
passed=${counts%% passed*}
failed=$(echo "$counts" | sed -n 's/.* passed, \([0-9]*\) failed/\1/p')
if [ "$code" -eq 0 ] && [ -n "$counts" ] && [ "$failed" = 0 ] && [ "$passed" -gt 0 ]; then
  echo "PASS $name: $counts"
else
  echo "FAIL $name: exit $code, ${counts:-no count line} (see $log)"
fi
