#!/usr/bin/env python3
"""Summary of a whole-block synthesis: cells, macros, SRAM bits, area and per-unit timing."""

import re
import sys

MACRO = re.compile(r"^(fakeram7|fakeregfile)_(\d+)x(\d+)$")
CELL_LINE = re.compile(r"^\s+(\d+)\s+([0-9.eE+]+)\s+(\S+)\s*$")


def read_stat(path):
    cells = {}
    total = None
    area = None
    with open(path) as stat:
        lines = stat.readlines()
    # A hierarchical netlist ends with the totals of the whole design, submodules included
    hierarchy = [index for index, line in enumerate(lines) if "=== design hierarchy ===" in line]
    if hierarchy:
        lines = lines[hierarchy[-1]:]
    for line in lines:
        match = CELL_LINE.match(line)
        if match:
            count, cell_area, name = int(match[1]), float(match[2]), match[3]
            if name == "cells":
                if total is None:
                    total = (count, cell_area)
            elif total is not None and name not in cells:
                cells[name] = (count, cell_area)
        if area is None and "Chip area" in line:
            area = float(line.split()[-1])
    return total, area, cells


def read_resources(path):
    figures = {}
    try:
        with open(path) as resources:
            for line in resources:
                if "Maximum resident set size" in line:
                    figures["peak memory"] = f"{int(line.split()[-1]) / 1e6:.1f} GB"
                elif line.startswith("synthesis wall time"):
                    figures["wall time"] = f"{int(line.split()[-2]) / 60:.1f} min"
                elif "Exit status" in line:
                    figures["exit status"] = line.split()[-1]
    except FileNotFoundError:
        pass
    return figures


def main():
    stat_path, resources_path = sys.argv[1:3]
    timing_paths = sys.argv[3:]
    total, area, cells = read_stat(stat_path)

    macro_count = 0
    macro_area = 0.0
    sram_bits = 0
    macro_lines = []
    for name, (count, cell_area) in sorted(cells.items()):
        match = MACRO.match(name)
        if not match:
            continue
        rows, width = int(match[2]), int(match[3])
        macro_count += count
        macro_area += cell_area
        sram_bits += count * rows * width
        macro_lines.append(f"  {name:22s} {count:7d}  {count * rows * width / 1e6:8.2f} Mbit")

    print("arl_top, ASAP7 slow corner, 533 MHz (1876 ps), synthesis only")
    print()
    print(f"Cells:          {total[0]:,} ({total[0] - macro_count:,} standard cells, "
          f"{macro_count:,} macros)")
    print(f"SRAM:           {sram_bits / 1e6:.2f} Mbit in macros")
    print(f"Area:           {area:,.0f} um^2 ({macro_area:,.0f} um^2 macros, "
          f"{area - macro_area:,.0f} um^2 standard cells)")
    for key, value in read_resources(resources_path).items():
        print(f"Synthesis {key + ':':14s}{value}")
    print()
    print("Macros:")
    print("\n".join(macro_lines))
    print()

    titles = ["Timing as synthesized (OpenSTA)",
              "Timing with the macro nets buffered by gain, no placement (OpenROAD)"]
    for title, timing_path in zip(titles, timing_paths):
        print_timing(title, timing_path)


def print_timing(title, path):
    print(title)
    slacks = []
    try:
        with open(path) as timing:
            table = False
            for line in timing:
                if line.startswith("Endpoint group"):
                    table = True
                if table:
                    print(line.rstrip())
                    try:
                        slacks.append(float(line[61:69]))
                    except ValueError:
                        pass
    except FileNotFoundError:
        print("  no result")
    if slacks:
        failing = sum(1 for slack in slacks if slack < 0)
        print(f"Worst slack {min(slacks):.1f} ps, {failing} of {len(slacks)} groups failing")
    print()

if __name__ == "__main__":
    main()
