#!/usr/bin/env bash
# Gate-level test of the whole block at the layout size in Verilator
# usage: syn/gate_top.sh <build dir> [netlist|gates|build|run]
# With no step it makes the netlist when it is missing or older than its sources, builds the
# simulation and runs the test. ARL_GATE_NETLIST simulates another netlist instead (for a copy
# with a planted fault, with a build dir of its own), ARL_GATE_RTL=1 runs the same test on the RTL at the layout size with the
# macro models, SEED sets the seed (1) and ARL_GATE_TIMEOUT the run's limit in seconds (7200).
# ARL_GATE_REUSE names an earlier build dir: a module whose netlist text is the same as there
# takes that build's gate model instead of a new Yosys run, and a unit whose gate models are all
# the same takes that build's library.
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: $0 <build dir> [netlist|gates|build|run]" >&2
  exit 1
fi
mkdir -p "$1"
work=$(realpath "$1")
step=${2:-all}
root=$(realpath "$(dirname "$0")/..")
seed=${SEED:-1}
limit=${ARL_GATE_TIMEOUT:-7200}
cd "$root"

# Netlist
# The whole block goes through syn/synth_top.sh at the layout size, module by module, and its
# linked netlist is reused while no source of the synthesis has changed.
synth="$work/synth"
netlist=${ARL_GATE_NETLIST:-$synth/arl_top.v}
sources_hash() {
  cat rtl/*.sv rtl/arl_top.f syn/config.mk syn/synth_top.sh syn/unique_modules.py | sha256sum |
    cut -d' ' -f1
}
make_netlist() {
  local hash
  hash=$(sources_hash)
  if [ -f "$synth/arl_top.v" ] && [ "$(cat "$synth/sources.sha256" 2>/dev/null)" = "$hash" ]; then
    echo "netlist $synth/arl_top.v is up to date"
    return
  fi
  rm -f "$synth/sources.sha256"
  ARL_SYNTH_LAYOUT_SIZE=1 ARL_SYNTH_NETLIST_ONLY=1 ARL_SYNTH_JOBS=${ARL_SYNTH_JOBS:-3} \
    syn/synth_top.sh "$synth"
  echo "$hash" >"$synth/sources.sha256"
}

# Gate models
# Verilator does not take the netlist as it is. On its 1.2 M cell instances it passed 7 GB within a
# minute, and with the platform's Verilog cell models (UDP flops with timing checks) it wrote about
# 2 KB of C++ per cell of the register block. So every module of the netlist goes through Yosys on its own, with the
# cells read from the platform's Liberty files (typical corner, RVT) and flattened into it, and
# is written back as gates. Its instances of other netlist modules and of the macros stay as they
# are. The macros are the project's own models.
liberty_commands() {
  local group lib
  for group in AO INVBUF OA SEQ SIMPLE; do
    for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib*; do
      [ -f "$lib" ] || { echo "missing Liberty file for the $group cells" >&2; exit 1; }
      printf 'read_liberty -ignore_miss_func %s; ' "$lib"
    done
  done
}
gate_module() {
  local module=$1
  if [ -n "$reuse_gates" ] && cmp -s "$split/$module.v" "$reuse_gates/split/$module.v" &&
    [ -f "$reuse_gates/modules/$module.v" ]; then
    cp "$reuse_gates/modules/$module.v" "$gates/$module.v"
    echo "reused from $reuse_gates" >"$gates/$module.log"
    return 0
  fi
  yosys -q -p "${liberty}read_verilog $split/$module.v; hierarchy -top $module; flatten; \
    opt_clean -purge; write_verilog -noattr $gates/$module.v" >"$gates/$module.log" 2>&1 ||
    { echo "$module FAILED, see $gates/$module.log"; return 1; }
}
export -f gate_module
gate_models() {
  local hash
  split="$work/gates/split"
  gates="$work/gates/modules"
  hash=$(sha256sum <"$netlist" | cut -d' ' -f1)
  if [ -f "$work/gates/arl_top_gates.v" ] &&
    [ "$(cat "$work/gates/netlist.sha256" 2>/dev/null)" = "$hash" ]; then
    echo "gate models of $netlist are up to date"
    return
  fi
  rm -rf "$work/gates"
  mkdir -p "$split" "$gates"
  liberty=$(liberty_commands)
  reuse_gates=""
  if [ -n "${ARL_GATE_REUSE:-}" ]; then
    reuse_gates=$(realpath "$ARL_GATE_REUSE")/gates
    [ "$reuse_gates" != "$work/gates" ] ||
      { echo "ARL_GATE_REUSE must name another build dir" >&2; exit 1; }
  fi
  export split gates liberty reuse_gates
  awk -v folder="$split" '
    /^module / { name = $2; sub(/\(.*/, "", name); file = (folder "/" name ".v"); print name >(folder "/order.txt") }
    file != "" { print >file }
    /^endmodule/ { close(file); file = "" }' "$netlist"
  [ -s "$split/order.txt" ] || { echo "no module in $netlist" >&2; exit 1; }
  xargs -P "${ARL_SYNTH_JOBS:-3}" -I{} bash -c 'gate_module {}' <"$split/order.txt" ||
    { echo "gate models not written" >&2; exit 1; }
  while read -r module; do cat "$gates/$module.v"; done <"$split/order.txt" >"$work/gates/arl_top_gates.v"
  echo "$hash" >"$work/gates/netlist.sha256"
  echo "gate models: $(wc -l <"$split/order.txt") modules in $work/gates/arl_top_gates.v," \
    "$(grep -l "^reused" "$gates"/*.log | wc -l) of them reused"
}

