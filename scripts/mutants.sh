#!/usr/bin/env bash
# Apply each mutant of the enabled units to a copy and run its test
set -u
out=${1:-build/mutants}
table=dv/mutants/table.tsv
enabled=dv/mutants/enabled.txt
waivers=dv/mutants/waivers.tsv
mkdir -p "$out"
[[ -f $table ]] || { echo "mutants: $table missing"; exit 1; }
[[ -f $enabled ]] || { echo "mutants: $enabled missing"; exit 1; }

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 out=$7
  local dir=$out/$id
  rm -rf "$dir"; mkdir -p "$dir/dv/unit"
  cp -r rtl "$dir/rtl"; cp -r "dv/unit/$unit" "$dir/dv/unit/$unit"
  if ! python3 scripts/apply_mutant.py "$dir/$file" "$line" "$old" "$new"; then
    echo "$id ERROR line gone ($file:$line)"; return
  fi
  if ! (cd "$dir" && verilator --binary --assert --timing -Wno-fatal --x-initial unique --x-assign unique \
        -Irtl -f "dv/unit/$unit/tb.f" --top-module "tb_$unit" -Mdir obj >build.log 2>&1); then
    echo "$id ERROR build failed"; return
  fi
  (cd "$dir" && timeout 600 "obj/Vtb_$unit" +verilator+rand+reset+2 +verilator+seed+1 +seed=1 >run.log 2>&1)
  local rc=$?
  if [[ $rc -eq 0 ]] && grep -q -E "^tb_$unit: [0-9]+ passed, 0 failed" "$dir/run.log"; then
    echo "$id SURVIVED"
  else
    echo "$id KILLED (rc $rc)"
  fi
}
export -f run_one

# Select the rows of the enabled units
rows=$out/rows.txt
tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  grep -q -x "$unit" "$enabled" && printf '%s\n' "$id"
done >"$rows"
echo "mutants: running $(wc -l <"$rows") rows of $(paste -s -d' ' "$enabled")"

# Run them in parallel
tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  grep -q -x "$unit" "$enabled" || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$out"
done | xargs -0 -n 7 -P "$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))" bash -c 'run_one "$@"' _ | sort | tee "$out/results.txt"

# Every selected row needs a verdict
killed=0; survived=0; errors=0
while read -r id; do
  verdict=$(grep -E "^$id " "$out/results.txt" | head -1 | cut -d' ' -f2)
  case $verdict in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED)
      if grep -q -P "^$id\t" "$waivers" 2>/dev/null; then
        echo "$id survived, waived: $(grep -P "^$id\t" "$waivers" | cut -f2)"
      else
        echo "$id survived"; survived=$((survived + 1))
      fi ;;
    *) echo "$id: no verdict or error"; errors=$((errors + 1)) ;;
  esac
done <"$rows"
echo "mutants: $killed passed, $((survived + errors)) failed"
[[ $survived -eq 0 && $errors -eq 0 && -s $rows ]]
