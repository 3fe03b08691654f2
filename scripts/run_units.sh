#!/usr/bin/env bash
# Build and run unit testbenches on fixed seeds
set -u
build=$1; seeds=$2; shift 2
known=dv/known_failures.txt
pass=0; fail=0; xfail=0; failed=()
jobs=${MKB_JOBS:-$(nproc)}
coverage=${COVERAGE:-0}
coverage_args=""
[[ $coverage == 1 ]] && coverage_args="--coverage-line -MAKEFLAGS OPT_FAST=-O1"
export coverage_args

build_one() {
  local unit=$1 dir=$2/$1
  mkdir -p "$dir"
  # Remove the old binary, so a failed build can never run a stale testbench
  rm -f "$dir/obj/Vtb_$unit"
  if verilator --binary --assert --timing -Wno-fatal --x-initial unique --x-assign unique $coverage_args \
       --build-jobs 2 -Irtl -f "dv/unit/$unit/tb.f" --top-module "tb_$unit" -Mdir "$dir/obj" \
       >"$dir/build.log" 2>&1; then
    echo "unit $unit: built"
  else
    echo "unit $unit: build FAILED"
  fi
}
export -f build_one

# Build every unit testbench in parallel
echo "unit testbenches: building $*$([[ $coverage == 1 ]] && echo ", with line and branch coverage")"
printf '%s\n' "$@" | xargs -P "$((jobs / 2 > 0 ? jobs / 2 : 1))" -I{} bash -c 'build_one "$@"' _ {} "$build"

for unit in "$@"; do
  dir=$build/$unit
  if [[ ! -x $dir/obj/Vtb_$unit ]]; then
    echo "unit $unit: no testbench binary (see $dir/build.log)"
    tail -20 "$dir/build.log"
    fail=$((fail + 1)); failed+=("unit/$unit:build"); continue
  fi
  for seed in $seeds; do
    log=$dir/seed$seed.log
    data=$dir/seed$seed.dat
    rm -f "$data"
    timeout 600 "$dir/obj/Vtb_$unit" +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed \
      +verilator+coverage+file+"$data" >"$log" 2>&1
    rc=$?
    summary=$(grep -E "^tb_$unit: [0-9]+ passed, [0-9]+ failed" "$log" | tail -1)
    if [[ $rc -eq 0 && -n $summary && $summary =~ ", 0 failed" && $coverage == 1 && ! -s $data ]]; then
      echo "unit $unit seed $seed: FAIL ($summary, but no coverage data in $data)"
      fail=$((fail + 1)); failed+=("unit/$unit:seed$seed")
    elif [[ $rc -eq 0 && -n $summary && $summary =~ ", 0 failed" ]]; then
      echo "unit $unit seed $seed: PASS ($summary)"
      pass=$((pass + 1))
    elif grep -q -E "^unit/$unit[[:space:]]" "$known" 2>/dev/null; then
      echo "unit $unit seed $seed: known failure (rc $rc, ${summary:-no summary})"
      xfail=$((xfail + 1))
    else
      echo "unit $unit seed $seed: FAIL (rc $rc, ${summary:-no summary line}); last lines:"
      tail -15 "$log"
      fail=$((fail + 1)); failed+=("unit/$unit:seed$seed")
    fi
  done
done

echo "unit runs: $pass passed, $fail failed, $xfail known failures"
[[ $fail -eq 0 ]] || { echo "failed: ${failed[*]}"; exit 1; }
