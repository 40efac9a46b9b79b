#!/usr/bin/env python3
"""Apply each row of mutants.tsv to a copy of rtl/ and run its test, or its equivalence proof."""

import argparse
import hashlib
import os
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
WAIVERS = Path(__file__).with_name("equivalent.tsv")
WORK = ROOT / "build" / "mutants"
MAX_WAIVED = 2


def digest(text):
    return hashlib.sha1(text.encode()).hexdigest()[:10]


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    fields = lines[0].split("\t")
    return [dict(zip(fields, line.split("\t"))) for line in lines[1:]]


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


RUNNING = set()


def run_group(command, timeout, **options):
    """Run a command in its own process group. Returns its exit code, or None at the time-out.

    At the time-out the whole group is killed, because pytest's Verilator
    builds and eqy's solvers would otherwise outlive it.
    """
    process = subprocess.Popen(command, start_new_session=True, **options)
    RUNNING.add(process.pid)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None
    finally:
        RUNNING.discard(process.pid)


def stop(number, frame):
    """Kill every running group when the runner itself is stopped."""
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + number)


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
    """Run one test; returns passed, failed, build error, time-out or error."""
    name = f"{tag.replace('/', '_')}-{digest(test)}"
    report = tree / "build" / f"{name}.xml"
    report.parent.mkdir(parents=True, exist_ok=True)
    (tree / "build" / "tmp").mkdir(exist_ok=True)
    report.unlink(missing_ok=True)
    env = dict(os.environ, SBR_RTL_ROOT=str(rtl_root), SBR_BUILD_TAG=tag)
    env.setdefault("SBR_BUILD_JOBS", "2")

    # Each run gets its own report and temporary folder even where runs share
    # a build folder, because pytest clears the folder named by --basetemp.
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
               "--runxfail", f"--junitxml={report}",
               f"--basetemp={tree / 'build' / 'tmp' / name}", test]
    with open(report.with_suffix(".log"), "w") as log:
        if run_group(command, timeout, cwd=tree, env=env, stdout=log,
                     stderr=subprocess.STDOUT) is None:
            return "time-out"
    if not report.exists():
        return "error"

    outcome = "error"
    for case in ET.parse(report).getroot().iter("testcase"):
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


def file_list(tree, rtl_root, listing):
    """Absolute file list of the RTL under rtl_root and of the tree's macro models."""
    names = []
    for source, base in (("rtl/sbr_top.f", rtl_root), ("dv/macros/macros.f", tree)):
        for line in (tree / source).read_text().splitlines():
            line = line.split("//")[0].strip()
            if line:
                names.append(str(base / line))
    listing.write_text("\n".join(names) + "\n")
    return listing


def prove_equivalent(tree, row, top, copy, timeout):
    """eqy on the row's module, unmodified RTL as gold and the copy as gate.

    The partitions of each module are grouped into one. Left apart, the LLR
    lane gave about 3,600 partitions and took longer than the time-out.
    """
    folder = WORK / f"{tree.name}-eqy-{row['id']}"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    gold = file_list(tree, tree, folder / "gold.f")
    gate = file_list(tree, copy, folder / "gate.f")
    config = folder / f"{row['id']}.eqy"
    config.write_text(
        f"[gold]\nread_slang -f {gold} --top {top}\nprep -top {top}\n\n"
        f"[gate]\nread_slang -f {gate} --top {top}\nprep -top {top}\n\n"
        "[collect *]\ngroup *\n\n[strategy sat]\nuse sat\ndepth 5\n"
    )
    log = folder / "eqy.log"
    with open(log, "w") as handle:
        code = run_group(["eqy", "-f", "-j", "2", "-d", str(folder / "work"), str(config)],
                         timeout, cwd=folder, stdout=handle, stderr=subprocess.STDOUT)
    if code is None:
        return "time-out"
    text = log.read_text()
    if code == 0 and "DONE (PASS" in text and "proved designs equivalent" in text:
        return "equivalent"
    if "DONE (FAIL" in text:
        return "survived"
    return "error"


def run_row(tree, row, waivers, baseline, timeout):
    """Verdict of one row: killed, equivalent, survived, or one of the errors."""
    copy = WORK / f"{tree.name}-{row['id']}"
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(tree / "rtl", copy / "rtl")
    line = apply(row, copy)
    if line is None:
        return row["id"], "line gone", ""
    note = f"line moved to {line}" if line != int(row["line"]) else ""

    if row["id"] in waivers:
        verdict = prove_equivalent(tree, row, waivers[row["id"]]["top"], copy, timeout)
        return row["id"], verdict, " ".join(["eqy", note]).strip()
    if not row.get("test"):
        return row["id"], "no test named", note
    outcome = baseline[row["test"]].result()
    if outcome != "passed":
        return row["id"], "no kill", f"test {outcome} on unmodified RTL"
    outcome = run_test(tree, row["test"], copy, f"mutants/{row['id']}", timeout)
    return row["id"], {"failed": "killed", "passed": "survived"}.get(outcome, outcome), note


class Outcome:
    """Outcome of an unmodified run, without its time."""

    def __init__(self, future):
        self.future = future

    def result(self):
        return self.future.result()[0]


def timed(function, *args):
    started = time.time()
    return function(*args), time.time() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--ref", default="HEAD")
    args = parser.parse_args()
    started = time.time()
    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, stop)

    table = read_table(TABLE)
    waivers = {row["id"]: row for row in read_table(WAIVERS)}
    selected = [row for row in table if not args.ids or row["id"] in args.ids]
    unknown = sorted(set(args.ids) - {row["id"] for row in table})
    if unknown:
        print(f"not in the table: {' '.join(unknown)}")
        return 1
    tree = export(args.ref)

    # Unmodified runs are queued ahead of every row, so a row that waits on
    # its test's unmodified run never holds a worker that run still needs.
    # They share one build folder, so tests of one harness build it once.
    tests = sorted({row["test"] for row in selected
                    if row.get("test") and row["id"] not in waivers})
    results = []
    with ThreadPoolExecutor(args.jobs) as pool:
        unmodified = {test: pool.submit(timed, run_test, tree, test, tree, "mutants/base",
                                        args.timeout)
                      for test in tests}
        baseline = {test: Outcome(future) for test, future in unmodified.items()}
        rows = [pool.submit(timed, run_row, tree, row, waivers, baseline, args.timeout)
                for row in selected]
        for test in tests:
            outcome, seconds = unmodified[test].result()
            print(f"unmodified {outcome} in {seconds:.0f} s: {test}", flush=True)
        for future in rows:
            result, seconds = future.result()
            results.append(result)
            print("\t".join([*result[:2], f"{seconds:.0f} s", result[2]]).rstrip(), flush=True)

    WORK.mkdir(parents=True, exist_ok=True)
    with open(WORK / f"verdicts-{tree.name}.tsv", "a") as handle:
        for result in results:
            handle.write("\t".join(result) + "\n")

    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    waived = sum(1 for _, verdict, _ in results if verdict == "equivalent")
    survived = sum(1 for _, verdict, _ in results if verdict == "survived")
    errors = len(results) - killed - waived - survived
    print(f"mutants: {killed} killed, {waived} equivalent-waived, {survived} survived, "
          f"{errors} error ({len(results)} rows in {time.time() - started:.0f} s)")
    if len(waivers) > MAX_WAIVED:
        print(f"{len(waivers)} rows waived as equivalent, at most {MAX_WAIVED} allowed")
        return 1
    return 0 if killed + waived == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
