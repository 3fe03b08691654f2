#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original with eqy, or from reset with a miter
set -euo pipefail
id=${1:?usage: scripts/prove_equivalent.sh MUTANT_ID [OUT]}
out=$(realpath -m "${2:-build/equivalent}/$id")
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
export TMPDIR=/tmp
limit=${PROVE_TIMEOUT:-1200}
row=$(grep -v '^#' dv/mutants/table.tsv | awk -F'\t' -v id="$id" '$1 == id')
[[ -n $row ]] || { echo "prove: $id not in the table" >&2; exit 1; }
IFS=$'\t' read -r _ unit file line _ old new _ <<<"$row"
module=$(basename "$file" .v)
name=$(basename "$file")

# Build the original and the mutated copy of the file
rm -rf "$out"; mkdir -p "$out/gold" "$out/gate"
cp "$file" "$out/gold/"
cp "$file" "$out/gate/"
python3 scripts/apply_mutant.py "$out/gate/$name" "$line" "$old" "$new" ||
  { echo "prove: $id line gone" >&2; exit 1; }

# Read the other files of the unit and the wrappers, with the macros as black boxes
others=""
for source in rtl/"$unit".v rtl/"$unit"_*.v rtl/mkb_ram_*.v rtl/mkb_secded_*.v; do
  [[ -f $source && $source != "$file" ]] && others+=" $PWD/$source"
done
libs=""
for macro in fakeregfile_128x64 fakeregfile_64x64 fakeram_256x64 fakeram7_256x256; do
  libs+="read_liberty -lib $FLOW_HOME/platforms/asap7/lib/NLDM/$macro.lib"$'\n'
done
section=""
for side in gold gate; do
  section+="[$side]"$'\n'"$libs""read_verilog -sv -DSYNTHESIS -I$PWD/rtl $out/$side/$name$others"$'\n'
  section+="prep -top $module"$'\n\n'
done
cat >"$out/prove.eqy" <<EQY
$section[strategy sat]
use sat
depth 5
EQY

# With PROVE_METHOD=induction, prove a miter of the whole unit by k-induction instead. Both
# copies are flattened at the sizes of the param rules, with the files of the replace rules in
# place of theirs, and start from the same zero state. Every output and every register pair
# must stay equal in every step, except the registers of relate rules, whose relation and the
# invariants that make it inductive are asserted by the files of include rules.
if [[ ${PROVE_METHOD:-all} == induction ]]; then
  dir=$out/induction
  mkdir -p "$dir"
  echo "prove: $id ($file:$line) miter of $unit, k-induction"

  # Swap in the replacement files
  sources=""
  for source in $others; do
    relative=${source#"$PWD"/}
    swap=$(awk -F'\t' -v id="$id" -v unit="$unit" -v file="$relative" \
      '$1 == id && $2 == unit && $3 == "replace" && $4 == file { print $5; exit }' formal/miter_rules.tsv)
    if [[ -n $swap ]]; then
      for part in $swap; do sources+=" $PWD/$part"; done
    else
      sources+=" $source"
    fi
  done

  # Flatten both copies and keep their memories as arrays
  for side in gold gate; do
    {
      echo "read_verilog -sv -nosynthesis -I$PWD/rtl $out/$side/$name$sources"
      awk -F'\t' -v id="$id" -v top="$unit" '$1 == id && $2 == top && $3 == "param" {
        printf "chparam -set %s %s %s\n", $4, $5, top }' formal/miter_rules.tsv
      echo "hierarchy -top $unit; proc; flatten; memory -nomap -nordff; opt_clean"
      echo "rename $unit ${side}_unit"
      echo "write_verilog -noattr $side.v"
      echo "write_json $side.json"
    } >"$dir/$side.ys"
    if ! (cd "$dir" && yosys -q -l "$side.log" "$side.ys" >/dev/null 2>&1); then
      echo "prove: $id could not flatten the $side copy of $unit (see $dir/$side.log)"
      echo "prove: $id NOT proved"
      exit 1
    fi
  done
  python3 formal/miter_induction.py "$dir/gold.json" gold_unit "$unit" formal/miter_rules.tsv "$id" "$dir/miter_top.sv" ||
    { echo "prove: $id NOT proved"; exit 1; }

  # Run the base case and the induction step
  cat >"$dir/miter.sby" <<SBY
[options]
mode prove
depth ${PROVE_DEPTH:-1}

[engines]
smtbmc ${PROVE_SOLVER:-bitwuzla}

[script]
read_slang gold.v gate.v miter_top.sv --top miter_top
prep -top miter_top
memory_map
opt_clean
setundef -zero -init

