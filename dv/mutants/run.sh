#!/usr/bin/env bash
# Runs each mutant of mutants.tsv, or those of the named unit tests, against its unit test.
#
# Every mutant gets its own copy of rtl/ and dv/ under $BUILD/mutants/<id>/. A mutant is killed
# when its test fails, a cycle watchdog included. A build error or a wall-clock time-out is no
# kill, and so is a mutant whose unit test fails without the mutant. A survivor with a proof
# script proofs/<id>.sby is settled when the proof passes: the script is run with sby from the
# mutant's copy, where mutant.sv holds the mutated file with its module renamed <module>_mutant
# and rtl/ holds the original. A failed, undecided or broken proof fails the run. Survivors
# listed in waivers.tsv (id, reason; two at most) are reported but do not fail the run.
set -uo pipefail
cd "$(dirname "$0")/../.."

build=${BUILD:-build}
jobs=${JOBS:-4}
seed=${SEED:-1}
# A mutant that folds a condition away can shift the split of the generated files and rebuild
# many of them, so the limit stays at a cold build's length
limit=${TIMEOUT:-2400}
# An unmutated build that make test did not provide starts with a cold cache
base_limit=${BASE_TIMEOUT:-3600}
proof_limit=${PROOF_TIMEOUT:-1200}
out=$build/mutants
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
mkdir -p "$out"

# Every copy compiles through one compiler cache, the one that make test fills, so a mutant
# rebuilds only the generated files of the module it changes
export CCACHE_DIR=${CCACHE_DIR:-$PWD/$build/ccache}
export CCACHE_BASEDIR=$PWD

if [ -f "$waivers" ] && [ "$(grep -cv '^\(#\|$\)' "$waivers")" -gt 2 ]; then
  echo "more than two waivers in $waivers"
  exit 1
fi

# Rows of the selected unit tests
selected=$(awk -F'\t' -v units=" $* " \
  'NR > 1 && (units == "  " || index(units, " " $4 " ")) { print $1 "\t" $4 }' "$table")
if [ -z "$selected" ]; then
  echo "no mutants for: $*"
  exit 1
