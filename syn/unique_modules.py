#!/usr/bin/env python3
"""Split an elaborated RTLIL design into one file per distinct module and parameter set."""

import argparse
import hashlib
import json
import os
import re
import sys
from collections import Counter

MODULE = re.compile(r"^module \\(\S+)$")
CELL = re.compile(r"^(\s*cell )\\(\S+)( .*)$")
PORT = re.compile(r"^\s*wire .*\b(input|output|inout) \d+ \S+$")


def read_modules(path):
    """Modules in file order, each as its attribute lines, name and body lines."""
    modules = {}
    attributes = []
    name = None
    with open(path) as rtlil:
        for line in rtlil:
            line = line.rstrip("\n")
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match[1]
                    modules[name] = {"attributes": attributes, "body": []}
                    attributes = []
                elif line.startswith("attribute "):
                    attributes.append(line)
                continue
            if line == "end":
                name = None
            else:
                modules[name]["body"].append(line)
    return modules


def children(module, modules):
    found = []
    for line in module["body"]:
        match = CELL.match(line)
        if match and match[2] in modules:
            found.append(match[2])
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtlil")
    parser.add_argument("top")
    parser.add_argument("out")
    args = parser.parse_args()

    modules = read_modules(args.rtlil)
    if args.top not in modules:
        sys.exit(f"top module {args.top} not in {args.rtlil}")
    library = {name for name, module in modules.items()
               if {"attribute \\blackbox 1", "attribute \\whitebox 1"} & set(module["attributes"])}
    design = {name: module for name, module in modules.items() if name not in library}

    # Children before parents
    order = []
    state = {}

    def visit(name):
        if state.get(name) == "done":
            return
        if state.get(name) == "open":
            sys.exit(f"module {name} instantiates itself")
        state[name] = "open"
        for child in children(design[name], design):
            visit(child)
        state[name] = "done"
        order.append(name)

    visit(args.top)

    # Two instances match when their bodies match once every child type is replaced by the
    # distinct module it maps to and the generated names are numbered afresh, because the front
    # end numbers them across the whole design. Source attributes are dropped.
    digest_of = {}
    unique_of = {}
    uniques = {}
    base_count = Counter()
    for name in order:
        text = []
        generated = {}
        for line in design[name]["body"]:
            if "attribute \\src " in line:
                continue
            line = renumber(line, generated)
            match = CELL.match(line)
            if match and match[2] in unique_of:
                line = f"{match[1]}\\{unique_of[match[2]]}{match[3]}"
            text.append(line)
        digest = hashlib.sha256("\n".join(text).encode()).hexdigest()
        if digest not in digest_of:
            base = name.split("$")[0]
            unique = base if base_count[base] == 0 else f"{base}_{base_count[base]}"
            base_count[base] += 1
            digest_of[digest] = unique
            uniques[unique] = {"source": name, "body": text, "example": name.partition("$")[2]}
        unique_of[name] = digest_of[digest]

    # A module that shares its base name with another gets a numbered name, the first included
    renames = {}
    for base, count in base_count.items():
        if count > 1:
            renames[base] = f"{base}_0"
    if renames:
        for unique in list(uniques):
            uniques[renames.get(unique, unique)] = uniques.pop(unique)
        unique_of = {name: renames.get(unique, unique) for name, unique in unique_of.items()}
        for entry in uniques.values():
            entry["body"] = [rename_cell(line, renames) for line in entry["body"]]

    # Instance count of every distinct module in the whole tree
    instances = Counter()

    def count(name, multiple):
        instances[unique_of[name]] += multiple
        for child, times in Counter(children(design[name], design)).items():
            count(child, multiple * times)

    count(args.top, 1)

    # One file per distinct module: the cell libraries, its children as black boxes, then itself
    library_text = []
    for name in modules:
        if name in library:
            library_text += modules[name]["attributes"] + [f"module \\{name}"] + \
                modules[name]["body"] + ["end"]
    os.makedirs(args.out, exist_ok=True)
    manifest = []
    for unique, entry in uniques.items():
        own = [unique_of[child] for child in children(design[entry["source"]], design)]
        lines = list(library_text)
        for child in dict.fromkeys(own):
            ports = [line for line in uniques[child]["body"] if PORT.match(line)]
            lines += ["attribute \\blackbox 1", f"module \\{child}"] + ports + ["end"]
        lines += [f"module \\{unique}"] + entry["body"] + ["end"]
        with open(os.path.join(args.out, f"{unique}.rtlil"), "w") as out:
            out.write("\n".join(lines) + "\n")
        manifest.append({"module": unique, "instances": instances[unique],
                         "children": sorted(set(own)), "lines": len(entry["body"]),
                         "example": entry["example"] or unique})
    with open(os.path.join(args.out, "manifest.json"), "w") as out:
        json.dump(manifest, out, indent=1)
    print(f"{len(order)} module instances, {len(uniques)} distinct modules")


def renumber(line, generated):
    """The line with every generated name but a cell type replaced by its number of appearance."""
    tokens = line.split(" ")
    for index, token in enumerate(tokens):
        if token.startswith("$") and not (index > 0 and tokens[index - 1] == "cell"):
            tokens[index] = generated.setdefault(token, f"$g{len(generated)}")
    return " ".join(tokens)


def rename_cell(line, renames):
    match = CELL.match(line)
    if match and match[2] in renames:
        return f"{match[1]}\\{renames[match[2]]}{match[3]}"
    return line


if __name__ == "__main__":
    main()
