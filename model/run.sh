#!/usr/bin/env bash
# Check the home protocol models. Exits non-zero when a model fails, does not
# finish within its time limit, or cannot be built.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build="$root/build/murphi"
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-0}   # 0 takes every hardware thread
mkdir -p "$build"

if ! command -v rumur > /dev/null; then
  echo "FAIL: rumur not found (apt-get install rumur)"
  exit 1
fi

status=0

# name, model file, scenario constant (empty for none), deadlock mode
check() {
  local name=$1 model=$2 scenario=$3 deadlock=$4
  local src="$build/$name.m"
  if [ -n "$scenario" ]; then
    sed -e "s/^  SCENARIO: SCENARIO_[A-Z_]*;/  SCENARIO: $scenario;/" "$root/model/$model" > "$src"
    if ! grep -q "^  SCENARIO: $scenario;" "$src"; then
      echo "$name: FAIL (scenario $scenario not set)"
      status=1
      return
    fi
  else
    cp "$root/model/$model" "$src"
  fi

  if ! rumur --threads "$threads" --deadlock-detection "$deadlock" "$src" -o "$build/$name.c" > "$build/$name.gen.log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    echo "$name: FAIL (build, see $build/$name.gen.log and $name.cc.log)"
    status=1
    return
  fi

  local rc=0
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1 || rc=$?
  local states
  states=$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' "$build/$name.log" | tail -1)
  if [ "$rc" -eq 124 ]; then
    echo "$name: FAIL (not finished in ${limit}s)"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$build/$name.log"; then
    echo "$name: FAIL ($(grep -A2 'error trace for' "$build/$name.log" | sed -n 3p | sed 's/^[[:space:]]*//'); $states)"
    status=1
  else
    echo "$name: PASS ($states)"
  fi
}

check home_msg_collide lse_home_msg.m SCENARIO_COLLIDE stuck
check home_msg_isolate lse_home_msg.m SCENARIO_ISOLATE stuck
check home_msg_exit lse_home_msg.m SCENARIO_EXIT stuck
check home_msg_atomic lse_home_msg.m SCENARIO_ATOMIC stuck
check home_msg_excl lse_home_msg.m SCENARIO_EXCL stuck
check home_msg_stash lse_home_msg.m SCENARIO_STASH stuck
check home_msg_stash_isolate lse_home_msg.m SCENARIO_STASH_ISOLATE stuck
check home_msg_rebuild lse_home_msg.m SCENARIO_REBUILD stuck
check home_msg_rebuild_atomic lse_home_msg.m SCENARIO_REBUILD_ATOMIC stuck
check home_msg_rebuild_stash lse_home_msg.m SCENARIO_REBUILD_STASH stuck
check home_msg_rebuild_isolate lse_home_msg.m SCENARIO_REBUILD_ISOLATE stuck
check home_pipe lse_home_pipe.m "" off

exit $status
