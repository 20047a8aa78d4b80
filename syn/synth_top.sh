#!/usr/bin/env bash
# Synthesize arl_top module by module with the ASAP7 macros and time the linked block
# usage: syn/synth_top.sh <build dir>
# ARL_SYNTH_JOBS sets the parallel module runs (4), ARL_SYNTH_TIMEOUT the minutes allowed to one
# module (90), and ARL_SYNTH_SKIP=1 reuses the module netlists already in the build directory.
# ARL_SYNTH_REUSE names an earlier build directory: a module whose elaborated RTLIL is the same,
# byte for byte, as in that build takes that build's netlist instead of a new run.
# ARL_SYNTH_LAYOUT_SIZE=1 elaborates at the layout size, and ARL_SYNTH_NETLIST_ONLY=1 stops after
# the linked netlist with its cell count, leaving out the timing.
# ARL_SYNTH_INSTANCE=arl_top.<path> synthesizes only the modules of that instance and below and
# stops there, for make time-instance on the same instance.
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 <build dir>" >&2
  exit 1
fi

mkdir -p "$1"
work=$(realpath "$1")
root=$(realpath "$(dirname "$0")/..")
jobs=${ARL_SYNTH_JOBS:-4}
timeout_minutes=${ARL_SYNTH_TIMEOUT:-90}
size_define=
[ "${ARL_SYNTH_LAYOUT_SIZE:-0}" = 1 ] && size_define="-D ARL_LAYOUT_SIZE"
export TMPDIR=/tmp

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" NUM_CORES=1 \
    ARL_SIZE_DEFINE="$size_define" "$@"
}
flow_value() {
  flow UNIT=arl_top WORK_HOME="$work/top" -s "print-$1" | sed -n "s/^$1: //p"
}

cd "$root"
top_results=$(flow_value RESULTS_DIR)
libs=$(flow_value LIB_FILES)
lefs="$(flow_value TECH_LEF) $(flow_value SC_LEF) $(flow_value ADDITIONAL_LEFS)"

# Module runs
# The front end makes a module of every instance, so the elaborated design is split into its
# distinct modules and each goes through the flow's synthesis once, with its children as black
# boxes. Only the netlists are kept, so no logic is optimized across a module boundary.
synth_module() {
  local module=$1
  local home="$work/modules/$module"
  local results
  results=$(flow UNIT="$module" WORK_HOME="$home" -s print-RESULTS_DIR |
    sed -n 's/^RESULTS_DIR: //p')
  rm -rf "$home"
  local earlier="${reuse_dir:+$reuse_dir/modules/$module}"
  if [ -n "$earlier" ] &&
    cmp -s "$work/split/$module.rtlil" "${results/#$home/$earlier}/1_1_yosys_canonicalize.rtlil" &&
    [ -f "${results/#$home/$earlier}/1_2_yosys.v" ]; then
    mkdir -p "$work/modules"
    cp -a "$earlier" "$home"
    echo "$earlier" >"$home/reused_from"
    rm "$work/split/$module.rtlil"
    echo "$module reused"
    return 0
  fi
  mkdir -p "$results"
  mv "$work/split/$module.rtlil" "$results/1_1_yosys_canonicalize.rtlil"
  if timeout "${timeout_minutes}m" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" NUM_CORES=1 \
    ARL_SIZE_DEFINE="$size_define" UNIT="$module" WORK_HOME="$home" do-yosys >"$home/synth.log" 2>&1; then
    echo "$module done"
  else
    echo "$module FAILED, see $home/synth.log"
    return 1
  fi
}
export -f synth_module flow
reuse_dir=""
if [ -n "${ARL_SYNTH_REUSE:-}" ]; then
  reuse_dir=$(realpath "$ARL_SYNTH_REUSE")
  if [ "$reuse_dir" = "$work" ]; then
    echo "ARL_SYNTH_REUSE must name another build directory" >&2
    exit 1
  fi
fi
export work root timeout_minutes reuse_dir size_define

