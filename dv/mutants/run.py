#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of rtl/ and run its test.

The tests run on a snapshot of a committed revision (HEAD unless --ref names
another), so edits in the working tree do not leak into the verdicts.

A mutant is killed when its test fails in simulation, which includes the
testbench's own cycle watchdog. A build failure, a wall-clock time-out or any
other error is reported as such and is never counted as a kill. Each named
test is first run on the unmodified RTL, and a test that does not pass there
kills nothing.
"""

import argparse
import hashlib
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
WORK = ROOT / "build" / "mutants"


def digest(text):
    return hashlib.sha1(text.encode()).hexdigest()[:10]


def rows(selected):
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    fields = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(fields, line.split("\t")))
        if not selected or row["id"] in selected:
            yield row


def folded(line):
    return " ".join(line.split())


def apply(row, copy):
    """Mutate the row's line in the copy. Returns the line number used, or None.

    Edits elsewhere in the file can move the line, and the formatter can
    re-align it. Lines are compared with runs of white space folded. When the
    row's number no longer holds its text but exactly one line of the file
    does, that line is mutated instead.
    """
    path = copy / row["file"]
    if not path.exists():
        return None
    text = path.read_text().splitlines(keepends=True)
    old = folded(row["old"])
    index = int(row["line"]) - 1
    if index >= len(text) or folded(text[index]) != old:
        matches = [n for n, line in enumerate(text) if folded(line) == old]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = text[index][: len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    path.write_text("".join(text))
    return index + 1


def export(ref):
    """Snapshot of the committed tree at ref, where the tests run.

    The snapshot is named by its commit, so runs on different commits can go
    side by side and a rerun on the same commit keeps its builds.
    """
    sha = subprocess.run(["git", "rev-parse", "--short=10", ref], cwd=ROOT, capture_output=True,
                         text=True, check=True).stdout.strip()
    tree = WORK / f"tree-{sha}"
    if not tree.exists():
        partial = WORK / f"tree-{sha}.partial"
        shutil.rmtree(partial, ignore_errors=True)
        partial.mkdir(parents=True)
        archive = subprocess.run(["git", "archive", sha], cwd=ROOT, capture_output=True,
                                 check=True)
        subprocess.run(["tar", "-x", "-C", str(partial)], input=archive.stdout, check=True)
        partial.rename(tree)
    return tree


def run_test(tree, test, rtl_root, tag, timeout):
    """Run one test; returns its outcome: passed, failed, build error, time-out or error."""
    report = tree / "build" / f"{tag.replace('/', '_')}.xml"
    report.parent.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, SBR_RTL_ROOT=str(rtl_root), SBR_BUILD_TAG=tag)
    env.setdefault("SBR_BUILD_JOBS", "2")
    try:
        subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
             "--runxfail", f"--junitxml={report}", test],
            cwd=tree, env=env, capture_output=True, text=True, timeout=timeout,
        )
    except subprocess.TimeoutExpired:
        return "time-out"
    if not report.exists():
        return "error"
    cases = ET.parse(report).getroot().iter("testcase")
    outcome = "error"
    for case in cases:
        failure = case.find("failure")
        error = case.find("error")
        detail = ""
        for node in (failure, error):
            if node is not None:
                detail += (node.get("message") or "") + (node.text or "")
        if "Verilator build of" in detail and "failed" in detail:
            return "build error"
        if "TimeoutExpired" in detail:
            return "time-out"
        if failure is not None:
            outcome = "failed"
        elif error is not None or case.find("skipped") is not None:
            return "error"
        elif outcome == "error":
            outcome = "passed"
    return outcome


def run_row(tree, row, baseline, timeout):
    if not row.get("test"):
        return row["id"], "no test named", ""
    if baseline[row["test"]] != "passed":
        return row["id"], "no kill", f"test {baseline[row['test']]} on unmodified RTL"
    copy = WORK / f"{tree.name}-{row['id']}"
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(tree / "rtl", copy / "rtl")
    line = apply(row, copy)
    if line is None:
        return row["id"], "line gone", ""
    note = f"line moved to {line}" if line != int(row["line"]) else ""
    outcome = run_test(tree, row["test"], copy, f"mutants/{row['id']}", timeout)
    verdict = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    return row["id"], verdict, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--ref", default="HEAD")
    args = parser.parse_args()
    selected = list(rows(args.ids))
    tree = export(args.ref)

    # Every named test on the unmodified RTL first
    tests = sorted({row["test"] for row in selected if row.get("test")})
    with ThreadPoolExecutor(args.jobs) as pool:
        outcomes = pool.map(
            lambda test: run_test(tree, test, tree, f"mutants/base-{digest(test)}", args.timeout),
            tests)
        baseline = dict(zip(tests, outcomes))
    for test in tests:
        print(f"unmodified {baseline[test]}: {test}", flush=True)

    results = []
    with ThreadPoolExecutor(args.jobs) as pool:
        for result in pool.map(lambda row: run_row(tree, row, baseline, args.timeout), selected):
            results.append(result)
            print("\t".join(result).rstrip(), flush=True)

    WORK.mkdir(parents=True, exist_ok=True)
    with open(WORK / f"verdicts-{tree.name}.tsv", "a") as handle:
        for result in results:
            handle.write("\t".join(result) + "\n")
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    print(f"{killed} passed, {len(results) - killed} failed")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
