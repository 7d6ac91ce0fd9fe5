#!/usr/bin/env bash
# Synthesize one top and add the slack of the whole design to its report
set -uo pipefail

out=$1
shift
top=
for ((index = 1; index < $#; index++)); do
  [ "${!index}" = -top ] && { next=$((index + 1)); top=${!next}; }
done
[ -n "$top" ] || { echo "synth: no -top given"; exit 1; }
log=$out/synth.log
report=$out/report.txt

rm -rf "$out"
mkdir -p "$out"

# Run synthesis, keeping its log
if ! gatesyn tools/synth.tcl -out "$out" "$@" > "$log" 2>&1; then
  tail -n 5 "$log"
  echo "synth: $top failed, see $log"
  exit 1
fi
grep '^synth: ' "$log"

# Take the slack of the whole design from the note FLOW-040
note=$(grep -o 'FLOW-040\] .*' "$log" | tail -n 1)
if [[ $note =~ met\ with\ ([0-9]+)\ ps ]]; then
  slack=${BASH_REMATCH[1]}
elif [[ $note =~ missed\ by\ ([0-9]+)\ ps ]]; then
  slack=-${BASH_REMATCH[1]}
else
  echo "synth: $top: no slack in the note FLOW-040 of $log"
  exit 1
fi

# Read the counts back from the report
value() {
  sed -n "s/^$1  *\([-0-9.]*\).*/\1/p" "$report"
}
netlist=$(value 'worst slack, netlist')
cells=$(value cells)
registers=$(value registers)
macros=$(value macros)
for field in "$netlist" "$cells" "$registers" "$macros"; do
  [[ $field =~ ^-?[0-9.]+$ ]] || { echo "synth: $top: incomplete report $report"; exit 1; }
done

# Name the latest path of the whole design, from the note FLOW-046
latest=$(grep -o 'FLOW-046\] the latest path runs from [^ ]* to [^ ,;]*' "$log" | sed 's/.* runs from //')

# Put both beside the netlist slack
sed -i "s|^worst slack, netlist|worst slack, estimate    $slack ps\nlatest path, estimate    ${latest:-none}\n&|" "$report"
echo "synth: $top: worst slack $slack ps by the layout estimate"

# Time the release of the reset behind the synchronizer in the router's
# timer, recovery at the slow corner and removal at the fast one
options="-out {$out}"
for word in "$@"; do
  options+=" {$word}"
done
if ! SYNTH_OPTIONS=$options laypnr -exit -no_init -no_splash tools/reset_release.tcl \
    > "$out/reset_release.log" 2>&1; then
  tail -n 5 "$out/reset_release.log"
  echo "synth: $top: the reset release was not timed, see $out/reset_release.log"
  exit 1
fi
grep '^reset release: ' "$out/reset_release.log"
recovery=-
removal=-
if grep -q '^synchronizer [1-9]' "$out/reset_release.txt"; then
  recovery=$(awk '$1 == "recovery" && $2 == "WC" { print $3 }' "$out/reset_release.txt")
  removal=$(awk '$1 == "removal" && $2 == "BC" { print $3 }' "$out/reset_release.txt")
  recovery_end=$(awk '$1 == "recovery" { print $5 }' "$out/reset_release.txt")
  removal_end=$(awk '$1 == "removal" { print $5 }' "$out/reset_release.txt")
  for field in "$recovery" "$removal"; do
    [[ $field =~ ^-?[0-9.]+$ ]] || { echo "synth: $top: no recovery or removal slack in $out/reset_release.txt"; exit 1; }
  done
  recovery=$(printf '%.0f' "$recovery")
  removal=$(printf '%.0f' "$removal")
  sed -i "s|^cells  |recovery slack, WC       $recovery ps, to $recovery_end\nremoval slack, BC        $removal ps, to $removal_end\n&|" "$report"
elif ! grep -q '^synchronizer none$' "$out/reset_release.txt"; then
  echo "synth: $top: unreadable $out/reset_release.txt"
  exit 1
fi

# Write the row of the summary, with - where the top has no synchronizer
printf '%-10s %9s %9s %9s %9s %8s %9s %6s\n' "$top" "$slack" "$netlist" "$recovery" "$removal" \
  "$cells" "$registers" "$macros" > "$out/row.txt"
