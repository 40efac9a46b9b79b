#!/usr/bin/env python3
"""Layout sign-off table of the units of make pnr, failing on any violation or gap."""

import re
import sys
from pathlib import Path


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


def drc_count(report):
    # The router lists each violation that is left with its own type line.
    return len(re.findall(r"^\s*violation type:", report, re.M))


def unit_figures(work, unit):
    folder = work / unit
    signoff = read(folder / "signoff.log")
    drc_report = read(folder / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt")
    run_time = field(read(folder / "run_time"), "seconds", 1, "run_time")[0]

    cells = int(field(signoff, "PNR_CELLS", 1, "signoff.log")[0])
    nets, routed = (int(x) for x in field(signoff, "PNR_NETS", 2, "signoff.log"))
    parasitics = field(signoff, "PNR_PARASITICS", 1, "signoff.log")[0]
    corners = {}
    for name in ("WC", "BC"):
        # The port clock's latency of the corner, set before its slacks
        number(field(signoff, f"PNR_IO_LATENCY {name}", 1, "signoff.log")[0], "signoff.log")
        setup, hold = field(signoff, f"PNR_CORNER {name}", 2, "signoff.log")
        corners[name] = (number(setup, "signoff.log"), number(hold, "signoff.log"))
    return dict(cells=cells, nets=nets, routed=routed, drc=drc_count(drc_report),
                corners=corners, seconds=int(run_time), parasitics=parasitics)


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    if not units:
        print("no units named")
        return 1

    failed = []
    print(f"{'unit':<20} {'cells':>7} {'nets':>7} {'routed':>7} {'drc':>4} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'time s':>7}")
    for unit in units:
        try:
            f = unit_figures(work, unit)
        except Missing as error:
            print(f"{unit:<20} not signed off: {error}")
            failed.append(unit)
            continue

        (setup_wc, hold_wc), (setup_bc, hold_bc) = f["corners"]["WC"], f["corners"]["BC"]
        print(f"{unit:<20} {f['cells']:>7} {f['nets']:>7} {f['routed']:>7} {f['drc']:>4} "
              f"{setup_wc:>9.1f} {hold_wc:>8.1f} {setup_bc:>9.1f} {hold_bc:>8.1f} "
              f"{f['seconds']:>7}")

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
