#!/usr/bin/env python3
"""Summary of a whole-block synthesis: cells, macros, SRAM bits, area and timing per unit."""

import glob
import gzip
import json
import os
import re
import sys

MACRO = re.compile(r"^(fakeram7|fakeregfile)_(\d+)x(\d+)$")
CELL_LINE = re.compile(r"^\s+(\d+)\s+([0-9.eE+-]+)\s+(\S+)\s*$")
CHILD_LINE = re.compile(r"^\s+(\d+)\s+(-)\s+(\S+)\s*$")
ROW = re.compile(r"^(\S.*?|  \S.*?)\s+(-?\d+\.\d)\s+(\d+)\s+(-?\d+\.\d)\s+(\d+)  (\S+) -> (\S+)$")
NO_PATH = re.compile(r"^(\S.*?|  \S.*?)\s+no path$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)")


class ReportError(Exception):
    pass


def read_stat(work, manifest):
    """Leaf cells by type and area of the whole block, from each distinct module's statistics
    times the module's instance count."""
    designs = {entry["module"] for entry in manifest}
    cells = {}
    area = 0.0
    for entry in manifest:
        paths = glob.glob(os.path.join(work, "modules", entry["module"], "reports", "*", "*", "*",
                                       "synth_stat.txt"))
        if len(paths) != 1:
            raise ReportError(f"no synthesis statistics for {entry['module']}")
        module_area = None
        total = None
        own = {}
        with open(paths[0]) as stat:
            for line in stat:
                match = CELL_LINE.match(line) or CHILD_LINE.match(line)
                if match:
                    count, name = int(match[1]), match[3]
                    if name == "cells":
                        total = count
                    elif total is not None and name not in designs:
                        own[name] = own.get(name, 0) + count
                elif line.strip().startswith("Chip area for module"):
                    module_area = float(line.split()[-1])
        if total is None or module_area is None:
            raise ReportError(f"{paths[0]}: no cell total or chip area")
        children = total - sum(own.values())
        if children < 0:
            raise ReportError(f"{paths[0]}: cell types do not add up to the total")
        for name, count in own.items():
            cells[name] = cells.get(name, 0) + count * entry["instances"]
        area += module_area * entry["instances"]
    return sum(cells.values()), area, cells


def macro_areas(libs):
    """Area of every macro from its liberty file."""
    areas = {}
    for lib in libs:
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(lib, "rt") as text:
            cell = None
            for line in text:
                match = re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line)
                if match:
                    cell = match[1]
                match = re.match(r"\s*area\s*:\s*([0-9.]+)", line)
                if match and cell and MACRO.match(cell) and cell not in areas:
                    areas[cell] = float(match[1])
    return areas


def read_resources(path):
    figures = {}
    with open(path) as resources:
        for line in resources:
            if "Maximum resident set size" in line:
                figures["largest module run"] = f"{int(line.split()[-1]) / 1e6:.1f} GB"
            elif line.startswith("synthesis wall time"):
                figures["wall time"] = f"{int(line.split()[-2]) / 60:.1f} min"
            elif "Exit status" in line:
                figures["exit status"] = line.split()[-1]
    if figures.get("exit status") != "0" or "wall time" not in figures:
        raise ReportError(f"{path}: module runs did not all finish")
    return figures


def module_times(work, manifest):
    """Run time of every module's synthesis, in seconds."""
    times = {}
    for entry in manifest:
        log = os.path.join(work, "modules", entry["module"], "synth.log")
        with open(log) as text:
            found = ELAPSED.findall(text.read())
        if not found:
            raise ReportError(f"{log}: no elapsed time")
        hours, minutes, seconds = found[-1]
        times[entry["module"]] = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return times


def reused_modules(work, manifest):
    """Modules whose netlist came from an earlier build with the same RTLIL."""
    return [entry["module"] for entry in manifest
            if os.path.exists(os.path.join(work, "modules", entry["module"], "reused_from"))]


def read_timing(path, needed):
    """Table rows of a timing run as (label, slack or None, line)."""
    with open(path) as timing:
        lines = [line.rstrip("\n") for line in timing]
    for line in lines:
        if line.startswith("Error") or "[ERROR" in line:
            raise ReportError(f"{path}: {line}")
    for marker in needed + ["Endpoint group", "Timing complete"]:
        if not any(line.startswith(marker) for line in lines):
            raise ReportError(f"{path}: no line starting with '{marker}'")
    start = next(index for index, line in enumerate(lines) if line.startswith("Endpoint group"))
    rows = []
    for line in lines[start + 1:]:
        if line == "Timing complete":
            break
        match = ROW.match(line)
        if match:
            rows.append((match[1], float(match[2]), line))
            continue
        match = NO_PATH.match(line)
        if match:
            rows.append((match[1], None, line))
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    if not rows:
        raise ReportError(f"{path}: empty table")
    return lines[start], rows


def unit_table(rows):
    """Per unit: worst slack of all its endpoints and of the paths it sends to other units."""
    units = {}
    order = []
    for label, slack, _ in rows:
        match = re.match(r"^(\S+) \(\d+ pins\)$", label)
        if match:
            units[match[1]] = {"all": slack}
            order.append(match[1])
        elif label.strip().endswith(" to other units"):
            units[label.strip()[:-len(" to other units")]]["out"] = slack
    return order, units


def slack_text(slack):
    return "no path" if slack is None else f"{slack:.1f}"


