#!/usr/bin/env bash
# Runs every unit testbench and every top-level test, then prints the tally
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
unit_limit=${UNIT_TIMEOUT:-3600}
# dv/coverage.sh runs the same tests through this script with COVERAGE set, which the unit builds
# and dv/tb/run_top.sh read, and every run then writes its data file into the build folder
coverage=${COVERAGE:-}
mkdir -p "$build/results"
rm -f "$build"/results/*

# Top-level build and tests in the background, because they are the longest chain of the run.
# The layout-size build of the same testbench runs beside it at the priority of the unit builds,
# with half the compile jobs, because its few tests are short.
top_pid=
layout_pid=
if [ -x dv/tb/run_top.sh ]; then
  BUILD=$build SEED=$seed JOBS=$jobs dv/tb/run_top.sh "$build/results" >"$build/top.out" 2>&1 &
  top_pid=$!
  LAYOUT=1 TESTS= BUILD=$build SEED=$seed JOBS=$jobs BUILD_JOBS=$(((jobs + 1) / 2)) \
    nice -n 5 dv/tb/run_top.sh "$build/results" >"$build/top_layout.out" 2>&1 &
  layout_pid=$!
fi

# Unit testbenches, several at once and at a lower priority than the top-level chain. The
# largest builds start first. Each build compiles on one core, and the compiler cache keeps
# their objects for the mutant runs. A sixth argument of "layout" builds the unit at the layout
# size in a folder of its own, without coverage counters so that make coverage reads the shipped
# build's points only, and reports it as unit_<unit>_layout.
run_unit() {
  local unit=$1 build=$2 seed=$3 limit=$4 coverage=${5:-} size=${6:-}
  local name=unit_$unit unit_build=$build extra=()
  local rc
  if [ "$size" = layout ]; then
    name=unit_${unit}_layout
    unit_build=$build/layout_size
    coverage=
    extra=(UNIT_EXTRA_FLAGS=+define+ARL_LAYOUT_SIZE)
  fi
  timeout --kill-after=30 "$limit" nice -n 5 make -s unit U="$unit" BUILD="$unit_build" \
    SEED="$seed" UNIT_JOBS=1 COVERAGE="$coverage" "${extra[@]}" >"$build/results/$name.out" 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then
    echo pass >"$build/results/$name.status"
  else
    [ $rc -eq 124 ] || [ $rc -eq 137 ] &&
      echo "unit $unit: timed out after $limit s" >>"$build/results/$name.out"
    echo fail >"$build/results/$name.status"
  fi
}
export -f run_unit

# The regs unit test also runs at the layout size, where its register words have cases of their
# own
run_unit regs "$build" "$seed" "$unit_limit" "" layout &
regs_layout_pid=$!
units=$(ls dv/unit)
first="spare_level fixed_level spare_alloc cmd_proc nh_resolver vrf_stats"
{
  for unit in $first; do
    [ -d "dv/unit/$unit" ] && echo "$unit"
  done
  for unit in $units; do
    [[ " $first " == *" $unit "* ]] || echo "$unit"
  done
} | xargs -P "$jobs" -I{} bash -c 'run_unit {} '"$build $seed $unit_limit"' "'"$coverage"'"'

wait "$regs_layout_pid"
if [ -n "$top_pid" ]; then
  wait "$top_pid"
  cat "$build/top.out"
  wait "$layout_pid"
  cat "$build/top_layout.out"
fi

# Tally; tests listed in dv/known_failures.txt are reported but do not fail the run. A unit
# without a result and a top-level runner (shipped or layout size) that did not finish count as
# failures.
passed=0
failed=0
for unit in $units regs_layout; do
  [ -f "$build/results/unit_$unit.status" ] || echo fail >"$build/results/unit_$unit.status"
done
if [ ! -f "$build/results/top_runner.done" ]; then
  echo "top-level runner missing or stopped early, see $build/top.out" >"$build/results/top_runner.out"
  echo fail >"$build/results/top_runner.status"
fi
if [ ! -f "$build/results/top_layout_runner.done" ]; then
  echo "layout-size runner missing or stopped early, see $build/top_layout.out" \
    >"$build/results/top_layout_runner.out"
  echo fail >"$build/results/top_layout_runner.status"
fi
for status in "$build"/results/*.status; do
  name=$(basename "$status" .status)
  if [ "$(cat "$status")" = pass ]; then
    passed=$((passed + 1))
    echo "PASS $name"
  elif grep -q "^$name " dv/known_failures.txt 2>/dev/null; then
    echo "KNOWN $name: $(grep "^$name " dv/known_failures.txt | cut -d' ' -f2-)"
  else
    failed=$((failed + 1))
    echo "FAIL $name (log: $build/results/$name.out)"
  fi
done
echo "$passed passed, $failed failed"
[ "$passed" -gt 0 ] && [ "$failed" -eq 0 ]
