#!/usr/bin/env bash
# Floorplan, global placement and placed buffering of one fixed level's memory from the netlists
# of make synth, then its timing with wire loads from the placement
# usage: syn/place_level.sh <make synth build dir> <build dir> [level, 5 by default]
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 <make synth build dir> <build dir> [level]" >&2
  exit 1
fi

synth=$(realpath "$1")
mkdir -p "$2"
work=$(realpath "$2")
level=${3:-5}
root=$(realpath "$(dirname "$0")/..")
export TMPDIR=/tmp

# The level's memory module and every module below it, from the synthesis manifest
modules=$(python3 "$root/syn/subtree.py" "$synth/split/manifest.json" \
  "arl_top.g_fixed[$level].u_fixed_level.u_mem")
module=${modules%% *}
: >"$work/netlist.v"
for name in $modules; do
  cat "$synth/modules/$name"/results/*/*/*/1_2_yosys.v >>"$work/netlist.v"
done
echo "level $level memory: $module, $(wc -w <<<"$modules") modules"

# The floorplan's timing repair only sizes cells, which cannot mend nets into thousands of macro
# pins before they are buffered, and at about eight passes a minute over 437,000 failing endpoints
# it would not finish. Removing the netlist's buffers instead merges nets one pin at a time and
# had not finished after 25 minutes, so the setup margin is set far below any slack, which leaves
# the repair nothing to do. Placement is not timing driven for the same reason.
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$module"
  WORK_HOME="$work" NUM_CORES=${ARL_PLACE_CORES:-2} SYNTH_NETLIST_FILES="$work/netlist.v"
  SETUP_SLACK_MARGIN=-1000000 GPL_TIMING_DRIVEN=0)
results=$("${flow[@]}" -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')

# The flow takes the netlist as its synthesis result, places the macros and then the cells, and
# buffers the placed nets (its resize step), because the nets into thousands of macro pins leave
# synthesis unbuffered
cd "$root"
export ARL_LIBS ARL_RC
ARL_LIBS=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
ARL_RC=$("${flow[@]}" -s print-SET_RC_TCL | sed -n 's/^SET_RC_TCL: //p')
if [ "${ARL_MACRO_GRID:-0}" = 1 ]; then
  # ARL_MACRO_GRID=1 puts the macros into an even grid by script (syn/place_grid.tcl) after the
  # flow's floorplan, because the flow's macro placer had not finished clustering level 5's 9,108
  # macros after an hour
  "${flow[@]}" "$results/2_1_floorplan.odb" >"$work/flow.log" 2>&1 ||
    { tail -30 "$work/flow.log" >&2; exit 1; }
  ARL_FLOORPLAN_ODB="$results/2_1_floorplan.odb" \
    ARL_SDC="$root/syn/constraint.sdc" \
    ARL_THREADS=${ARL_PLACE_CORES:-2} \
    ARL_PLACED_ODB="$results/3_4_place_resized.odb" \
    openroad -no_init -no_splash -exit "$root/syn/place_grid.tcl" >"$work/place_grid.log" 2>&1 ||
    { tail -30 "$work/place_grid.log" >&2; exit 1; }
else
  "${flow[@]}" "$results/3_4_place_resized.odb" >"$work/flow.log" 2>&1 ||
    { tail -30 "$work/flow.log" >&2; exit 1; }
fi

ARL_ODB="$results/3_4_place_resized.odb" \
  ARL_SDC="$root/syn/constraint.sdc" \
  ARL_TOP="$module" \
  ARL_DETAIL="$work/placed_paths.rpt" \
  openroad -no_init -no_splash -exit "$root/syn/top_timing.tcl" >"$work/placed_timing.log" 2>&1
sed -n '/^Endpoint group/,$p' "$work/placed_timing.log" | tee "$work/placed_timing.txt"
grep -q "^Timing complete" "$work/placed_timing.txt"