[files]
gold.v
gate.v
miter_top.sv
SBY
  (cd "$dir" && timeout "$limit" sby -f miter.sby >sby.log 2>&1) || true
  grep -h "summary: engine\|DONE\|failed assertion" "$dir/sby.log" 2>/dev/null | tail -4 || true
  if grep -q "DONE (PASS" "$dir/sby.log" 2>/dev/null; then
    echo "prove: $id proved equivalent by k-induction on the miter of $unit"
    exit 0
  fi
  echo "prove: $id NOT proved"
  exit 1
fi

# Try eqy first, which matches the registers of both copies, unless PROVE_METHOD=miter or cut
if [[ ${PROVE_METHOD:-all} != miter && ${PROVE_METHOD:-all} != cut ]]; then
  echo "prove: $id ($file:$line) in $module, eqy"
  if (cd "$out" && timeout "$limit" eqy -j 1 -f prove.eqy >eqy.log 2>&1) &&
     grep -q "Successfully proved designs equivalent" "$out/eqy.log" "$out"/prove/logfile.txt 2>/dev/null; then
    echo "prove: $id proved equivalent by eqy"
    exit 0
  fi
  grep -h "Failed to prove\|partition" "$out/eqy.log" | tail -3 || true
fi

# Otherwise build a miter of the two copies from reset, because a mutant that differs only in
# unreachable states fails eqy. Both copies start with every register at zero, see reset in
# the first cycle and the same free inputs after it, and abc pdr proves that their outputs
# never differ. The RAM simulation models are read in. Logic that the two copies share is
# merged before the proof, so the solver sees only the cone of the mutated line. The mutated
# module alone is tried first, then the whole unit, whose outputs are what counts. A param rule
# of formal/miter_rules.tsv builds both copies at a reduced size, which the proof must state.
# PROVE_TOPS names the modules to try instead. PROVE_EXPOSE=1 makes every register an output of
# both copies, so that the harness compares the registers too and an invariant rule can name
# them. PROVE_ENGINE replaces the engine line and PROVE_DEPTH sets the depth of an induction.
read_side() {
  echo "read_verilog -sv -nosynthesis -I$PWD/rtl $out/$2/$name$others"
  awk -F'\t' -v id="$id" -v top="$1" '$1 == id && $2 == top && $3 == "param" {
    printf "chparam -set %s %s %s\n", $4, $5, top }' formal/miter_rules.tsv
  echo "hierarchy -top $1; proc; flatten; memory -nomap; memory_map; opt_clean"
  [[ ${PROVE_EXPOSE:-0} == 1 ]] && echo "expose -dff"
  echo "rename $1 ${2}_unit"
}

# With PROVE_METHOD=cut, prove instead by induction over one cycle, with every register of
# each copy cut into an input for its present value and an output for its next value. The
# invariant holds the registers of both copies equal, except those that a relate or build rule of
# formal/miter_rules.tsv covers. One check shows that it holds after a reset cycle from any shared
# state, or from zero under a start rule, and that from any state meeting it the outputs are
# equal and the next state meets it again. Equal registers are one input for both copies, so
# Yosys merges the logic that they share before abc sweeps and runs pdr.
read_cut() {
  read_side "$1" "$2" | sed '$d'
  echo "expose -dff -evert-dff; opt_clean"
  echo "select -assert-none t:\$*dff* t:\$*latch* t:\$mem*"
  echo "rename $1 ${2}_unit"
}
if [[ ${PROVE_METHOD:-all} == cut ]]; then
  for top in $(printf '%s\n' "$module" "$unit" | uniq); do
    dir=$out/cut_$top
    mkdir -p "$dir"
    echo "prove: $id induction on $top, registers cut"

    # Take the ports and the cut registers of both copies, which must agree
    { read_side "$top" gold; echo "write_json ports.json"; } >"$dir/ports.ys"
    { read_cut "$top" gold; echo "write_json cut.json"; } >"$dir/cut.ys"
    { read_cut "$top" gate; echo "write_json cut_gate.json"; } >"$dir/cut_gate.ys"
    failed=0
    for script in ports cut cut_gate; do
      (cd "$dir" && yosys -q -l "$script.log" "$script.ys" >/dev/null 2>&1) ||
        { echo "prove: $id could not read $top (see $dir/$script.log)"; failed=1; }
    done
    [[ $failed -eq 0 ]] || continue
    if ! python3 -c 'import json, sys
