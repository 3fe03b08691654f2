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
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl "$dir/rtl"; mkdir -p "$dir/dv/unit"; cp -r "dv/unit/$unit" "$dir/dv/unit/$unit"
  # Find the drawn line by its text, nearest to where it was drawn
  if ! python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split("\n")
places = [i for i, t in enumerate(text) if t == old]
if not places:
    sys.exit(1)
at = min(places, key=lambda i: abs(i + 1 - line))
text[at] = new
open(path, "w").write("\n".join(text))
PY
  then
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

# Run the enabled units' rows in parallel
tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  grep -q -x "$unit" "$enabled" || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$out"
done | xargs -0 -n 7 -P "$(nproc)" bash -c 'run_one "$@"' _ | sort | tee "$out/results.txt"

killed=$(grep -c " KILLED" "$out/results.txt")
survived=0; errors=0
while read -r id verdict _; do
  case $verdict in
    SURVIVED)
      if grep -q -P "^$id\t" "$waivers" 2>/dev/null; then echo "$id survived, waived: $(grep -P "^$id\t" "$waivers" | cut -f2)"
      else survived=$((survived + 1)); fi ;;
    ERROR) errors=$((errors + 1)) ;;
  esac
done <"$out/results.txt"
echo "mutants: $killed passed, $((survived + errors)) failed"
[[ $survived -eq 0 && $errors -eq 0 ]]
