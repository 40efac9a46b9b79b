#!/usr/bin/env python3
"""Cut units with their submodules out of the netlist's simulation view."""

import argparse
import re

MODULE = re.compile(r"^module (\\\S+|\w+) ?\(")
INSTANCE = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+|\w+)\s*\($")


def modules(path):
    """Module text of the view by name, each from its header to endmodule."""
    found = {}
    name, lines = None, []
    with open(path) as handle:
        for line in handle:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name, lines = match.group(1), [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                found[name] = lines
                name = None
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("view")
    parser.add_argument("target")
    parser.add_argument("units", nargs="+", help="RTL module names, for example sbr_sova_engine")
    args = parser.parse_args()

    found = modules(args.view)
    tops = {}
    for unit in args.units:
        names = [name for name in found if name.startswith(f"\\{unit}$")]
        assert len(names) == 1, f"{len(names)} modules of {unit} in the view, expected one"
        tops[names[0]] = unit

    # Every module the units instantiate, depth first
    wanted, stack = [], list(tops)
    while stack:
        name = stack.pop()
        if name in wanted:
            continue
        wanted.append(name)
        for line in found[name]:
            match = INSTANCE.match(line)
            if match and match.group(1) in found:
                stack.append(match.group(1))

    # Each unit takes its RTL name, so the RTL top instantiates it
    with open(args.target, "w") as handle:
        for name in wanted:
            text = found[name]
            if name in tops:
                text = [text[0].replace(name, tops[name], 1)] + text[1:]
            handle.writelines(text)
    print(f"gate_unit: {' '.join(args.units)} with {len(wanted) - len(tops)} submodules")


if __name__ == "__main__":
    main()