fi
rm -f "$out"/*.status "$out"/*.coverage

# One unit test in one tree, with coverage counters when the third argument is 1; prints killed,
# survived or no-kill
run_test() {
  local tree=$1 test=$2 coverage=$3 log=$4
  timeout --kill-after=30 "$limit" make -C "$tree" -s unit U="$test" BUILD=build SEED="$seed" \
    UNIT_JOBS=1 COVERAGE="${coverage#0}" >"$log" 2>&1
  local rc=$?
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    echo "no-kill (time-out)"
  elif [ ! -x "$tree/build/unit_$test/sim" ]; then
    echo "no-kill (build error)"
  elif [ "$rc" -eq 0 ] && grep -q "^TEST PASSED" "$tree/build/unit_$test.log"; then
    echo survived
  else
    echo killed
  fi
  rm -rf "$tree/build/unit_$test" "$tree/build/unit_$test.dat"
}

# A passing unmutated run reads as survived. A pass of the unit in make test, or in its coverage
# form, stands in for it when it is newer than every source the unit reads; anything else is run
# again here. The mutants of the unit then build with the flags of that run, whose objects are in
# the cache. CI runs the tests only on coverage builds, and a coverage build of a mutant that hits
# the cache is faster than a cold plain one.
run_baseline() {
  local test=$1 tree=$out/base_$1
  local coverage result
  for coverage in 0 1; do
    result=$build/results/unit_$test.status
    [ "$coverage" = 1 ] && result=$build/coverage/results/unit_$test.status
    if [ -f "$result" ] && grep -qx pass "$result" &&
      [ -z "$(find rtl dv/unit/"$test" dv/checkers dv/coverage_off.vlt Makefile -newer "$result" \
        -print -quit)" ]; then
      echo survived >"$out/base_$test.status"
      echo "$coverage" >"$out/base_$test.coverage"
      cp "${result%.status}.out" "$out/base_$test.log"
      return
    fi
  done
  rm -rf "$tree"
  mkdir -p "$tree"
  cp -r rtl dv Makefile "$tree"/
  echo 0 >"$out/base_$test.coverage"
  limit=$base_limit run_test "$tree" "$test" 0 "$out/base_$test.log" >"$out/base_$test.status"
}

# Equivalence proof of one survivor; prints proved, or why the row is not settled
run_proof() {
  local id=$1 tree=$2 log=$3
  local file module depth rc
  file=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/mutants.tsv)
  module=$(basename "$file" .sv)
  depth=$(awk '$1 == "depth" { print $2 }' "dv/mutants/proofs/$id.sby")
  sed "s/^module $module\b/module ${module}_mutant/" "$tree/$file" >"$tree/mutant.sv"
  if ! grep -q "^module ${module}_mutant\b" "$tree/mutant.sv"; then
    echo "survived, proof not run (no module $module in $file)"
    return
  fi
  cp "$file" "$tree/$file"
  mkdir -p "$tree/dv/mutants/proofs"
  cp "dv/mutants/proofs/$id.sby" "$tree/dv/mutants/proofs/"
  (cd "$tree" && timeout --kill-after=30 "$proof_limit" sby -f -d proof \
    "dv/mutants/proofs/$id.sby") >"$log" 2>&1
  rc=$?
  case $rc in
    0) echo "proved equivalent (k-induction, depth $depth)" ;;
    2) echo "survived, proof fails (counterexample in $tree/proof)" ;;
    4) echo "survived, proof undecided (induction fails at depth $depth)" ;;
    124 | 137) echo "survived, proof undecided (time-out)" ;;
    *) echo "survived, proof error (sby exit $rc)" ;;
  esac
}

run_mutant() {
  local id=$1 test=$2 tree=$out/$1
  if ! grep -qx survived "$out/base_$test.status"; then
    echo "no-kill (unit test fails without the mutant)" >"$out/$id.status"
    return
  fi
  if ! python3 dv/mutants/mutants.py apply --id "$id" --tree "$tree" >"$out/$id.apply" 2>&1; then
    echo "no-kill (line gone)" >"$out/$id.status"
    return
  fi
  run_test "$tree" "$test" "$(cat "$out/base_$test.coverage")" "$out/$id.log" >"$out/$id.status"
  if grep -qx survived "$out/$id.status" && [ -f "dv/mutants/proofs/$id.sby" ]; then
    run_proof "$id" "$tree" "$out/$id.proof.log" >"$out/$id.status"
  fi
}

export -f run_test run_baseline run_proof run_mutant
export out limit base_limit proof_limit seed build

# Unmutated runs first: each unit test must pass before its mutants mean anything. Rows of the
# units with the largest builds start first.
order="spare_level fixed_level cmd_proc spare_alloc"
rows=$(awk -F'\t' -v order=" $order " \
  '{ rank = index(order, " " $2 " "); print (rank ? rank : 999) "\t" NR "\t" $0 }' <<<"$selected" |
  sort -n -k1,1 -k2,2 | cut -f3-)
cut -f2 <<<"$rows" | awk '!seen[$0]++' | xargs -P "$jobs" -I{} bash -c 'run_baseline {}'
xargs -P "$jobs" -L1 bash -c 'run_mutant "$0" "$1"' <<<"$rows"

killed=0
proved=0
waived=0
failed=0
while IFS=$'\t' read -r id test; do
  status=$(cat "$out/$id.status")
  where=$(awk -F'\t' -v id="$id" '$1 == id { print $2 ":" $3 " " $6 }' "$table")
  reason=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers" 2>/dev/null)
  if [ "$status" = killed ]; then
    killed=$((killed + 1))
  elif [[ $status == "proved equivalent"* ]]; then
    proved=$((proved + 1))
  elif [ "$status" = survived ] && [ -n "$reason" ]; then
    waived=$((waived + 1))
    status="waived ($reason)"
  else
    failed=$((failed + 1))
  fi
  echo "$id $test $where: $status"
done <<<"$selected"
echo "$killed killed, $proved proved equivalent, $waived waived, $failed failed"
[ "$failed" -eq 0 ]
