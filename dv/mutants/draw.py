#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to mutants.tsv.

Lines are drawn with shuf from a fixed seed, half from control logic and half
from datapath logic, and each line's fault is the first operator of OPERATORS
that applies to it. Rows already in the table are kept; a later draw only adds
rows.
"""

import argparse
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
NOTE = "# Deliberate test bugs, each applied only to a copy of rtl/ by run.py\n"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"

# Fixed operator list, tried in order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?!\s*[^=]*;\s*$)", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![&<>=!])&(?![&=])", "|"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\bif \(", "if (!"),
]

CONTROL = re.compile(
    r"\b(valid|ready|state|busy|full|empty|done|pop|push|last|first|start|"
    r"enable|hold|abort|grant|req|count|level|credit|free|slot)\w*"
)
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|typedef|localparam|"
                  r"parameter|assert|assume|cover|property|end|begin|`|\)|\(|case|default|for )"
                  r"|\|->|\|=>|\$stable|\$past")


def unit_of(path):
    name = path.stem
    for unit in ("sova", "bmu", "llr", "sample_buffer", "scheduler", "equalizer",
                 "frontend", "timing", "sync", "defect", "regs", "axi", "fifo", "ram"):
        if name.startswith(f"sbr_{unit}"):
            return unit
    return name


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            start, end = match.span()
            return code[:start] + replacement + code[end:] + text[len(code):]
    return None


def candidates(files):
    control, data = [], []
    for path in files:
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if "ifdef FORMAL" in text or "ifndef SYNTHESIS" in text or "Assertions" in text:
                in_assert = True
            if in_assert or SKIP.match(text) or not text.strip():
                continue
            new = mutate(text)
            if new is None:
                continue
            row = (path, number, text.strip(), new.strip())
            is_control = CONTROL.search(text) or "if (" in text or "1'b" in text or "reset" in text
            (control if is_control else data).append(row)
    return control, data


def shuffled(rows, seed):
    listing = "\n".join(f"{index}" for index in range(len(rows)))
    source = f"<(yes {seed})"
    output = subprocess.run(
        ["bash", "-c", f"shuf --random-source={source}"],
        input=listing, capture_output=True, text=True, check=True,
    ).stdout.split()
    return [rows[int(index)] for index in output]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="saraburi")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    lines = TABLE.read_text().splitlines() if TABLE.exists() else []
    existing = [line for line in lines if not line.startswith("#")][1:]
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    files = [ROOT / name for name in args.files]
    control, data = candidates(files)
    rows = []
    for kind, pool, count in (("control", control, args.count // 2),
                              ("data", data, args.count - args.count // 2)):
        for path, number, old, new in shuffled(pool, args.seed):
            key = (str(path.relative_to(ROOT)), str(number))
            if key in taken or len([r for r in rows if r[3] == kind]) >= count:
                continue
            taken.add(key)
            rows.append((unit_of(path), key[0], number, kind, old, new))
    # Ids continue after the highest one in the table, so a removed row's id is never reused
    last_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0)
    with TABLE.open("w") as handle:
        handle.write(NOTE)
        handle.write(HEADER)
        for row in existing:
            handle.write(row + "\n")
        for index, (unit, name, number, kind, old, new) in enumerate(rows, last_id + 1):
            handle.write(f"M{index:02d}\t{unit}\t{name}\t{number}\t{kind}\t{old}\t{new}\t\n")


if __name__ == "__main__":
    main()
