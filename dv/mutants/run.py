#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of rtl/ and run its test.

A mutant is killed when its test fails in simulation. A build failure or a
wall-clock time-out is reported as such and is never counted as a kill.
"""

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")


def rows(selected):
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    fields = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(fields, line.split("\t")))
        if not selected or row["id"] in selected:
            yield row


def apply(row, copy):
    path = copy / row["file"]
    text = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        return False
    indent = text[index][: len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    path.write_text("".join(text))
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    results = []
    for row in rows(args.ids):
        if not row.get("test"):
            results.append((row["id"], "no test named"))
            continue
        copy = ROOT / "build" / "mutants" / row["id"]
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", copy / "rtl")
        if not apply(row, copy):
            results.append((row["id"], "line changed"))
            continue
        env = dict(os.environ, SBR_RTL_ROOT=str(copy), SBR_BUILD_TAG=f"mutants/{row['id']}")
        try:
            result = subprocess.run(
                [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
                 row["test"]],
                cwd=ROOT, env=env, capture_output=True, text=True, timeout=args.timeout,
            )
            output = result.stdout + result.stderr
            if "build of" in output and "failed" in output and "RuntimeError" in output:
                verdict = "build error"
            elif result.returncode == 0:
                verdict = "survived"
            else:
                verdict = "killed"
        except subprocess.TimeoutExpired:
            verdict = "time-out"
        results.append((row["id"], verdict))
        print(row["id"], verdict, flush=True)
    killed = sum(1 for _, verdict in results if verdict == "killed")
    print(f"{killed} passed, {len(results) - killed} failed")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
