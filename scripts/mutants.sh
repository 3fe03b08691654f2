#!/usr/bin/env bash
# Apply each mutant of the enabled units to a copy and run its test
set -u
out=${1:-build/mutants}
shift $(($# > 0 ? 1 : 0))

# Take optional mutant ids and a wall-clock limit in seconds
# The limit covers the mkb_tag testbench, which ran for 677 s of wall-clock time on a loaded machine.
only=" $* "
limit=${MUTANT_TIMEOUT:-1500}
table=dv/mutants/table.tsv
enabled=dv/mutants/enabled.txt
waivers=dv/mutants/waivers.tsv
equivalent=dv/mutants/equivalent.tsv
mkdir -p "$out"
[[ -f $table ]] || { echo "mutants: $table missing"; exit 1; }
[[ -f $enabled ]] || { echo "mutants: $enabled missing"; exit 1; }

# Only a failed check or the testbench's own watchdog kills a mutant. A wall-clock
# time-out, a crash or a build failure is an error, because it shows nothing the test caught.
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 out=$7 limit=$8
  local dir=$out/$id
  rm -rf "$dir"; mkdir -p "$dir/dv/unit"
  cp -r rtl "$dir/rtl"; cp -r "dv/unit/$unit" "$dir/dv/unit/$unit"
  if ! python3 scripts/apply_mutant.py "$dir/$file" "$line" "$old" "$new"; then
    echo "$id ERROR line gone ($file:$line)"; return
  fi
  # Compile at -O0, because the C++ build and not the run takes most of a mutant's time
  if ! (cd "$dir" && verilator --binary --assert --timing -Wno-fatal --x-initial unique --x-assign unique \
        --build-jobs 1 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -Irtl -f "dv/unit/$unit/tb.f" --top-module "tb_$unit" -Mdir obj >build.log 2>&1); then
    echo "$id ERROR build failed (see $dir/build.log)"; return
  fi
  (cd "$dir" && timeout "$limit" "obj/Vtb_$unit" +verilator+rand+reset+2 +verilator+seed+1 +seed=1 >run.log 2>&1)
  local rc=$?
  local log=$dir/run.log
  if [[ $rc -eq 124 ]]; then
    echo "$id ERROR time-out after ${limit}s"
  elif [[ $rc -eq 0 ]] && grep -q -E "^tb_$unit: [0-9]+ passed, 0 failed" "$log"; then
    echo "$id SURVIVED"
  elif grep -q -E "^tb_$unit: [0-9]+ passed, [1-9][0-9]* failed" "$log"; then
    echo "$id KILLED (failed checks, rc $rc)"
  elif grep -q -E "Assertion failed in [^ ]*_sva[.:]|%(Error|Fatal).*watchdog" "$log"; then
    echo "$id KILLED (assertion or watchdog, rc $rc)"
  else
    echo "$id ERROR no verdict (rc $rc, see $log)"
  fi
}
export -f run_one

# Select the rows of the enabled units, or the ids given
pick() {
  local id=$1 unit=$2
  if [[ $only != "  " ]]; then [[ $only == *" $id "* ]]; else grep -q -x "$unit" "$enabled"; fi
}

rows=$out/rows.txt
grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line kind old new test; do
  pick "$id" "$unit" && printf '%s\n' "$id"
done >"$rows"
echo "mutants: running $(wc -l <"$rows") rows, limit ${limit}s each"

# Every id asked for must be a row of the table
missing=0
for id in $only; do
  grep -q -x "$id" "$rows" || { echo "mutants: $id is not in $table"; missing=$((missing + 1)); }
done

# Run them in parallel, one compiler job each
jobs=${MKB_JOBS:-$(($(nproc) < 3 ? $(nproc) : 3))}
echo "mutants: $jobs parallel jobs"
grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line kind old new test; do
  pick "$id" "$unit" || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$out" "$limit"
done | xargs -0 -n 8 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$out/results.log"
sort "$out/results.log" >"$out/results.txt"

# Every selected row needs a verdict, and only a waiver excuses a survivor or an error
# A waiver row without a third column covers a survivor, and one whose third column is "error"
# covers an error, so a mutant waived as equivalent still fails when its run times out.
waiver() {
  local id=$1 kind=$2
  awk -F'\t' -v id="$id" -v kind="$kind" \
    '$1 == id && ($3 == kind || ($3 == "" && kind == "survived")) { print $2; exit }' "$waivers" 2>/dev/null
}

killed=0; survived=0; errors=0
while read -r id; do
  result=$(grep -E "^$id " "$out/results.txt" | head -1)
  verdict=$(cut -d' ' -f2 <<<"$result")
  case $verdict in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED)
      reason=$(waiver "$id" survived)
      proof=$(awk -F'\t' -v id="$id" '$1 == id { print $2; exit }' "$equivalent" 2>/dev/null)
      if [[ -n $proof ]]; then
        echo "$id survived, proved equivalent: $proof"; killed=$((killed + 1))
      elif [[ -n $reason ]]; then
        echo "$id survived, waived: $reason"
      else
        echo "$id survived"; survived=$((survived + 1))
      fi ;;
    *)
      reason=$(waiver "$id" error)
      if [[ -n $reason ]]; then
        echo "$id error, waived: $reason"
      else
        detail=${result#"$id ERROR "}
        echo "$id error: ${detail:-no result}"; errors=$((errors + 1))
      fi ;;
  esac
done <"$rows"
echo "mutant survivors $survived, errors $errors, missing rows $missing"
echo "mutants: $killed passed, $((survived + errors + missing)) failed"
[[ $survived -eq 0 && $errors -eq 0 && $missing -eq 0 && -s $rows ]]
