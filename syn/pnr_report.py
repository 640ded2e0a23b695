#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# One table of the routed layout builds
# =============================================================================

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

CORNER_LINE = re.compile(
    r"corner (\S+) (setup|hold) worst (-?[0-9.]+) tns (-?[0-9.]+) failing ([0-9]+) "
    r"from (\S+) to (\S+)$"
)


class ReportError(Exception):
    pass


def build_dirs(root, build):
    unit, variant = build.rsplit("-", 1)
    nickname = f"pbl_{unit}_{variant}"
    base = pathlib.Path(root) / build
    return (
        base / "reports" / "asap7" / nickname / "base",
        base / "logs" / "asap7" / nickname / "base",
    )


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    fields = {}
    timing = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("design", "cells", "macros", "utilization", "routed"):
            if len(words) != 2:
                raise ReportError(f"{path}: cannot parse '{line}'")
            fields[words[0]] = words[1]
            continue
        match = CORNER_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        corner, check = match.group(1), match.group(2)
        timing[(corner, check)] = {
            "worst": float(match.group(3)),
            "tns": float(match.group(4)),
            "failing": int(match.group(5)),
            "from": match.group(6),
            "to": match.group(7),
        }
    for key in ("cells", "macros", "utilization", "routed"):
        if key not in fields:
            raise ReportError(f"{path}: no '{key}' line")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in timing:
                raise ReportError(f"{path}: no {check} line for corner {corner}")
    if fields["routed"] != "1":
        raise ReportError(f"{path}: design is not routed")
    return fields, timing


def read_drc(reports, logs):
    # The router writes its final violations to the report and the count to the
    # stage metrics, and the two must agree.
    metrics = logs / "5_2_route.json"
    if not metrics.is_file():
        raise ReportError(f"missing {metrics}")
    data = json.loads(metrics.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in data:
        raise ReportError(f"{metrics}: no {key}")
    count = int(data[key])
    drc = reports / "5_route_drc.rpt"
    if not drc.is_file():
        raise ReportError(f"missing {drc}")
    listed = sum(1 for line in drc.read_text().splitlines() if line.startswith("violation type:"))
    if listed != count:
        raise ReportError(f"{drc}: {listed} violations listed against {count} in {metrics}")
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("root", help="folder holding one folder per build")
    parser.add_argument("builds", nargs="+")
    args = parser.parse_args()

    header = ["build", "cells", "macros", "util%"]
    for corner in CORNERS:
        for check in CHECKS:
            header += [f"{corner} {check} ws", f"{corner} {check} tns"]
    header += ["DRC", "result"]
    rows = []
    paths = []
    errors = []
    clean = True
    for build in args.builds:
        reports, logs = build_dirs(args.root, build)
        try:
            fields, timing = read_corners(reports / "6_corners.rpt")
            drc = read_drc(reports, logs)
        except (ReportError, ValueError) as error:
            errors.append(f"{build}: {error}")
            continue
        row = [build, fields["cells"], fields["macros"], fields["utilization"]]
        failing = 0
        for corner in CORNERS:
            for check in CHECKS:
                entry = timing[(corner, check)]
                row += [f"{entry['worst']:.1f}", f"{entry['tns']:.1f}"]
                failing += entry["failing"]
        met = failing == 0 and drc == 0
        clean = clean and met
        row += [str(drc), "clean" if met else "fail"]
        rows.append(row)
        for corner, check in (("WC", "setup"), ("BC", "hold")):
            entry = timing[(corner, check)]
            paths.append(f"{build} {corner} {check}: {entry['from']} to {entry['to']}")

    widths = [max(len(str(row[col])) for row in [header] + rows) for col in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).rjust(width) for cell, width in zip(row, widths)))
    if paths:
        print("\nWorst paths")
        for path in paths:
            print(path)
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 0 if clean and not errors else 1


if __name__ == "__main__":
    sys.exit(main())
