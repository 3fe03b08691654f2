#!/usr/bin/env bash
# Synthesize and time Markab-NTB units at the slow corner
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
out=${1:?usage: scripts/synth.sh OUT [UNIT...]}
shift
mkdir -p "$out"
out=$(cd "$out" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
export TMPDIR=/tmp
known_units="mkb_rx mkb_xlat mkb_pbuf mkb_split mkb_tag mkb_cplbuf mkb_edit mkb_order mkb_tx mkb_cfg mkb_err mkb_db"
cores=${NUM_CORES:-$(nproc)}

# Pick the units
units=("$@")
if [[ ${#units[@]} -eq 0 ]]; then
  for unit in $known_units; do
    [[ -f rtl/$unit.v ]] || continue
    if [[ -f rtl/mkb.f ]] && ! grep -v -E '^[[:space:]]*(#|//)' rtl/mkb.f | grep -q -E "(^|/)$unit\.v[[:space:]]*$"; then
      continue
    fi
    units+=("$unit")
  done
fi
[[ ${#units[@]} -gt 0 ]] || { echo "synth: no unit to synthesize" >&2; exit 1; }

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$1" \
    WORK_HOME="$out/$1" FLOW_VARIANT=base NUM_CORES="$cores" "${@:2}"
}

# Print the first group of the one report line that matches a pattern
number='-?[0-9]+\.[0-9]{3}'
read_value() {
  [[ $(grep -c -E "^$2" "$1") -eq 1 ]] || return 1
  grep -E "^$2" "$1" | sed -n -E "s/^$2$/\1/p"
}

status=0
results=()
for unit in "${units[@]}"; do
  dir=$out/$unit
  if [[ ! -f rtl/$unit.v ]]; then
    echo "synth: $unit: rtl/$unit.v not found"
    results+=("$unit: FAILED (no source)"); status=1; continue
  fi

  # Start from a clean work area so that no stale netlist is timed
  rm -rf "$dir"
  mkdir -p "$dir"

  echo "synth: $unit: yosys synthesis (log $dir/synth.log)"
  start=$SECONDS
  if ! flow "$unit" synth >"$dir/synth.log" 2>&1; then
    echo "synth: $unit: synthesis FAILED; last lines:"
    tail -20 "$dir/synth.log"
    reason=$(grep -m1 -E "^Error" "$dir/synth.log" || grep -m1 -E "^(ERROR|\[ERROR)" "$dir/synth.log" \
      || echo "see $dir/synth.log")
    results+=("$unit: FAILED in synthesis: $reason"); status=1; continue
  fi
  netlist=$dir/results/asap7/$unit/base/1_2_yosys.v
  [[ -s $netlist ]] || { echo "synth: $unit: no netlist"; results+=("$unit: FAILED (no netlist)"); status=1; continue; }
  echo "synth: $unit: synthesis done in $((SECONDS - start)) s"

  # Time the netlist at the slow corner
  echo "synth: $unit: OpenSTA at the slow corner (report $dir/timing.rpt)"
  libs=$(flow "$unit" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  if ! LIB_FILES="$libs" NETLIST="$netlist" DESIGN_NAME="$unit" SDC_FILE="$root/syn/constraint.sdc" \
       MKB_BEFORE_PLACEMENT=1 sta -no_init -no_splash -exit syn/timing.tcl >"$dir/timing.rpt" 2>&1; then
    echo "synth: $unit: timing FAILED; last lines:"
    tail -20 "$dir/timing.rpt"
    results+=("$unit: FAILED (timing)"); status=1; continue
  fi

  # Check every report section
  sections=("constraint check" "cells" "setup paths" "port paths" "setup summary")
  [[ $unit == mkb_top ]] && sections+=("boundary paths")
  missing=""
  for section in "${sections[@]}"; do
    grep -q "^== $section\$" "$dir/timing.rpt" || missing+=" '$section'"
  done
  if grep -q -E "^(Error|\[ERROR)" "$dir/timing.rpt"; then
    missing+=" (errors in report)"
  fi

  # Any line under the constraint check is an unclocked or unconstrained pin
  gaps=$(sed -n '/^== constraint check$/,/^== cells$/p' "$dir/timing.rpt" | grep -c -v "^== ")
  if [[ $gaps -gt 0 ]]; then
    echo "synth: $unit: constraint check reports gaps:"
    sed -n '/^== constraint check$/,/^== cells$/p' "$dir/timing.rpt" | head -20
    missing+=" (constraint gaps)"
  fi

  # Read the results, each from exactly one line of the expected form
  cells=$(read_value "$dir/timing.rpt" 'cells ([0-9]+)')
  wns=$(read_value "$dir/timing.rpt" "worst slack max ($number)")
  tns=$(read_value "$dir/timing.rpt" "tns max ($number)")
  violations=$(read_value "$dir/timing.rpt" 'violating endpoints ([0-9]+)')
  [[ -n $cells && -n $wns && -n $tns && -n $violations ]] || missing+=" (summary values)"
  ports=""
  for kind in input output through; do
    used=$(read_value "$dir/timing.rpt" "$kind used ($number) slack $number from .*")
    if [[ -z $used ]]; then
      grep -q -x "$kind none" "$dir/timing.rpt" || { missing+=" ($kind port path)"; continue; }
      used=none
    fi
    ports+=", $kind $used"
  done
  boundary=""
  if [[ $unit == mkb_top ]]; then
    boundary=$(read_value "$dir/timing.rpt" "boundary worst slack ($number)")
    [[ -n $boundary ]] || missing+=" (boundary slack)"
  fi
  if [[ -n $missing ]]; then
    echo "synth: $unit: report incomplete:$missing"
    results+=("$unit: FAILED (report incomplete)"); status=1; continue
  fi

  # Fail on any sign of a violation, so that a slack just below zero is not passed as -0.000
  line="$unit: $cells cells, worst setup slack $wns ps, TNS $tns ps, $violations failing endpoints"
  [[ -n $boundary ]] && line+=", boundary worst slack $boundary ps"
  if [[ $wns == -* || $tns == -* || $violations -ne 0 || $boundary == -* ]]; then
    line+=" (NEGATIVE SLACK)"; status=1
  fi
  echo "synth: $line"
  echo "synth: $unit: port paths (ps of budget used)${ports#,}"
  results+=("$line")
done

# Summary
echo "synth: summary at the slow corner, 2500 ps clock"
for line in "${results[@]}"; do
  echo "  $line"
done
exit $status
