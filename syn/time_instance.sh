#!/usr/bin/env bash
# Timing of one instance of arl_top from the netlists of make synth, as synthesized and buffered
# usage: syn/time_instance.sh <make synth build dir> <build dir> <instance, as arl_top.u_spare_mem.u_pages>
# The instance's ports carry the 40 % budgets of syn/constraint.sdc, as in make synth-unit.
# ARL_STUB and ARL_INPUT_DELAY, below, make the run smaller or the input budget tighter.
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

# ARL_STUB lists module=keep pairs: instances of the module whose names do not match the regular
# expression keep become empty stubs (syn/stub_instances.py), to keep a large instance's timing
# small. A figure measured so covers the kept instances only.
if [ -n "${ARL_STUB:-}" ]; then
  # shellcheck disable=SC2086
  python3 "$root/syn/stub_instances.py" "$work/netlist.v" $ARL_STUB
fi

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$module"
  WORK_HOME="$work")
export ARL_LIBS=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
export ARL_NETLIST="$work/netlist.v" ARL_SDC="$root/syn/constraint.sdc" ARL_TOP="$module"

# ARL_INPUT_DELAY sets the input delay of the instance's ports in ps, in place of 40 % of the
# period, for ports that inside arl_top are driven from a register through a few gates
if [ -n "${ARL_INPUT_DELAY:-}" ]; then
  sed "s/^set input_max .*/set input_max $ARL_INPUT_DELAY/" "$root/syn/constraint.sdc" \
    >"$work/constraint.sdc"
  grep -q "^set input_max $ARL_INPUT_DELAY\$" "$work/constraint.sdc"
  ARL_SDC="$work/constraint.sdc"
fi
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
