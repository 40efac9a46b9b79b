#!/usr/bin/env python3
"""Write every module of the netlist's simulation view to a file of its own."""

import argparse
import collections
import shutil
from pathlib import Path

from gate_unit import INSTANCE, modules


def short_names(names):
    """<module>_gate<n> for every module of the view, numbered in file order
    per RTL module. The view's own names hold the instance path and can pass
    the 127 characters within which Verilator looks a module file up."""
    count = collections.Counter()
    short = {}
    for name in names:
        base = name.lstrip("\\").split("$", 1)[0]
        short[name] = name if "$" not in name else f"{base}_gate{count[base]}"
        count[base] += 1
    return short


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("view")
    parser.add_argument("target", help="directory, replaced as a whole")
    args = parser.parse_args()

    found = modules(args.view)
    short = short_names(found)
    target = Path(args.target)
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)

    # Only module names change, in the header and in every instance line
    for name, text in found.items():
        lines = [f"// {name.lstrip(chr(92))}\n",
                 text[0].replace(f"{name} ", f"{short[name]} ", 1)]
        for line in text[1:]:
            match = INSTANCE.match(line)
            if match and match.group(1) in short:
                line = line.replace(match.group(1), short[match.group(1)], 1)
            lines.append(line)
        (target / f"{short[name]}.v").write_text("".join(lines))
    print(f"gate_library: {len(found)} modules in {target}")


if __name__ == "__main__":
    main()
