#!/usr/bin/env bash
# Coverage of the test runs: line and branch points of rtl/*.sv and the test plan's cover points.
# "dv/coverage.sh runs" runs every test on instrumented builds and prints the tally of make test.
# Without an argument the report is made from those runs, which are made first unless a complete
# set of them was run with the same seed on the same sources.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}/coverage
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
unit_limit=${UNIT_TIMEOUT:-3600}
exclusions=dv/coverage_exclusions.txt
mode=${1:-report}
start=$SECONDS

# The tests of make test on builds with counters, one data file per test. With the counters the
# -O2 build of the top-level testbench had not finished after 75 minutes on a loaded machine,
# while -O1 with the slow path at -O0 builds in about 6 minutes there.
sources() {
  echo "seed $seed"
  find rtl dv sw Makefile -name __pycache__ -prune -o -type f -print0 | LC_ALL=C sort -z | xargs -0 sha1sum |
    sha1sum
}

make_runs() {
  mkdir -p "$build/results"
  rm -rf "$build"/results/* "$build"/*.dat "$build/annotated" "$build/runs.done"
  sources >"$build/runs.started"
  COVERAGE=1 EXTRA_FLAGS="--coverage-line --coverage-user dv/coverage_off.vlt \
-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0" \
    BUILD=$build SEED=$seed JOBS=$jobs UNIT_TIMEOUT=$unit_limit dv/run_tests.sh | tee "$build/runs.log"
  local verdict=${PIPESTATUS[0]}
  cp "$build/runs.started" "$build/runs.done"
  return "$verdict"
}

case $mode in
  runs)
    make_runs
    exit
    ;;
  report)
    if [ -f "$build/runs.done" ] && [ "$(cat "$build/runs.done")" = "$(sources)" ]; then
      echo "reusing the coverage runs of $(date -r "$build/runs.done"): $(tail -1 "$build/runs.log")"
    else
      make_runs >/dev/null
      echo "PHASE runs $((SECONDS - start)) s"
    fi
    ;;
  *)
    echo "usage: dv/coverage.sh [runs]"
    exit 1
    ;;
esac

# Every run must pass and leave its data file; tests in dv/known_failures.txt may fail but
# still need their data. The layout-size runs (top_layout_* and unit_regs_layout) are built
# without counters, so they need only their verdict.
failed=0
dats=()
[ -f "$build/results/top_runner.done" ] || { echo "FAIL top-level runner, see $build/top.out"; failed=1; }
[ -f "$build/results/top_layout_runner.done" ] ||
  { echo "FAIL layout-size runner, see $build/top_layout.out"; failed=1; }
for unit in $(ls dv/unit) regs_layout; do
  [ -f "$build/results/unit_$unit.status" ] || echo fail >"$build/results/unit_$unit.status"
done
for status in "$build"/results/*.status; do
  name=$(basename "$status" .status)
  dat=$build/${name/#top_/tb_top_}.dat
  if [ "$(cat "$status")" != pass ] && ! grep -q "^$name " dv/known_failures.txt 2>/dev/null; then
    echo "FAIL $name (log: $build/results/$name.out)"
    failed=1
  elif [[ $name == top_layout_* || $name == unit_regs_layout ]]; then
    continue
  elif [ ! -s "$dat" ]; then
    echo "FAIL $name: no coverage data in $dat"
    failed=1
  else
    dats+=("$dat")
  fi
done
[ ${#dats[@]} -gt 0 ] || { echo "FAIL no coverage data"; exit 1; }

# Merge, annotate the misses, then the figure per file and in all
verilator_coverage --write "$build/merged.dat" "${dats[@]}" || { echo "FAIL merge"; exit 1; }
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" \
  >"$build/annotate.log" 2>&1 || { echo "FAIL annotate, see $build/annotate.log"; exit 1; }
python3 - "$build/merged.dat" "$exclusions" "$build/uncovered.txt" dv/checkers/*.sv <<'EOF'
import re
import sys
from collections import defaultdict

merged, exclusion_file, uncovered_file, checkers = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
threshold = 90.0

# Source points summed over instances: (file, line, column, type, kind) -> (count, span)
points = defaultdict(lambda: [0, ""])
for text in open(merged, encoding="latin-1"):
    if not text.startswith("C '"):
        continue
    key, count = text[3:].rsplit("' ", 1)
    fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
    path = re.sub(r"^.*/(rtl|dv)/", r"\1/", fields["f"])
    point = (path, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
    points[point][0] += int(count)
    points[point][1] = fields.get("S", fields["l"])

# Exclusions: <file> <kind> <source line> <reason>, tab-separated. The source line is the line's
# text without indentation and must occur exactly once in the file, so an exclusion follows its
# line when the code above it moves, and is reported when the line changes or goes. The kind
# function takes every point of the function that the line opens.
excluded = {}
problems = []
sources = {}
for number, text in enumerate(open(exclusion_file), 1):
    text = text.rstrip("\n")
    if not text.strip() or text.startswith("#"):
        continue
    parts = text.split("\t")
    if len(parts) != 4 or not all(part.strip() for part in parts):
        problems.append(f"{exclusion_file}:{number}: needs <file> <kind> <source line> <reason>")
        continue
    path, kind, source, reason = parts
    if path not in sources:
        try:
            sources[path] = [line.strip() for line in open(path)]
        except OSError:
            problems.append(f"{exclusion_file}:{number}: no file {path}")
            continue
    lines = [index + 1 for index, line in enumerate(sources[path]) if line == source.strip()]
    if len(lines) != 1:
        problems.append(f"{exclusion_file}:{number}: source line found {len(lines)} times")
        continue
    last = lines[0]
    if kind == "function":
        # every point of a constant function, from its header to its endfunction
        while last < len(sources[path]) and not sources[path][last - 1].startswith("endfunction"):
            last += 1
    matched = [p for p in points if p[0] == path and lines[0] <= p[1] <= last
               and (kind == "function" or p[4] == kind) and p[3] in ("line", "branch")]
    if not matched:
        problems.append(f"{exclusion_file}:{number}: matches no point")
    for point in matched:
        excluded[point] = reason

# Figure per RTL file
table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
missed = []
for point, (count, span) in sorted(points.items()):
    path, line, column, kind, label = point
    if kind not in ("line", "branch") or not re.fullmatch(r"rtl/[^/]+\.sv", path):
        continue
    if point in excluded:
        continue
    table[path][kind][1] += 1
    if count:
        table[path][kind][0] += 1
    else:
        missed.append(f"{path}:{line} {kind} {label} (lines {span})")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


total = {"line": [0, 0], "branch": [0, 0]}
print(f"{'file':36} {'lines':>15} {'branches':>15}")
for path in sorted(table):
    row = table[path]
    for kind in total:
        total[kind][0] += row[kind][0]
        total[kind][1] += row[kind][1]
    print(f"{path:36} " + " ".join(
        f"{row[k][0]:5}/{row[k][1]:<5} {percent(*row[k]):5.1f}%" for k in ("line", "branch")))
print(f"{'all':36} " + " ".join(
    f"{total[k][0]:5}/{total[k][1]:<5} {percent(*total[k]):5.1f}%" for k in ("line", "branch")))
print(f"{len(excluded)} points excluded by {exclusion_file}")
with open(uncovered_file, "w") as out:
    out.write("\n".join(missed) + "\n")
print(f"{len(missed)} points never hit, listed in {uncovered_file}")

# Test plan cover points: every plan_ label in the checkers must be in the data and hit
expected = set()
for path in checkers:
    expected.update(re.findall(r"^\s*(plan_\w+)\s*:", open(path).read(), re.M))
hits = defaultdict(int)
for point, (count, _) in points.items():
    if point[3] == "user" and point[4].startswith("plan_"):
        hits[point[4]] += count
for label in sorted(expected | set(hits)):
    state = "hit" if hits.get(label, 0) else "MISSED"
    print(f"cover {label:44} {hits.get(label, 0):10} {state}")
    if not hits.get(label, 0):
        problems.append(f"cover point {label} never hit")

for kind in total:
    if total[kind][1] == 0:
        problems.append(f"no {kind} points")
    elif percent(*total[kind]) < threshold:
        problems.append(f"{kind} coverage {percent(*total[kind]):.1f}% is below {threshold:.0f}%")
for problem in problems:
    print(f"FAIL {problem}")
sys.exit(1 if problems else 0)
EOF
report=$?
echo "PHASE coverage $((SECONDS - start)) s"
[ "$report" -eq 0 ] && [ "$failed" -eq 0 ]
