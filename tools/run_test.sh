#!/usr/bin/env bash
# Run one test on every seed
set -uo pipefail

name=$TEST_NAME
dir=$TEST_DIR
started=$SECONDS

# Record the wall and processor seconds of the children for the schedule.
# times runs in this shell, not in a pipe, so that it sees the children. With
# TEST_STOP set a failure also fails the make rule, so a run stops at the
# first failing test.
finish() {
  local cpu
  times > "$dir/times"
  cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); sum += part[1] * 60 + part[2] } }
             END { printf "%.0f", sum }' "$dir/times")
  echo "$1" > "$dir/status"
  echo "$((SECONDS - started)) $cpu" > "$dir/seconds"
  echo "$1 $name: $2, $cpu s processor, in $((SECONDS - started)) s"
  [ "$1" = PASS ] || [ -z "${TEST_STOP:-}" ] || exit 1
  exit 0
}

rm -rf "$dir"
mkdir -p "$dir"

[ -n "$TEST_TOP" ] || finish FAIL "no such test, or it has no top"

# Generate inputs first
if [ -n "$TEST_PRE" ]; then
  bash -c "$TEST_PRE" > "$dir/pre.log" 2>&1 || finish FAIL "pre-step failed, see $dir/pre.log"
fi

sources=()
for file in $TEST_FILES; do
  case $file in
    *.f) sources+=(-f "$file") ;;
    *) sources+=("$file") ;;
  esac
done

# Run each seed, from a random start state of the named modules if any
for seed in ${TEST_SEEDS:-1}; do
  log=$dir/seed_$seed.log
  options=(--top "$TEST_TOP" --seed "$seed" --timescale 1ns/1ps --cache "$dir/cache")
  [ -z "${SIM_THREADS:-}" ] || options+=(--threads "$SIM_THREADS")
  if [ -n "$TEST_RANDOM_INIT" ]; then
    options+=("--two-state=random:$seed")
    for module in $TEST_RANDOM_INIT; do
      options+=(--two-state-module "$module")
    done
  fi
  # shellcheck disable=SC2086
  timeout "${TEST_LIMIT:-${TEST_TIMEOUT:-1800}}" poppy sim "${sources[@]}" "${options[@]}" $TEST_ARGS > "$log" 2>&1
  code=$?
  [ $code -eq 0 ] || finish FAIL "seed $seed exited with $code, see $log"
  grep -q '^TEST PASSED\s*$' "$log" || finish FAIL "seed $seed printed no TEST PASSED, see $log"
  if grep -q -E '^(ERROR|FATAL)|[Aa]ssertion .*failed' "$log"; then
    finish FAIL "seed $seed reported an error, see $log"
  fi
done

finish PASS "seeds ${TEST_SEEDS:-1}"
