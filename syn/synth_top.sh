#!/usr/bin/env bash
# Synthesize arl_top with the ASAP7 macros and time every unit instance at the slow corner
# usage: syn/synth_top.sh <build dir>
# ARL_SYNTH_SKIP=1 reuses the netlist already in the build directory and only times it.
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 <build dir>" >&2
  exit 1
fi

mkdir -p "$1"
work=$(realpath "$1")
root=$(realpath "$(dirname "$0")/..")
timeout_minutes=${ARL_SYNTH_TIMEOUT:-90}

# ABC runs for hours on the flattened block, so we keep the hierarchy of every module above the
# platform's minimum size and ABC maps each of them on its own, with the area script. Its paths
# come out slower than those of make synth-unit.
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT=arl_top
  WORK_HOME="$work" NUM_CORES=2 SYNTH_HIERARCHICAL=1 ABC_AREA=1)

cd "$root"
results=$("${flow[@]}" -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
reports=$("${flow[@]}" -s print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p')
libs=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
lefs=$("${flow[@]}" -s print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS |
  sed -n 's/^[A-Z_]*LEFS\?: //p' | tr '\n' ' ')

# Synthesis, stopped after the time limit so that a run too big for the machine says so
if [ "${ARL_SYNTH_SKIP:-0}" != 1 ]; then
  "${flow[@]}" clean_synth
  start=$(date +%s)
  /usr/bin/time -v -o "$work/synth_resources.txt" \
    timeout "${timeout_minutes}m" "${flow[@]}" synth ||
    { echo "synthesis failed or ran past ${timeout_minutes} minutes" >&2; exit 1; }
  echo "synthesis wall time: $(($(date +%s) - start)) s" >>"$work/synth_resources.txt"
fi

# Timing as synthesized and, side by side, with the macro nets buffered by gain
export ARL_LIBS=$libs ARL_NETLIST="$results/1_2_yosys.v" ARL_SDC="$root/syn/constraint.sdc" \
  ARL_TOP=arl_top
ARL_DETAIL="$work/top_paths.rpt" \
  sta -no_init -no_splash -exit "$root/syn/top_timing.tcl" >"$work/top_timing.txt" 2>&1 &
ARL_DETAIL="$work/top_paths_buffered.rpt" ARL_LEFS=$lefs ARL_BUFFER_GAIN=4 \
  openroad -no_init -no_splash -exit "$root/syn/top_timing.tcl" \
  >"$work/top_timing_buffered.txt" 2>&1 &
wait

# Summary: cells, macros, SRAM bits and area from the synthesis statistics, then the timing
python3 "$root/syn/synth_report.py" "$reports/synth_stat.txt" "$work/synth_resources.txt" \
  "$work/top_timing.txt" "$work/top_timing_buffered.txt" | tee "$work/report.txt"
