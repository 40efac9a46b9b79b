#!/usr/bin/env python3
"""Digest of the RTL a unit of make synth reads."""

import argparse
import hashlib
import re
import sys
from pathlib import Path

DECLARATION = re.compile(r"^\s*(?:module|package|interface)\s+(sbr_\w+)", re.MULTILINE)
REFERENCE = re.compile(r"\bsbr_\w+\b")
LINE_COMMENT = re.compile(r"//[^\n]*")
BLOCK_COMMENT = re.compile(r"/\*.*?\*/", re.DOTALL)


def read_filelist(root, filelist):
    files = []
    for line in (root / filelist).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("-", "+")):
            files.append(line)
    return files


def unit_files(root, files, unit):
    """Files of the unit's module and of every module or package it names, transitively.

    Every sbr_ name outside comments counts as a reference, which can only add
    files, so a change the unit may see is never missed.
    """
    declared = {}
    references = {}
    for name in files:
        text = (root / name).read_text()
        for module in DECLARATION.findall(text):
            declared[module] = name
        code = LINE_COMMENT.sub("", BLOCK_COMMENT.sub("", text))
        references[name] = set(REFERENCE.findall(code))

    if unit not in declared:
        sys.exit(f"synth_digest: {unit} is declared in no file of the list")

    needed = set()
    queue = [declared[unit]]
    while queue:
        name = queue.pop()
        if name in needed:
            continue
        needed.add(name)
        queue.extend(declared[ref] for ref in references[name] if ref in declared)
    return sorted(needed)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("--root", type=Path, required=True, help="checkout whose rtl/ is read")
    parser.add_argument("--filelist", default="rtl/sbr_top.f")
    parser.add_argument("--settings", default="", help="flow settings that change the netlist")
    parser.add_argument("--list", action="store_true", help="also print the files")
    args = parser.parse_args()

    root = args.root.resolve()
    files = unit_files(root, read_filelist(root, args.filelist), args.unit)

    digest = hashlib.sha256()
    digest.update(f"settings {args.settings}\n".encode())
    for name in files:
        content = hashlib.sha256((root / name).read_bytes()).hexdigest()
        digest.update(f"{name} {content}\n".encode())

    print(digest.hexdigest()[:16])
    if args.list:
        for name in files:
            print(name)


if __name__ == "__main__":
    main()