# Simulation build
# The testbench's package is built at the layout size too, because its reference model and block
# ledger read the table depths. The testbench's tasks are not inlined, as in dv/tb/run_top.sh, and
# run only from initial blocks, so IMPURE is waived. Verilator joins its C++ files into one unit
# for each build job unless told otherwise, and on the gates each unit grows with the design
# (690 MB of cc1plus for one of the two units of 112,000 cells), so the files are compiled one by
# one instead.
sim_flags=(--assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
  --timescale 1ps/1ps --output-groups 0)

# Units of the gate models
# Verilated in one piece, the gate models went past 12 GB, and Verilator's --hierarchical mode
# reads every module in its first process too (past 7.3 GB). So each unit below arl_top is verilated
# into a library of its own from its own modules, two units at a time, and the top is built
# against the libraries' wrappers.
gate_units=(arl_cmd_proc 'arl_fixed_level_*' arl_key_front_end arl_nh_resolver arl_regs
  arl_result_fifo arl_scrubber arl_spare_alloc 'arl_spare_level_*' arl_spare_mem
  arl_update_walker arl_vrf_stats)
# A unit whose gate models are all the same as in the ARL_GATE_REUSE build takes its library.
unit_unchanged() {
  local unit=$1 file compared=0
  [ -n "$reuse_work" ] && [ -f "$reuse_work/sim/units/$unit/lib$unit.a" ] || return 1
  while read -r file; do
    cmp -s "$file" "$modules/$(basename "$file")" || return 1
    compared=$((compared + 1))
  done < <(sed -n "s|^S .* \"\($reuse_work/gates/modules/[^\"]*\)\"\$|\1|p" \
    "$reuse_work/sim/units/$unit/V${unit}__verFiles.dat")
  [ "$compared" -gt 0 ]
}
build_unit() {
  local unit=$1
  local folder="$obj/units/$unit"
  if unit_unchanged "$unit"; then
    cp -a "$reuse_work/sim/units/$unit" "$folder"
    echo "unit $unit reused from $reuse_work"
    return 0
  fi
  mkdir -p "$folder"
  # shellcheck disable=SC2086
  verilator --cc --build $unit_flags -j 1 \
    -MAKEFLAGS "OBJCACHE=$objcache OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    --lib-create "$unit" --prefix "V$unit" --top-module "$unit" "$modules/$unit.v" \
    -y "$modules" +libext+.v "$root/dv/unit/sram_sp_macro/arl_asap7_macro_models.sv" \
    -Mdir "$folder" >"$folder/build.log" 2>&1 ||
    { echo "unit $unit FAILED, see $folder/build.log"; return 1; }
  echo "unit $unit: $(sed -n 's/^- Verilator: Walltime //p' "$folder/build.log")"
}
export -f unit_unchanged build_unit
build_units() {
  local pattern file
  modules="$work/gates/modules"
  unit_flags="${sim_flags[*]}"
  reuse_work=""
  [ -z "${ARL_GATE_REUSE:-}" ] || reuse_work=$(realpath "$ARL_GATE_REUSE")
  export obj modules unit_flags objcache root reuse_work
  mkdir -p "$obj/units"
  for pattern in "${gate_units[@]}"; do
    for file in "$modules"/$pattern.v; do
      [ -f "$file" ] || { echo "no gate model for the unit $pattern" >&2; exit 1; }
      basename "$file" .v
    done
  done >"$obj/units.txt"
  /usr/bin/time -v -o "$obj/units_resources.txt" \
    xargs -P 2 -I{} bash -c 'build_unit {}' <"$obj/units.txt" >"$obj/units.log" 2>&1 ||
    { grep FAILED "$obj/units.log" >&2; echo "gate-level units did not build" >&2; exit 1; }
  report_resources "units ($(wc -l <"$obj/units.txt"))" "$obj/units_resources.txt"
  design=(rtl/arl_pkg.sv -y "$modules" +libext+.v)
  while read -r unit; do
    design+=("$obj/units/$unit/$unit.sv" "$obj/units/$unit/lib$unit.a")
  done <"$obj/units.txt"
}

