#!/usr/bin/env bash
# Run the SymbiYosys proofs
set -u

ci=0
if [[ ${1:-} == --ci ]]; then
  ci=1
  shift
fi
build=${1:-build/formal}
shift || true
limit=${PROVE_TIMEOUT:-14400}
jobs=${PROVE_JOBS:-2}
export TMPDIR=${TMPDIR:-/tmp}

# Check the tools before anything runs
missing=()
for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla boolector; do
  command -v "$tool" >/dev/null 2>&1 || missing+=("$tool")
done
if [[ ${#missing[@]} -gt 0 ]]; then
  echo "prove: missing tools: ${missing[*]}"
  exit 1
fi

# Pick the proofs
proofs=()
if [[ $# -gt 0 ]]; then
  proofs=("$@")
elif [[ $ci -eq 1 ]]; then
  if [[ ! -f formal/ci.txt ]]; then
    echo "prove: formal/ci.txt is missing"
    exit 1
  fi
  while read -r name _; do
    [[ -z $name || $name == \#* ]] && continue
    proofs+=("$name")
  done <formal/ci.txt
else
  for file in formal/*.sby; do
    [[ -e $file ]] || continue
    proofs+=("$(basename "$file" .sby)")
  done
fi
if [[ ${#proofs[@]} -eq 0 ]]; then
  echo "prove: no proofs found"
  exit 1
fi

mkdir -p "$build"
build=$(cd "$build" && pwd)
echo "prove: ${#proofs[@]} proofs, $jobs at a time, time limit ${limit} s each"

# Run one proof and leave its verdict in <proof>.result
run_one() {
  local name=$1 file=formal/$1.sby dir=$build/$1 log=$build/$1.log
  local start rc seconds status user system
  rm -f "$build/$name.result"
  if [[ ! -f $file ]]; then
    echo "prove $name: FAIL (no file $file)"
    echo FAIL >"$build/$name.result"
    return
  fi
  echo "prove $name: running"
  start=$(date +%s)
  # File paths in a .sby file are relative to formal/
  local TIMEFORMAT="%0U %0S"
  # Keep the subshell from exec and from outer redirections, because bash prints the time of a
  # timed subshell from inside it
  { time (cd formal && timeout "$limit" sby -f -d "$dir" "$name.sby" >"$log" 2>&1); } 2>"$build/$name.time"
  rc=$?
  seconds=$(($(date +%s) - start))
  read -r user system <"$build/$name.time"
  seconds="$seconds s, $((user + system)) s CPU"

  # Take the verdict from the last DONE line only
  status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | sed 's/DONE (//')
  if [[ $rc -eq 124 ]]; then
    status=TIMEOUT
  fi
  # A reach run expects its assertion to fail, and sby then exits with 0
  if grep -q '^expect fail' "$file"; then
    step=$(grep -o 'failed assertion .* step [0-9]*' "$log" | tail -1 | grep -o '[0-9]*$')
    if [[ $rc -eq 0 && $status == FAIL && -n $step ]]; then
      echo "prove $name: PASS (reached in step $step, $seconds)"
      echo PASS >"$build/$name.result"
    else
      echo "prove $name: FAIL (not reached, ${status:-no result}, rc $rc, $seconds, log $log)"
      echo FAIL >"$build/$name.result"
    fi
  elif [[ $rc -eq 0 && $status == PASS ]]; then
    echo "prove $name: PASS ($seconds)"
    echo PASS >"$build/$name.result"
  else
    echo "prove $name: FAIL (${status:-no result}, rc $rc, $seconds, log $log)"
    grep -E 'summary|failed assertion|ERROR' "$log" | tail -8
    echo FAIL >"$build/$name.result"
  fi
}

# Start the proofs, at most $jobs at a time, and report the last step of each
# running proof every minute
running=()
next=0
tick=0
while [[ $next -lt ${#proofs[@]} || ${#running[@]} -gt 0 ]]; do
  alive=()
  for job in "${running[@]}"; do
    if kill -0 "${job%%:*}" 2>/dev/null; then
      alive+=("$job")
    else
      wait "${job%%:*}"
    fi
  done
  running=("${alive[@]+"${alive[@]}"}")
  while [[ $next -lt ${#proofs[@]} && ${#running[@]} -lt $jobs ]]; do
    run_one "${proofs[$next]}" &
    running+=("$!:${proofs[$next]}:$(date +%s)")
    next=$((next + 1))
  done
  sleep 1
  tick=$((tick + 1))
  if [[ $((tick % 60)) -eq 0 ]]; then
    for job in "${running[@]+"${running[@]}"}"; do
      name=${job#*:}
      name=${name%%:*}
      step=$(grep -o 'engine_[0-9]*: .*' "$build/$name.log" 2>/dev/null | tail -1 | sed 's/  */ /g' | cut -c1-72)
      echo "prove $name: $(($(date +%s) - ${job##*:})) s ${step:+($step)}"
    done
  fi
done

# Count the verdicts
pass=0
fail=0
failed=()
for name in "${proofs[@]}"; do
  if [[ $(cat "$build/$name.result" 2>/dev/null) == PASS ]]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    failed+=("$name")
  fi
done

echo "prove: $pass passed, $fail failed"
[[ $fail -eq 0 ]] || {
  echo "prove: failed: ${failed[*]}"
  exit 1
}
