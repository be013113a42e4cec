#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : unit layout results and pass criteria
# =============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = {"max": "setup", "min": "hold"}


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def read_json(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return json.loads(path.read_text())


def metric(metrics, name, path):
    if name not in metrics:
        fail(f"no {name} in {path}")
    return metrics[name]


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py RUN_DIR UNIT")
    run = Path(sys.argv[1])
    unit = sys.argv[2]
    logs = run / "logs" / "asap7" / unit / "base"
    reports = run / "reports" / "asap7" / unit / "base"

    # Final metrics
    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    area = metric(finish, "finish__design__instance__area__stdcell", finish_path)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path)
    macros = metric(finish, "finish__design__instance__count__macros", finish_path)

    # Router DRC
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    drc_errors = metric(route, "detailedroute__route__drc_errors", route_path)
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        fail(f"missing report {drc_report}")
    drc_lines = sum(1 for line in drc_report.read_text().splitlines()
                    if line.startswith("violation type"))

    # Corner slack and unrouted nets
    corners_path = run / "corners.rpt"
    if not corners_path.is_file():
        fail(f"missing report {corners_path}")
    slack = {}
    unrouted = None
    for line in corners_path.read_text().splitlines():
        match = re.fullmatch(r"slack (WC|BC) (max|min) (-?[0-9.]+(?:e[-+]?[0-9]+)?)", line)
        if match:
            slack[(match[1], match[2])] = float(match[3])
            continue
        match = re.fullmatch(r"unrouted ([0-9]+)", line)
        if match:
            unrouted = int(match[1])
            continue
        fail(f"cannot parse '{line}' in {corners_path}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                fail(f"no {CHECKS[check]} slack for corner {corner} in {corners_path}")
    if unrouted is None:
        fail(f"no unrouted net count in {corners_path}")

    # Results
    print(f"Unit {unit}")
    print(f"  Standard-cell area  {area:10.1f} um2")
    print(f"  Standard cells      {cells:10d}")
    print(f"  Macros              {macros:10d}")
    for corner in CORNERS:
        print(f"  {corner} setup WNS        {slack[(corner, 'max')]:10.1f} ps")
        print(f"  {corner} hold WNS         {slack[(corner, 'min')]:10.1f} ps")
    print(f"  Router DRC          {drc_errors:10d}")
    print(f"  Unrouted nets       {unrouted:10d}")

    failures = []
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc_errors or drc_lines:
        failures.append(f"{max(drc_errors, drc_lines)} router DRC violations")
    for (corner, check), value in sorted(slack.items()):
        if value < 0:
            failures.append(f"negative {CHECKS[check]} slack at {corner}")
    if failures:
        fail(", ".join(failures))
    print("PASS")


if __name__ == "__main__":
    main()
