#!/usr/bin/env python3
"""Print the layout figures of each unit from the reports of laypnr and eqcheck."""

import argparse
import hashlib
import json
import re
import sys
from pathlib import Path

CHECKS = ("setup", "hold")
ELECTRICAL = ("finish__timing__drv__max_slew", "finish__timing__drv__max_cap",
              "finish__timing__drv__max_fanout")
ROUTE_FAULTS = ("detailedroute__route__drc_errors", "detailedroute__route__drc_errors_not_counted",
                "detailedroute__flow__errors__count")
SLACK_LINE = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$")
NOISE_LINE = re.compile(r"^(\[(WARNING|INFO) [A-Z]+-\d+\].*|Group\s+Slack|-+|)$")


class ReportError(Exception):
    pass


def read_json(path):
    try:
        with open(path) as handle:
            return json.load(handle)
    except FileNotFoundError:
        raise ReportError(f"missing {path}") from None
    except json.JSONDecodeError as error:
        raise ReportError(f"unreadable {path}: {error}") from None


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"no {key} in {path}")
    return data[key]


def corner_slacks(path, corners):
    """Worst slack by (corner, check) from the report that syn/corner_slack.tcl writes."""
    try:
        lines = Path(path).read_text().splitlines()
    except FileNotFoundError:
        raise ReportError(f"missing {path}") from None
    slacks = {}
    current = None
    for number, line in enumerate(lines, 1):
        line = line.strip()
        words = line.split()
        if len(words) == 3 and words[0] == "corner" and words[2] in CHECKS:
            current = (words[1], words[2])
            if current in slacks:
                raise ReportError(f"{path}:{number}: {words[1]} {words[2]} given twice")
            slacks[current] = None
        elif NOISE_LINE.match(line):
            continue
        elif (match := SLACK_LINE.match(line)) and current is not None:
            slack = float(match.group(2))
            known = slacks[current]
            slacks[current] = slack if known is None else min(known, slack)
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for corner in corners:
        for check in CHECKS:
            if slacks.get((corner, check)) is None:
                raise ReportError(f"{path}: no {check} slack at corner {corner}")
    return slacks


def constraint_findings(path):
    """Lines of the constraint check (syn/corner_slack.tcl), which prints findings only."""
    try:
        lines = Path(path).read_text().splitlines()
    except FileNotFoundError:
        raise ReportError(f"missing {path}") from None
    return [line.strip() for line in lines if line.strip()]


def file_digest(path):
    try:
        return hashlib.sha256(Path(path).read_bytes()).hexdigest()
    except FileNotFoundError:
        raise ReportError(f"missing {path}") from None


def unit_row(unit, args):
    base = Path(args.pnr_dir) / unit
    logs = base / "logs" / args.platform / unit / args.variant
    reports = base / "reports" / args.platform / unit / args.variant
    results = base / "results" / args.platform / unit / args.variant
    eq_dir = Path(args.eq_dir) / unit

    final_path = logs / "6_report.json"
    final = read_json(final_path)
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    slacks = corner_slacks(reports / "6_corners.rpt", args.corners)

    # The corner report must agree with the flow's own worst slack
    for check in CHECKS:
        flow_worst = float(metric(final, f"finish__timing__{check}__ws", final_path))
        corner_worst = min(slacks[(corner, check)] for corner in args.corners)
        if abs(flow_worst - corner_worst) > 0.01:
            raise ReportError(
                f"worst {check} slack {flow_worst:.2f} in {final_path} "
                f"but {corner_worst:.2f} over the corners"
            )

    verdict = None
    if not args.no_eq:
        eq_path = eq_dir / "report.json"
        eq = read_json(eq_path)
        verdict = metric(eq, "verdict", eq_path)
        if metric(eq, "exit_code", eq_path) != 0 and verdict == "EQUIVALENT":
            raise ReportError(f"{eq_path}: verdict {verdict} with exit code {eq['exit_code']}")
        if file_digest(eq_dir / "in" / "net.v") != file_digest(results / "6_final.v"):
            raise ReportError(f"{eq_dir}: the check was run on another netlist than {results}/6_final.v")

    return {
        "unit": unit,
        "cells": int(metric(final, "finish__design__instance__count__stdcell", final_path)),
        "area": float(metric(final, "finish__design__instance__area__stdcell", final_path)),
        "slacks": slacks,
        "violations": sum(int(metric(route, key, route_path)) for key in ROUTE_FAULTS),
        "antenna": int(metric(route, "detailedroute__antenna__violating__nets", route_path)),
        "electrical": sum(int(metric(final, key, final_path)) for key in ELECTRICAL),
        "constraints": constraint_findings(reports / "6_constraints.rpt"),
        "verdict": verdict,
    }


def misses(row, corners):
    found = []
    for corner in corners:
        for check in CHECKS:
            if row["slacks"][(corner, check)] < 0:
                found.append(f"{check} at {corner}")
    if row["violations"] > 0:
        found.append("router violations")
    if row["antenna"] > 0:
        found.append("antenna rules")
    if row["electrical"] > 0:
        found.append("slew, load or fan-out limits")
    if row["constraints"]:
        found.append(f"constraints ({row['constraints'][0]})")
    if row["verdict"] is not None and row["verdict"] != "EQUIVALENT":
        found.append("equivalence")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("units", nargs="+")
    parser.add_argument("--pnr-dir", required=True)
    parser.add_argument("--eq-dir", required=True)
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--rst", action="store_true", help="print an RST list-table")
    parser.add_argument("--no-eq", action="store_true", help="leave out the equivalence report")
    args = parser.parse_args()

    rows = []
    failures = []
    for unit in args.units:
        try:
            rows.append(unit_row(unit, args))
        except ReportError as error:
            failures.append(f"{unit}: {error}")

    header = ["unit", "cells", "area (um2)"]
    header += [f"{check} {corner} (ps)" for check in CHECKS for corner in args.corners]
    header += ["router violations", "antenna nets"]
    if not args.no_eq:
        header.append("equivalence")
    table = []
    for row in rows:
        cells = [row["unit"], f"{row['cells']:,}", f"{row['area']:,.1f}"]
        cells += [f"{row['slacks'][(corner, check)]:.1f}" for check in CHECKS for corner in args.corners]
        cells += [str(row["violations"]), str(row["antenna"])]
        if not args.no_eq:
            cells.append(row["verdict"].lower())
        table.append(cells)

    if args.rst:
        print(".. list-table::\n   :header-rows: 1\n")
        for cells in [header] + table:
            print("\n".join(("   * - " if index == 0 else "     - ") + cell for index, cell in enumerate(cells)))
    else:
        widths = [max(len(cells[column]) for cells in [header] + table) for column in range(len(header))]
        for cells in [header] + table:
            print("  ".join(cell.rjust(width) if index else cell.ljust(width)
                            for index, (cell, width) in enumerate(zip(cells, widths))))

    for row in rows:
        missed = misses(row, args.corners)
        if missed:
            failures.append(f"{row['unit']}: misses {', '.join(missed)}")
    for failure in failures:
        print(failure, file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
