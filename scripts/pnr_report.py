#!/usr/bin/env python3
"""Layout figures of each unit from the OpenROAD flow's logs and reports."""

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNER_LINES = {
    "slack": re.compile(r"worst slack (max|min) (\w+) (-?[0-9.]+(?:e[+-]?[0-9]+)?)$"),
    "signal": re.compile(r"signal nets ([0-9]+)$"),
    "unrouted": re.compile(r"unrouted nets ([0-9]+)$"),
}
VIOLATIONS = re.compile(r"Number of violations = ([0-9]+)")
DESIGN_AREA = re.compile(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization")
CELL_ROW = re.compile(r"^  (\S.*?)\s+([0-9]+)\s+([0-9.]+)$")
ELAPSED = re.compile(
    r"^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\. .*Peak memory: ([0-9]+)KB\.$"
)
PHYSICAL_ROWS = ("Fill cell", "Tap cell")
COLUMNS = (
    ("unit", "{}"),
    ("cells", "{:,}"),
    ("area um^2", "{:,.0f}"),
    ("routed nets", "{}"),
    ("DRC", "{}"),
    ("WC setup ps", "{:+.1f}"),
    ("WC hold ps", "{:+.1f}"),
    ("BC setup ps", "{:+.1f}"),
    ("BC hold ps", "{:+.1f}"),
    ("wall h:mm", "{}"),
    ("peak GB", "{:.1f}"),
    ("result", "{}"),
)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace").splitlines()


def read_corners(path):
    slack = {}
    nets = {}
    for line in read(path):
        line = line.strip()
        if not line:
            continue
        match = CORNER_LINES["slack"].match(line)
        if match:
            slack[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = CORNER_LINES["signal"].match(line) or CORNER_LINES["unrouted"].match(line)
        if match:
            nets[line.split()[0]] = int(match.group(1))
            continue
        raise ReportError(f"{path}: cannot parse '{line}'")
    for key in (("max", "WC"), ("min", "WC"), ("max", "BC"), ("min", "BC")):
        if key not in slack:
            raise ReportError(f"{path}: no worst {key[0]} slack at {key[1]}")
        if abs(slack[key]) > 1e6:
            raise ReportError(f"{path}: no constrained {key[0]} path at {key[1]}")
    for key in ("signal", "unrouted"):
        if key not in nets:
            raise ReportError(f"{path}: no {key} net count")
    return slack, nets


def read_violations(path):
    counts = [int(match.group(1)) for line in read(path) for match in [VIOLATIONS.search(line)] if match]
    if not counts:
        raise ReportError(f"{path}: no violation count from detailed route")
    return counts[-1]


def read_final(path):
    lines = read(path)
    area = None
    for line in lines:
        match = DESIGN_AREA.match(line)
        if match:
            area = float(match.group(1))
    if area is None:
        raise ReportError(f"{path}: no design area")

    # Read the cell usage table, leaving out fill and tap cells
    try:
        start = max(index for index, line in enumerate(lines) if line.startswith("Cell type report"))
    except ValueError:
        raise ReportError(f"{path}: no cell type report") from None
    rows = {}
    for line in lines[start + 1:]:
        if not line.strip():
            break
        match = CELL_ROW.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse cell type row '{line}'")
        rows[match.group(1)] = int(match.group(2))
        if match.group(1) == "Total":
            break
    if "Total" not in rows:
        raise ReportError(f"{path}: no total in the cell type report")
    cells = rows["Total"] - sum(rows.get(name, 0) for name in PHYSICAL_ROWS)
    return cells, area


def read_run_time(log_dir):
    logs = sorted(path for path in log_dir.glob("[0-9]_*.log") if not path.name.endswith(".tmp.log"))
    if not logs:
        raise ReportError(f"no logs in {log_dir}")
    seconds = 0.0
    peak_kb = 0
    for path in logs:
        times = [match for line in read(path) for match in [ELAPSED.match(line)] if match]
        if not times:
            raise ReportError(f"{path}: no elapsed time")
        for match in times:
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb / 1024 / 1024


def unit_row(work_dir):
    unit = work_dir.name
    base = Path(PLATFORM, f"bandsaw_{unit}", "base")
    logs = work_dir / "logs" / base
    reports = work_dir / "reports" / base

    slack, nets = read_corners(reports / "6_corners.rpt")
    violations = read_violations(logs / "5_2_route.log")
    cells, area = read_final(logs / "6_report.log")
    seconds, peak_gb = read_run_time(logs)

    met = (
        nets["unrouted"] == 0
        and violations == 0
        and min(slack.values()) >= 0
    )
    minutes = round(seconds / 60)
    return (
        unit,
        cells,
        area,
        f"{nets['signal'] - nets['unrouted']}/{nets['signal']}",
        violations,
        slack[("max", "WC")],
        slack[("min", "WC")],
        slack[("max", "BC")],
        slack[("min", "BC")],
        f"{minutes // 60}:{minutes % 60:02d}",
        peak_gb,
        "met" if met else "missed",
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work_dirs", nargs="+", type=Path, help="flow work folder of each unit, named after the unit")
    args = parser.parse_args()

    rows = []
    failed = False
    for work_dir in args.work_dirs:
        print(f"pnr-report: reading {work_dir}", file=sys.stderr)
        try:
            rows.append(unit_row(work_dir))
        except ReportError as error:
            print(f"pnr-report: {work_dir.name}: {error}", file=sys.stderr)
            failed = True

    # Print one row per unit
    cells = [[form.format(value) for (_, form), value in zip(COLUMNS, row)] for row in rows]
    header = [name for name, _ in COLUMNS]
    widths = [max(len(text) for text in column) for column in zip(header, *cells)]
    for line in [header] + cells:
        print("  ".join(text.rjust(width) for text, width in zip(line, widths)))

    missed = [row[0] for row in rows if row[-1] != "met"]
    if missed:
        print(f"pnr-report: missed in {', '.join(missed)}", file=sys.stderr)
    if failed or missed:
        return 1
    print(f"pnr-report: {len(rows)} units met", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
