#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
# Only these may report no path, and only in a unit without asynchronous set or clear pins.
ASYNC_CHECKS = ("recovery", "removal")
FLOW_PATH = Path("asap7") / "riverbank" / "base"


class ReportError(Exception):
    pass


def read_signoff(path):
    """Returns routed flag, asynchronous pins, cells, area and {(check, corner): path or None}."""
    if not path.is_file():
        raise ReportError(f"no report {path}")
    result = {"paths": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        where = f"{path}:{number}"
        if not words:
            continue
        if words[0] == "routed" and len(words) == 2 and words[1] in ("0", "1"):
            result["routed"] = words[1] == "1"
        elif words[0] == "async_pins" and len(words) == 2 and words[1].isdigit():
            result["async_pins"] = int(words[1])
        elif words[0] == "cells" and len(words) == 2 and words[1].isdigit():
            result["cells"] = int(words[1])
        elif words[0] == "area" and len(words) == 2 and re.fullmatch(r"[0-9.]+", words[1]):
            result["area"] = float(words[1])
        elif words[0] in CHECKS and len(words) == 6 and words[1] in CORNERS:
            try:
                slack = float(words[2])
                depth = int(words[3])
            except ValueError:
                raise ReportError(f"{where}: cannot parse '{line}'") from None
            result["paths"][(words[0], words[1])] = (slack, depth, words[4], words[5])
        elif words[0] in ASYNC_CHECKS and len(words) == 3 and words[1] in CORNERS and words[2] == "none":
            result["paths"][(words[0], words[1])] = None
        else:
            raise ReportError(f"{where}: cannot parse '{line}'")
    for key in ("routed", "async_pins", "cells", "area"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    for check in CHECKS:
        for corner in CORNERS:
            if (check, corner) not in result["paths"]:
                raise ReportError(f"{path}: no {check} path at corner {corner}")
    return result


def read_violations(path):
    """Returns the number of violations in the router's final DRC report, empty when clean."""
    if not path.is_file():
        raise ReportError(f"no report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif not re.fullmatch(r"\s*(srcs:.*|bbox = \(.*\) - \(.*\) on Layer \S+|)", line):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def check_unit(folder):
    """Prints one table row and returns the list of failures of one unit."""
    unit = folder.name
    violations = read_violations(folder / "reports" / FLOW_PATH / "5_route_drc.rpt")
    try:
        signoff = read_signoff(folder / "reports" / FLOW_PATH / "6_signoff.rpt")
    except ReportError as error:
        # A route with violations stops the flow before its final report.
        raise ReportError(f"{violations} DRC violations, and {error}") from None

    failures = []
    if not signoff["routed"]:
        failures.append("unrouted nets")
    if violations:
        failures.append(f"{violations} DRC violations")
    for (check, corner), path in sorted(signoff["paths"].items()):
        if path is None:
            if signoff["async_pins"]:
                failures.append(f"no {check} path at {corner}, but {signoff['async_pins']} asynchronous set or clear pins")
            continue
        slack, depth, start, end = path
        if slack < 0:
            failures.append(f"{check} at {corner}: slack {slack:.1f} ps, depth {depth}, {start} -> {end}")

    slacks = " ".join(
        f"{'none':>11s}" if signoff["paths"][(check, corner)] is None else f"{signoff['paths'][(check, corner)][0]:11.1f}"
        for corner in CORNERS
        for check in CHECKS
    )
    print(f"{unit:18s} {signoff['cells']:8d} {signoff['area']:10.1f} {violations:5d} {slacks}")
    return failures


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_check.py UNIT_FOLDER...", file=sys.stderr)
        return 2

    header = " ".join(f"{check + '_' + corner:>11s}" for corner in CORNERS for check in CHECKS)
    print(f"{'unit':18s} {'cells':>8s} {'area_um2':>10s} {'drc':>5s} {header}")
    failed = False
    for name in sys.argv[1:]:
        folder = Path(name)
        try:
            failures = check_unit(folder)
        except ReportError as error:
            failures = [str(error)]
        for failure in failures:
            print(f"FAIL {folder.name}: {failure}")
        failed = failed or bool(failures)

    print("FAIL pnr" if failed else f"PASS pnr: {len(sys.argv) - 1} units")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
