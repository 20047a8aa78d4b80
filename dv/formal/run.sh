#!/usr/bin/env bash
# Runs every SymbiYosys script under dv/formal, each task on its own, and prints one line per proof.
# FORMAL=<pattern> keeps the proofs whose name (script_task) matches the shell pattern.
set -uo pipefail
cd "$(dirname "$0")/../.."

BUILD=${BUILD:-build}
JOBS=${FORMAL_JOBS:-2}
out="$BUILD/formal"
mkdir -p "$out"

# Option of a script, task-specific line first
option() {
  local script=$1 task=$2 name=$3 value
  value=$(awk -v t="$task:" -v n="$name" '$1 == t && $2 == n { print $3; exit }' "$script")
  [ -n "$value" ] || value=$(awk -v n="$name" '$1 == n { print $2; exit }' "$script")
  echo "${value:--}"
}

runs=()
for script in dv/formal/*.sby; do
  tasks=$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "$script")
  if [ -z "$tasks" ]; then
    runs+=("$script:")
  else
    for task in $tasks; do runs+=("$script:$task"); done
  fi
done

if [ -n "${FORMAL:-}" ]; then
  kept=()
  for run in "${runs[@]}"; do
    script=${run%%:*} task=${run#*:}
    name=$(basename "$script" .sby)${task:+_$task}
    [[ $name == $FORMAL ]] && kept+=("$run")
  done
  [ ${#kept[@]} -gt 0 ] || { echo "no proof matches FORMAL=$FORMAL"; exit 1; }
  runs=("${kept[@]}")
fi

run_one() {
  local script=${1%%:*} task=${1#*:} name dir start status cpu TIMEFORMAT='%U %S'
  name=$(basename "$script" .sby)${task:+_$task}
  dir="$out/$name"
  start=$SECONDS
  # Process time of sby and everything it waited for, solvers included
  { time timeout --kill-after=30 "${FORMAL_LIMIT:-1800}" sby -f -d "$dir" "$script" $task \
    >"$out/$name.log" 2>&1; } 2>"$out/$name.time"
  cpu=$(awk 'NF == 2 { printf "%d", $1 + $2 }' "$out/$name.time")
  status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$out/$name.log" | tail -1)
  printf 'formal %-22s mode %-5s depth %-3s %-7s %4d s  cpu %4s s\n' "$name" \
    "$(option "$script" "$task" mode)" "$(option "$script" "$task" depth)" "${status:-ERROR}" \
    $((SECONDS - start)) "${cpu:--}" >"$out/$name.result"
}
export -f run_one option
export out

printf '%s\n' "${runs[@]}" | xargs -P "$JOBS" -I{} bash -c 'run_one "$1"' _ {}

failed=0
for run in "${runs[@]}"; do
  script=${run%%:*} task=${run#*:}
  name=$(basename "$script" .sby)${task:+_$task}
  cat "$out/$name.result"
  grep -q " PASS " "$out/$name.result" || failed=1
done
exit $failed
