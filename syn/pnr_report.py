#!/usr/bin/env python3
"""Layout sign-off table of the units of make pnr, failing on any violation or gap."""

import re
import sys
from pathlib import Path


# Stage logs of a finished flow. A resumed flow reruns only the stages after
# the last finished one, so the sum over the logs counts every stage once.
FLOW_STAGES = (
    "1_1_yosys_canonicalize", "1_2_yosys", "1_synth",
    "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
    "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt", "5_2_route", "5_3_fillcell",
    "6_1_fill", "6_1_merge", "6_report",
)
ROUTE_STAGE = "5_2_route"

# The time tool's line, with minutes:seconds.hundredths under an hour and
# hours:minutes:seconds from an hour on
ELAPSED = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
    r"Peak memory: (\d+)KB\.\s*$", re.M)


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no {path.name}")
    return path.read_text(errors="replace")


def field(text, key, count, source):
    match = re.search(rf"^{key}((?: \S+){{{count}}})\s*$", text, re.M)
    if not match:
        raise Missing(f"no {key} line in {source}")
    return match.group(1).split()


def number(text, source):
    try:
        return float(text)
    except ValueError:
        raise Missing(f"unparsed value '{text}' in {source}") from None


def stage_time(text, source):
    """Wall seconds and peak MB of one stage, in MB of 1,024 KB as in the flow's own table."""
    lines = ELAPSED.findall(text)
    if not lines:
        raise Missing(f"no elapsed time line in {source}")
    if len(lines) > 1:
        raise Missing(f"{len(lines)} elapsed time lines in {source}")
    hours, minutes, seconds, peak = lines[0]
    elapsed = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return elapsed, int(peak) / 1024


def flow_time(logs):
    stages = {stem: stage_time(read(logs / f"{stem}.log"), f"{stem}.log")
              for stem in FLOW_STAGES}
    total = sum(elapsed for elapsed, _ in stages.values())
    return total, stages[ROUTE_STAGE]


def macro_count(stat):
    # Instance lines of the RAM and register-file macros in the synthesis statistics
    return sum(int(count) for count in
               re.findall(r"^\s*(\d+)\s+\S+\s+fake(?:ram|regfile)\w+\s*$", stat, re.M))


def utilization(report_log, source):
    match = re.search(r"^Design area \S+ um\^2 (\d+)% utilization\.", report_log, re.M)
    if not match:
        raise Missing(f"no design area line in {source}")
    return int(match.group(1))


def drc_count(report):
    # The router lists each violation that is left with its own type line.
    return len(re.findall(r"^\s*violation type:", report, re.M))


def unit_figures(work, unit):
    folder = work / unit
    signoff = read(folder / "signoff.log")
    reports = folder / "reports" / "asap7" / unit / "base"
    logs = folder / "logs" / "asap7" / unit / "base"
    drc_report = read(reports / "5_route_drc.rpt")
    seconds, (route_seconds, route_peak) = flow_time(logs)
    macros = macro_count(read(reports / "synth_stat.txt"))
    util = utilization(read(logs / "6_report.log"), "6_report.log")

    cells = int(field(signoff, "PNR_CELLS", 1, "signoff.log")[0])
    nets, routed = (int(x) for x in field(signoff, "PNR_NETS", 2, "signoff.log"))
    parasitics = field(signoff, "PNR_PARASITICS", 1, "signoff.log")[0]
    corners = {}
    for name in ("WC", "BC"):
        # The port reference pin's clock arrival at the corner
        number(field(signoff, f"PNR_IO_LATENCY {name}", 1, "signoff.log")[0], "signoff.log")
        setup, hold = field(signoff, f"PNR_CORNER {name}", 2, "signoff.log")
        corners[name] = (number(setup, "signoff.log"), number(hold, "signoff.log"))
    return dict(cells=cells, macros=macros, util=util, nets=nets, routed=routed, drc=drc_count(drc_report),
                corners=corners, parasitics=parasitics, seconds=round(seconds),
                route_seconds=round(route_seconds), route_peak=round(route_peak))


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    if not units:
        print("no units named")
        return 1

    failed = []
    print(f"{'unit':<20} {'cells':>7} {'macros':>6} {'util %':>6} {'nets':>7} {'routed':>7} {'drc':>4} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} "
          f"{'flow s':>7} {'route s':>7} {'route MB':>8}")
    for unit in units:
        try:
            f = unit_figures(work, unit)
        except Missing as error:
            print(f"{unit:<20} not signed off: {error}")
            failed.append(unit)
            continue

        (setup_wc, hold_wc), (setup_bc, hold_bc) = f["corners"]["WC"], f["corners"]["BC"]
        print(f"{unit:<20} {f['cells']:>7} {f['macros']:>6} {f['util']:>6} {f['nets']:>7} {f['routed']:>7} {f['drc']:>4} "
              f"{setup_wc:>9.1f} {hold_wc:>8.1f} {setup_bc:>9.1f} {hold_bc:>8.1f} "
              f"{f['seconds']:>7} {f['route_seconds']:>7} {f['route_peak']:>8}")

        problems = []
        if f["routed"] != f["nets"]:
            problems.append(f"{f['nets'] - f['routed']} nets unrouted")
        if f["drc"]:
            problems.append(f"{f['drc']} DRC violations")
        if f["parasitics"] != "spef":
            problems.append("timed without extracted parasitics")
        for name, (setup, hold) in f["corners"].items():
            if setup < 0:
                problems.append(f"setup {setup} ps at {name}")
            if hold < 0:
                problems.append(f"hold {hold} ps at {name}")
        if problems:
            print(f"{'':<20} fails: {', '.join(problems)}")
            failed.append(unit)

    if failed:
        print(f"layout sign-off failed: {' '.join(failed)}")
        return 1
    print(f"layout sign-off passed: {' '.join(units)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