def print_timing(title, header, rows):
    print(title)
    print(header)
    for _, _, line in rows:
        print(line)
    print()
    order, units = unit_table(rows)
    print(f"{'unit':44s} {'all':>9s} {'to others':>10s}")
    for unit in order:
        print(f"{unit:44s} {slack_text(units[unit]['all']):>9s} "
              f"{slack_text(units[unit].get('out')):>10s}")
    slacks = [slack for _, slack, _ in rows if slack is not None]
    failing = sum(1 for slack in slacks if slack < 0)
    worst = min((row for row in rows if row[1] is not None), key=lambda row: row[1])
    print(f"Worst slack {worst[1]:.1f} ps ({worst[0].strip()}), "
          f"{failing} of {len(slacks)} groups failing")
    between = [(figures["out"], unit) for unit, figures in units.items()
               if figures.get("out") is not None]
    if not between:
        raise ReportError(f"{title}: no path between units")
    slack, unit = min(between)
    print(f"Worst slack between units {slack:.1f} ps (from {unit})")
    print()


def cells_only(work):
    """Module and cell counts of a netlist-only run, without areas or timing."""
    with open(os.path.join(work, "split", "manifest.json")) as text:
        manifest = json.load(text)
    total, _, cells = read_stat(work, manifest)
    resources = read_resources(os.path.join(work, "synth_resources.txt"))
    macros = {name: count for name, count in cells.items() if MACRO.match(name)}
    macro_count = sum(macros.values())
    instances = sum(entry["instances"] for entry in manifest)
    print(f"Modules:        {len(manifest)} distinct modules synthesized once each, "
          f"for {instances} instances")
    print(f"Cells:          {total:,} ({total - macro_count:,} standard cells, "
          f"{macro_count:,} macros)")
    for key, value in resources.items():
        print(f"Synthesis {key + ':':20s}{value}")
    for name, count in sorted(macros.items()):
        print(f"  {name:22s} {count:7d}")


def main():
    if sys.argv[1] == "--cells":
        cells_only(sys.argv[2])
        return
    work = sys.argv[1]
    libs = os.environ["ARL_LIBS"].split()
    with open(os.path.join(work, "split", "manifest.json")) as text:
        manifest = json.load(text)
    total, area, cells = read_stat(work, manifest)
    resources = read_resources(os.path.join(work, "synth_resources.txt"))
    times = module_times(work, manifest)
    areas = macro_areas(libs)
    timings = [("Timing as synthesized (OpenSTA)", "top_timing.txt", ["Constraint check passed"],
                None),
               ("Timing with the macro nets buffered by gain, no placement (OpenROAD buffers, "
                "OpenSTA times)", "top_timing_buffered.txt", ["Constraint check passed"],
                ("buffer_netlist.log", ["Buffered before timing", "Buffered netlist written"]))]

    macro_count = 0
    macro_area = 0.0
    sram_bits = 0
    macro_lines = []
    for name, count in sorted(cells.items()):
        match = MACRO.match(name)
        if not match:
            continue
        if name not in areas:
            raise ReportError(f"no liberty area for {name}")
        bits = count * int(match[2]) * int(match[3])
        macro_count += count
        macro_area += count * areas[name]
        sram_bits += bits
        macro_lines.append(f"  {name:22s} {count:7d}  {bits / 1e6:8.2f} Mbit")

    instances = sum(entry["instances"] for entry in manifest)
    slowest = sorted(times.items(), key=lambda item: -item[1])[:5]
    print("arl_top, ASAP7 slow corner, 533 MHz (1876 ps), synthesis only")
    print()
    print(f"Modules:        {len(manifest)} distinct modules synthesized once each, "
          f"for {instances} instances")
    print(f"Cells:          {total:,} ({total - macro_count:,} standard cells, "
          f"{macro_count:,} macros)")
    print(f"SRAM:           {sram_bits / 1e6:.2f} Mbit in macros")
    print(f"Area:           {area:,.0f} um^2 ({macro_area:,.0f} um^2 macros, "
          f"{area - macro_area:,.0f} um^2 standard cells)")
    for key, value in resources.items():
        print(f"Synthesis {key + ':':20s}{value}")
    reused = reused_modules(work, manifest)
    if reused:
        print(f"Reused:         {len(reused)} module netlists taken from an earlier build whose "
              f"RTLIL was the same (their run times are from that build)")
    print("Longest module runs: " +
          ", ".join(f"{module} {seconds / 60:.1f} min{' (reused)' if module in reused else ''}"
                    for module, seconds in slowest))
    print()
    print("Macros:")
    print("\n".join(macro_lines))
    print()
    # Each timing run is printed if it is complete. One that is not fails the report after the
    # others are printed, so a buffered run that died still leaves the figures as synthesized.
    failed = []
    for title, name, needed, buffering in timings:
        try:
            if buffering:
                with open(os.path.join(work, buffering[0])) as log:
                    log_lines = log.read().splitlines()
                for marker in buffering[1]:
                    if not any(line.startswith(marker) for line in log_lines):
                        raise ReportError(f"{buffering[0]}: no line starting with '{marker}'")
            header, rows = read_timing(os.path.join(work, name), needed)
        except (ReportError, OSError) as error:
            print(f"{title}: not available ({error})")
            print()
            failed.append(title)
            continue
        print_timing(title, header, rows)
    if failed:
        raise ReportError("incomplete timing: " + "; ".join(failed))


if __name__ == "__main__":
    try:
        main()
    except (ReportError, OSError, KeyError, ValueError) as error:
        print(f"synthesis report failed: {error}", file=sys.stderr)
        sys.exit(1)
