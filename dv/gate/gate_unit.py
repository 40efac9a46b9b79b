#!/usr/bin/env python3
"""Cut one unit with its submodules out of the netlist's simulation view."""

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
    parser.add_argument("unit", help="RTL module name of the unit, for example sbr_sova_engine")
    parser.add_argument("target")
    args = parser.parse_args()

    found = modules(args.view)
    tops = [name for name in found if name.startswith(f"\\{args.unit}$")]
    assert len(tops) == 1, f"{len(tops)} modules of {args.unit} in the view, expected one"

    # Every module the unit instantiates, depth first
    wanted, stack = [], [tops[0]]
    while stack:
        name = stack.pop()
        if name in wanted:
            continue
        wanted.append(name)
        for line in found[name]:
            match = INSTANCE.match(line)
            if match and match.group(1) in found:
                stack.append(match.group(1))

    # The unit takes its RTL name, so the RTL top instantiates it
    with open(args.target, "w") as handle:
        for name in wanted:
            text = found[name]
            if name == tops[0]:
                text = [text[0].replace(name, args.unit, 1)] + text[1:]
            handle.writelines(text)
    print(f"gate_unit: {args.unit} with {len(wanted) - 1} submodules")


if __name__ == "__main__":
    main()
