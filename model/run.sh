#!/usr/bin/env bash
# Protocol model checks

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
work=${MODEL_BUILD:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
failures=0
threads=
passes=0

# Check the tools before anything else
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found (install the Debian package rumur and a C compiler)"
    exit 1
  fi
done
mkdir -p "$work"

# Generate, compile and run one model, with constants overridden as NAME=VALUE.
# One thread makes the search order, and so the counterexample found, repeatable.
run_model() {
  local name=$1 source=$2
  shift 2
  local variant="$work/$name.m"
  cp "$source" "$variant"
  for setting in "$@"; do
    local const=${setting%%=*} value=${setting#*=}
    if ! grep -q "^  $const: .*;" "$variant"; then
      echo "model: $name: no constant $const in $(basename "$source")"
      return 2
    fi
    sed -i "s/^  $const: .*;/  $const: $value;/" "$variant"
  done
  if ! rumur --deadlock-detection stuck ${threads:+--threads "$threads"} --output "$work/$name.c" "$variant" > "$work/$name.gen.log" 2>&1; then
    echo "model: $name: rumur failed"
    tail -5 "$work/$name.gen.log"
    return 2
  fi
  if ! cc -O2 -mcx16 -o "$work/$name" "$work/$name.c" -lpthread > "$work/$name.cc.log" 2>&1; then
    echo "model: $name: C compile failed"
    tail -5 "$work/$name.cc.log"
    return 2
  fi
  local start=$SECONDS
  timeout "$limit" "$work/$name" > "$work/$name.log" 2>&1
  local status=$?
  local states
  states=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$work/$name.log" | sed 's/^[[:space:]]*//')
  echo "model: $name: exit $status, $((SECONDS - start)) s, ${states:-no state count}"
  if [ "$status" -eq 124 ]; then
    echo "model: $name: stopped after $limit s"
    return 3
  fi
  return "$status"
}

# Expect no error, deadlock, liveness failure or missed cover
expect_pass() {
  local name=$1
  echo "model: checking $name"
  run_model "$@"
  local status=$?
  if [ "$status" -eq 0 ] && grep -q "No error found" "$work/$name.log"; then
    passes=$((passes + 1))
  else
    echo "model: $name FAILED, see $work/$name.log"
    grep -A3 -E "error trace for|violated|not hit" "$work/$name.log" | head -20
    failures=$((failures + 1))
  fi
}

# Expect a broken rule to give its counterexample, or the check has gone dead
expect_counterexample() {
  local name=$1 source=$2 message=$3
  shift 3
  echo "model: checking that $name gives a counterexample"
  threads=1 run_model "$name" "$source" "$@"
  local status=$?
  if [ "$status" -eq 1 ] && grep -q -- "$message" "$work/$name.log"; then
    passes=$((passes + 1))
  else
    echo "model: $name FAILED, expected \"$message\", see $work/$name.log"
    failures=$((failures + 1))
  fi
}

epoch=$here/epoch.m
pipe=$here/gate_pipe.m

expect_pass epoch "$epoch"
expect_counterexample epoch_hold_window "$epoch" "no unverified read reaches the device" HOLD_CYCLES=4
expect_counterexample epoch_log_free_returned "$epoch" "each device read pops once" LOG_FREE_RULE=1
expect_counterexample epoch_log_free_undelivered "$epoch" "each device read pops once" LOG_FREE_RULE=2
expect_counterexample epoch_replay_waits "$epoch" "violated" REPLAY_WAITS=1
expect_counterexample epoch_replay_no_hold "$epoch" "replayed read matches the log" REPLAY_HOLD=0
expect_counterexample epoch_no_reserve "$epoch" "violated" LATE_STORES=2
expect_counterexample epoch_no_idle "$epoch" "deadlock" IDLE_CHECKPOINT=0
expect_counterexample epoch_merge_own_id "$epoch" "load sees the youngest bytes" MERGE_OWN_ID=1
expect_counterexample epoch_drain_core_ids "$epoch" "committed writes leave once" DRAIN_CORE_IDS=1

expect_pass gate_pipe "$pipe"
expect_pass gate_pipe_two_lines "$pipe" LINES=2 READS=3
expect_pass gate_pipe_three_reads "$pipe" READS=3 PROGRESS=0
expect_counterexample gate_pipe_no_requalify "$pipe" "job never reads a freed or reallocated line" MATCH_REQUALIFY=0
expect_counterexample gate_pipe_no_reduce_guard "$pipe" "read sees every write answered before its AR" GUARD_REDUCE=0

echo "model: $passes passed, $failures failed"
[ "$failures" -eq 0 ]
