#!/usr/bin/env bash
# Runs top-level tests in one simulator and prints one result line per test.
# Usage: run_tests.sh BUILD RUNNER SEED TEST...
#   BUILD   small or large
#   RUNNER  verilator (line and user coverage) or sim (the simulator in $SIM)
#   SEED    seed of the models, also given to the simulator
# Set RANDOM_START to the simulator options for a two-state random start,
# COVERAGE_DIR to the folder of the Verilator coverage files, TEST_JOBS to
# the tests run at once and TEST_TIMES to the list of measured test times.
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
cov=${COVERAGE_DIR:-$out/cov}
mkdir -p "$out/logs" "$cov"

# Only the evaluation code is optimized, at -O1, because at -O0 throughout the
# long tests lost more time than the build saved. The testbench's own
# processes stay at -O0 (dv/top/vlt_build.mk). The large build's C++ is also
# split into small files.
split=""
[ "$build" = large ] && split="--output-split 20000 --output-split-cfuncs 2000"

if [ "$runner" = verilator ]; then
  obj="$out/vlt_$build"
  rm -f "$obj/Vtb"
  # Gate optimization took two thirds of the conversion and made the tests no
  # faster, so it is off.
  # shellcheck disable=SC2086
  if ! { verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --coverage-line --coverage-user -fno-gate $split \
      --top-module tb $defines $sources --Mdir "$obj" &&
    make -C "$obj" -f "$PWD/dv/top/vlt_build.mk" -j "${VERILATOR_JOBS:-2}" \
      OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1; } >"$out/logs/vlt_${build}_build.log" 2>&1; then
    tail -30 "$out/logs/vlt_${build}_build.log"
    echo "0 passed, $# failed"
    exit 1
  fi
fi

# ORDER
# The longest tests start first, by the CPU seconds of TEST_TIMES, so that no
# long test starts last. A test missing from the list starts ahead of them,
# because its length is unknown.
order=("$@")
if [ -n "${TEST_TIMES:-}" ]; then
  if [ ! -f "$TEST_TIMES" ]; then
    echo "missing test times list $TEST_TIMES"
    echo "0 passed, $# failed"
    exit 1
  fi
  mapfile -t order < <(printf '%s\n' "$@" |
    awk 'FILENAME != "-" { if ($1 != "test") seconds[$1] = $2; next }
      { print (($1 in seconds) ? seconds[$1] : "inf"), FNR, $1 }' "$TEST_TIMES" - |
    sort -k1,1gr -k2,2n | awk '{ print $3 }')
fi

# RUNS
# TEST_JOBS tests run at once, each cut off after TEST_TIMEOUT seconds. Each
# run's wall, user and system seconds go to its .time file.
run_one() {
  local test=$1 log=$2 status=0
  if [ "$runner" = verilator ]; then
    timeout "${TEST_TIMEOUT:-1800}" "$obj/Vtb" +test="$test" +seed="$seed" \
      +verilator+coverage+file+"$cov/top_${build}_${test}_$seed.dat" >"$log" 2>&1 || status=$?
  else
    # shellcheck disable=SC2086
    timeout "${TEST_TIMEOUT:-1800}" ${SIM:?SIM is not set} ${SIM_FLAGS:-} $defines $sources \
      --top tb --seed "$seed" ${RANDOM_START:-} +test="$test" +seed="$seed" >"$log" 2>&1 || status=$?
  fi
  echo "$status" >"$log.status"
}

TIMEFORMAT="%R %U %S"
for test in "${order[@]}"; do
  log="$out/logs/${runner}_${build}_${test}_$seed.log"
  rm -f "$log" "$log.status" "$log.time"
  while [ "$(jobs -rp | wc -l)" -ge "${TEST_JOBS:-1}" ]; do
    wait -n
  done
  { time run_one "$test" "$log"; } 2>"$log.time" &
done
wait

# RESULTS
# The CPU seconds of every run also go to times_RUNNER_BUILD.tsv, from which
# make test-top-times writes the list of measured times.
passed=0
failed=0
times="$out/times_${runner}_${build}.tsv"
printf 'test\tseconds\n' >"$times"
for test in "$@"; do
  log="$out/logs/${runner}_${build}_${test}_$seed.log"
  status=$(cat "$log.status" 2>/dev/null || echo "none")
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  grep -E '^TARGET' "$log"
  read -r wall user system <"$log.time" 2>/dev/null || wall=""
  cpu=""
  [ -n "$wall" ] && cpu=$(awk -v u="$user" -v s="$system" 'BEGIN { printf "%.0f", u + s }')
  [ -n "$cpu" ] && printf '%s\t%s\n' "$test" "$cpu" >>"$times"
  if [ "$status" = 0 ] && [ -n "$summary" ] && [[ "$summary" == *" 0 failed" ]]; then
    echo "PASS $runner $build $test ($summary, ${cpu:-?} s CPU)"
    passed=$((passed + 1))
  else
    [ "$status" = 124 ] && status="124, time-out after ${TEST_TIMEOUT:-1800} s"
    echo "FAIL $runner $build $test (${summary:-no summary}, exit $status, log $log)"
    grep -m 5 -E 'FAIL|Error|error' "$log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
