#!/usr/bin/env python3
# =============================================================================
# stats_ang.py : angle FFT error power and grid results against NumPy
# =============================================================================

import sys

import numpy as np

FULL_SCALE = 32767.0
BOUND_DB = 80.0
BOUND_POINTS = 128
NEAR_TIE = 1e-3

# Lq truncates five bits below the leading one and rounds its table to 1/256.
# Each magnitude may also be a few LSBs off after the rounded stages.
LQ_BELOW = 12.5
LQ_ABOVE = 1.0
LQ_SLACK_LSB = 6.0
LQ_CHECKED = 1e4


def read_file(path):
    cases, grids = [], []
    with open(path) as handle:
        lines = handle.read().splitlines()
    row = 0
    while row < len(lines):
        head = lines[row].split()
        if head[0] == "case":
            _, kind, points, freq, sat = head
            points = int(points)
            data = np.array([line.split() for line in lines[row + 1 : row + 1 + points]], dtype=float)
            cases.append((kind, points, float(freq), int(sat), data))
            row += 1 + points
        else:
            rows, cols, epts, sat, valid, az, el = (int(v) for v in head[1:8])
            lq = [int(v) for v in head[8:14]]
            cells = rows * cols
            data = np.array([line.split() for line in lines[row + 1 : row + 1 + cells]], dtype=float)
            grid = (data[:, 0] + 1j * data[:, 1]).reshape(rows, cols)
            grids.append((rows, cols, epts, sat, valid, az, el, lq, grid))
            row += 1 + cells
    if not cases or not grids:
        raise SystemExit("no cases read from " + path)
    return cases, grids


def error_db(kind, points, freq, data):
    x = data[:, 0] + 1j * data[:, 1]
    y = data[:, 2] + 1j * data[:, 3]

    # Every stage halves, so the model computes the DFT divided by the size
    reference = np.fft.fft(x) / points
    error = np.mean(np.abs(y - reference) ** 2)
    if kind == "tone":
        signal = np.abs(reference[int(round(freq)) % points]) ** 2
    else:
        signal = FULL_SCALE**2
    if error == 0.0:
        return np.inf
    return 10.0 * np.log10(signal / error)


def lq_ok(code, value):
    if value < LQ_CHECKED:
        return True
    exact = 256.0 * np.log2(value)
    slack = LQ_SLACK_LSB / np.sqrt(value)
    low = exact - LQ_BELOW + 512.0 * np.log2(1.0 - slack)
    high = exact + LQ_ABOVE + 512.0 * np.log2(1.0 + slack)
    return low <= code <= high


def argmax_ok(index, power):
    # The model's bin must be a maximum of the float powers, up to fixed-point error
    return power[index] >= power.max() * (1.0 - NEAR_TIE)


def check_grid(rows, cols, epts, sat, valid, az, el, lq, grid):
    spectrum = np.fft.fft(grid, axis=1) / cols
    power = np.sum(np.abs(spectrum) ** 2, axis=0)
    z = np.zeros(epts, dtype=complex)
    used = min(rows, epts)
    z[:used] = spectrum[:used, az]
    elevation = np.fft.fft(z) / epts
    q = np.abs(elevation) ** 2

    problems = []
    if sat != 0 or valid != 1:
        problems.append(f"sat {sat} valid {valid}")
    if not argmax_ok(az, power):
        problems.append(f"u* {az}, NumPy peak at {int(np.argmax(power))}")
    if not argmax_ok(el, q):
        problems.append(f"v* {el}, NumPy peak at {int(np.argmax(q))}")
    values = [power[(az - 1) % cols], power[az], power[(az + 1) % cols],
              q[(el - 1) % epts], q[el], q[(el + 1) % epts]]
    for index, (code, value) in enumerate(zip(lq, values)):
        if not lq_ok(code, value):
            problems.append(f"Lq {index} is {code}, 256·log2 of NumPy's {value:.1f} is "
                            f"{256.0 * np.log2(max(value, 1e-9)):.1f}")
    return problems


def main():
    cases, grids = read_file(sys.argv[1])
    failed = 0
    worst = {}

    print(f"{'A':>4} {'input':<6} {'freq':>10} {'sat':>4} {'dB':>8}")
    for kind, points, freq, sat, data in cases:
        db = error_db(kind, points, freq, data)
        worst[points] = min(worst.get(points, np.inf), db)
        flag = ""
        if points == BOUND_POINTS and (db < BOUND_DB or sat != 0):
            flag = "  FAIL"
            failed += 1
        print(f"{points:>4} {kind:<6} {freq:>10.4f} {sat:>4} {db:>8.2f}{flag}")

    if worst.keys() != {2, 4, 8, 16, 32, 64, 128}:
        print("missing transform sizes:", sorted(worst))
        failed += 1

    print()
    print("Worst error power below the reference, per transform size")
    print(f"{'A':>4} {'dB':>8}")
    for points in sorted(worst):
        print(f"{points:>4} {worst[points]:>8.2f}")

    print()
    print(f"{'ROWS':>4} {'A':>4} {'E':>3} {'u*':>4} {'v*':>3}  result")
    for rows, cols, epts, sat, valid, az, el, lq, grid in grids:
        problems = check_grid(rows, cols, epts, sat, valid, az, el, lq, grid)
        failed += 1 if problems else 0
        print(f"{rows:>4} {cols:>4} {epts:>3} {az:>4} {el:>3}  {'; '.join(problems) or 'ok'}")

    print()
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
