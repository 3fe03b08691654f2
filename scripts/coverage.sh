#!/usr/bin/env bash
# Line and branch coverage of the unit testbenches and the top-level tests
set -u
build=${1:-build/coverage}
seeds=${COV_SEEDS:-1 2 3}
units=${COV_UNITS:-$(ls dv/unit)}
tests=${COV_TESTS:-}
skip_lists=${COV_SKIP:-dv/regress_only.txt}
report_only=${COV_REPORT_ONLY:-0}
python=${PYTHON:-build/venv/bin/python}
exclusions=dv/coverage_exclusions.txt
jobs=${MKB_JOBS:-2}
build_jobs=${COV_BUILD_JOBS:-4}
started=$(date +%s)

fail() {
  echo "coverage: FAILED: $*"
  exit 1
}

# Check the tools and inputs first
for tool in verilator verilator_coverage; do
  command -v $tool >/dev/null || fail "$tool is not on PATH"
done
[[ -x $python ]] || fail "no Python at $python (run make venv)"
[[ -f $exclusions ]] || fail "exclusion list $exclusions is missing"
for list in $skip_lists; do
  [[ -e $list ]] || fail "skip list $list is missing"
done

# Merge and report the results of an earlier run when asked, running nothing
if [[ $report_only == 1 ]]; then
  [[ -d $build/top/run && -d $build/unit ]] || fail "no earlier run below $build"
  rm -rf "$build/annotated" "$build"/merged.* "$build/coverage.txt" "$build/fcov.txt" "$build/merge.log"
  echo "coverage: report only, on the runs already below $build (their pass or fail is not checked again)"
else

