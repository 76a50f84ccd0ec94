#!/usr/bin/env python3
"""Merge and check the coverage of a test run."""

import argparse
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
GOAL = 90.0
NOT_RTL = ("rtl/sva/", "rtl/formal/")
RECORD = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")


def say(message):
    """Print a progress line."""
    print(f"coverage: {message}", flush=True)


class Failure(Exception):
    """A coverage input is missing or unreadable."""


def read_runs(build):
    """Return the run folders that make test recorded, with whether each writes cover points."""
    folder = build / "coverage" / "runs"
    runs = []
    for record in sorted(folder.glob("*.run")) if folder.is_dir() else []:
        fields = dict(line.split("=", 1) for line in record.read_text().splitlines() if "=" in line)
        if "folder" not in fields:
            raise Failure(f"{record} does not name a run folder")
        runs.append((Path(fields["folder"]), fields.get("cover_points") == "yes"))
    if not runs:
        raise Failure(f"no run recorded coverage under {folder}; run make test first")
    return runs


def merge(runs, build):
    """Merge the runs' Verilator coverage into one file with verilator_coverage."""
    files = []
    for folder, _ in runs:
        data = folder / "coverage.dat"
        if not data.is_file():
            raise Failure(f"{data} is missing, so its run ended early or was built without coverage")
        files.append(str(data))
    merged = build / "coverage" / "merged.dat"
    say(f"merging {len(files)} coverage files with verilator_coverage")
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + files,
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        raise Failure(f"verilator_coverage failed:\n{result.stdout}{result.stderr}")
    annotated = build / "coverage" / "annotated"
    result = subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-points", str(merged)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise Failure(f"verilator_coverage --annotate failed:\n{result.stdout}{result.stderr}")
    return merged


def relative(path):
    """Return a source path relative to the repository, or None for a file outside it."""
    try:
        return Path(path).resolve().relative_to(REPO).as_posix()
    except ValueError:
        return None


def read_points(merged):
    """Return {(file, line, column, type, comment, statement lines): count}, with the instances
    of a module folded."""
    lines = merged.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{merged} has no coverage header")
    points = defaultdict(int)
    for number, text in enumerate(lines[1:], start=2):
        match = RECORD.match(text)
        if not match:
            raise Failure(f"{merged}:{number} cannot be parsed: {text[:80]}")
        fields = dict(item.split("\x02", 1) for item in match["keys"].split("\x01") if "\x02" in item)
        missing = {"f", "l", "t"} - set(fields)
        if missing:
            raise Failure(f"{merged}:{number} lacks the keys {sorted(missing)}")
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
               fields.get("S", fields["l"]))
        points[key] = max(points[key], int(match["count"]))
    return points


def read_exclusions(path):
    """Return the exclusions as (file, line text, reason); every one must give a reason."""
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            raise Failure(f"{path}:{number} must hold a file, a line's text or *, and a reason, split by tabs")
        exclusions.append(tuple(field.strip() for field in fields))
    return exclusions


def excluded_lines(exclusions):
    """Return {file: set of line numbers or None for the whole file} and fail on a stale exclusion."""
    lines = {}
    for file, text, reason in exclusions:
        source = REPO / file
        if not source.is_file():
            raise Failure(f"exclusion of {file} names a missing file")
        if text == "*":
            lines[file] = None
            continue
        found = [number for number, line in enumerate(source.read_text().splitlines(), start=1)
                 if line.strip() == text]
        if len(found) != 1:
            raise Failure(f"exclusion of {file} '{text}' matches {len(found)} lines, not one")
        if lines.get(file, set()) is not None:
            lines.setdefault(file, set()).add(found[0])
    return lines


def unit_of(file):
    """Return the unit of an RTL file: its folder under rtl/, or top."""
    parts = file.split("/")
    return parts[1] if len(parts) > 2 else "top"


