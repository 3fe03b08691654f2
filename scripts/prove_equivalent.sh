#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original with eqy, or from reset with a miter
set -euo pipefail
id=${1:?usage: scripts/prove_equivalent.sh MUTANT_ID [OUT]}
out=$(realpath -m "${2:-build/equivalent}/$id")
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
export TMPDIR=/tmp
limit=${PROVE_TIMEOUT:-1200}
method=${PROVE_METHOD:-all}
rules=formal/miter_rules.tsv
row=$(grep -v '^#' dv/mutants/table.tsv | awk -F'\t' -v id="$id" '$1 == id')
[[ -n $row ]] || { echo "prove: $id not in the table" >&2; exit 1; }
IFS=$'\t' read -r _ unit file line _ old new _ <<<"$row"
module=$(basename "$file" .v)
name=$(basename "$file")

proved() { echo "prove: $id proved equivalent by $1"; exit 0; }
not_proved() { echo "prove: $id NOT proved"; exit 1; }

# Run a Yosys script of a folder, or say what could not be done
run_yosys() {
  (cd "$1" && yosys -q -l "$2.log" "$2.ys" >/dev/null 2>&1) && return 0
  echo "prove: $id could not $3 (see $1/$2.log)"
  return 1
}

# Write miter.sby from its options, engine, script and files, run it and pass only on PASS
run_sby() {
  printf '[options]\nmode prove\n%s\n\n[engines]\n%s\n\n[script]\n%s\n\n[files]\n%s\n' "$2" "$3" "$4" "$5" \
    >"$1/miter.sby"
  (cd "$1" && timeout "$limit" sby -f miter.sby >sby.log 2>&1) || true
  grep -h "summary: engine\|DONE\|failed assertion\|Assert failed" "$1/sby.log" 2>/dev/null | tail -4 || true
  grep -q "DONE (PASS" "$1/sby.log" 2>/dev/null
}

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

# Read one copy of a module, flattened, at the sizes of the param rules
memory="memory -nomap; memory_map"
read_side() {
  echo "read_verilog -sv -nosynthesis -I$PWD/rtl $out/$2/$name$others"
  python3 formal/miter_common.py chparam "$rules" "$id" "$1"
  echo "hierarchy -top $1; proc; flatten; $memory; opt_clean"
  [[ ${PROVE_EXPOSE:-0} == 1 ]] && echo "expose -dff"
  echo "rename $1 ${2}_unit"
}

# With PROVE_METHOD=induction, prove a miter of the whole unit by k-induction instead. Both
# copies are flattened at the sizes of the param rules, with the files of the replace rules in
# place of theirs, and start from the same zero state. Every output and every register pair
# must stay equal in every step, except the registers of relate rules, whose relation and the
# invariants that make it inductive are asserted by the files of include rules.
if [[ $method == induction ]]; then
  dir=$out/induction
  mkdir -p "$dir"
  echo "prove: $id ($file:$line) miter of $unit, k-induction"

  # Flatten both copies with the replacement files and keep their memories as arrays
  others=$(python3 formal/miter_common.py replace "$rules" "$id" "$unit" $others | sed 's/^/ /' | tr -d '\n')
  memory="memory -nomap -nordff"
  for side in gold gate; do
    { read_side "$unit" $side; echo "write_verilog -noattr $side.v"; echo "write_json $side.json"; } >"$dir/$side.ys"
    run_yosys "$dir" $side "flatten the $side copy of $unit" || not_proved
  done
  python3 formal/miter_induction.py "$dir/gold.json" gold_unit "$unit" "$rules" "$id" "$dir/miter_top.sv" ||
    not_proved

  # Run the base case and the induction step
  run_sby "$dir" "depth ${PROVE_DEPTH:-1}" "smtbmc ${PROVE_SOLVER:-bitwuzla}" \
    "read_slang gold.v gate.v miter_top.sv --top miter_top
