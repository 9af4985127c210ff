#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesis of one top at the slow corner
# =============================================================================
# usage: synth.sh TOP FILELIST SDC OUTDIR "LIBS" "MACRO_LIBS" "DONT_USE" "BLACKBOXES" "UNITS" "LAYOUT_UNITS" "CROSSINGS"
# CROSSINGS: one clock, then the clocks whose paths with it are reported
set -uo pipefail
top=$1; filelist=$2; sdc=$3; out=$4; libs=$5; macro_libs=$6; dont_use=$7; boxes=$8; units=$9; layout_units=${10:-}
crossings=${11:-}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
rm -f "$out"/*.txt "$out/$top.v"

# missing inputs stop the run before the tool does
for lib in $libs $macro_libs; do
  [ -r "$lib" ] || { echo "synth: library $lib is missing"; exit 1; }
done
[ -n "$libs" ] || { echo "synth: no standard-cell library"; exit 1; }
[ "$(wc -w <<< "$crossings")" -ge 2 ] || { echo "synth: no crossing clocks are given"; exit 1; }

start=$(date +%s)
gatesyn --run-record "$out/run.json" "$here/synth.tcl" \
  "$top" "$filelist" "$sdc" "$out" "$(nproc)" "$libs" "$macro_libs" "$dont_use" "$boxes" "$units" "$layout_units" \
  "$crossings" \
  > "$out/synth.log" 2>&1
rc=$?
echo "synth: gatesyn exit $rc after $(( $(date +%s) - start )) s, log in $out/synth.log"
grep -E "^(ERROR|Warning): \[(SDC|SV|FLOW)" "$out/synth.log" | sort | uniq -c | sort -rn | head -20
[ $rc -eq 0 ] || { tail -20 "$out/synth.log"; exit $rc; }

# a constraint that did not apply, or a register that no clock reaches,
# leaves the timing incomplete
if grep -E "\[SDC-00[23]\]" "$out/synth.log"; then
  echo "synth: the constraints do not cover the design"
  exit 1
fi

# a run without its timing reports is a failed run
for report in results worst_slack paths; do
  [ -s "$out/$report.txt" ] || { echo "synth: $report.txt was not written"; exit 1; }
done
[ -s "$out/units.txt" ] || { echo "synth: units.txt was not written"; exit 1; }
[ -s "$out/wire_load.txt" ] || { echo "synth: wire_load.txt was not written"; exit 1; }

# each way of the crossings needs a timed path, and the worst is shown
worst_crossing() {
  awk -v title="$1" '
    /^== / { inside = (substr($0, 4) == title); next }
    inside && /^Endpoint / { end = $2; slack = $4; sub(/,$/, "", end); sub(/,$/, "", slack); print slack, end; exit }
  ' "$out/crossings.txt"
}
[ -s "$out/crossings.txt" ] || { echo "synth: crossings.txt was not written"; exit 1; }
near=${crossings%% *}
for title in "from $near" "to $near"; do
  worst=$(worst_crossing "$title")
  [ -n "$worst" ] || { echo "synth: crossings.txt has no timed path $title"; exit 1; }
  echo "synth: worst crossing $title: slack ${worst% *} at ${worst#* }"
done

grep -E "FLOW-04[0-2]" "$out/synth.log"
cat "$out/results.txt" "$out/units.txt"
