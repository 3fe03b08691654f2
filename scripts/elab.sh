#!/usr/bin/env bash
# Elaborate the synthesis view of mkb_top in Yosys and check its structure
set -euo pipefail
out=${1:-build/elab}
mkdir -p "$out"
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
files=$(grep -v -E '^\s*(#|//|$)' rtl/mkb.f | tr '\n' ' ')

# Macros stay black boxes, read from their Liberty views
libs=""
for macro in fakeregfile_128x64 fakeregfile_64x64 fakeram_256x64 fakeram7_256x256; do
  [[ -f $libdir/$macro.lib ]] || { echo "elab: missing $libdir/$macro.lib" >&2; exit 1; }
  libs+="read_liberty -lib $libdir/$macro.lib; "
done

cat >"$out/elab.ys" <<YS
$libs
read_slang -DSYNTHESIS -Irtl $files --top mkb_top
hierarchy -check -top mkb_top
proc
tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
flatten
opt_clean
tee -o $out/check.txt check -assert
stat
YS

echo "elab: yosys on mkb_top (synthesis view, macros as black boxes)"
yosys -q -l "$out/elab.log" "$out/elab.ys" >/dev/null
grep -q "Found and reported 0 problems" "$out/check.txt" || { echo "elab: check reported problems" >&2; cat "$out/check.txt"; exit 1; }
echo "elab: no latch, no combinational loop, no undriven or multiply driven net"