def ranges(numbers):
    """Return sorted line numbers as a short text such as 10-12, 40."""
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def statement_lines(spans):
    """Return the line numbers of a Verilator statement span such as 90,92-95."""
    numbers = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        numbers += range(int(first), int(last or first) + 1)
    return numbers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_coverage(points, excluded, out):
    """Report lines and branches per unit and in total; return the two totals in percent.

    A line is a source line that holds a statement of a Verilator line or branch
    point, and it is hit when one of those points is. A branch is every such point
    except the entry of a whole block, that is, an arm of an if, case or ?:.
    """
    line_hits = defaultdict(int)
    branch_points = {}
    for (path, line, column, kind, comment, spans), count in points.items():
        file = relative(path)
        if kind not in ("line", "branch") or file is None or not file.startswith("rtl/") or file.startswith(NOT_RTL):
            continue
        skip = excluded.get(file, set())
        if skip is None or line in skip:
            continue
        for number in statement_lines(spans):
            if number not in skip:
                line_hits[(file, number)] = max(line_hits[(file, number)], count)
        if comment != "block":
            branch_points[(file, line, column, comment)] = count

    units = defaultdict(lambda: [0, 0, 0, 0])
    unhit = defaultdict(set)
    for (file, line), count in line_hits.items():
        units[unit_of(file)][1] += 1
        units[unit_of(file)][0] += count > 0
        if not count:
            unhit[file].add(line)
    for (file, line, _, _), count in branch_points.items():
        units[unit_of(file)][3] += 1
        units[unit_of(file)][2] += count > 0
        if not count:
            unhit[file].add(line)

    out.append("")
    out.append(f"{'Unit':<8} {'Lines':>15} {'%':>7} {'Branches':>15} {'%':>7}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        row = units[unit]
        totals = [a + b for a, b in zip(totals, row)]
        out.append(f"{unit:<8} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):>6.1f}% "
                   f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):>6.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    out.append(f"{'total':<8} {totals[0]:>7}/{totals[1]:<7} {line_total:>6.1f}% "
               f"{totals[2]:>7}/{totals[3]:<7} {branch_total:>6.1f}%")
    if not totals[1]:
        raise Failure("no RTL line point was found; the models were not built with coverage")

    out.append("")
    out.append("Unhit lines and branches, by file (largest first)")
    for file in sorted(unhit, key=lambda name: -len(unhit[name])):
        out.append(f"  {file}: {len(unhit[file])} lines")
        out.append(f"    {ranges(unhit[file])}")
    return line_total, branch_total


def sva_cover_points(points, out):
    """List the cover properties of the bound checkers; return (hit, total)."""
    covers = defaultdict(int)
    for (path, line, _, kind, comment, _), count in points.items():
        file = relative(path)
        if kind == "user" and file and file.startswith("rtl/"):
            name = f"{file}:{line} {comment}"
            covers[name] = max(covers[name], count)
    hit = sum(1 for count in covers.values() if count)
    out.append("")
    out.append(f"SVA cover properties: {hit} of {len(covers)} hit")
    for name in sorted(covers):
        if not covers[name]:
            out.append(f"  unhit: {name}")
    return hit, len(covers)


def test_plan_cover_points(runs, out):
    """Merge the cocotb-coverage files of the top-level runs; return (hit, total)."""
    bins = {}
    for folder, writes_points in runs:
        if not writes_points:
            continue
        files = sorted(folder.glob("coverage_*.xml"))
        if not files:
            raise Failure(f"{folder} holds no coverage_*.xml, so its run ended early")
        for path in files:
            try:
                tree = ElementTree.parse(path)
            except ElementTree.ParseError as error:
                raise Failure(f"{path} cannot be parsed: {error}") from error
            for point in tree.iter():
                if "at_least" not in point.attrib:
                    continue
                for item in point:
                    if "bin" not in item.attrib or "hits" not in item.attrib:
                        raise Failure(f"{path}: bin {item.tag} of {point.attrib['abs_name']} is unreadable")
                    key = (point.attrib["abs_name"], item.attrib["bin"])
                    hit = int(item.attrib["hits"]) >= int(point.attrib["at_least"])
                    bins[key] = bins.get(key, False) or hit
    if not bins:
        raise Failure("no top-level run wrote test-plan cover points")

    groups = defaultdict(lambda: [0, 0])
    for (name, _), hit in bins.items():
        groups[name][1] += 1
        groups[name][0] += hit
    out.append("")
    out.append(f"{'Test-plan cover point':<34} {'Bins hit':>10}")
    for name in sorted(groups):
        out.append(f"{name:<34} {groups[name][0]:>4}/{groups[name][1]:<5}")
    for name in sorted(groups):
        missed = [label for (point, label), hit in sorted(bins.items()) if point == name and not hit]
        if missed:
            out.append(f"  unhit in {name}: {', '.join(missed)}")
    hit = sum(bins.values())
    return hit, len(bins)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="build folder of make test")
    parser.add_argument("--exclusions", type=Path, default=REPO / "dv" / "coverage" / "exclusions.txt")
    args = parser.parse_args()
    build = args.build.resolve()
    out = []
    failures = []
    try:
        runs = read_runs(build)
        say(f"{len(runs)} runs recorded coverage")
        excluded = excluded_lines(read_exclusions(args.exclusions))
        say(f"{len(excluded)} files have exclusions in {args.exclusions.name}")
        points = read_points(merge(runs, build))
        say(f"{len(points)} coverage points after folding instances")
        line_total, branch_total = code_coverage(points, excluded, out)
        sva_hit, sva_total = sva_cover_points(points, out)
    except Failure as failure:
        say(f"FAILED: {failure}")
        return 1
    try:
        plan_hit, plan_total = test_plan_cover_points(runs, out)
    except Failure as failure:
        failures.append(str(failure))
        plan_hit, plan_total = 0, 0

    # Print the figures and keep the whole report with the build
    report = build / "coverage" / "report.txt"
    report.write_text("\n".join(out) + "\n")
    for line in out:
        if not line.startswith("    "):
            print(line, flush=True)
    say(f"report in {report}, annotated sources in {report.parent / 'annotated'}")
    say(f"lines {line_total:.1f}%, branches {branch_total:.1f}% (goal {GOAL:.0f}%), "
        f"SVA cover properties {sva_hit}/{sva_total}, test-plan bins {plan_hit}/{plan_total}")
    if line_total < GOAL or branch_total < GOAL:
        failures.append("line or branch coverage is below the goal")
    if sva_hit < sva_total:
        failures.append(f"{sva_total - sva_hit} SVA cover properties are unhit")
    if plan_hit < plan_total:
        failures.append(f"{plan_total - plan_hit} test-plan bins are unhit")
    for failure in failures:
        say(f"FAILED: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
