#!/usr/bin/env bash
# Prove a routed netlist equal to the RTL of its top
set -uo pipefail

out=$1
shift
declare -A option=([-defines]= [-macros]= [-wall]=3600 [-threads]=2)
while [ $# -gt 1 ]; do
  option[$1]=$2
  shift 2
done
root=$PWD

# Clear the last verdict before anything can stop the run
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
result=$out/result.txt
echo "fail no-run" > "$result"
for name in -top -netlist -stages -libs -sources; do
  [ -n "${option[$name]:-}" ] || { echo "equiv: missing $name"; exit 1; }
done
top=${option[-top]}

# The checker refuses inputs in its own folder and paths through links, so
# copy them one folder below a real folder
for path in "${option[-netlist]}" "${option[-stages]}/hints.lec"; do
  [ -f "$path" ] || { echo "equiv: $top: missing $path"; exit 1; }
done
cp "${option[-netlist]}" "$out/in/net.v"
cp -r "${option[-stages]}" "$out/in/stages"

# Write the RTL as the reference, with the macros as black boxes
arguments=(--top "$top" -o "$out/in/ref.v" --findings "$out/in/findings.txt")
for lib in ${option[-libs]}; do
  arguments+=(--lib "$lib")
done
for macro in ${option[-macros]}; do
  arguments+=(--blackbox "$macro")
done
for define in ${option[-defines]}; do
  arguments+=(-D "$define")
done
for source in ${option[-sources]}; do
  if [[ $source == *.f ]]; then
    arguments+=(-f "$source")
  else
    arguments+=("$source")
  fi
done
echo "equiv: $top: writing the reference"
if ! gatesyn ref "${arguments[@]}" > "$out/ref.log" 2>&1; then
  tail -n 5 "$out/ref.log"
  echo "equiv: $top: the reference was not written, see $out/ref.log"
  exit 1
fi

# The synthesis stages name the macros but do not define them, and the
# checker drops every stage that it cannot read. Append the black boxes of the
# reference to each stage, so that the stages guide the proof of a unit with
# macros too. The hints are not believed, so this cannot make a proof pass.
# Synthesis packs the stages of a large unit with gzip, where text appended
# behind the member would leave the stage unreadable, so the boxes go inside.
if [ -s "$out/in/ref.v.boxes" ] && [ -f "$out/in/stages/ladder.txt" ]; then
  for stage in $(awk '$1 == "stage" { print $3 }' "$out/in/stages/ladder.txt"); do
    python3 "$root/tools/extend_stage.py" "$out/in/stages/$stage" "$out/in/ref.v.boxes" \
      || { echo "equiv: $top: the black boxes were not added to the stage $stage"; exit 1; }
  done
  echo "equiv: $top: the macros are defined in each synthesis stage as black boxes"
fi

# An x that the RTL leaves open (a read past the end of an array, an
# undriven bit) may take any value in the netlist. Allow that only where the
# reference names one, and say so.
x_rule=free
kinds=$(awk '$1 ~ /^(x|undriven|full_case|parallel_case)$/ { print $1 }' "$out/in/findings.txt" | sort -u | tr '\n' ' ')
if [ -n "$kinds" ]; then
  x_rule=dont_care
  echo "equiv: $top: the reference leaves values open ($kinds), so they may take any value"
fi

libraries=
for lib in ${option[-libs]} ${option[-macro_libs]:-}; do
  libraries+="${libraries:+, }'$lib'"
done
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: $x_rule
no_guess: true
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: ${option[-wall]}
threads: ${option[-threads]}
report_json: report.json
log_file: check.log
JOB

# Only an exit code of 0 is a proof. A time-out, no answer or a refused
# input fails.
echo "equiv: $top: checking, at most ${option[-wall]} s"
start=$(date +%s)
cd "$out"
eqcheck --config job.yaml > run.log 2>&1
code=$?
seconds=$(($(date +%s) - start))
cd "$root"
grep -h 'Verdict' "$out/run.log" | sed 's/^.*\] //' | tail -n 1
if [ $code -eq 0 ]; then
  echo "pass $seconds" > "$result"
  echo "equiv: $top: equivalent in $seconds s"
  exit 0
fi
echo "fail $code $seconds" > "$result"
echo "equiv: $top: not proved (exit $code after $seconds s), see $out/run.log"
exit 1