widths = [{n: len(p["bits"]) for n, p in json.load(open(f))["modules"][m]["ports"].items()}
          for f, m in zip(sys.argv[1:3], ("gold_unit", "gate_unit"))]
sys.exit(widths[0] != widths[1])' "$dir/cut.json" "$dir/cut_gate.json"; then
      echo "prove: $id copies of $top have different registers"; continue
    fi
    python3 formal/cut_harness.py "$dir/ports.json" "$dir/cut.json" gold_unit "$top" formal/miter_rules.tsv "$id" \
      "$dir/miter_top.sv" || continue

    # Join both copies under the harness, with undriven nets tied low in both alike
    {
      read_cut "$top" gate
      echo "design -stash gate"
      read_cut "$top" gold
      echo "read_verilog -formal miter_top.sv"
      echo "design -copy-from gate -as gate_unit gate_unit"
      echo "hierarchy -top miter_top; proc; flatten; setundef -undriven -zero"
      echo "opt -share_all; opt_clean -purge; stat"
      echo "write_rtlil miter.il"
    } >"$dir/miter.ys"
    cat >"$dir/miter.sby" <<SBY
[options]
mode prove

[engines]
abc dc2; fraig; pdr

[script]
read_rtlil miter.il
prep -top miter_top

[files]
miter.il
SBY
    if ! (cd "$dir" && yosys -l yosys.log miter.ys >/dev/null 2>&1); then
      echo "prove: $id could not build the miter of $top (see $dir/yosys.log)"; continue
    fi
    echo "prove: $id merged miter, $(grep -E '^ +[0-9]+ +cells$' "$dir/yosys.log" | tail -1 | tr -s ' ' | sed 's/^ //')"
    (cd "$dir" && timeout "$limit" sby -f miter.sby >sby.log 2>&1) || true
    if grep -q "DONE (PASS" "$dir/sby.log" 2>/dev/null; then
      echo "prove: $id proved equivalent by induction on $top"
      exit 0
    fi
    grep -h "summary: engine\|DONE\|Assert failed" "$dir/sby.log" 2>/dev/null | tail -4 || true
  done
  echo "prove: $id NOT proved"
  exit 1
fi

engine=${PROVE_ENGINE:-"abc &get -n; &scorr; &put; dc2; pdr"}
depth=${PROVE_DEPTH:+"depth $PROVE_DEPTH"}
for top in ${PROVE_TOPS:-$(printf '%s\n' "$module" "$unit" | uniq)}; do
  dir=$out/miter_$top
  mkdir -p "$dir"
  echo "prove: $id miter of $top from reset, ${PROVE_ENGINE:-abc pdr}"

  # Take the port list from the original copy and write the harness
  { read_side "$top" gold; echo "write_json ports.json"; } >"$dir/ports.ys"
  if ! (cd "$dir" && yosys -q -l ports.log ports.ys >/dev/null 2>&1); then
    echo "prove: $id could not read $top (see $dir/ports.log)"; continue
  fi
  python3 formal/miter_harness.py "$dir/ports.json" gold_unit "$top" formal/miter_rules.tsv "$id" "$dir/miter_top.sv" ||
    continue

  # Join both copies under the harness and merge what they share
  {
    read_side "$top" gate
    echo "design -stash gate"
    read_side "$top" gold
    echo "read_verilog -formal miter_top.sv"
    echo "design -copy-from gate -as gate_unit gate_unit"
    echo "hierarchy -top miter_top; proc; flatten; setundef -zero -init"
    echo "opt -share_all; opt_clean -purge; stat"
    echo "write_rtlil miter.il"
  } >"$dir/miter.ys"
  cat >"$dir/miter.sby" <<SBY
[options]
mode prove
$depth

[engines]
$engine

[script]
read_rtlil miter.il
prep -top miter_top

[files]
miter.il
SBY
  if ! (cd "$dir" && yosys -l yosys.log miter.ys >/dev/null 2>&1); then
    echo "prove: $id could not build the miter of $top (see $dir/yosys.log)"; continue
  fi
  echo "prove: $id merged miter, $(grep -E '^ +[0-9]+ +cells$' "$dir/yosys.log" | tail -1 | tr -s ' ' | sed 's/^ //')"
  (cd "$dir" && timeout "$limit" sby -f miter.sby >sby.log 2>&1) || true
  if grep -q "DONE (PASS" "$dir/sby.log" 2>/dev/null; then
    echo "prove: $id proved equivalent by the miter of $top"
    exit 0
  fi
  grep -h "summary: engine\|DONE" "$dir/sby.log" 2>/dev/null | tail -2 || true
done
echo "prove: $id NOT proved"
exit 1
