#!/usr/bin/env bash
# Builds the top-level testbench once and runs every top-level test with a fixed seed
set -u
cd "$(dirname "$0")/../.."
build=${BUILD:-build}
seed=${SEED:-1}
limit=${TIMEOUT:-1800}
results=${1:-}
tests=${TESTS:-"lookup_skewed lookup_uniform corner_routes commit_root commit_subtree backpressure
  reset_mid_traffic axi_error bad_command add_delete_skip measure
  update_random_skewed update_random_uniform update_host_default update_equal_bound
  update_counter_zero update_pair_forward update_slot_nesting update_commit_order
  update_pool_empty update_stale_release update_release_regrant update_skipped_commit
  update_block_reuse update_free_grace update_failed_skip update_churn update_ecc_abort
  update_scrub_pending update_measure update_directed_image vrf_stats
  ecc_correctable ecc_uncorrectable scrub_correct scrub_updates stats_one_vrf stats_random_vrfs
  ecmp_replace axi_error_commit_list add_fail_fetch_error reset_mid_bulk_load reset_first_cycle
  scrub_alloc_stats"}
obj=$build/tb_top/obj
mkdir -p "$obj"
[ -n "$results" ] && mkdir -p "$results"

# The C++ is compiled at -O0: an optimized build of the whole block takes tens of
# minutes, while the unoptimized one builds in about two and still runs each test in minutes
built=1
if ! verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
  -O1 -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -f dv/tb/files.f --top-module arl_tb_top -Mdir "$obj" -o sim \
  >"$build/tb_top.build.log" 2>&1; then
  built=0
  tail -20 "$build/tb_top.build.log"
fi

# Tests run side by side from the one binary
run_one() {
  local test=$1 build=$2 obj=$3 seed=$4 built=$5 limit=$6
  local log=$build/tb_top_$test.log
  local start=$SECONDS
  if [ "$built" = 1 ]; then
    timeout "$limit" "$obj/sim" +TEST="$test" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      >"$log" 2>&1
    [ $? -eq 124 ] && echo "TEST FAILED $test: timed out after $limit s" >>"$log"
    echo "TIME $test $((SECONDS - start)) s" >>"$log"
  else
    echo "TEST FAILED $test: testbench did not build" >"$log"
  fi
}
export -f run_one
printf '%s\n' $tests | xargs -P "${JOBS:-$(nproc)}" -I{} bash -c "run_one {} $build $obj $seed $built $limit"

passed=0
failed=0
for test in $tests; do
  log=$build/tb_top_$test.log
  grep -h "^MEASURE\|^TIME" "$log"
  if grep -q "^TEST PASSED $test\$" "$log"; then
    passed=$((passed + 1))
    status=pass
    echo "PASS $test"
  else
    failed=$((failed + 1))
    status=fail
    line=$(grep -m1 "^TEST FAILED" "$log" || grep -m1 "%Error\|Assertion failed" "$log")
    echo "FAIL $test ${line:-no verdict, see $log}"
  fi
  if [ -n "$results" ]; then
    cp "$log" "$results/top_$test.out"
    echo "$status" >"$results/top_$test.status"
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
