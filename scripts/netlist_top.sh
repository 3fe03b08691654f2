#!/usr/bin/env bash
# Top-level test with unit netlists in place
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
out=${1:?usage: scripts/netlist_top.sh OUT UNIT...}
shift
units=("$@")
[[ ${#units[@]} -gt 0 ]] || { echo "netlist top: name at least one unit"; exit 1; }
synth_out=${MKB_SYNTH_OUT:-build/synth}
[[ $synth_out == /* ]] || synth_out=$root/$synth_out
python=${PYTHON:-build/venv/bin/python}
test_name=${MKB_NETLIST_TEST:-test_netlist_smoke}
seed=${MKB_GLS_SEED:-1}
opt_fast=${MKB_NETLIST_OPT_FAST:--O0}
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"

# Find the tools and models
# The library's flip-flops are replaced by dv/gls/asap7_dff.v, so a netlist that uses a latch,
# clock gate or scan flop stops the build
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=()
for file in "$cell_dir"/*RVT*.v; do
  [[ $file == *_SEQ_* ]] || cells+=("$file")
done
cells+=("$cell_dir/empty.v" dv/gls/asap7_dff.v)
models=(dv/gls/fakeregfile_64x64.v dv/gls/fakeregfile_128x64.v dv/gls/fakeram7_256x256.v
  dv/gls/fakeram_256x64.v)
for file in "${cells[@]}" "${models[@]}" rtl/mkb.f rtl/sva.f; do
  [[ -f $file ]] || { echo "netlist top: $file not found"; exit 1; }
done
command -v verilator >/dev/null || { echo "netlist top: verilator not on PATH"; exit 1; }
[[ -x $python ]] || { echo "netlist top: $python not found, run make venv"; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd)

status=0
results=()
for unit in "${units[@]}"; do
  dir=$out/$unit
  netlist=$synth_out/$unit/results/asap7/$unit/base/1_2_yosys.v
  echo "netlist top: $unit: $(date +%T) start"

  # Refuse a missing or stale netlist
  if [[ ! -f rtl/$unit.v ]]; then
    echo "netlist top: $unit: rtl/$unit.v not found"
    results+=("$unit: FAILED (no such unit)"); status=1; continue
  fi
  if [[ ! -s $netlist ]]; then
    echo "netlist top: $unit: no netlist at $netlist (run scripts/synth.sh $synth_out $unit)"
    results+=("$unit: FAILED (no netlist)"); status=1; continue
  fi
  # Layout configurations under syn/pnr are skipped, because unit synthesis never reads them
  newer=$(find rtl/"$unit".v rtl/"$unit"_*.v rtl/mkb_secded_*.v rtl/mkb_ram_*.v rtl/*.vh syn -path syn/pnr -prune \
    -o -type f -newer "$netlist" -print 2>/dev/null | head -3 | tr '\n' ' ')
  if [[ -n $newer ]]; then
    echo "netlist top: $unit: netlist is older than $newer(run scripts/synth.sh $synth_out $unit)"
    results+=("$unit: FAILED (stale netlist)"); status=1; continue
  fi

  # Write the file list with the netlist in place of the unit
  # Checkers bound to the unit itself are left out, because its internal signals are gone.
  # Those of every other unit stay in.
  rm -rf "$dir"
  mkdir -p "$dir"
  list=$dir/files.f
  grep -v -E "^[[:space:]]*rtl/$unit\.v[[:space:]]*$" rtl/mkb.f >"$list"
  dropped=()
  while read -r file; do
    [[ -z $file || $file == \#* || $file == //* ]] && continue
    if grep -q -E "^[[:space:]]*bind[[:space:]]+$unit[[:space:]]" "$file"; then
      dropped+=("$(basename "$file")")
    else
      echo "$file" >>"$list"
    fi
  done <rtl/sva.f

  # mkb_db reads SIDE only to compare it with s_acc_func, so its SIDE 1 instance runs the
  # SIDE 0 netlist with that input inverted
  sources=("$netlist")
  if [[ $unit == mkb_db ]]; then
    if ! python3 dv/gls/side_wrapper.py "$netlist" "$unit" s_acc_func "$dir/netlist_side0.v" "$dir/wrapper.v"; then
      results+=("$unit: FAILED (no side wrapper)"); status=1; continue
    fi
    sources=("$dir/netlist_side0.v" "$dir/wrapper.v")
    echo "netlist top: $unit: SIDE 1 instance gets the SIDE 0 netlist with s_acc_func inverted"
  fi
  printf '%s\n' "${sources[@]}" "${cells[@]}" "${models[@]}" >>"$list"

  # The netlist keeps no parameters, so a parameter set by mkb_top is reported and ignored
  echo "-Wno-PINNOTFOUND" >>"$list"
  # shellcheck disable=SC2086
  printf '%s\n' ${MKB_NETLIST_VFLAGS:-} >>"$list"
  echo "netlist top: $unit: checkers left out: ${dropped[*]:-none}"
  if grep -q -E "^[[:space:]]*$unit[[:space:]]*#[[:space:]]*\(" rtl/mkb_top.v; then
    echo "netlist top: $unit: mkb_top sets parameters of $unit, the netlist has the synthesized defaults"
  fi

  # Build and run the test, and time the build from the runner's own progress lines
  echo "netlist top: $unit: building and running $test_name, seed $seed, C++ at $opt_fast (log $dir/run.log)"
  start=$SECONDS
  build_seconds=""
  test_status=1
  while IFS= read -r line; do
    echo "$line" >>"$dir/run.log"
    case $line in
      "running "*) build_seconds=$((SECONDS - start)); echo "netlist top: $unit: built in $build_seconds s" ;;
      "build failed"* | *" passed, "*" failed" | "top/"*) echo "netlist top: $unit: $line" ;;
    esac
  done < <(MAKEFLAGS="OPT_FAST=$opt_fast" MKB_JOBS=2 timeout 7200 "$python" dv/run_top.py \
    --build "$dir/top" --file-list "$list" --module dv/gls/test_netlist_top.py --known-failures /dev/null \
    --jobs 1 --seed "$seed" "$test_name" 2>&1; echo "exit $?")
  rc=$(tail -1 "$dir/run.log" | sed -n 's/^exit \([0-9]*\)$/\1/p')
  summary=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$dir/run.log" | tail -1)
  [[ $rc == 0 && $summary == "1 passed, 0 failed" ]] && test_status=0
  total=$((SECONDS - start))

  if [[ -z $build_seconds ]]; then
    line="$unit: FAILED (build failed after $total s, see $dir/top/build.log)"
    grep -m 10 -E "%Error" "$dir/top/build.log" 2>/dev/null
  elif [[ $test_status -ne 0 ]]; then
    line="$unit: FAILED ($test_name: ${summary:-no summary}, rc ${rc:-none}; build $build_seconds s, total $total s)"
    grep -m 10 -E "ERROR|FAIL|mismatch" "$dir/top/run/$test_name/sim.log" 2>/dev/null
  else
    line="$unit: passed ($test_name; build $build_seconds s, total $total s)"
  fi
  [[ $line == *FAILED* ]] && status=1
  echo "netlist top: $line"
  results+=("$line")
done

echo "netlist top: summary"
for line in "${results[@]}"; do
  echo "  $line"
done
exit $status
