#!/usr/bin/env python3
"""Distinct modules of one instance of a make synth build and every module below it, parent first."""

import json
import sys


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: subtree.py <manifest.json> <instance, as arl_top.u_spare_mem.u_pages>")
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


if __name__ == "__main__":
    main()
