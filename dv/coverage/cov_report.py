#!/usr/bin/env python3
# =============================================================================
# cov_report.py : merge test coverage and apply the limits
# =============================================================================

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

LIMIT = 90.0
UNITS = ["job", "rd", "wr", "ct", "fft", "nci", "cfe", "cm", "thr", "pk", "det", "ang", "dar", "common", "top"]
EXCLUSIONS = "dv/coverage/exclusions.tsv"
KNOWN_UNHIT = "dv/coverage/known_unhit.tsv"


def unit_of(path):
    parts = path.split("/")
    if len(parts) == 2:
        return "top"
    return parts[1]


# A unit testbench's design instance is named as eu_top names it, so its
# cover points count towards the same point as the top-level tests'
def point_name(hier):
    parts = hier.split(".")
    if parts[0] == "tb_top":
        return ".".join(parts[2:])
    if parts[0].startswith("tb_") and len(parts) > 1 and parts[1] in ("u_dut", "dut"):
        return ".".join(["u_" + parts[0][3:]] + parts[2:])
    if parts[0].startswith("tb_") and parts[0] != "tb_common":
        return ".".join(parts[1:])
    return hier


def read_points(path):
    points = []
    for line in open(path):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if match:
            fields = dict(item.split("\002", 1) for item in match.group(1).split("\001") if item)
            points.append((fields, int(match.group(2))))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    failed = False

    # =========================================================================
    # Data of every test, newer than every source
    # =========================================================================

    sources = [p for p in glob.glob("rtl/**/*", recursive=True) if os.path.isfile(p)]
    sources += glob.glob("dv/coverage/*.sv")
    newest = max(os.path.getmtime(p) for p in sources)
    data = []
    for test in args.tests:
        path = f"{args.build}/{test}/coverage.dat"
        if not os.path.exists(path):
            print(f"MISSING  {test}: no {path}, run make test first")
            failed = True
        elif os.path.getmtime(path) < newest:
            print(f"STALE    {test}: {path} is older than the sources")
            failed = True
        else:
            data.append(path)
    if not data:
        print("coverage: FAILED, no coverage data")
        return 1

    os.makedirs(args.out, exist_ok=True)
    merged = f"{args.out}/merged.dat"
    info = f"{args.out}/merged.info"
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", f"{args.out}/annotated", "--annotate-min", "1",
                    merged], check=True, stdout=subprocess.DEVNULL)

    # =========================================================================
    # Exclusions, each with its reason
    # =========================================================================

    line_excl = []
    point_excl = []
    for number, row in enumerate(open(EXCLUSIONS), start=1):
        if not row.strip() or row.startswith("#"):
            continue
        cells = row.rstrip("\n").split("\t")
        if len(cells) != 4 or not cells[3].strip() or cells[0] not in ("line", "point"):
            print(f"{EXCLUSIONS}:{number}: not kind<TAB>where<TAB>what<TAB>reason")
            failed = True
            continue
        (line_excl if cells[0] == "line" else point_excl).append([cells[1], cells[2], 0])

    excluded = set()
    for entry in line_excl:
        path, text = entry[0], entry[1]
        lines = open(path).read().split("\n") if os.path.exists(path) else []
        for index, code in enumerate(lines, start=1):
            if code.split() == text.split():
                excluded.add((path, index))
                entry[2] += 1

    # =========================================================================
    # Lines and branches per unit
    # =========================================================================

    totals = {unit: [0, 0, 0, 0] for unit in UNITS}
    misses = []
    path = None
    keep = False
    for row in open(info):
        row = row.strip()
        if row.startswith("SF:"):
            path = os.path.relpath(row[3:])
            keep = path.startswith("rtl/")
        elif not keep or not row.startswith(("DA:", "BRDA:")):
            continue
        elif row.startswith("DA:"):
            number, hits = (int(x) for x in row[3:].split(",")[:2])
            if (path, number) in excluded:
                continue
            totals[unit_of(path)][0] += 1
            totals[unit_of(path)][1] += hits > 0
            if hits == 0:
                misses.append(f"{path}:{number}")
        else:
            number, _, _, hits = row[5:].split(",")
            if (path, int(number)) in excluded:
                continue
            totals[unit_of(path)][2] += 1
            totals[unit_of(path)][3] += hits not in ("0", "-")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':<10} {'lines':>15} {'%':>6}   {'branches':>15} {'%':>6}")
    overall = [0, 0, 0, 0]
    for unit in UNITS:
        lines, lines_hit, branches, branches_hit = totals[unit]
        overall = [a + b for a, b in zip(overall, totals[unit])]
        line_pct = percent(lines_hit, lines)
        branch_pct = percent(branches_hit, branches)
        flag = ""
        if lines == 0:
            flag = "  no data"
            failed = True
        elif line_pct < LIMIT or branch_pct < LIMIT:
            flag = f"  below {LIMIT:.0f}%"
            failed = True
        name = "eu_" + unit if unit not in ("common", "top") else unit
        print(f"{name:<10} {lines_hit:>7}/{lines:<7} {line_pct:6.1f}   "
              f"{branches_hit:>7}/{branches:<7} {branch_pct:6.1f}{flag}")
    line_pct = percent(overall[1], overall[0])
    branch_pct = percent(overall[3], overall[2])
    print(f"{'overall':<10} {overall[1]:>7}/{overall[0]:<7} {line_pct:6.1f}   "
          f"{overall[3]:>7}/{overall[2]:<7} {branch_pct:6.1f}")
    if line_pct < LIMIT or branch_pct < LIMIT:
        failed = True
    with open(f"{args.out}/lines_missed.txt", "w") as stream:
        stream.write("\n".join(misses) + "\n")

    # =========================================================================
    # Cover points
    # =========================================================================

    counts = {}
    for fields, count in read_points(merged):
        if fields.get("t") == "user":
            name = point_name(fields["h"])
        elif fields.get("t") == "covergroup":
            name = fields["page"].split("/", 1)[1] + "." + fields["h"]
        else:
            continue
        counts[name] = counts.get(name, 0) + count

    # A point listed as not yet reached is named as such, and fails like any
    # other unhit point
    known = {}
    with open(KNOWN_UNHIT) as stream:
        for line in stream:
            if line.strip() and not line.startswith("#"):
                name, reason = line.rstrip("\n").split("\t", 1)
                known[name] = reason

    unhit = 0
    known_unhit = 0
    print(f"\n{'cover point':<64} {'hits':>10}")
    for name in sorted(counts):
        reason = ""
        for entry in point_excl:
            if fnmatch.fnmatchcase(name, entry[0]):
                entry[2] += 1
                reason = "excluded"
        if counts[name] == 0 and not reason:
            if name in known:
                known_unhit += 1
                reason = "UNHIT (known issue)"
            else:
                unhit += 1
                reason = "UNHIT"
        elif name in known:
            reason = "hit, still listed as unhit"
            failed = True
        print(f"{name:<64} {counts[name]:>10}  {reason}")
    for name in sorted(set(known) - set(counts)):
        print(f"known unhit point matches nothing: {name}")
        failed = True
    print(f"{len(counts)} cover points, {unhit + known_unhit} unhit, {known_unhit} of them listed as known issues")
    if unhit or known_unhit or not counts:
        failed = True

    for kind, entries in (("line", line_excl), ("point", point_excl)):
        for where, what, used in entries:
            if used == 0:
                print(f"exclusion matches nothing: {kind} {where} {what}")
                failed = True

    print(f"annotated sources in {args.out}/annotated, missed lines in {args.out}/lines_missed.txt")
    print("coverage: " + ("FAILED" if failed else "PASSED"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
