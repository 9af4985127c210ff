#!/usr/bin/env bash
# =============================================================================
# pnr.sh : synthesis, layout and equivalence of one layout unit
# =============================================================================
# usage: pnr.sh UNIT OUTDIR STEPS   (STEPS: any of synth flow eq)
# The libraries, black boxes and flow settings come from the environment
# that tools/pnr.mk exports.
set -uo pipefail
EQUIV_RESET_UNITS=${EQUIV_RESET_UNITS:-}
unit=$1; out=$2; steps=${3:-synth flow eq}
repo=$(pwd -P)
here=$repo/tools
mkdir -p "$out"
out=$(cd "$out" && pwd -P)

line=$(awk -v u="$unit" '$1 == u' syn/pnr/units.txt)
[ -n "$line" ] || { echo "pnr: unit $unit is not in syn/pnr/units.txt"; exit 2; }
read -r _ top filelist keeps params <<< "$line"
[ "$keeps" = "-" ] && keeps=""
[ "$params" = "-" ] && params=""
params=${params//,/ }

for lib in $SLOW_LIBS $MACRO_LIBS; do
  [ -r "$lib" ] || { echo "pnr: library $lib is missing"; exit 1; }
done
command -v "$SYNTH" > /dev/null && command -v "$ROUTER" > /dev/null && command -v "$EQUIV" > /dev/null \
  || { echo "pnr: $SYNTH, $ROUTER or $EQUIV is not installed"; exit 1; }

netlist=$out/synth/$top.v
results=$out/flow/results/asap7/$unit/base
times=$out/time.txt

# constraints of every unit, then the port budgets of this one
budget=syn/pnr/budgets/$unit.sdc
[ -s "$budget" ] || { echo "pnr: $budget is missing"; exit 1; }
sdc=$out/unit.sdc
cat syn/pnr/unit.sdc "$budget" > "$sdc"

elapsed() { echo "$1 $(( $(date +%s) - $2 ))" >> "$times"; }

# the commit that each step ran from, with a mark for uncommitted changes
commit=$(git rev-parse --short HEAD)
git diff --quiet HEAD -- rtl syn tools scripts/pnr_body.py || commit="$commit+"

# A unit that holds other units is laid out as its own logic, with those
# units cut out at their pins, from the sources that scripts/pnr_body.py
# writes.
body=$out/body

# -----------------------------------------------------------------------------
# synthesis at the slow corner
# -----------------------------------------------------------------------------
if [[ " $steps " == *" synth "* ]]; then
  rm -rf "$out/synth" "$times"
  mkdir -p "$out/synth"
  start=$(date +%s)
  boxes=()
  for box in $BLACKBOXES; do boxes+=(--blackbox "$box"); done
  python3 scripts/pnr_body.py --unit "$unit" --units syn/pnr/units.txt --out "$body" "${boxes[@]}" \
    || { elapsed synth "$start"; exit 1; }
  [ -s "$body/body.f" ] && filelist=$body/body.f
  TMPDIR=/tmp $SYNTH --run-record "$out/synth/run.json" "$here/pnr_synth.tcl" \
    "$top" "$filelist" "$params" "$sdc" "$out/synth" "$NUM_CORES" \
    "$SLOW_LIBS" "$MACRO_LIBS" "$DONT_USE" "$BLACKBOXES" "$keeps" > "$out/synth/synth.log" 2>&1
  rc=$?
  elapsed synth "$start"
  echo "synth $commit" > "$out/commit.txt"
  echo "pnr: $unit synthesis exit $rc, log in $out/synth/synth.log"
  [ $rc -eq 0 ] || { tail -20 "$out/synth/synth.log"; exit $rc; }
  # gatesyn infers no clock-gating checks, so it passes over the line
  # that turns off those of the layout
  if grep -E "\[SDC-00[23]\]" "$out/synth/synth.log" | grep -v "set_disable_inferred_clock_gating is not read"; then
    echo "pnr: the constraints do not cover $unit"
    exit 1
  fi
  grep -E "^ *(Cell count|Chip area|cells)" "$out/synth/cells.txt" | head -3
fi

# -----------------------------------------------------------------------------
# place and route, both corners
# -----------------------------------------------------------------------------
# The netlist and constraints are put where the flow's synthesis step would
# leave them, and make is told not to rebuild them.
if [[ " $steps " == *" flow "* ]]; then
  [ -s "$netlist" ] || { echo "pnr: $netlist is missing"; exit 1; }
  rm -rf "$out/flow"
  mkdir -p "$results"
  cp -p "$netlist" "$results/1_2_yosys.v"
  cp -p "$sdc" "$results/1_2_yosys.sdc"
  start=$(date +%s)
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/pnr/config.mk" \
    WORK_HOME="$out/flow" DESIGN_NAME="$top" DESIGN_NICKNAME="$unit" \
    OPENROAD_EXE="$(command -v "$ROUTER")" SYNTH_NETLIST_FILES="$netlist" \
    NUM_CORES="$NUM_CORES" SDC_FILE="$sdc" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish > "$out/flow.log" 2>&1
  rc=$?
  elapsed flow "$start"
  echo "flow $commit" >> "$out/commit.txt"
  echo "pnr: $unit layout exit $rc, log in $out/flow.log"
  [ $rc -eq 0 ] || { tail -30 "$out/flow.log"; exit $rc; }
fi

# -----------------------------------------------------------------------------
# routed netlist against the RTL
# -----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through links, so
# every input is copied one folder below it.
if [[ " $steps " == *" eq "* ]]; then
  [ -s "$results/6_final.v" ] || { echo "pnr: $results/6_final.v is missing"; exit 1; }
  [ -s "$body/body.f" ] && filelist=$body/body.f
  eq=$out/eq
  rm -rf "$eq"
  mkdir -p "$eq/in"
  cp "$results/6_final.v" "$eq/in/net.v"
  cp -r "$out/synth/stages" "$eq/in/stages"
  start=$(date +%s)
  ref_args=(--top "$top")
  for lib in $SLOW_LIBS $MACRO_LIBS; do ref_args+=(--lib "$lib"); done
  for box in $BLACKBOXES; do ref_args+=(--blackbox "$box"); done
  for param in $params; do ref_args+=(-G "$param"); done
  $SYNTH ref "${ref_args[@]}" --findings "$eq/in/ref.found" -o "$eq/in/ref.v" -f "$filelist" \
    > "$eq/ref.log" 2>&1 || { echo "pnr: reference of $unit failed"; tail -20 "$eq/ref.log"; exit 1; }

  # every clock port of the unit: none for decode, three for a TDM port
  clocks=""
  for port in clk mclk tdm_bclk_i; do
    grep -qE "^\s*input $port;" "$netlist" && clocks="$clocks${clocks:+, }$port"
  done
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo -n "liberty_files: ["
    sep=""
    for lib in $SLOW_LIBS $MACRO_LIBS; do echo -n "$sep'$lib'"; sep=", "; done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    [ -n "$clocks" ] && echo "clock: [$clocks]"
    [[ "$clocks" == *,* ]] && echo "control_rule: off"
    [[ " $EQUIV_RESET_UNITS " == *" $unit "* ]] && printf "reset: {rst_n: 0}\nreset_cycles: 2\n"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: $EQUIV_BUDGET"
    echo "threads: $NUM_CORES"
    echo "report_json: 'eq.json'"
    echo "log_file: 'eq.log'"
  } > "$eq/job.yaml"
  (cd "$eq" && $EQUIV --config job.yaml > run.log 2>&1)
  rc=$?
  elapsed eq "$start"
  echo "eq $commit" >> "$out/commit.txt"
  echo "eq $rc" > "$eq/result.txt"
  echo "pnr: $unit equivalence exit $rc, log in $eq/run.log"
  tail -5 "$eq/run.log"
  exit $rc
fi