build_sim() {
  local design objcache
  # Compiler cache, set as in the Makefile, so that a netlist copy with one module changed
  # compiles only the C++ files that changed
  objcache=$(command -v ccache || true)
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache} CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  if [ "${ARL_GATE_RTL:-0}" = 1 ]; then
    obj="$work/sim_rtl"
    rm -rf "$obj"
    mkdir -p "$obj"
    design=(+define+ARL_ASAP7_MACROS -f rtl/arl_top.f)
  else
    [ -f "$netlist" ] || { echo "missing netlist $netlist" >&2; exit 1; }
    gate_models
    obj="$work/sim"
    rm -rf "$obj"
    mkdir -p "$obj"
    build_units
  fi
  /usr/bin/time -v -o "$obj/build_resources.txt" \
    verilator --binary --timing "${sim_flags[@]}" -Wno-IMPURE -j "${ARL_GATE_JOBS:-2}" \
    -MAKEFLAGS "OBJCACHE=$objcache OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    +define+ARL_LAYOUT_SIZE \
    "${design[@]}" dv/unit/sram_sp_macro/arl_asap7_macro_models.sv \
    +incdir+dv/tb +incdir+dv/gate dv/tb/arl_tb_pkg.sv dv/tb/arl_tb_axi_mem.sv \
    dv/tb/arl_tb_cpu.sv dv/tb/arl_tb_traffic.sv dv/tb/arl_tb_consumer.sv \
    dv/tb/arl_tb_scoreboard.sv dv/tb/arl_tb_port_checker.sv dv/gate/arl_gate_tb_top.sv \
    --top-module arl_gate_tb_top -Mdir "$obj" -o sim >"$obj/build.log" 2>&1 ||
    { tail -30 "$obj/build.log" >&2; echo "gate-level simulation did not build" >&2; exit 1; }
  report_resources "build" "$obj/build_resources.txt"
  sed -n 's/^- Verilator: //p' "$obj/build.log"
}

report_resources() {
  local wall memory
  wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$2")
  memory=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$2")
  echo "$1: wall time $wall, largest process $((memory / 1024)) MB"
}

# Test run
# A pass needs the verdict line and a zero exit status.
run_sim() {
  local log status
  if [ "${ARL_GATE_RTL:-0}" = 1 ]; then obj="$work/sim_rtl"; else obj="$work/sim"; fi
  log="$obj/gate_top.log"
  [ -x "$obj/sim" ] || { echo "no simulation binary in $obj" >&2; exit 1; }
  status=0
  timeout --kill-after=30 "$limit" /usr/bin/time -v -o "$obj/run_resources.txt" \
    "$obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1 || status=$?
  grep -E "^\[[0-9]+\] (init|resolver|case|add|delete|before|after)|ERROR|^TEST" "$log" || true
  report_resources "run" "$obj/run_resources.txt"
  if [ "$status" -eq 0 ] && grep -q "^TEST PASSED gate_top$" "$log"; then
    echo "GATE TOP PASSED, log in $log"
  else
    echo "GATE TOP FAILED (exit status $status), log in $log"
    exit 1
  fi
}

case $step in
  netlist) make_netlist ;;
  gates) gate_models ;;
  build) build_sim ;;
  run) run_sim ;;
  all)
    [ "${ARL_GATE_RTL:-0}" = 1 ] || [ -n "${ARL_GATE_NETLIST:-}" ] || make_netlist
    build_sim
    run_sim
    ;;
  *)
    echo "unknown step $step" >&2
    exit 1
    ;;
esac
