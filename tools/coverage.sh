#!/usr/bin/env bash
# Coverage runs under Verilator
set -uo pipefail

mode=$1
coverage_dir=$2
shift 2

verilator_options=(--binary --timing --assert --coverage-line --coverage-user
                   --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
                   --timescale 1ns/1ps -o sim -j 2)

# Compile the runtime library of the models once and share it
if command -v ccache > /dev/null; then
  mkdir -p "$coverage_dir/ccache"
  CCACHE_DIR=$(cd "$coverage_dir/ccache" && pwd)
  export CCACHE_DIR
  verilator_options+=(-MAKEFLAGS OBJCACHE=ccache)
fi

# Turn a list of .f files, sources and defines into arguments
source_arguments() {
  sources=()
  for file in $1; do
    case $file in
      *.f) sources+=(-f "$file") ;;
      *) sources+=("$file") ;;
    esac
  done
}

# Settings that make coverage-top gives its models: control files read ahead
# of the sources, and make variables for the C++ compile
control_files=(${COVERAGE_CONTROL:-})
compile_settings=${COVERAGE_COMPILE:-}

# Verilate, then compile the C++ in a make of its own. That make takes its
# jobs from the calling make's pool, so a large model spreads over the slots
# that no other job holds. The time of each step is kept beside the model.
build_in_steps() {
  local options=() step=$SECONDS verilated
  for option in "${verilator_options[@]}"; do
    if [ "$option" = --binary ]; then
      options+=(--main --exe)
    else
      options+=("$option")
    fi
  done
  verilator "${options[@]}" "${control_files[@]}" --top-module "$TEST_TOP" --Mdir "$model/obj" \
    "${sources[@]}" > "$model/build.log" 2>&1 || return 1
  verilated=$SECONDS
  echo "coverage: $TEST_TOP for $TEST_NAME verilated in $((verilated - step)) s, $(ls "$model"/obj/*.cpp | wc -l) C++ files"
  # shellcheck disable=SC2086
  make -C "$model/obj" -f "V$TEST_TOP.mk" $compile_settings >> "$model/build.log" 2>&1 || return 1
  echo "verilate $((verilated - step)) s, compile and link $((SECONDS - verilated)) s" > "$model/steps"
}

# Build the model of a testbench once for every test that shares it. The lock
# is taken without waiting in the build phase, so the other tests of the same
# testbench leave the job slots free.
build_model() {
  local wait=$1
  mkdir -p "$model"
  exec 9> "$model.lock"
  if [ "$wait" = wait ]; then
    flock 9
  elif ! flock -n 9; then
    return
  fi
  if [ ! -f "$model/status" ]; then
    echo "coverage: building $TEST_TOP for $TEST_NAME"
    local started=$SECONDS
    source_arguments "$TEST_FILES"
    if [ -n "$compile_settings" ]; then
      build_in_steps
    else
      # Compile the model code at -O1, which builds the decoder models in
      # about 40% less time than the default -Os and runs them no slower
      verilator "${verilator_options[@]}" -MAKEFLAGS OPT_FAST=-O1 --top-module "$TEST_TOP" --Mdir "$model/obj" \
        "${sources[@]}" > "$model/build.log" 2>&1
    fi
    if [ $? -eq 0 ]; then
      echo built > "$model/status"
    else
      echo failed > "$model/status"
    fi
    times > "$model/times"
    echo "$((SECONDS - started)) $(processor_seconds "$model/times")" > "$model/seconds"
    echo "coverage: $TEST_TOP for $TEST_NAME $(cat "$model/status") in $((SECONDS - started)) s"
  fi
  exec 9>&-
}

# Processor seconds of the children from the output of times
processor_seconds() {
  awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); sum += part[1] * 60 + part[2] } }
       END { printf "%.0f", sum }' "$1"
}

finish() {
  times > "$dir/coverage_times"
  echo "$1" > "$dir/coverage_status"
  echo "$2" >> "$dir/coverage_status"
  echo "$((SECONDS - started)) $(processor_seconds "$dir/coverage_times")" > "$dir/coverage_seconds"
  echo "$1 $TEST_NAME: $2"
  exit 0
}

