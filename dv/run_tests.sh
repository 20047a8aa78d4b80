#!/usr/bin/env bash
# Runs every unit testbench and every top-level test, then prints the tally
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
seed=${SEED:-1}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/results"
rm -f "$build"/results/*

# Unit testbenches, several at once
run_unit() {
  local unit=$1 build=$2 seed=$3
  if make -s unit U="$unit" BUILD="$build" SEED="$seed" >"$build/results/unit_$unit.out" 2>&1; then
    echo pass >"$build/results/unit_$unit.status"
  else
    echo fail >"$build/results/unit_$unit.status"
  fi
}
export -f run_unit
ls dv/unit | xargs -P "$jobs" -I{} bash -c 'run_unit {} '"$build $seed"

# Top-level tests, one build
if [ -x dv/tb/run_top.sh ]; then
  BUILD=$build SEED=$seed JOBS=$jobs dv/tb/run_top.sh "$build/results"
else
  echo "missing dv/tb/run_top.sh" >"$build/results/top_runner.out"
  echo fail >"$build/results/top_runner.status"
fi

# Tally; tests listed in dv/known_failures.txt are reported but do not fail the run
passed=0
failed=0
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
