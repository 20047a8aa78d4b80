#!/usr/bin/env bash
# Timing of one instance of arl_top from the netlists of make synth, as synthesized and buffered
# usage: syn/time_instance.sh <make synth build dir> <build dir> <instance, as arl_top.u_spare_mem.u_pages>
# The instance's ports carry the 40 % budgets of syn/constraint.sdc, as in make synth-unit.
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 <make synth build dir> <build dir> <instance>" >&2
  exit 1
fi

synth=$(realpath "$1")
mkdir -p "$2"
work=$(realpath "$2")
root=$(realpath "$(dirname "$0")/..")
export TMPDIR=/tmp

modules=$(python3 "$root/syn/subtree.py" "$synth/split/manifest.json" "$3")
module=${modules%% *}
: >"$work/netlist.v"
for name in $modules; do
  cat "$synth/modules/$name"/results/*/*/*/1_2_yosys.v >>"$work/netlist.v"
done
echo "$3: $module, $(wc -w <<<"$modules") modules"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$module"
  WORK_HOME="$work")
export ARL_LIBS=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
export ARL_NETLIST="$work/netlist.v" ARL_SDC="$root/syn/constraint.sdc" ARL_TOP="$module"
lefs=$("${flow[@]}" -s print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS |
  sed -n 's/^[A-Z_]*LEFS\?: //p' | tr '\n' ' ')

cd "$root"
ARL_DETAIL="$work/paths.rpt" \
  sta -no_init -no_splash -exit "$root/syn/top_timing.tcl" >"$work/timing.log" 2>&1
sed -n '/^Endpoint group/,$p' "$work/timing.log" | tee "$work/timing.txt"
grep -q "^Timing complete" "$work/timing.txt"

ARL_DETAIL="$work/paths_buffered.rpt" ARL_LEFS=$lefs ARL_BUFFER_GAIN=4 \
  openroad -no_init -no_splash -exit "$root/syn/top_timing.tcl" >"$work/timing_buffered.log" 2>&1
sed -n '/^Endpoint group/,$p' "$work/timing_buffered.log" | tee "$work/timing_buffered.txt"
grep -q "^Timing complete" "$work/timing_buffered.txt"
