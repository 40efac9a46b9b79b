#!/usr/bin/env python3
"""Merge the coverage counts of a make coverage run and report rtl/ line,
branch and cover-point figures against the targets."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.tsv"
COVER_SOURCES = sorted((ROOT / "dv" / "cover").glob("tb_cover_*.sv"))

# Cover points of the test plan, by the item they belong to
PLAN = {
    "modes": ["c_mode_one", "c_mode_two", "c_mode_three"],
    "mode changes": ["c_mode_change_one_to_two", "c_mode_change_two_to_one",
                     "c_mode_change_to_three", "c_mode_change_from_three"],
    "errors and aborts": ["c_sync_fail", "c_abort_lock", "c_abort_servo", "c_abort_overflow",
                          "c_abort_read_gate", "c_command_queue_empty",
                          "c_neighbor_error_response", "c_apriori_discard", "c_retry_reject",
                          "c_reader_failed", "c_capture_error_response", "c_capture_overrun",
                          "c_apb_slverr"],
    "backpressure": ["c_backpressure_llr", "c_backpressure_apriori",
                     "c_backpressure_axi_read_address", "c_backpressure_axi_write_address",
                     "c_backpressure_axi_write_data"],
    "resets in mid-traffic": ["c_hard_reset_mid_traffic", "c_soft_reset_mid_traffic"],
    "iterations and retries": ["c_iteration_pass", "c_retry_pass", "c_retry_command",
                               "c_retry_release"],
    "defects": ["c_asperity", "c_dropout", "c_reader_fallback", "c_reader_fallback_mid_sector"],
    "late K": ["c_k_late_at_sync", "c_bmu_waits_for_k"],
}


class ReportError(Exception):
    pass


def parse_point(text):
    """Fields of one point key: \\001 starts a key and \\002 its value."""
    fields = {}
    for item in text.split("\001")[1:]:
        key, _, value = item.partition("\002")
        fields[key] = value
    return fields


def read_counts(path):
    points = []
    with open(path) as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ReportError(f"{path}: not a coverage file")
        for number, line in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                raise ReportError(f"{path}:{number}: line not understood")
            points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def rtl_name(path):
    """rtl/ path of a source, or None for testbench and macro models. Mutant
    runs build from a copy of rtl/, so only the last two parts are used."""
    parts = Path(path).parts
    if len(parts) >= 2 and parts[-2] == "rtl":
        return f"rtl/{parts[-1]}"
    return None


def read_exclusions():
    """(file, first line, last line, text, reason) of every exclusion. A row
    whose first line no longer holds its text is an error, so an exclusion
    cannot drift onto other code."""
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        cells = line.split("\t")
        if len(cells) != 4 or not cells[3].strip():
            raise ReportError(f"{EXCLUSIONS.name}:{number}: needs file, lines, text and reason")
        name, span, text, reason = cells
        first, _, last = span.partition("-")
        first, last = int(first), int(last or first)
        source = (ROOT / name).read_text().splitlines()
        if first > len(source) or text.strip() not in source[first - 1]:
            raise ReportError(f"{EXCLUSIONS.name}:{number}: line {first} of {name} no longer "
                              f"holds '{text.strip()}'")
        rows.append((name, first, last, text, reason))
    return rows


def excluded(rows, name, line):
    return any(name == row[0] and row[1] <= line <= row[2] for row in rows)


def cover_names():
    """Every cover label written in the cover modules."""
    names = []
    for path in COVER_SOURCES:
        names += re.findall(r"^\s*(c_\w+)\s*:", path.read_text(), re.M)
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, required=True, help="folder of the runs' .dat files")
    parser.add_argument("--out", type=Path, required=True, help="folder for the merged files")
    parser.add_argument("--annotate", action="store_true",
                        help="also write annotated sources, which takes minutes")
    args = parser.parse_args()

    runs = sorted(args.data.glob("*.dat")) if args.data.is_dir() else []
    if not runs:
        raise ReportError(f"no coverage data in {args.data}")
    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    # The lcov file and annotated sources are for reading; the figures below
    # come from the merged counts
    commands = [["verilator_coverage", "--write", str(merged), *map(str, runs)],
                ["verilator_coverage", "--write-info", str(args.out / "merged.info"), str(merged)]]
    if args.annotate:
        commands.append(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                         "--annotate-min", "1", str(merged)])
    for command in commands:
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise ReportError(f"{command[0]} {command[1]} failed:\n{result.stderr[-2000:]}")

    exclusions = read_exclusions()
    used_exclusions = set()

    # A point is one Verilator block or branch arm at a source position, hit
    # when any instance in any run counted it
    counts = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in read_counts(merged):
        kind = fields.get("t")
        if kind == "user":
            covers[fields.get("o", "")] += count
            continue
        if kind not in ("line", "branch"):
            continue
        name = rtl_name(fields["f"])
        if name is None:
            continue
        line = int(fields["l"])
        key = (name, kind, line, fields.get("n", ""), fields.get("o", ""))
        counts[key] += count

    totals = {kind: [0, 0] for kind in ("line", "branch")}
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for (name, kind, line, column, comment), count in sorted(counts.items()):
        for row in exclusions:
            if name == row[0] and row[1] <= line <= row[2]:
                used_exclusions.add(row)
        if excluded(exclusions, name, line):
            continue
        totals[kind][1] += 1
        per_file[name][kind][1] += 1
        if count:
            totals[kind][0] += 1
            per_file[name][kind][0] += 1
        else:
            missed.append(f"{name}:{line} {kind} {comment}")

    # Files of wiring and continuous assignments alone have no points
    design = [line.split("//")[0].strip() for line in (ROOT / "rtl" / "sbr_top.f").read_text()
              .splitlines()]
    design = [f for f in design if f.startswith("rtl/") and not f.endswith("_pkg.sv")]
    pointless = [f for f in design if f not in per_file]

    lines = []
    lines.append(f"coverage of rtl/ over {len(runs)} runs")
    lines.append("")
    lines.append(f"{'file':40} {'line points':>16} {'branch points':>16}")
    for name in sorted(per_file, key=lambda n: percent(*per_file[n]["line"])):
        figures = per_file[name]
        lines.append(f"{name:40} {'%d/%d' % tuple(figures['line']):>10} "
                     f"{percent(*figures['line']):5.1f} "
                     f"{'%d/%d' % tuple(figures['branch']):>10} "
                     f"{percent(*figures['branch']):5.1f}")
    lines.append("")
    lines.append("cover points")
    found = cover_names()
    planned = [name for group in PLAN.values() for name in group]
    for name in sorted(set(found) - set(planned)):
        raise ReportError(f"cover point {name} is in no test-plan group")
    for name in sorted(set(planned) - set(found)):
        raise ReportError(f"test-plan cover point {name} is not written in the cover modules")
    cover_missed = []
    for group, names in PLAN.items():
        lines.append(f"  {group}")
        for name in names:
            hits = covers.get(name, 0)
            lines.append(f"    {name:38} {'hit' if hits else 'MISSED':6} {hits}")
            if not hits:
                cover_missed.append(name)
    lines.append("")
    for row in exclusions:
        if row not in used_exclusions:
            lines.append(f"exclusion matches no point: {row[0]} {row[1]}-{row[2]}")
    lines.append(f"exclusions: {len(exclusions)} rows, {len(used_exclusions)} matching points")
    if pointless:
        lines.append(f"files without points: {' '.join(pointless)}")

    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    lines.append(f"coverage line {line_figure:.1f} % ({totals['line'][0]}/{totals['line'][1]}), "
                 f"target {LINE_TARGET:.0f} %")
    lines.append(f"coverage branch {branch_figure:.1f} % "
                 f"({totals['branch'][0]}/{totals['branch'][1]}), target {BRANCH_TARGET:.0f} %")
    lines.append(f"coverage cover points {len(planned) - len(cover_missed)} of {len(planned)} hit"
                 + (f", missed: {' '.join(cover_missed)}" if cover_missed else ""))

    (args.out / "missed.txt").write_text("\n".join(missed) + "\n")
    text = "\n".join(lines) + "\n"
    (args.out / "report.txt").write_text(text)
    print(text, end="")
    print(f"unhit points listed in {args.out / 'missed.txt'}")

    failed = (line_figure < LINE_TARGET or branch_figure < BRANCH_TARGET or cover_missed
              or not totals["line"][1] or not totals["branch"][1])
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError) as error:
        print(f"coverage report failed: {error}", file=sys.stderr)
        sys.exit(1)