if [ "${ARL_SYNTH_SKIP:-0}" != 1 ]; then
  rm -rf "$work/split" "$work/modules"
  start=$(date +%s)
  flow UNIT=arl_top WORK_HOME="$work/top" clean_synth
  flow UNIT=arl_top WORK_HOME="$work/top" do-yosys-canonicalize >"$work/elaborate.log" 2>&1 ||
    { tail -20 "$work/elaborate.log" >&2; exit 1; }
  python3 "$root/syn/unique_modules.py" "$top_results/1_1_yosys_canonicalize.rtlil" arl_top \
    "$work/split" | tee "$work/modules.txt"

  # Largest first, so that the longest runs start at once
  python3 -c 'import json, sys
for entry in sorted(json.load(open(sys.argv[1])), key=lambda entry: -entry["lines"]):
    print(entry["module"])' "$work/split/manifest.json" >"$work/module_order.txt"
  if [ -n "${ARL_SYNTH_INSTANCE:-}" ]; then
    instance_modules=" $(python3 "$root/syn/subtree.py" "$work/split/manifest.json" \
      "$ARL_SYNTH_INSTANCE") "
    while read -r module; do
      if [[ $instance_modules == *" $module "* ]]; then
        echo "$module"
      fi
    done <"$work/module_order.txt" >"$work/instance_order.txt"
    mv "$work/instance_order.txt" "$work/module_order.txt"
  fi
  /usr/bin/time -v -o "$work/synth_resources.txt" \
    xargs -P "$jobs" -I{} bash -c 'synth_module {}' <"$work/module_order.txt" \
    >"$work/module_runs.txt" 2>&1 ||
    { grep FAILED "$work/module_runs.txt" >&2; echo "module synthesis failed" >&2; exit 1; }
  echo "synthesis wall time: $(($(date +%s) - start)) s" >>"$work/synth_resources.txt"
fi
if [ -n "${ARL_SYNTH_INSTANCE:-}" ]; then
  echo "modules of $ARL_SYNTH_INSTANCE synthesized, see make time-instance"
  exit 0
fi

# Linked netlist of the whole block, from every distinct module's netlist. The whole-block cell
# counts come from the modules' own statistics in the report, because Yosys needs over 12 GB to
# read the linked netlist back.
netlist="$work/arl_top.v"
: >"$netlist"
while read -r module; do
  module_netlist=$(ls "$work/modules/$module"/results/*/*/*/1_2_yosys.v)
  cat "$module_netlist" >>"$netlist"
done <"$work/module_order.txt"

if [ "${ARL_SYNTH_NETLIST_ONLY:-0}" = 1 ]; then
  python3 "$root/syn/synth_report.py" --cells "$work" | tee "$work/report.txt"
  exit "${PIPESTATUS[0]}"
fi

# Timing as synthesized, then with the macro nets buffered by gain. The two runs take 13 GB or
# more each, so they run one after the other.
export ARL_LIBS=$libs ARL_NETLIST=$netlist ARL_SDC="$root/syn/constraint.sdc" ARL_TOP=arl_top
ARL_DETAIL="$work/top_paths.rpt" \
  sta -no_init -no_splash -exit "$root/syn/top_timing.tcl" >"$work/top_timing.txt" 2>&1 ||
  { echo "timing as synthesized failed" >&2; exit 1; }
# OpenROAD buffers the macro nets and writes the netlist, and a fresh OpenSTA times it, because
# buffering and timing in one OpenROAD process ran out of memory at 17.4 GB.
buffered=0
if ARL_LEFS=$lefs ARL_BUFFER_GAIN=4 ARL_BUFFERED="$work/arl_top_buffered.v" \
  openroad -no_init -no_splash -exit "$root/syn/buffer_netlist.tcl" \
  >"$work/buffer_netlist.log" 2>&1; then
  ARL_DETAIL="$work/top_paths_buffered.rpt" ARL_NETLIST="$work/arl_top_buffered.v" \
    sta -no_init -no_splash -exit "$root/syn/top_timing.tcl" \
    >"$work/top_timing_buffered.txt" 2>&1 || { echo "buffered timing failed" >&2; buffered=1; }
else
  echo "buffering failed, see $work/buffer_netlist.log" >&2
  buffered=1
fi

# The report prints whatever finished and fails on a timing run that did not
python3 "$root/syn/synth_report.py" "$work" | tee "$work/report.txt"
exit "$buffered"
