#!/usr/bin/env bash
# Build and run one top-level test in Verilator
#   dv/top/verilate.sh OUT_DIR "FILES" [PLUSARGS...]
# FILES are .f lists or sources, as in a test declaration. Set COVERAGE=1 for
# line and branch coverage, written to OUT_DIR/coverage.dat.
set -euo pipefail

out=$1
files=$2
shift 2

sources=()
for file in $files; do
  case $file in
    *.f) sources+=(-f "$file") ;;
    *) sources+=("$file") ;;
  esac
done

options=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps
         --top-module tb_mg_top --Mdir "$out/obj" -o tb -j "$(nproc)")
if [ "${COVERAGE:-0}" = 1 ]; then
  options+=(--coverage-line --coverage-toggle)
fi

mkdir -p "$out"
echo "verilating into $out"
verilator "${options[@]}" "${sources[@]}" > "$out/build.log" 2>&1 || {
  echo "build failed, see $out/build.log"
  exit 1
}

echo "running $*"
"$out/obj/tb" "$@" +verilator+seed+"${SEED:-1}" +verilator+coverage+file+"$out/coverage.dat" 2>&1 |
  tee "$out/run.log"
grep -q '^TEST PASSED\s*$' "$out/run.log" || { echo "no TEST PASSED"; exit 1; }
if grep -q -E '^(ERROR|FATAL)|^%Error|[Aa]ssertion .*failed' "$out/run.log"; then
  echo "errors reported"
  exit 1
fi
echo "passed"
