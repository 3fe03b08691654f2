#!/usr/bin/env bash
# Simulate synthesized unit netlists from X through reset and under their unit testbench
set -uo pipefail
cd "$(dirname "$0")/.."
out=${1:?usage: scripts/netlist_check.sh OUT [UNIT...]}
shift
units=("$@")
[[ ${#units[@]} -gt 0 ]] || units=(mkb_err mkb_edit mkb_split)
synth_out=${MKB_SYNTH_OUT:-build/synth}
seed=${MKB_GLS_SEED:-1}
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"

# Find the cell and macro models
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=("$cell_dir"/*RVT*.v "$cell_dir/empty.v")

# Verilator gets dv/gls/asap7_dff.v in place of the library's flip-flops, whose UDPs it updates
# ahead of the nonblocking assignments around them
verilator_cells=()
for file in "$cell_dir"/*RVT*.v; do
  [[ $file == *_SEQ_* ]] || verilator_cells+=("$file")
done
verilator_cells+=("$cell_dir/empty.v" dv/gls/asap7_dff.v)
models=(dv/gls/fakeregfile_64x64.v dv/gls/fakeregfile_128x64.v dv/gls/fakeram7_256x256.v
  dv/gls/fakeram_256x64.v)
for file in "${cells[@]}" "${models[@]}"; do
  [[ -f $file ]] || { echo "netlist check: model $file not found"; exit 1; }
done
for tool in iverilog vvp verilator python3; do
  command -v "$tool" >/dev/null || { echo "netlist check: $tool not on PATH"; exit 1; }
done
mkdir -p "$out"

status=0
results=()
for unit in "${units[@]}"; do
  dir=$out/$unit
  rm -rf "$dir"
  mkdir -p "$dir"
  netlist=$synth_out/$unit/results/asap7/$unit/base/1_2_yosys.v

  # Synthesize unless the netlist is newer than the unit's own sources, the shared modules and the flow files
  # Layout configurations under syn/pnr are skipped, because unit synthesis never reads them.
  if [[ ! -s $netlist ]] || [[ -n $(find rtl/"$unit".v rtl/"$unit"_*.v rtl/mkb_secded_*.v rtl/mkb_ram_*.v \
    rtl/*.vh syn -path syn/pnr -prune -o -type f -newer "$netlist" -print 2>/dev/null | head -1) ]]; then
    echo "netlist check: $unit: synthesizing with scripts/synth.sh"
    if ! scripts/synth.sh "$synth_out" "$unit" >"$dir/synth.log" 2>&1; then
      echo "netlist check: $unit: scripts/synth.sh reported a failure (see $dir/synth.log)"
    fi
  else
    echo "netlist check: $unit: netlist is newer than the sources, not synthesized again"
  fi
  if [[ ! -s $netlist ]]; then
    echo "netlist check: $unit: no netlist"
    results+=("$unit: FAILED (no netlist)")
    status=1
    continue
  fi

  # Run the netlist from X through reset in Icarus
  echo "netlist check: $unit: reset from X in Icarus (log $dir/reset.log)"
  reset_result="FAILED"
  if python3 dv/gls/reset_tb.py "$netlist" "$unit" "$dir/tb_reset.v" &&
    iverilog -g2012 -Irtl -s tb_reset -o "$dir/reset.vvp" "$dir/tb_reset.v" "$netlist" \
      "${cells[@]}" "${models[@]}" >"$dir/reset_build.log" 2>&1 &&
    timeout 1800 vvp -n "$dir/reset.vvp" >"$dir/reset.log" 2>&1; then
    grep " X " "$dir/reset.log" | head -20
    summary=$(grep -E "^reset check $unit: [0-9]+ passed, [0-9]+ failed" "$dir/reset.log" | tail -1)
    if [[ $summary =~ ", 0 failed" ]]; then
      reset_result="passed (${summary#reset check $unit: })"
    elif [[ -n $summary ]]; then
      reset_result="FAILED (${summary#reset check $unit: })"
    else
      reset_result="FAILED (no summary line)"
    fi
  else
    echo "netlist check: $unit: reset run did not start or finish; last lines:"
    tail -10 "$dir/reset_build.log" "$dir/reset.log" 2>/dev/null
  fi
  echo "netlist check: $unit: reset $reset_result"
  [[ $reset_result == passed* ]] || status=1

  # Run the unit testbench on the netlist in Verilator
  # The checkers are left out, because they bind to signals that synthesis renames or removes.
  # Units named in MKB_GLS_RESET_ONLY skip this step, which still counts as a failure.
  if [[ " ${MKB_GLS_RESET_ONLY:-} " == *" $unit "* ]]; then
    echo "netlist check: $unit: unit testbench NOT RUN (MKB_GLS_RESET_ONLY)"
    results+=("$unit: reset $reset_result; unit testbench NOT RUN")
    status=1
    continue
  fi
  echo "netlist check: $unit: unit testbench on the netlist, seed $seed (log $dir/unit.log)"
  unit_result="FAILED"
  # Keep the RTL of other units that the testbench instances, and leave out the unit's own files
  tb_files=$(grep -v -E "^[[:space:]]*(rtl/sva/|rtl/$unit(_[a-z0-9_]+)?\.v|#|//|\$)" "dv/unit/$unit/tb.f" | tr '\n' ' ')

  # The netlist has no parameters left, so a testbench that sets one gets the synthesized default
  # (PINNOTFOUND is waived for that). Say so, because the default may not be what it expects.
  # shellcheck disable=SC2086
  if grep -q -E "^[[:space:]]*$unit[[:space:]]*#[[:space:]]*\(" $tb_files 2>/dev/null; then
    echo "netlist check: $unit: the testbench sets parameters of $unit; the netlist has the defaults"
  fi
  # Give the SIDE 1 instance of mkb_db the SIDE 0 netlist with s_acc_func inverted
  sources=("$netlist")
  if [[ $unit == mkb_db ]]; then
    if python3 dv/gls/side_wrapper.py "$netlist" "$unit" s_acc_func "$dir/netlist_side0.v" "$dir/wrapper.v"; then
      sources=("$dir/netlist_side0.v" "$dir/wrapper.v")
      echo "netlist check: $unit: SIDE 1 instance gets the SIDE 0 netlist with s_acc_func inverted"
    fi
  fi

  # Read the shared defines ahead of the testbench, because a model file may use them before the
  # testbench includes them, and the flat netlist no longer brings them in
  # Compile the C++ at a low level, because the optimizer spends most of the build on the netlist
  # MKB_NETLIST removes the testbench's reads of signals inside the unit and its error injection.
  build_start=$SECONDS
  # shellcheck disable=SC2086
  if MAKEFLAGS="OPT_FAST=${MKB_NETLIST_OPT_FAST:--O0}" timeout 5400 verilator --binary --timing -Wno-fatal -Wno-PINNOTFOUND --x-initial unique \
    --x-assign unique +define+MKB_NETLIST --build-jobs 2 -Irtl "${sources[@]}" "${verilator_cells[@]}" "${models[@]}" rtl/mkb_defs.vh $tb_files --top-module "tb_$unit" \
    -Mdir "$dir/obj" >"$dir/unit_build.log" 2>&1 && [[ -x $dir/obj/Vtb_$unit ]]; then
    echo "netlist check: $unit: unit testbench built in $((SECONDS - build_start)) s"
    timeout 1800 "$dir/obj/Vtb_$unit" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
      >"$dir/unit.log" 2>&1
    rc=$?
    summary=$(grep -E "^tb_$unit: [0-9]+ passed, [0-9]+ failed" "$dir/unit.log" | tail -1)
    if [[ $rc -eq 0 && $summary =~ ", 0 failed" ]]; then
      unit_result="passed (${summary#tb_$unit: })"
    else
      unit_result="FAILED (rc $rc, ${summary:-no summary line})"
      tail -10 "$dir/unit.log"
    fi
  else
    echo "netlist check: $unit: unit testbench did not build after $((SECONDS - build_start)) s; first errors:"
    grep -E "%Error" "$dir/unit_build.log" | head -10
  fi
  echo "netlist check: $unit: unit testbench $unit_result"
  [[ $unit_result == passed* ]] || status=1
  results+=("$unit: reset $reset_result; unit testbench $unit_result")
done

echo "netlist check: summary"
for line in "${results[@]}"; do
  echo "  $line"
done
exit $status
