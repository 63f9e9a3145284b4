#!/usr/bin/env bash
# Check the protocol models and print their state counts and run times.
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
work="${MODEL_BUILD:-$root/build/model}"
limit="${MODEL_TIME_LIMIT:-300}"
threads="${MODEL_THREADS:-3}"
mkdir -p "$work"
failed=0

# check NAME SOURCE EXPECT [RUMUR OPTIONS]: EXPECT is pass, or fail for a rule
# kept to show its counterexample.
check() {
  local name="$1" source="$2" expect="$3"
  shift 3
  local log="$work/$name.log"
  rumur --threads "$threads" "$@" "$source" --output "$work/$name.c"
  gcc -O2 -mcx16 -o "$work/$name" "$work/$name.c" -lpthread
  local start end status
  start=$(date +%s)
  set +e
  timeout "$limit" "$work/$name" > "$log" 2>&1
  status=$?
  set -e
  end=$(date +%s)
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 || true)
  if [ "$status" -eq 124 ]; then
    echo "$name: TIMEOUT after ${limit} s"
    failed=1
  elif grep -q 'No error found' "$log"; then
    echo "$name: no error, ${states:-state count missing}, $((end - start)) s"
    [ "$expect" = pass ] || failed=1
  elif grep -q 'error(s) found' "$log"; then
    echo "$name: counterexample ($(grep -m1 -E 'failed|Assertion' "$log" | sed 's/^[[:space:]]*//')), ${states}, $((end - start)) s"
    [ "$expect" = fail ] || failed=1
  else
    echo "$name: no result (exit $status), see $log"
    failed=1
  fi
}

check decision_pipe "$root/model/decision_pipe.m" pass
check prp_discard "$root/model/prp_discard.m" pass

# The reset value of the window is a quarter of the sequence space.
sed 's/^  Window: 1;/  Window: 2;/' "$root/model/prp_discard.m" > "$work/prp_discard_reset.m"
check prp_discard_reset "$work/prp_discard_reset.m" pass

# A window past half the space, like a SEQ_WINDOW of 65,535.
sed 's/^  Window: 1;/  Window: 7;/' "$root/model/prp_discard.m" > "$work/prp_discard_wide.m"
check prp_discard_wide "$work/prp_discard_wide.m" pass

sed 's/^  PlanResync: false;/  PlanResync: true;/' "$root/model/prp_discard.m" > "$work/prp_discard_plan.m"
check prp_discard_plan "$work/prp_discard_plan.m" fail

sed 's/^  NoStraddle: false;/  NoStraddle: true;/' "$root/model/prp_discard.m" > "$work/prp_discard_straddle.m"
check prp_discard_straddle "$work/prp_discard_straddle.m" fail

exit "$failed"
