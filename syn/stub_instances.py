#!/usr/bin/env python3
"""Replace instances of chosen modules in a concatenated Yosys netlist by empty modules.

usage: stub_instances.py <netlist.v> <module=keep> ...

Every instance of a listed module whose instance name does not match the regular expression keep
is switched to an empty module with the same ports, named <module>_stub. The stub drives nothing
and loads nothing, so timing then covers only the kept instances of that module. We use it to time
one or a few of the 64 identical spare pages and keep the timing run small.
"""

import re
import sys


def port_header(text, module):
    """Module line and port declarations of one module of the netlist."""
    match = re.search(rf"^module {re.escape(module)}\(.*?^endmodule", text, re.M | re.S)
    if not match:
        sys.exit(f"module {module} not in the netlist")
    lines = match.group(0).splitlines()
    header = [lines[0].replace(f"module {module}(", f"module {module}_stub(", 1)]
    header += [line for line in lines[1:] if re.match(r"\s*(input|output|inout)\b", line)]
    return "\n".join(header + ["endmodule", ""])


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    path = sys.argv[1]
    text = open(path).read()
    stubs = []
    for spec in sys.argv[2:]:
        module, keep = spec.split("=", 1)
        keep_pattern = re.compile(keep)
        instance = re.compile(rf"^(\s+){re.escape(module)} (\\?\S+)(\s+\()", re.M)
        counts = {"kept": 0, "stubbed": 0}

        def switch(match):
            if keep_pattern.search(match.group(2)):
                counts["kept"] += 1
                return match.group(0)
            counts["stubbed"] += 1
            return f"{match.group(1)}{module}_stub {match.group(2)}{match.group(3)}"

        text = instance.sub(switch, text)
        stubs.append(port_header(text, module))
        print(f"{module}: {counts['kept']} kept, {counts['stubbed']} stubbed")
    open(path, "w").write(text + "\n" + "\n".join(stubs))


if __name__ == "__main__":
    main()
