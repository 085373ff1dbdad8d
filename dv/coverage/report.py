#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

# Point types that the coverage build turns on. Any other type in the data
# means the build or the data is not what this report was written for.
LINE_TYPES = {"line", "branch"}
USER_TYPE = "user"

RECORD = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")


class ParseError(Exception):
    pass


# DATA
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        header = data.readline().rstrip("\n")
        if not header.startswith("# SystemC::Coverage-"):
            raise ParseError(f"{path}:1: not a coverage data file ({header!r})")
        for number, text in enumerate(data, start=2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = RECORD.match(text)
            if not match:
                raise ParseError(f"{path}:{number}: cannot parse {text[:80]!r}")
            keys = {}
            for field in match.group("keys").split("\x01"):
                if not field:
                    continue
                key, separator, value = field.partition("\x02")
                if not separator:
                    raise ParseError(f"{path}:{number}: field without a value {field!r}")
                keys[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in keys:
                    raise ParseError(f"{path}:{number}: point without key {key!r}")
            if keys["t"] not in LINE_TYPES and keys["t"] != USER_TYPE:
                raise ParseError(f"{path}:{number}: unexpected point type {keys['t']!r}")
            try:
                keys["l"] = int(keys["l"])
                keys["lines"] = source_lines(keys.get("S", ""))
            except ValueError:
                raise ParseError(f"{path}:{number}: bad line numbers in {text[:80]!r}")
            keys["count"] = int(match.group("count"))
            points.append(keys)
    return points


def source_lines(ranges):
    lines = set()
    for part in filter(None, ranges.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# EXCLUSIONS
class Exclusion:
    def __init__(self, where, pattern, line, text, reason):
        self.where = where
        self.pattern = pattern
        self.line = line
        self.text = text
        self.reason = reason
        self.used = 0


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, start=1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != 4 or not fields[3].strip():
                raise ParseError(f"{path}:{number}: want file, line, text and reason separated by tabs")
            pattern, line, source, reason = fields
            where = f"{path}:{number}"
            if line == "*":
                exclusions.append(Exclusion(where, pattern, None, None, reason))
            elif line.isdigit() and source:
                exclusions.append(Exclusion(where, pattern, int(line), source, reason))
            else:
                raise ParseError(f"{path}:{number}: line must be a number with its text, or * for whole files")
    return exclusions


# A row holds the text of its line. When edits above it move that text, the
# row follows it to the nearest line that still holds it.
def place_exclusions(exclusions, root):
    for exclusion in exclusions:
        if exclusion.line is None:
            continue
        path = os.path.join(root, exclusion.pattern)
        if not os.path.isfile(path):
            raise ParseError(f"{exclusion.where}: no file {exclusion.pattern}")
        with open(path, encoding="utf-8") as source:
            lines = source.read().split("\n")
        holders = [n for n, text in enumerate(lines, start=1) if exclusion.text in text]
        if not holders:
            raise ParseError(f"{exclusion.where}: {exclusion.pattern} no longer holds {exclusion.text!r}")
        nearest = min(holders, key=lambda n: abs(n - exclusion.line))
        if nearest != exclusion.line:
            print(f"MOVED exclusion {exclusion.where} {exclusion.pattern}:{exclusion.line} to line {nearest}")
            exclusion.line = nearest


def excluded_by(point, exclusions):
    for exclusion in exclusions:
        if exclusion.line is None:
            if fnmatch.fnmatch(point["f"], exclusion.pattern):
                return exclusion
        elif point["f"] == exclusion.pattern and point["l"] == exclusion.line:
            return exclusion
    return None


# FIGURES
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point report of merged coverage data")
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--source", default="rtl/", help="files counted, by path prefix")
    parser.add_argument("--cover-source", action="append", default=[],
                        help="path prefix of files whose cover points are listed")
    parser.add_argument("--min-lines", type=float, default=90.0)
    parser.add_argument("--min-branches", type=float, default=90.0)
    parser.add_argument("--misses", help="file for the list of missed lines and branches")
    parser.add_argument("--root", default=".")
    options = parser.parse_args()

    try:
        points = read_points(options.data)
        exclusions = read_exclusions(options.exclusions)
        place_exclusions(exclusions, options.root)
    except (OSError, ParseError, UnicodeDecodeError) as error:
        print(f"FAIL coverage report: {error}")
        return 1
    if not points:
        print(f"FAIL coverage report: {options.data} holds no points")
        return 1

    # Points of one source place from several builds, tests or instances add
    # up, so a line or an arm counts as hit when any run reached it.
    merged = {}
    for point in points:
        key = (point["f"], point["l"], point.get("n", ""), point["t"], point["o"], point.get("S", ""))
        if key in merged:
            merged[key]["count"] += point["count"]
        else:
            merged[key] = dict(point)

    line_count = defaultdict(dict)  # file -> line -> highest count
    branch_hit = defaultdict(int)
    branch_total = defaultdict(int)
    missed_branches = []
    cover_points = []
    for point in merged.values():
        name = point["f"]
        if point["t"] == USER_TYPE:
            if any(name.startswith(prefix) for prefix in options.cover_source):
                cover_points.append(point)
            continue
        if not name.startswith(options.source):
            continue
        exclusion = excluded_by(point, exclusions)
        if exclusion:
            exclusion.used += 1
            continue
        for line in point["lines"]:
            line_count[name][line] = max(line_count[name].get(line, 0), point["count"])
        if point["o"] != "block":
            branch_total[name] += 1
            if point["count"]:
                branch_hit[name] += 1
            else:
                missed_branches.append((name, point["l"], point["o"]))

    status = 0
    for exclusion in exclusions:
        if not exclusion.used:
            print(f"FAIL coverage report: exclusion {exclusion.where} matches no point")
            status = 1

    # PER FILE
    files = sorted(set(line_count) | set(branch_total))
    if not files:
        print(f"FAIL coverage report: no points under {options.source}")
        return 1
    width = max(len(name) for name in files)
    print(f"{'file':<{width}}  {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}")
    total_lines = total_lines_hit = total_branches = total_branches_hit = 0
    missed_lines = []
    for name in files:
        counts = line_count[name]
        hit = sum(1 for count in counts.values() if count)
        missed_lines += [(name, line) for line, count in sorted(counts.items()) if not count]
        total_lines += len(counts)
        total_lines_hit += hit
        total_branches += branch_total[name]
        total_branches_hit += branch_hit[name]
        print(f"{name:<{width}}  {f'{hit}/{len(counts)}':>13} {percent(hit, len(counts)):6.1f}  "
              f"{f'{branch_hit[name]}/{branch_total[name]}':>13} "
              f"{percent(branch_hit[name], branch_total[name]):6.1f}")
    line_percent = percent(total_lines_hit, total_lines)
    branch_percent = percent(total_branches_hit, total_branches)
    print(f"{'total':<{width}}  {f'{total_lines_hit}/{total_lines}':>13} {line_percent:6.1f}  "
          f"{f'{total_branches_hit}/{total_branches}':>13} {branch_percent:6.1f}")
    print(f"{sum(exclusion.used for exclusion in exclusions)} points excluded by "
          f"{len(exclusions)} rows of {options.exclusions}")

    if options.misses:
        with open(options.misses, "w", encoding="utf-8") as misses:
            for name, line in missed_lines:
                misses.write(f"line {name}:{line}\n")
            for name, line, kind in sorted(missed_branches):
                misses.write(f"branch {name}:{line} {kind}\n")
        print(f"{len(missed_lines)} missed lines and {len(missed_branches)} missed branches listed in {options.misses}")

    # COVER POINTS
    if options.cover_source:
        print()
        print("cover points")
        if not cover_points:
            print(f"FAIL coverage report: no cover points under {', '.join(options.cover_source)}")
            status = 1
        for point in sorted(cover_points, key=lambda p: (p["f"], p["l"])):
            label = point["o"]
            print(f"{point['count']:>10}  {point['f']}:{point['l']}  {label}")
            if not point["count"]:
                print(f"FAIL cover point {point['f']}:{point['l']} {label} was never reached")
                status = 1

    if line_percent < options.min_lines:
        print(f"FAIL line coverage {line_percent:.1f} % is below {options.min_lines:g} %")
        status = 1
    if branch_percent < options.min_branches:
        print(f"FAIL branch coverage {branch_percent:.1f} % is below {options.min_branches:g} %")
        status = 1
    if status == 0:
        print(f"PASS coverage: lines {line_percent:.1f} %, branches {branch_percent:.1f} %")
    return status


if __name__ == "__main__":
    sys.exit(main())
