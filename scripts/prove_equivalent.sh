#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original with eqy
set -euo pipefail
id=${1:?usage: scripts/prove_equivalent.sh MUTANT_ID [OUT]}
out=${2:-build/equivalent}/$id
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
export TMPDIR=/tmp
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
[[ -n $row ]] || { echo "prove: $id not in the table" >&2; exit 1; }
IFS=$'\t' read -r _ unit file line _ old new _ <<<"$row"
module=$(basename "$file" .v)

# Build the original and the mutated copy of the file
rm -rf "$out"; mkdir -p "$out/gold" "$out/gate"
cp "$file" "$out/gold/"
cp "$file" "$out/gate/"
python3 scripts/apply_mutant.py "$out/gate/$(basename "$file")" "$line" "$old" "$new" ||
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
for side in gold gate; do
  section+="[$side]"$'\n'"$libs""read_verilog -sv -DSYNTHESIS -I$PWD/rtl $PWD/$out/$side/$(basename "$file")$others"$'\n'
  section+="prep -top $module"$'\n\n'
done
cat >"$out/prove.eqy" <<EQY
$section[strategy sat]
use sat
depth 5
EQY

echo "prove: $id ($file:$line) in $module"
(cd "$out" && eqy -f prove.eqy >eqy.log 2>&1) || { tail -5 "$out/eqy.log"; echo "prove: $id NOT proved"; exit 1; }
grep -q "Successfully proved designs equivalent" "$out/eqy/logfile.txt" 2>/dev/null ||
  grep -q "Successfully proved designs equivalent" "$out/eqy.log" || { echo "prove: $id NOT proved"; exit 1; }
echo "prove: $id proved equivalent"
