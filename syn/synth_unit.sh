#!/usr/bin/env bash
# Synthesize one unit with the ASAP7 flow and time it per pipeline stage at the slow corner
# usage: syn/synth_unit.sh <module> <build dir> [Parameter=Value ...]
# ARL_SYNTH_HIERARCHICAL=1 keeps the hierarchy of the larger modules and ARL_ABC_AREA=1 maps with
# the area script.
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 <module> <build dir> [Parameter=Value ...]" >&2
  exit 1
fi

unit=$1
mkdir -p "$2"
work=$(realpath "$2")
shift 2
root=$(realpath "$(dirname "$0")/..")

params=()
for assignment in "$@"; do
  params+=("${assignment%%=*}" "${assignment#*=}")
done

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$unit"
  WORK_HOME="$work" NUM_CORES=2 SYNTH_HIERARCHICAL="${ARL_SYNTH_HIERARCHICAL:-0}"
  ABC_AREA="${ARL_ABC_AREA:-0}"
  VERILOG_TOP_PARAMS="${params[*]:-}")

# The flow does not track parameters, so every run synthesizes afresh
cd "$root"
"${flow[@]}" clean_synth
"${flow[@]}" synth

results=$("${flow[@]}" -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
reports=$("${flow[@]}" -s print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p')

ARL_LIBS=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p') \
  ARL_NETLIST="$results/1_2_yosys.v" \
  ARL_SDC="$root/syn/constraint.sdc" \
  ARL_TOP="$unit" \
  ARL_DETAIL="$work/stage_paths.rpt" \
  sta -no_init -no_splash -exit "$root/syn/stage_timing.tcl" | tee "$work/stage_timing.txt"

# The same netlist with the macro nets buffered by gain, grouped by sub-instance and then by stage
ARL_LIBS=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p') \
  ARL_LEFS=$("${flow[@]}" -s print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS | sed -n 's/^[A-Z_]*LEFS\?: //p' | tr '\n' ' ') \
  ARL_BUFFER_GAIN=4 \
  ARL_NETLIST="$results/1_2_yosys.v" \
  ARL_SDC="$root/syn/constraint.sdc" \
  ARL_TOP="$unit" \
  ARL_DETAIL="$work/buffered_paths.rpt" \
  openroad -no_init -no_splash -exit "$root/syn/top_timing.tcl" >"$work/buffered_timing.log" 2>&1
sed -n '/^Endpoint group/,$p' "$work/buffered_timing.log" | tee "$work/buffered_timing.txt"
grep -q "^Timing complete" "$work/buffered_timing.txt"

ARL_LIBS=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p') \
  ARL_LEFS=$("${flow[@]}" -s print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS | sed -n 's/^[A-Z_]*LEFS\?: //p' | tr '\n' ' ') \
  ARL_BUFFER_GAIN=4 \
  ARL_NETLIST="$results/1_2_yosys.v" \
  ARL_SDC="$root/syn/constraint.sdc" \
  ARL_TOP="$unit" \
  ARL_DETAIL="$work/buffered_stage_paths.rpt" \
  openroad -no_init -no_splash -exit "$root/syn/stage_timing.tcl" >"$work/buffered_stage_timing.log" 2>&1
sed -n '/^Endpoint group/,$p' "$work/buffered_stage_timing.log" | tee "$work/buffered_stage_timing.txt"
grep -q "^input to output" "$work/buffered_stage_timing.txt"

grep -m1 -E "^ +[0-9]+ .* cells$" "$reports/synth_stat.txt" | tee -a "$work/stage_timing.txt"
grep -m1 -i "chip area" "$reports/synth_stat.txt" | tee -a "$work/stage_timing.txt"
