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


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return json.loads(path.read_text())


def metric(metrics, name, path):
    if name not in metrics:
        raise ReportError(f"no {name} in {path}")
    return metrics[name]


def read_run_time(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    seconds = None
    memory = None
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"Run time ([0-9.]+) s, peak memory ([0-9]+) kB", line)
        if match:
            seconds = float(match[1])
            memory = int(match[2])
            continue
        match = re.fullmatch(r"Command exited with non-zero status ([0-9]+)", line)
        if match:
            raise ReportError(f"flow exited with status {match[1]}")
        raise ReportError(f"cannot parse '{line}' in {path}")
    if seconds is None:
        raise ReportError(f"no run time in {path}")
    return seconds, memory


def read_part(run, unit):
    logs = run / "logs" / "asap7" / unit / "base"
    reports = run / "reports" / "asap7" / unit / "base"
    result = {}

    # Run time and the largest step's memory
    result["seconds"], result["memory"] = read_run_time(run / "run_time.txt")

    # Final metrics
    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    result["area"] = metric(finish, "finish__design__instance__area__stdcell", finish_path)
    result["cells"] = metric(finish, "finish__design__instance__count__stdcell", finish_path)
    result["macros"] = metric(finish, "finish__design__instance__count__macros", finish_path)

    # Router DRC
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    drc_errors = metric(route, "detailedroute__route__drc_errors", route_path)
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        raise ReportError(f"missing report {drc_report}")
    drc_lines = sum(1 for line in drc_report.read_text().splitlines()
                    if line.startswith("violation type"))
    result["drc"] = max(drc_errors, drc_lines)

    # Corner slack and unrouted nets
    corners_path = run / "corners.rpt"
    if not corners_path.is_file():
        raise ReportError(f"missing report {corners_path}")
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
        raise ReportError(f"cannot parse '{line}' in {corners_path}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {CHECKS[check]} slack for corner {corner} in {corners_path}")
    if unrouted is None:
        raise ReportError(f"no unrouted net count in {corners_path}")
    result["slack"] = slack
    result["unrouted"] = unrouted
    return result


def failures_of(result):
    failures = []
    if result["unrouted"]:
        failures.append(f"{result['unrouted']} unrouted nets")
    if result["drc"]:
        failures.append(f"{result['drc']} router DRC violations")
    for (corner, check), value in sorted(result["slack"].items()):
        if value < 0:
            failures.append(f"negative {CHECKS[check]} slack at {corner}")
    return failures


def print_part(unit, result):
    print(f"Unit {unit}")
    print(f"  Standard-cell area  {result['area']:10.1f} um2")
    print(f"  Standard cells      {result['cells']:10d}")
    print(f"  Macros              {result['macros']:10d}")
    for corner in CORNERS:
        print(f"  {corner} setup WNS        {result['slack'][(corner, 'max')]:10.1f} ps")
        print(f"  {corner} hold WNS         {result['slack'][(corner, 'min')]:10.1f} ps")
    print(f"  Router DRC          {result['drc']:10d}")
    print(f"  Unrouted nets       {result['unrouted']:10d}")
    print(f"  Run time            {result['seconds'] / 60:10.1f} min")
    print(f"  Peak memory         {result['memory'] / 2**20:10.1f} GB")


def print_table(results):
    print()
    print(f"{'Part':<20} {'Cells':>8} {'Area um2':>10} {'WC setup':>9} {'WC hold':>8} "
          f"{'BC setup':>9} {'BC hold':>8} {'Minutes':>8}  Result")
    for unit, (result, failures) in results.items():
        if result is None:
            print(f"{unit:<20} {'':>8} {'':>10} {'':>9} {'':>8} {'':>9} {'':>8} {'':>8}  FAIL")
            continue
        slack = result["slack"]
        print(f"{unit:<20} {result['cells']:8d} {result['area']:10.1f} "
              f"{slack[('WC', 'max')]:9.1f} {slack[('WC', 'min')]:8.1f} "
              f"{slack[('BC', 'max')]:9.1f} {slack[('BC', 'min')]:8.1f} "
              f"{result['seconds'] / 60:8.1f}  {'FAIL' if failures else 'PASS'}")
    laid_out = [result for result, _ in results.values() if result is not None]
    print(f"{'Total':<20} {sum(r['cells'] for r in laid_out):8d} "
          f"{sum(r['area'] for r in laid_out):10.1f}")


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py PNR_DIR UNIT...")
        sys.exit(1)
    pnr_dir = Path(sys.argv[1])
    units = sys.argv[2:]

    # Every part is read and checked before the verdict
    results = {}
    for unit in units:
        try:
            result = read_part(pnr_dir / unit, unit)
        except (ReportError, ValueError) as error:
            print(f"Unit {unit}")
            print(f"  FAIL: {error}")
            results[unit] = (None, [str(error)])
            continue
        failures = failures_of(result)
        print_part(unit, result)
        for failure in failures:
            print(f"  FAIL: {failure}")
        results[unit] = (result, failures)

    if len(units) > 1:
        print_table(results)

    failed = [unit for unit, (_, failures) in results.items() if failures]
    if failed:
        print(f"FAIL: {' '.join(failed)}")
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