# Keep the builds, so that a second run only compiles what changed, and drop every old result
rm -rf "$build/top/run" "$build/annotated" "$build"/unit/*/seed* "$build"/merged.* "$build"/*.txt "$build"/*.log
mkdir -p "$build/unit" "$build/top"
cat $skip_lists >"$build/skip.txt"
echo "coverage: units: $(echo $units); seeds $seeds"
if [[ -n $tests ]]; then
  echo "coverage: top-level tests: $tests"
else
  echo "coverage: top-level tests: all but those of $skip_lists"
fi

# Build one unit testbench with coverage and run it on every seed
unit_job() {
  local unit=$1 dir=$build/unit/$1 seed run rc summary failed=0
  mkdir -p "$dir"
  rm -f "$dir/obj/Vtb_$unit"
  if ! verilator --binary --assert --timing -Wno-fatal --x-initial unique --x-assign unique \
    --coverage-line --build-jobs 1 -Irtl -f "dv/unit/$unit/tb.f" --top-module "tb_$unit" \
    -Mdir "$dir/obj" >"$dir/build.log" 2>&1; then
    echo "coverage: unit $unit did not build (see $dir/build.log)"
    return 1
  fi
  echo "coverage: unit $unit built, $(($(date +%s) - started)) s into the run"
  for seed in $seeds; do
    run=$dir/seed$seed
    mkdir -p "$run"
    (cd "$run" && timeout 1200 "../obj/Vtb_$unit" +verilator+rand+reset+2 \
      +verilator+seed+$seed +seed=$seed >run.log 2>&1)
    rc=$?
    summary=$(grep -E "^tb_$unit: [0-9]+ passed, [0-9]+ failed" "$run/run.log" | tail -1)
    if [[ $rc -ne 0 || ! $summary =~ ", 0 failed" ]]; then
      echo "coverage: unit $unit seed $seed FAILED (rc $rc, ${summary:-no summary}, see $run/run.log)"
      failed=1
    elif [[ ! -f $run/coverage.dat ]]; then
      echo "coverage: unit $unit seed $seed wrote no coverage.dat"
      failed=1
    else
      echo "coverage: unit $unit seed $seed passed ($summary, $(($(date +%s) - started)) s into the run)"
    fi
  done
  return $failed
}
export -f unit_job
export build seeds started

# Take the units two at a time, each built and then run on its seeds
run_units() {
  printf '%s\n' $units | xargs -P 2 -I{} bash -c 'unit_job "$@"' _ {}
}

# Compile the C++ models at -O1, because -Os takes most of an hour on the coverage build of mkb_top
export MAKEFLAGS="OPT_FAST=-O1"

# Run the units beside the top-level tests, so the run takes one or two more jobs than MKB_JOBS
: >"$build/units.log"
run_units >"$build/units.log" 2>&1 &
units_pid=$!
tail -n +1 -f --pid=$units_pid "$build/units.log" &

# Run the top-level tests on a coverage build
echo "coverage: top-level tests, $jobs at a time"
if [[ -n $tests ]]; then
  read -r -a selection <<<"$tests"
else
  selection=(--skip-list "$build/skip.txt")
fi
MKB_JOBS=$build_jobs "$python" dv/run_top.py --coverage --build "$build/top" --jobs "$jobs" "${selection[@]}" |
  tee "$build/top/run_top.log"
top_rc=${PIPESTATUS[0]}
echo "coverage: top-level tests finished after $(($(date +%s) - started)) s"
wait $units_pid
units_rc=$?
sleep 1
echo "coverage: unit testbenches finished, $(($(date +%s) - started)) s into the run"
fi

# Merge every run and write one LCOV file
mapfile -t data < <(find "$build/unit" "$build/top/run" -name coverage.dat | sort)
[[ ${#data[@]} -gt 0 ]] || fail "no coverage.dat found"
echo "coverage: merging ${#data[@]} coverage files"
verilator_coverage --write "$build/merged.dat" "${data[@]}" >"$build/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge (see $build/merge.log)"
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" >>"$build/merge.log" 2>&1 ||
  fail "verilator_coverage could not write $build/merged.info"

# Figures per unit, a unit being the files named mkb_<unit>*.v
"$python" - "$build/merged.dat" "$exclusions" "$build/coverage.txt" <<'EOF'
import collections
import fnmatch
import sys

data_path, exclusion_path, report_path = sys.argv[1:]
TARGET = 90.0


def fail(message):
    print("coverage: FAILED: " + message)
    sys.exit(1)


# Read the exclusions: a path pattern with an optional line range, then the reason
exclusions = []
for number, line in enumerate(open(exclusion_path), 1):
    line = line.strip()
    if not line or line.startswith("#"):
        continue
    parts = line.split(None, 1)
    if len(parts) < 2:
        fail("%s:%d has no reason" % (exclusion_path, number))
    pattern, lines = (parts[0].split(":", 1) + [None])[:2]
    first, last = 0, 1 << 30
    if lines:
        try:
            first, last = (int(value) for value in (lines.split("-") + [lines])[:2])
        except ValueError:
            fail("%s:%d has a bad line range %s" % (exclusion_path, number, lines))
    exclusions.append((pattern, first, last, parts[1]))


def excluded(path, line):
    return any(fnmatch.fnmatch(path, pattern) and first <= line <= last for pattern, first, last, _ in exclusions)


def rtl_path(path):
    """Path below the repository for a design file, None for a testbench or checker file."""
    if "/rtl/" in path:
        path = "rtl/" + path.rsplit("/rtl/", 1)[1]
    if not path.startswith("rtl/"):
        return None
    return path


# Sum the counts of each point over its instances. A source line counts as covered
# when every point that lists it was reached, and a branch is one branch point.
points = collections.Counter()
for number, text in enumerate(open(data_path), 1):
    text = text.rstrip("\n")
    if number == 1 and text.startswith("# SystemC::Coverage"):
        continue
    try:
        if not text.startswith("C '"):
            raise ValueError(text)
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\002", 1) for item in key.split("\001") if item)
        path = rtl_path(fields["f"])
        line = int(fields["l"])
        if path and fields["t"] in ("line", "branch") and not excluded(path, line):
            key = (fields["t"], path, line, fields.get("n", ""), fields.get("o", ""), fields.get("S", ""))
            points[key] += int(count)
    except (KeyError, ValueError):
        fail("%s:%d cannot be parsed: %r" % (data_path, number, text[:120]))
if not points:
    fail("%s holds no design points" % data_path)


def source_lines(line, spans):
    """The lines a point lists, as 12,14-16, or its own line when it lists none."""
    numbers = set()
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers or {line}


lines = {}
branches = {}
for (kind, path, line, column, comment, spans), count in points.items():
    try:
        for number in source_lines(line, spans):
            if not excluded(path, number):
                lines[(path, number)] = lines.get((path, number), True) and count > 0
    except ValueError:
        fail("line list %r of %s:%d cannot be parsed" % (spans, path, line))
    if kind == "branch":
        branches[(path, line, column, comment)] = count > 0


def unit_of(path):
    return "_".join(path.rsplit("/", 1)[-1].split(".")[0].split("_")[:2])


totals = collections.defaultdict(lambda: [0, 0, 0, 0])
for (path, _), hit in lines.items():
    totals[unit_of(path)][0] += 1
    totals[unit_of(path)][1] += hit
for (path, _, _, _), hit in branches.items():
    totals[unit_of(path)][2] += 1
    totals[unit_of(path)][3] += hit


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


rows = ["%-12s %15s %8s %15s %8s  %s" % ("unit", "lines", "", "branches", "", "target 90 %")]
misses = []
for unit in sorted(totals):
    line_total, line_hit, branch_total, branch_hit = totals[unit]
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    met = line_percent >= TARGET and branch_percent >= TARGET
    if not met:
        misses.append("%s (lines %.1f %%, branches %.1f %%)" % (unit, line_percent, branch_percent))
    rows.append("%-12s %7d / %-6d %6.1f %% %7d / %-6d %6.1f %%  %s" % (
        unit, line_hit, line_total, line_percent, branch_hit, branch_total, branch_percent,
        "met" if met else "MISS"))
rows.append("")
rows.append("exclusions:")
rows += ["  %s  %s" % (pattern + ("" if (first, last) == (0, 1 << 30) else ":%d-%d" % (first, last)), reason)
         for pattern, first, last, reason in exclusions]
rows.append("misses: " + (", ".join(misses) if misses else "none"))
open(report_path, "w").write("\n".join(rows) + "\n")
print("\n".join(rows))
print("coverage: report in %s, uncovered lines in the annotated sources" % report_path)
sys.exit(2 if misses else 0)
EOF
report_rc=$?
[[ $report_rc -eq 0 || $report_rc -eq 2 ]] || exit 1
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" >>"$build/merge.log" 2>&1 ||
  fail "verilator_coverage could not annotate the sources"

# Functional coverage bins of the top-level tests
if [[ ! -f dv/fcov_report.py ]]; then
  fail "functional coverage reporter dv/fcov_report.py is missing"
fi
"$python" dv/fcov_report.py "$build/top/run" | tee "$build/fcov.txt"
fcov_rc=${PIPESTATUS[0]}

# Give every reason to fail together, after the figures
status=0
if [[ $report_only == 1 ]]; then
  units_rc=0
  top_rc=0
fi
[[ $units_rc -eq 0 ]] || { echo "coverage: FAILED: a unit testbench failed (see $build/units.log)"; status=1; }
[[ $top_rc -eq 0 ]] || { echo "coverage: FAILED: a top-level test failed (see $build/top/run_top.log)"; status=1; }
[[ $report_rc -eq 0 ]] || { echo "coverage: FAILED: a unit is below 90 % of lines or branches"; status=1; }
[[ $fcov_rc -eq 0 ]] || { echo "coverage: FAILED: a functional bin was never hit or cannot be read"; status=1; }
echo "coverage: finished in $(($(date +%s) - started)) s"
[[ $status -eq 0 ]] || exit 1
echo "coverage: passed"
