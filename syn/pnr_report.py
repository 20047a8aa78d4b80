#!/usr/bin/env python3
"""One sign-off line per layout unit from the flow's reports and final database.

usage: syn/pnr_report.py <make pnr work folder> <unit> [<unit> ...]
"""
import json
import math
import os
import re
import subprocess
import sys

PLATFORM_PATH = "asap7/arl"
CORNERS = ("WC", "BC")
STAGE_FILES = ("6_finish.rpt", "5_route_drc.rpt", "drt_antennas.log")

# The flow's reports give the worst slack over both corners only, so each corner is timed again
# here on the flow's final database and parasitics, with the clock propagated as in its last step.
TIMING_TCL = r"""
define_corners WC BC
foreach lib $::env(ARL_WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(ARL_BC_LIBS) { read_liberty -corner BC $lib }
read_db $::env(ARL_ODB)
read_sdc $::env(ARL_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(ARL_SPEF)
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "ARL $check $corner none"
    } else {
      puts "ARL $check $corner [get_property [lindex $paths 0] slack]"
    }
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "ARL signal_nets $signal_nets"
puts "ARL unrouted $unrouted"
puts "ARL done"
"""


class ReportError(Exception):
    pass


def flow_value(work, unit, name):
    command = ["make", "-s", "-f", os.path.join(os.environ["FLOW_HOME"], "Makefile"),
               "DESIGN_CONFIG=" + os.path.join(ROOT, "syn", "config.mk"),
               "WORK_HOME=" + work, "LAYOUT_UNIT=" + unit, "print-" + name]
    output = subprocess.run(command, check=True, capture_output=True, text=True).stdout
    match = re.search(r"^%s: (.*)$" % name, output, re.M)
    if not match:
        raise ReportError(f"flow variable {name} not printed")
    return match.group(1).split()


def need(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    return path


def metrics(path):
    with open(need(path)) as handle:
        return json.load(handle)


def metric(values, key, path):
    if key not in values:
        raise ReportError(f"no {key} in {path}")
    return values[key]


def drc_count(path):
    # The router writes one 'violation type' line per remaining violation
    count = 0
    with open(need(path)) as handle:
        for line in handle:
            if line.startswith("violation type:"):
                count += 1
            elif line.strip() and not line.startswith((" ", "\t")):
                raise ReportError(f"unparsed line in {path}: {line.strip()}")
    return count


def time_corners(work, unit, results):
    env = dict(os.environ)
    env.update(ARL_WC_LIBS=" ".join(flow_value(work, unit, "WC_LIB_FILES")),
               ARL_BC_LIBS=" ".join(flow_value(work, unit, "BC_LIB_FILES")),
               ARL_ODB=need(os.path.join(results, "6_final.odb")),
               ARL_SDC=need(os.path.join(results, "6_final.sdc")),
               ARL_SPEF=need(os.path.join(results, "6_final.spef")))
    # The tech and cell views come with the database, so only the liberty files are read
    script = os.path.join(results, "arl_pnr_report.tcl")
    with open(script, "w") as handle:
        handle.write(TIMING_TCL)
    run = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", script], env=env,
                         capture_output=True, text=True, timeout=1800)
    with open(os.path.join(results, "arl_pnr_report.log"), "w") as handle:
        handle.write(run.stdout + run.stderr)
    if run.returncode != 0:
        raise ReportError(f"timing run failed, see {results}/arl_pnr_report.log")
    found = {}
    for line in run.stdout.splitlines():
        if not line.startswith("ARL "):
            continue
        fields = line.split()
        if fields[1] in ("setup", "hold") and len(fields) == 4 and fields[2] in CORNERS:
            found[(fields[1], fields[2])] = math.inf if fields[3] == "none" else float(fields[3])
        elif fields[1] in ("signal_nets", "unrouted") and len(fields) == 3:
            found[fields[1]] = int(fields[2])
        elif fields[1:] == ["done"]:
            found["done"] = True
        else:
            raise ReportError(f"unparsed timing line: {line}")
    expected = [(check, corner) for check in ("setup", "hold") for corner in CORNERS]
    for key in expected + ["signal_nets", "unrouted", "done"]:
        if key not in found:
            raise ReportError(f"timing run gave no {key}")
    return found


def report_unit(work, unit):
    reports = os.path.join(work, "reports", PLATFORM_PATH, unit)
    logs = os.path.join(work, "logs", PLATFORM_PATH, unit)
    results = os.path.join(work, "results", PLATFORM_PATH, unit)
    for name in STAGE_FILES:
        need(os.path.join(reports, name))

    finish_path = os.path.join(logs, "6_report.json")
    finish = metrics(finish_path)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path)
    macros = metric(finish, "finish__design__instance__count__macros", finish_path)
    area = (metric(finish, "finish__design__instance__area__stdcell", finish_path)
            + metric(finish, "finish__design__instance__area__macros", finish_path))
    route_path = os.path.join(logs, "5_2_route.json")
    route_drc = metric(metrics(route_path), "detailedroute__route__drc_errors", route_path)
    drc = drc_count(os.path.join(reports, "5_route_drc.rpt"))
    if drc != route_drc:
        raise ReportError(f"DRC report lists {drc} violations, the router's metric {route_drc}")

    timing = time_corners(work, unit, results)

    # The corners timed here must agree with the flow's own worst slack over both
    for check in ("setup", "hold"):
        own = min(timing[(check, corner)] for corner in CORNERS)
        flow = metric(finish, f"finish__timing__{check}__ws", finish_path)
        if abs(own - flow) > 0.5:
            raise ReportError(f"{check} slack {own:.2f} differs from the flow's {flow:.2f}")

    slacks = [timing[(check, corner)] for check in ("setup", "hold") for corner in CORNERS]
    met = drc == 0 and timing["unrouted"] == 0 and min(slacks) >= 0
    line = (f"{unit:14s} {cells:8d} {macros:6d} {area:12.1f} "
            + " ".join(f"{slack:9.1f}" for slack in slacks)
            + f" {drc:5d} {timing['unrouted']:8d}  {'met' if met else 'NOT MET'}")
    return line, met


ROOT = os.path.realpath(os.path.join(os.path.dirname(__file__), ".."))


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__.strip())
    work = os.path.realpath(sys.argv[1])
    print(f"{'unit':14s} {'cells':>8s} {'macros':>6s} {'area um2':>12s} "
          f"{'setup WC':>9s} {'setup BC':>9s} {'hold WC':>9s} {'hold BC':>9s} "
          f"{'DRC':>5s} {'unrouted':>8s}  sign-off")
    failed = False
    for unit in sys.argv[2:]:
        try:
            line, met = report_unit(work, unit)
            print(line, flush=True)
            failed = failed or not met
        except (ReportError, ValueError, OSError, subprocess.SubprocessError) as error:
            print(f"{unit:14s} FAILED: {error}", flush=True)
            failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
