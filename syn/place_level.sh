#!/usr/bin/env bash
# Floorplan and global placement of one fixed level's memory from the netlists of make synth,
# then its timing with wire loads from the placement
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
modules=$(python3 - "$synth/split/manifest.json" "arl_top.g_fixed[$level].u_fixed_level.u_mem" <<'EOF'
import json, sys
manifest = {entry["module"]: entry for entry in json.load(open(sys.argv[1]))}
top = [name for name, entry in manifest.items() if entry["example"] == sys.argv[2]]
if len(top) != 1:
    sys.exit(f"no single module for {sys.argv[2]}")
found = []
def visit(name):
    if name not in found:
        found.append(name)
        for child in manifest[name]["children"]:
            visit(child)
visit(top[0])
print(" ".join(found))
EOF
)
module=${modules%% *}
: >"$work/netlist.v"
for name in $modules; do
  cat "$synth/modules/$name"/results/*/*/*/1_2_yosys.v >>"$work/netlist.v"
done
echo "level $level memory: $module, $(wc -w <<<"$modules") modules"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" UNIT="$module"
  WORK_HOME="$work" NUM_CORES=2 SYNTH_NETLIST_FILES="$work/netlist.v")
results=$("${flow[@]}" -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')

# The flow takes the netlist as its synthesis result, places the macros and then the cells
cd "$root"
"${flow[@]}" "$results/3_3_place_gp.odb" >"$work/flow.log" 2>&1 ||
  { tail -30 "$work/flow.log" >&2; exit 1; }

ARL_LIBS=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p') \
  ARL_ODB="$results/3_3_place_gp.odb" \
  ARL_SDC="$root/syn/constraint.sdc" \
  ARL_RC="$("${flow[@]}" -s print-SET_RC_TCL | sed -n 's/^SET_RC_TCL: //p')" \
  ARL_TOP="$module" \
  ARL_DETAIL="$work/placed_paths.rpt" \
  openroad -no_init -no_splash -exit "$root/syn/top_timing.tcl" >"$work/placed_timing.log" 2>&1
sed -n '/^Endpoint group/,$p' "$work/placed_timing.log" | tee "$work/placed_timing.txt"
grep -q "^Timing complete" "$work/placed_timing.txt"
