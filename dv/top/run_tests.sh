#!/usr/bin/env bash
# Runs top-level tests in one simulator and prints one result line per test.
# Usage: run_tests.sh BUILD RUNNER SEED TEST...
#   BUILD   small or large
#   RUNNER  verilator (line and user coverage) or sim (the simulator in $SIM)
#   SEED    seed of the models, also given to the simulator
# Set RANDOM_START to the simulator options for a two-state random start.
set -u
build=$1
runner=$2
seed=$3
shift 3

out=${DV_BUILD:-build/dv}
top=lse_noc_$build
defines=""
[ "$build" = large ] && defines="+define+LSE_TB_LARGE +define+LSE_TB_TOP=lse_noc_large"
sources="-f rtl/$top.f -f dv/env/env.f +incdir+dv/top dv/top/tb_top.sv"
mkdir -p "$out/logs" "$out/cov"

if [ "$runner" = verilator ]; then
  obj="$out/vlt_$build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --coverage-line --coverage-user -j 0 -CFLAGS -O0 --top-module tb $defines $sources \
      --Mdir "$obj" >"$out/logs/vlt_${build}_build.log" 2>&1; then
    tail -30 "$out/logs/vlt_${build}_build.log"
    echo "0 passed, $# failed"
    exit 1
  fi
fi

passed=0
failed=0
for test in "$@"; do
  log="$out/logs/${runner}_${build}_${test}_$seed.log"
  if [ "$runner" = verilator ]; then
    "$obj/Vtb" +test="$test" +seed="$seed" \
      +verilator+coverage+file+"$out/cov/${build}_${test}_$seed.dat" >"$log" 2>&1
  else
    # shellcheck disable=SC2086
    ${SIM:?SIM is not set} ${SIM_FLAGS:-} $defines $sources --top tb --seed "$seed" \
      ${RANDOM_START:-} +test="$test" +seed="$seed" >"$log" 2>&1
  fi
  status=$?
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  grep -E '^TARGET' "$log"
  if [ $status -eq 0 ] && [ -n "$summary" ] && [[ "$summary" == *" 0 failed" ]]; then
    echo "PASS $runner $build $test ($summary)"
    passed=$((passed + 1))
  else
    echo "FAIL $runner $build $test (${summary:-no summary}, exit $status, log $log)"
    grep -m 5 -E 'FAIL|Error|error' "$log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
