#!/usr/bin/env python3
"""Merge identical modules of an RTLIL design into one."""

import argparse
import re
import sys

MODULE = re.compile(r"^module (\S+)$")
CELL = re.compile(r"^(\s*cell )(\S+)( .*)$")


def split_modules(lines):
    """Text outside modules and the modules in file order, each with the
    attribute lines just above its header."""
    head, modules, pending = [], [], []
    current = None
    for line in lines:
        if current is not None:
            current["body"].append(line)
            if line == "end":
                modules.append(current)
                current = None
            continue
        match = MODULE.match(line)
        if match:
            current = {"name": match.group(1), "attributes": pending, "body": []}
            pending = []
        elif line.startswith("attribute "):
            pending.append(line)
        else:
            head.extend(pending)
            pending = []
            head.append(line)
    head.extend(pending)
    return head, modules


def base_name(name):
    # The frontend names every instance's copy <module>$<instance path>
    return name.split("$", 1)[0]


def signature(module):
    """Module text with its own internal names renumbered in order of
    definition, so that two copies of one module compare equal."""
    defined = {}
    for line in module["body"]:
        words = line.split()
        if not words:
            continue
        if words[0] in ("wire", "memory", "process") and words[-1].startswith("$"):
            defined.setdefault(words[-1], f"$n{len(defined)}")
        elif words[0] == "cell" and len(words) == 3 and words[2].startswith("$"):
            defined.setdefault(words[2], f"$n{len(defined)}")
    text = []
    for line in module["body"]:
        words = line.split(" ")
        text.append(" ".join(defined.get(word, word) for word in words))
    return "\n".join(module["attributes"] + text)


def merge_pass(modules):
    """Point every instance of a duplicate at the first copy and drop the
    duplicates. Returns the number dropped."""
    first = {}
    replace = {}
    for module in modules:
        key = (base_name(module["name"]), signature(module))
        if key in first:
            replace[module["name"]] = first[key]
        else:
            first[key] = module["name"]
    if not replace:
        return 0
    modules[:] = [m for m in modules if m["name"] not in replace]
    for module in modules:
        for index, line in enumerate(module["body"]):
            match = CELL.match(line)
            if match and match.group(2) in replace:
                module["body"][index] = match.group(1) + replace[match.group(2)] + match.group(3)
    return len(replace)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source")
    parser.add_argument("target")
    args = parser.parse_args()

    with open(args.source) as handle:
        lines = handle.read().split("\n")
    head, modules = split_modules(lines)
    before = len(modules)

    # Parents become equal once their children are merged, so repeat
    while merge_pass(modules):
        pass

    with open(args.target, "w") as handle:
        handle.write("\n".join(head).rstrip("\n") + "\n")
        for module in modules:
            handle.write("\n".join(module["attributes"] + [f"module {module['name']}"]
                                   + module["body"]) + "\n")
    print(f"gate_dedup: {before} modules, {len(modules)} after merging identical copies",
          file=sys.stderr)


if __name__ == "__main__":
    main()