run_test() {
  started=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  [ -n "$TEST_TOP" ] || finish FAIL "no such test, or it has no top"

  # Generate inputs first
  if [ -n "$TEST_PRE" ]; then
    bash -c "$TEST_PRE" > "$dir/pre.log" 2>&1 || finish FAIL "pre-step failed, see $dir/pre.log"
  fi

  build_model wait
  if [ "$(cat "$model/status")" != built ]; then
    finish NOBUILD "does not build under Verilator, see $model/build.log"
  fi

  # Run each seed, with random initial values where the test asks for them
  for seed in ${TEST_SEEDS:-1}; do
    log=$dir/coverage_seed_$seed.log
    options=(+verilator+seed+"$seed" +verilator+coverage+file+"$dir/coverage_seed_$seed.dat")
    [ -z "$TEST_RANDOM_INIT" ] || options+=(+verilator+rand+reset+2)
    # shellcheck disable=SC2086
    timeout "${TEST_LIMIT:-${TEST_TIMEOUT:-1800}}" "$model/obj/sim" "${options[@]}" $TEST_ARGS > "$log" 2>&1
    code=$?
    [ $code -eq 0 ] || finish FAIL "seed $seed exited with $code, see $log"
    grep -q '^TEST PASSED\s*$' "$log" || finish FAIL "seed $seed printed no TEST PASSED, see $log"
    if grep -q -E '^(ERROR|FATAL)|%Error|%Fatal|[Aa]ssertion .*failed' "$log"; then
      finish FAIL "seed $seed reported an error, see $log"
    fi
  done
  finish PASS "seeds ${TEST_SEEDS:-1} in $((SECONDS - started)) s"
}

# Elaborate a shipped build with no stimulus, so every coverage point of the
# RTL is listed, those of code that no test builds included. The counts of
# this run are dropped by the report. Optimization is off because the model
# runs for no time at all.
build_design() {
  local name=$1 files=$2 top=$3
  local out=$coverage_dir/design/$name
  rm -rf "$out"
  mkdir -p "$out"
  echo "coverage: elaborating the $name build"
  source_arguments "$files"
  if verilator "${verilator_options[@]}" --top-module "$top" --Mdir "$out/obj" \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" "${sources[@]}" > "$out/build.log" 2>&1 \
    && "$out/obj/sim" +verilator+coverage+file+"$out/coverage.dat" > "$out/run.log" 2>&1; then
    echo "coverage: $name build listed"
  else
    echo "coverage: the $name build does not elaborate, see $out"
    exit 1
  fi
}

# Take one test from the environment that test-run-% exports, a shipped build
# (NAME FILES TOP), or the report (BUILD EXCLUSIONS GOAL TESTS KNOWN_FAILING PLAN
# RESULTS DECLARED)
case $mode in
  build | run)
    dir=$TEST_DIR
    key=$(printf '%s\n' "$TEST_TOP" "$TEST_FILES" | md5sum | cut -c1-10)
    model=$coverage_dir/models/${TEST_TOP}_$key
    if [ "$mode" = build ]; then
      [ -z "$TEST_TOP" ] || build_model nowait
      [ ! -f "$model/seconds" ] || cp "$model/seconds" "$coverage_dir/models/$TEST_NAME.seconds"
    else
      run_test
    fi
    ;;
  design)
    build_design "$@"
    ;;
  report)
    rm -f "$coverage_dir/rtl.dat"
    python3 tools/coverage_report.py --dir "$coverage_dir" --build "$1" --exclusions "$2" \
      --goal "$3" --tests "$4" --known-failing "$5" --plan "$6" --results "$7" --declared "$8"
    status=$?
    [ -f "$coverage_dir/rtl.dat" ] || exit 1
    rm -rf "$coverage_dir/annotated"
    verilator_coverage --annotate "$coverage_dir/annotated" --annotate-all --annotate-min 1 \
      "$coverage_dir/rtl.dat" > "$coverage_dir/annotate.log" 2>&1 || {
      echo "coverage: annotation failed, see $coverage_dir/annotate.log"
      exit 1
    }
    echo "coverage: annotated sources in $coverage_dir/annotated"
    sed -n 's/^ *lines with all attached points covered *: */Lines with every point covered, by the annotation: /p' \
      "$coverage_dir/annotate.log" | tee -a "$coverage_dir/coverage.txt"
    exit $status
    ;;
  *)
    echo "coverage: unknown mode $mode"
    exit 1
    ;;
esac