prep -top miter_top
memory_map
opt_clean
setundef -zero -init" "gold.v
gate.v
miter_top.sv" && proved "k-induction on the miter of $unit"
  not_proved
fi

# Try eqy first, which matches the registers of both copies, unless PROVE_METHOD=miter or cut
if [[ $method != miter && $method != cut ]]; then
  section=""
  for side in gold gate; do
    section+="[$side]"$'\n'"$libs""read_verilog -sv -DSYNTHESIS -I$PWD/rtl $out/$side/$name$others"$'\n'
    section+="prep -top $module"$'\n\n'
  done
  printf '%s[strategy sat]\nuse sat\ndepth 5\n' "$section" >"$out/prove.eqy"
  echo "prove: $id ($file:$line) in $module, eqy"
  if (cd "$out" && timeout "$limit" eqy -j 1 -f prove.eqy >eqy.log 2>&1) &&
     grep -q "Successfully proved designs equivalent" "$out/eqy.log" "$out"/prove/logfile.txt 2>/dev/null; then
    proved eqy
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
#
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
if [[ $method == cut ]]; then
  kind=cut reader=read_cut undefined="setundef -undriven -zero" engine="abc dc2; fraig; pdr" depth=""
else
  kind=miter reader=read_side undefined="setundef -zero -init"
  engine=${PROVE_ENGINE:-"abc &get -n; &scorr; &put; dc2; pdr"}
  depth=${PROVE_DEPTH:+"depth $PROVE_DEPTH"}
fi
for top in ${PROVE_TOPS:-$(printf '%s\n' "$module" "$unit" | uniq)}; do
  dir=$out/${kind}_$top
  mkdir -p "$dir"
  if [[ $kind == cut ]]; then
    echo "prove: $id induction on $top, registers cut"
  else
    echo "prove: $id miter of $top from reset, ${PROVE_ENGINE:-abc pdr}"
  fi

  # Take the port list from the original copy, and for the cut the registers of both copies
  { read_side "$top" gold; echo "write_json ports.json"; } >"$dir/ports.ys"
  run_yosys "$dir" ports "read $top" || continue
  harness=(formal/miter_harness.py "$dir/ports.json")
  if [[ $kind == cut ]]; then
    { read_cut "$top" gold; echo "write_json cut.json"; } >"$dir/cut.ys"
    { read_cut "$top" gate; echo "write_json cut_gate.json"; } >"$dir/cut_gate.ys"
    run_yosys "$dir" cut "cut $top" && run_yosys "$dir" cut_gate "cut $top" || continue
    python3 formal/miter_common.py same-ports "$dir/cut.json" "$dir/cut_gate.json" ||
      { echo "prove: $id copies of $top have different registers"; continue; }
    harness=(formal/cut_harness.py "$dir/ports.json" "$dir/cut.json")
  fi
  python3 "${harness[@]}" gold_unit "$top" "$rules" "$id" "$dir/miter_top.sv" || continue

  # Join both copies under the harness and merge what they share
  {
    $reader "$top" gate
    echo "design -stash gate"
    $reader "$top" gold
    echo "read_verilog -formal miter_top.sv"
    echo "design -copy-from gate -as gate_unit gate_unit"
    echo "hierarchy -top miter_top; proc; flatten; $undefined"
    echo "opt -share_all; opt_clean -purge; stat"
    echo "write_rtlil miter.il"
  } >"$dir/miter.ys"
  run_yosys "$dir" miter "build the miter of $top" || continue
  echo "prove: $id merged miter, $(grep -E '^ +[0-9]+ +cells$' "$dir/miter.log" | tail -1 | tr -s ' ' | sed 's/^ //')"
  run_sby "$dir" "$depth" "$engine" "read_rtlil miter.il
prep -top miter_top" miter.il && proved "$([[ $kind == cut ]] && echo "induction on" || echo "the miter of") $top"
done
not_proved
