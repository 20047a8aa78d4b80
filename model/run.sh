#!/bin/sh
# Build and check the Murphi models, and clear each checked rule once to show that its check can fail.
set -u

out=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
status=0

# check NAME MODEL EXPECT [SED...]: EXPECT is "pass" or the text of the error the run must report
check() {
  name=$1
  model=$2
  expect=$3
  shift 3
  cp "$here/$model" "$out/$name.m"
  for edit in "$@"; do
    sed -i "$edit" "$out/$name.m"
  done
  if ! rumur --quiet --threads 2 --deadlock-detection stuck --counterexample-trace full \
    --output "$out/$name.c" "$out/$name.m" ||
    ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "FAIL $name: does not build"
    status=1
    return
  fi
  timeout 300 "$out/$name" >"$out/$name.log" 2>&1
  code=$?
  if [ $code -eq 124 ]; then
    echo "FAIL $name: no result within five minutes"
    status=1
  elif [ "$expect" = pass ]; then
    if [ $code -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
      echo "PASS $name: $(grep -o '[0-9]* states' "$out/$name.log" | tail -1)"
    else
      echo "FAIL $name: $(grep -m1 -E 'failed|deadlock|not hit|error' "$out/$name.log")"
      status=1
    fi
  elif grep -q -- "$expect" "$out/$name.log"; then
    echo "PASS $name: fails as expected ($expect)"
  else
    echo "FAIL $name: expected \"$expect\", got: $(grep -m1 -E 'failed|deadlock|not hit|No error' "$out/$name.log")"
    status=1
  fi
}

# Nominal runs
check messages_ring messages.m pass
check messages_page messages.m pass 's/PAGE_RUN: false;/PAGE_RUN: true;/'
check pipeline pipeline.m pass

# Each rule cleared
check messages_no_skip messages.m "bound counters match the installed routes" \
  's/RULE_SKIP: true;/RULE_SKIP: false;/'
check messages_early_resume messages.m "bound counters match\|a pointer names an owned block" \
  's/RULE_RESUME_WHEN_IDLE: true;/RULE_RESUME_WHEN_IDLE: false;/'
check messages_no_owner_seq messages.m "a pointer names an owned block of its own position" \
  's/RULE_OWNER_SEQ: true;/RULE_OWNER_SEQ: false;/'
check messages_no_stale_retry messages.m "rebuild needed while" \
  's/PAGE_RUN: false;/PAGE_RUN: true;/' 's/RULE_STALE_RETRY: true;/RULE_STALE_RETRY: false;/'
check messages_no_page_gen messages.m "grant of a block that is not free" \
  's/PAGE_RUN: false;/PAGE_RUN: true;/' 's/RULE_PAGE_GEN: true;/RULE_PAGE_GEN: false;/'
check pipeline_no_forward pipeline.m "an owned block is reachable" \
  's/RULE_FORWARD: true;/RULE_FORWARD: false;/'
check pipeline_no_grace pipeline.m "a lookup reaches a block that its level does not own" \
  's/RULE_GRACE: true;/RULE_GRACE: false;/'
check pipeline_no_command_order pipeline.m "goes back to an older version\|the table matches" \
  's/RULE_COMMAND_ORDER: true;/RULE_COMMAND_ORDER: false;/'
check pipeline_scrub_writes_pending pipeline.m "a lookup sees one table version\|a lookup reaches a block" \
  's/RULE_SCRUB_READS_MEMORY: true;/RULE_SCRUB_READS_MEMORY: false;/'

exit $status
