#!/usr/bin/env python3
"""Candidate lines, mutant drawing and mutant application for the mutation test set."""

import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE_COLUMNS = ["id", "file", "line", "test", "class", "operator", "old", "new"]

# A statement is control logic when it is an if or case condition, or when its target's name
# contains one of these words. Everything else is datapath.
CONTROL_TARGET = re.compile(
    r"valid|ready|state|enable|(^|[_.])en($|[_\[])|count|cnt|ptr|grant|busy|done|pending|credit"
    r"|full|empty|push|pop|req($|[_\[.])|ack|halt|skip|plan|run|start|stop|idle|last|load|launch"
    r"|accept|take|apply", re.IGNORECASE)

DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar"
    r"|parameter|localparam|typedef|import|var|automatic|static)\b")
TYPED_DECLARATION = re.compile(r"^\s*(?!assign\b)[A-Za-z_]\w*(::\w+)?\s+(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(=.*)?;\s*$")
STRUCTURE = re.compile(
    r"^\s*((end\s+)?else(\s+begin(\s*:\s*\w+)?)?|begin(\s*:\s*\w+)?|end(\s*:\s*\w+)?|endcase"
    r"|endfunction|endmodule|endgenerate|generate|default\s*:\s*begin|[\w']+(\s*,\s*[\w']+)*\s*:\s*begin"
    r"(\s*:\s*\w+)?)\s*$")
SKIPPED_START = re.compile(
    r"^\s*(always_ff|always_comb|always_latch|always|for\b|function|task|module|endmodule|return\b"
    r"|assert|assume|cover|initial|final|`)")
