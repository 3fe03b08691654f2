#!/usr/bin/env bash
# Line, branch and functional coverage of a make test run
set -u
build=${1:-build}
seeds=${SEEDS:-1 2 3}
units=${UNITS:-$(ls dv/unit)}
python=${PYTHON:-build/venv/bin/python}
exclusions=dv/coverage_exclusions.txt
out=$build/coverage
status=0

fail() {
  echo "coverage: FAILED: $*"
  exit 1
}

# Check the tools and inputs first
command -v verilator_coverage >/dev/null || fail "verilator_coverage is not on PATH"
[[ -x $python ]] || fail "no Python at $python (run make venv)"
[[ -f $exclusions ]] || fail "exclusion list $exclusions is missing"
rm -rf "$out"
mkdir -p "$out"

# List the files that every run of make test must have written since its own build
list=$("$python" dv/run_top.py --list --skip-list dv/regress_only.txt) || fail "dv/run_top.py --list failed: $list"
mapfile -t tests <<<"$list"
[[ -n $list ]] || fail "dv/run_top.py --list gave no top-level tests"
expected=()
for unit in $units; do
  for seed in $seeds; do
    expected+=("$build/unit/$unit/seed$seed.dat $build/unit/$unit/obj/Vtb_$unit")
  done
done
for test in "${tests[@]}"; do
  expected+=("$build/top/run/$test/coverage.dat $build/top/mkb_top" "$build/top/run/$test/fcov.json $build/top/mkb_top")
done
data=()
fcov=()
for pair in "${expected[@]}"; do
  read -r file binary <<<"$pair"
  if [[ ! -s $file || ! $file -nt $binary ]]; then
    echo "coverage: FAILED: no $file written since $binary was built"
    status=1
  elif [[ $file == *.json ]]; then
    fcov+=("$(dirname "$file")")
  else
    data+=("$file")
  fi
done
echo "coverage: merging ${#data[@]} coverage files ($(echo $units | wc -w) units on seeds $seeds, ${#tests[@]} top-level tests)"
[[ ${#data[@]} -gt 0 ]] || fail "no coverage data to merge"

# Merge the runs and mark the sources
verilator_coverage --write "$out/runs.dat" "${data[@]}" >"$out/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge (see $out/merge.log)"

# Name every design file rtl/<file>, because the top-level build gives absolute paths and the unit
# builds relative ones, and merge again so that the annotated sources sum both
sed 's|\x01f\x02[^\x01]*/rtl/|\x01f\x02rtl/|g' "$out/runs.dat" >"$out/paths.dat"
verilator_coverage --write "$out/merged.dat" "$out/paths.dat" >>"$out/merge.log" 2>&1 ||
  fail "verilator_coverage could not merge (see $out/merge.log)"
rm -f "$out/runs.dat" "$out/paths.dat"
verilator_coverage --write-info "$out/merged.info" --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >>"$out/merge.log" 2>&1 || fail "verilator_coverage could not annotate (see $out/merge.log)"

# Sum the figures per unit and for the design, a unit being the files named mkb_<unit>*.v
"$python" - "$out/merged.dat" "$exclusions" "$out/coverage.txt" <<'EOF' || status=1
import collections
import fnmatch
import sys

data_path, exclusion_path, report_path = sys.argv[1:]
TARGET = 90.0


def fail(message):
    print("coverage: FAILED: " + message)
    sys.exit(1)


# Read the exclusions, a path pattern with an optional line range and then the reason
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
    exclusions.append((parts[0], pattern, first, last, parts[1]))


def excluded(path, line):
    return any(fnmatch.fnmatch(path, pattern) and first <= line <= last for _, pattern, first, last, _ in exclusions)


def source_lines(line, spans):
    # Give the lines that a point lists, as 12,14-16, or its own line when it lists none
    numbers = set()
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers or {line}


# Sum each design point over its instances, leaving out testbench and checker files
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
        path = "rtl/" + fields["f"].rsplit("/rtl/", 1)[1] if "/rtl/" in fields["f"] else fields["f"]
        line = int(fields["l"])
        if path.startswith("rtl/") and fields["t"] in ("line", "branch") and not excluded(path, line):
            key = (fields["t"], path, line, fields.get("n", ""), fields.get("o", ""), fields.get("S", ""))
            points[key] += int(count)
    except (KeyError, ValueError, IndexError):
        fail("%s:%d cannot be parsed: %r" % (data_path, number, text[:120]))
if not points:
    fail("%s holds no design points" % data_path)

# Count a line as covered when every point that lists it was reached, and a branch point as one branch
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
    for name in (unit_of(path), "design"):
        totals[name][0] += 1
        totals[name][1] += hit
for (path, _, _, _), hit in branches.items():
    for name in (unit_of(path), "design"):
        totals[name][2] += 1
        totals[name][3] += hit


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Give the figures, the exclusions and the misses
rows = ["%-12s %15s %8s %15s %8s  %s" % ("unit", "lines", "", "branches", "", "target 90 %")]
misses = []
for unit in sorted(totals, key=lambda name: (name == "design", name)):
    line_total, line_hit, branch_total, branch_hit = totals[unit]
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    met = line_percent >= TARGET and branch_percent >= TARGET
    if not met:
        misses.append("%s (lines %.1f %%, branches %.1f %%)" % (unit, line_percent, branch_percent))
    rows.append("%-12s %7d / %-6d %6.1f %% %7d / %-6d %6.1f %%  %s" % (
        unit, line_hit, line_total, line_percent, branch_hit, branch_total, branch_percent,
        "met" if met else "MISS"))
rows += ["", "exclusions:"] + ["  %s  %s" % (entry, reason) for entry, _, _, _, reason in exclusions]
rows.append("misses: " + (", ".join(misses) if misses else "none"))
open(report_path, "w").write("\n".join(rows) + "\n")
print("\n".join(rows))
if misses:
    fail("below 90 %% of lines or branches: %s" % ", ".join(misses))
EOF

# Merge the functional bins of the top-level tests
if [[ ${#fcov[@]} -gt 0 ]]; then
  "$python" dv/fcov_report.py "${fcov[@]}" | tee "$out/fcov.txt"
  [[ ${PIPESTATUS[0]} -eq 0 ]] || { echo "coverage: FAILED: a functional bin was never hit or cannot be read"; status=1; }
else
  echo "coverage: FAILED: no functional coverage file to merge"
  status=1
fi
echo "coverage: figures in $out/coverage.txt, uncovered points marked %00 in $out/annotated"
[[ $status -eq 0 ]] || { echo "coverage: FAILED"; exit 1; }
echo "coverage: passed"
