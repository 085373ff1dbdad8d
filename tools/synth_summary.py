#!/usr/bin/env python3

import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"


class ReportError(Exception):
    pass


# A report that is missing, a line that does not parse or a constraint that
# synthesis could not apply stops the summary, so no figure is ever guessed.
def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def results(text):
    figures = {}
    patterns = {
        "cells": rf"^cells (\d+)$",
        "registers": rf"^registers (\d+)$",
        "area": rf"^area ({NUMBER})$",
        "wns": rf"^worst slack ({NUMBER}|none)$",
        "tns": rf"^total negative slack ({NUMBER})$",
        "cpu": rf"^cpu ({NUMBER}) s$",
        "memory": rf"^peak memory (\d+) MB$",
    }
    for key, pattern in patterns.items():
        found = re.search(pattern, text, re.MULTILINE)
        if not found:
            raise ReportError(f"results.rpt has no line for {key}")
        figures[key] = found.group(1)
    if figures["wns"] == "none":
        raise ReportError("results.rpt: no path was timed")
    return figures


def estimate_paths(text):
    """Paths of the layout estimate: slack, logic depth, start and end."""
    paths = []
    blocks = re.split(r"^(?=Path from )", text, flags=re.MULTILINE)
    for block in blocks[1:]:
        lines = block.splitlines()
        head = re.match(
            rf"Path from (\S+) to (\S+): starts at {NUMBER}, arrives at {NUMBER}, "
            rf"is needed at {NUMBER}, slack ({NUMBER})$",
            lines[0],
        )
        if not head:
            raise ReportError(f"estimate.rpt: cannot parse '{lines[0]}'")
        cells = 0
        for line in lines[2:]:
            if not line.strip():
                break
            if not re.match(rf"^\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+\s+\S+", line):
                raise ReportError(f"estimate.rpt: cannot parse '{line}'")
            cells += 1
        if cells == 0:
            raise ReportError(f"estimate.rpt: path without cells '{lines[0]}'")
        # The first row is the launching register, macro or port driver.
        paths.append((float(head.group(3)), cells - 1, head.group(1), head.group(2)))
    return paths


def timing_paths(text, report):
    """Paths of the netlist timing, in the order of the report."""
    paths = []
    blocks = re.split(r"^(?=Endpoint )", text, flags=re.MULTILINE)
    for block in blocks[1:]:
        lines = block.splitlines()
        end = re.match(rf"Endpoint (\S+), slack ({NUMBER})$", lines[0])
        start = re.match(r"Startpoint (\S+), ", lines[1]) if len(lines) > 1 else None
        if not end or not start:
            raise ReportError(f"{report}: cannot parse '{lines[0]}'")
        arcs = sum(1 for line in lines if " -> " in line)
        # A register or macro start adds its own clock-to-output arc.
        depth = arcs - 1 if "/" in start.group(1) else arcs
        paths.append((float(end.group(2)), depth, start.group(1), end.group(1)))
    return paths


def stage_paths(text):
    counts = re.findall(r"^Stage (\S+): (\d+) registers$", text, re.MULTILINE)
    timed = [name for name, count in counts if int(count) > 0]
    paths = timing_paths(text, "stages.rpt")
    if len(paths) != len(timed):
        raise ReportError(
            f"stages.rpt: {len(timed)} stages have registers but {len(paths)} paths were found")
    return list(zip(timed, paths))


def check_log(text):
    problems = re.findall(r"^Warning: \[SDC-\d+\].*$", text, re.MULTILINE)
    if problems:
        raise ReportError("constraints were not applied as written:\n  " + "\n  ".join(problems))


def path_line(kind, path):
    slack, depth, start, end = path
    return f"{kind} {slack:.1f} {depth} {start} {end}"


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: synth_summary.py FOLDER UNIT BUILD")
    folder, unit, build = Path(sys.argv[1]), sys.argv[2], sys.argv[3]
    summary = folder / "summary.txt"
    summary.unlink(missing_ok=True)
    try:
        log = read(folder, "synth.log")
        check_log(log)
        figures = results(read(folder, "results.rpt"))
        estimate = estimate_paths(read(folder, "estimate.rpt"))
        netlist = timing_paths(read(folder, "paths.rpt"), "paths.rpt")
        stages = stage_paths(read(folder, "stages.rpt"))
    except ReportError as error:
        sys.exit(f"FAIL synthesis summary of {unit}: {error}")
    if not netlist:
        sys.exit(f"FAIL synthesis summary of {unit}: no timed path in paths.rpt")

    # The estimate is empty only where synthesis says that no timed path has
    # logic on it, as in a bare macro wrapper.
    if estimate:
        slack_estimate = f"{min(path[0] for path in estimate):.1f}"
    elif re.search(r"\[FLOW-040\].*no timed path has logic on it", log):
        slack_estimate = "-"
    else:
        sys.exit(f"FAIL synthesis summary of {unit}: estimate.rpt holds no path")

    # Synthesis trades spare time for area, so the estimate sits near zero
    # even where the logic is shallow. The time that a build for speed would
    # spare shows the real headroom; it is given only for a loose clock.
    loose = re.search(r"\[FLOW-041\].*a build for speed would have some (\d+) ps to spare", log)
    headroom = loose.group(1) if loose else "-"

    lines = [
        f"unit {unit}",
        f"build {build}",
        f"cells {figures['cells']}",
        f"registers {figures['registers']}",
        f"area {float(figures['area']):.1f}",
        f"slack_estimate {slack_estimate}",
        f"headroom {headroom}",
        f"wns {float(figures['wns']):.1f}",
        f"tns {float(figures['tns']):.1f}",
        f"warnings {len(re.findall(r'^Warning: ', log, re.MULTILINE))}",
        f"cpu_s {float(figures['cpu']):.0f}",
        f"memory_mb {figures['memory']}",
    ]
    lines += [path_line("path_estimate", path) for path in sorted(estimate)]
    lines += [path_line("path_netlist", path) for path in netlist]
    lines += [path_line(f"stage {name}", path) for name, path in stages]
    summary.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