INSTANCE_START = re.compile(r"^\s*[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()\s*$")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(|^\s*(unique\s+|priority\s+)?case[zx]?\s*\(")
RESET_CONDITION = re.compile(r"^\s*if\s*\(\s*!\s*rst_n\w*\s*\)")
ASSIGNMENT = re.compile(
    r"^(?P<prefix>\s*(assign\s+)?([\w']+(\s*,\s*[\w']+)*\s*:\s*)?)"
    r"(?P<target>\{[^}]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*)\s*(?P<op><=|=)(?!=)")
OPEN_END = re.compile(r"(;|\bbegin(\s*:\s*\w+)?|\bend(\s*:\s*\w+)?|\bendcase|\))\s*$")


def read_units():
    units = []
    with open(os.path.join(HERE, "units.txt")) as f:
        for raw in f:
            if raw.startswith("#") or not raw.strip():
                continue
            fields = raw.rstrip("\n").split("\t")
            units.append((fields[0], fields[1], fields[2] if len(fields) > 2 else fields[1]))
    return units


def read_operators():
    operators = []
    with open(os.path.join(HERE, "operators.txt")) as f:
        for raw in f:
            if raw.startswith("#") or not raw.strip():
                continue
            name, scope, pattern, replacement = raw.rstrip("\n").split("\t")
            operators.append((name, scope, re.compile(pattern), replacement))
    return operators


def strip_comments(lines):
    """Blanks comments while keeping columns, so a mutation never lands inside one."""
    out = []
    in_block = False
    for line in lines:
        text = list(line)
        i = 0
        in_string = False
        while i < len(text):
            pair = "".join(text[i:i + 2])
            if in_block:
                if pair == "*/":
                    text[i] = text[i + 1] = " "
                    in_block = False
                    i += 2
                    continue
                text[i] = " "
            elif in_string:
                if text[i] == '"':
                    in_string = False
            elif text[i] == '"':
                in_string = True
            elif pair == "//":
                for j in range(i, len(text)):
                    text[j] = " "
                break
            elif pair == "/*":
                text[i] = text[i + 1] = " "
                in_block = True
                i += 2
                continue
            i += 1
        out.append("".join(text).rstrip())
    return out


def bracket_depth(text):
    depth = []
    level = 0
    for ch in text:
        if ch == "]":
            level -= 1
        depth.append(level)
        if ch == "[":
            level += 1
    return depth


class Line:
    def __init__(self, number, text, code, kind, region, target, labels):
        self.number = number
        self.text = text
        self.code = code
        self.kind = kind
        self.region_start, self.region_end = region
        self.target = target
        self.labels = labels


def statement_lines(path):
    """Yields the statement lines of one RTL file with the column where its expression starts."""
    with open(path) as f:
        text = f.read().split("\n")
    code_lines = strip_comments(text)
    ifdef_stack = []
    label_stack = []
    in_header = False
    in_typedef = 0
    in_instance = False
    open_target = None
    open_kind = None
    for index, code in enumerate(code_lines):
        number = index + 1
        stripped = code.strip()
        directive = re.match(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b", code)
        if directive:
            word = directive.group(1)
            if word in ("ifdef", "ifndef"):
                ifdef_stack.append(word == "ifndef")
            elif word in ("else", "elsif"):
                ifdef_stack[-1] = False if word == "elsif" else not ifdef_stack[-1]
            else:
                ifdef_stack.pop()
            continue
        if not all(ifdef_stack) or not stripped:
            continue

        # Block labels, so a caller can tell which generate branch a line is in
        labels_here = list(label_stack)
        for token in re.finditer(r"\bbegin\b(\s*:\s*(\w+))?|\bend\b", code):
            if token.group(0).startswith("begin"):
                label_stack.append(token.group(2))
            elif label_stack:
                label_stack.pop()

        if re.match(r"^\s*module\b", code):
            in_header = True
        if in_header:
            if stripped.endswith(");"):
                in_header = False
            continue
        if in_typedef or re.match(r"^\s*typedef\b", code):
            in_typedef += code.count("{") - code.count("}")
            continue
        if in_instance or INSTANCE_START.match(code):
            in_instance = not stripped.endswith(");")
            continue

        if open_target is not None:
            kind = open_kind
            target = open_target
            region_start = len(code) - len(code.lstrip())
            region_end = len(code)
        elif CONDITION.match(code):
            # Reset branches and generate conditions (a labeled block) are not logic to mutate
            if RESET_CONDITION.match(code) or re.search(r"\bbegin\s*:\s*\w+\s*$", code):
                continue
            kind = "cond" if "if" in stripped.split("(")[0] else "case"
            target = ""
            region_start = len(code) - len(code.lstrip())
            region_end = condition_end(code)
        else:
            if DECLARATION.match(code) or TYPED_DECLARATION.match(code):
                continue
            if STRUCTURE.match(code) or SKIPPED_START.match(code) or "$" in code:
                continue
            if re.match(r"^\s*\.\w+\s*\(", code):
                continue
            assignment = ASSIGNMENT.match(code)
            if not assignment:
                continue
            kind = "assign"
            target = assignment.group("target")
            region_start = assignment.end()
            region_end = len(code)

        open_end = OPEN_END.search(stripped) is not None
        if kind in ("cond", "case") and not open_end:
            open_target, open_kind = "", kind
        elif kind == "assign" and not stripped.endswith(";"):
            open_target, open_kind = target, "assign"
        elif open_target is not None and (stripped.endswith(";") or open_end):
            open_target = None
            open_kind = None
        yield Line(number, text[index], code, kind, (region_start, region_end), target,
                   labels_here)


def condition_end(code):
    """Column just past the parenthesis that closes the line's first condition."""
    start = code.index("(")
    level = 0
    for column in range(start, len(code)):
        if code[column] == "(":
            level += 1
        elif code[column] == ")":
            level -= 1
            if level == 0:
                return column + 1
    return len(code)


def classify(line):
    if line.kind in ("cond", "case") or CONTROL_TARGET.search(line.target):
        return "control"
    return "datapath"


def mutate(line, operators):
    """First operator of the list that matches the line, applied at its first match."""
    code = line.code
    depth = bracket_depth(code)
    for name, scope, pattern, replacement in operators:
        if scope == "cond" and line.kind != "cond":
            continue
        start = 0 if scope in ("index", "cond") else line.region_start
        end = len(code) if scope in ("index", "cond") else line.region_end
        for match in pattern.finditer(code, start, end):
            if scope == "top" and depth[match.start()] != 0:
                continue
            if scope == "cond" and match.start() != 0:
                continue
            new = code[:match.start()] + match.expand(replacement) + code[match.end():]
            # Keep any comment of the original line
            new = new + line.text[len(code):] if line.text.startswith(code) else new
            if new.strip() == line.text.strip():
                continue
            return name, new
    return None


def candidates(units, operators):
    rows = []
    for path, test, macro_test in units:
        for line in statement_lines(os.path.join(ROOT, path)):
            # Lint sinks for unused inputs drive nothing
            if "unused" in line.target.lower():
                continue
            mutant = mutate(line, operators)
            if mutant is None:
                continue
            unit_test = macro_test if "gen_macros" in line.labels else test
            rows.append([path, str(line.number), unit_test, classify(line), mutant[0],
                         line.text.strip(), mutant[1].strip()])
    return rows


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as f:
        for raw in f:
            fields = raw.rstrip("\n").split("\t")
            if fields[0] == "id" or not raw.strip():
                continue
            rows.append(dict(zip(TABLE_COLUMNS, fields)))
    return rows


def write_table(path, rows, columns):
    with open(path, "w") as f:
        f.write("\t".join(columns) + "\n")
        for row in rows:
            f.write("\t".join(row[c] for c in columns) + "\n")


def locate(lines, number, old):
    """Line number of the row's text: its own line, else the nearest line with that text."""
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number
    found = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if not found:
        return None
    return min(found, key=lambda n: abs(n - number))


def apply(tree, row):
    """Writes the mutant into the copy at tree. Returns the line used, or None if it is gone."""
    path = os.path.join(tree, row["file"])
    with open(path) as f:
        lines = f.read().split("\n")
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        return None
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as f:
        f.write("\n".join(lines))
    return number


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    for name in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, name), os.path.join(destination, name),
                        ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy(os.path.join(ROOT, "Makefile"), destination)


def lint(tree, test):
    command = ["verilator", "--lint-only", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-f", "dv/unit/%s/files.f" % test, "--top-module", "arl_tb_%s" % test]
    result = subprocess.run(command, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, check=False)
    return result.returncode == 0, result.stdout


def next_id(rows, removed):
    numbers = [int(r["id"][1:]) for r in rows + removed]
    return "m%02d" % (max(numbers, default=0) + 1)


def fill(args):
    operators = read_operators()
    table_path = os.path.join(HERE, "mutants.tsv")
    removed_path = os.path.join(HERE, "removed.tsv")
    rows = read_table(table_path)
    removed = read_table(removed_path)
    for row in removed:
        row.setdefault("reason", "")
    tree = os.path.join(args.work, "lint")
    copy_tree(tree)

    # Rows of earlier draws stay unless their line is gone or they no longer build
    kept = []
    for row in rows:
        with open(os.path.join(ROOT, row["file"])) as f:
            number = locate(f.read().split("\n"), int(row["line"]), row["old"])
        if number is None:
            row["reason"] = "line gone"
            removed.append(row)
            print("removed %s: line gone" % row["id"])
            continue
        row["line"] = str(number)
        kept.append(row)
    rows = kept

    def builds(row):
        shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(tree, row["file"]))
        apply(tree, row)
        ok, log = lint(tree, row["test"])
        shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(tree, row["file"]))
        if not ok:
            first_error = next((l for l in log.split("\n") if "%Error" in l), "lint failed")
            print("%s does not build: %s" % (row["id"], first_error.strip()))
        return ok

    tests = {row["test"] for row in rows}
    for klass in ("control", "datapath"):
        with open(os.path.join(args.work, "order_%s.tsv" % klass)) as f:
            tests |= {line.split("\t")[2] for line in f if line.strip()}
    for test in sorted(tests):
        ok, log = lint(tree, test)
        if not ok:
            sys.exit("unmutated %s does not build:\n%s" % (test, log))

    kept = []
    for row in rows:
        if builds(row):
            kept.append(row)
        else:
            row["reason"] = "does not build"
            removed.append(row)
    rows = kept

    # New draws, in shuffled order, until each class has its share
    taken = {(r["file"], r["old"]) for r in rows + removed}
    for klass in ("control", "datapath"):
        with open(os.path.join(args.work, "order_%s.tsv" % klass)) as f:
            order = [line.rstrip("\n").split("\t") for line in f if line.strip()]
        for fields in order:
            if sum(1 for r in rows if r["class"] == klass) >= args.per_class:
                break
            path, number, test, _, operator, old, new = fields
            if (path, old) in taken:
                continue
            taken.add((path, old))
            row = dict(zip(TABLE_COLUMNS, [next_id(rows, removed), path, number, test, klass,
                                           operator, old, new]))
            if builds(row):
                rows.append(row)
                print("drew %s %s:%s %s %s" % (row["id"], path, number, klass, operator))
            else:
                row["reason"] = "does not build"
                removed.append(row)
        count = sum(1 for r in rows if r["class"] == klass)
        if count < args.per_class:
            print("only %d %s lines could be drawn" % (count, klass))

    write_table(table_path, rows, TABLE_COLUMNS)
    if removed:
        write_table(removed_path, removed, TABLE_COLUMNS + ["reason"])
    shutil.rmtree(tree)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    sub.add_parser("candidates", help="print every candidate line with its mutant")
    fill_parser = sub.add_parser("fill", help="check the table and draw rows up to the share")
    fill_parser.add_argument("--work", required=True)
    fill_parser.add_argument("--per-class", type=int, default=15)
    apply_parser = sub.add_parser("apply", help="copy the tree and apply one row")
    apply_parser.add_argument("--id", required=True)
    apply_parser.add_argument("--tree", required=True)
    args = parser.parse_args()

    if args.command == "candidates":
        for row in candidates(read_units(), read_operators()):
            print("\t".join(row))
    elif args.command == "fill":
        fill(args)
    else:
        rows = [r for r in read_table(os.path.join(HERE, "mutants.tsv")) if r["id"] == args.id]
        if not rows:
            sys.exit("no mutant %s" % args.id)
        copy_tree(args.tree)
        number = apply(args.tree, rows[0])
        if number is None:
            print("gone")
            sys.exit(3)
        print(number)


if __name__ == "__main__":
    main()
