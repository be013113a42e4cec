#!/usr/bin/env python3
# =============================================================================
# stats_fft.py : fixed-point FFT error power against NumPy
# =============================================================================

import sys

import numpy as np

FULL_SCALE = 32767.0
BOUND_DB = 80.0
BOUND_POINTS = 512


def read_cases(path):
    cases = []
    with open(path) as handle:
        lines = handle.read().splitlines()
    row = 0
    while row < len(lines):
        _, kind, points, freq, sat = lines[row].split()
        points = int(points)
        data = np.array([line.split() for line in lines[row + 1 : row + 1 + points]], dtype=float)
        cases.append((kind, points, float(freq), int(sat), data))
        row += 1 + points
    if not cases:
        raise SystemExit("no cases read from " + path)
    return cases


def error_db(kind, points, freq, data):
    x = data[:, 0] + 1j * data[:, 1]
    y = data[:, 2] + 1j * data[:, 3]

    # Every stage halves, so the model computes the DFT divided by D
    reference = np.fft.fft(x) / points
    error = np.mean(np.abs(y - reference) ** 2)

    # Tones against their own bin, random lines against a full-scale tone's bin
    if kind == "tone":
        signal = np.abs(reference[int(round(freq)) % points]) ** 2
    else:
        signal = FULL_SCALE**2
    if error == 0.0:
        return np.inf
    return 10.0 * np.log10(signal / error)


def main():
    cases = read_cases(sys.argv[1])
    failed = 0
    worst = {}

    print(f"{'D':>4} {'input':<6} {'freq':>10} {'sat':>4} {'dB':>8}")
    for kind, points, freq, sat, data in cases:
        db = error_db(kind, points, freq, data)
        worst[points] = min(worst.get(points, np.inf), db)
        flag = ""
        if points == BOUND_POINTS and db < BOUND_DB:
            flag = "  FAIL"
            failed += 1
        print(f"{points:>4} {kind:<6} {freq:>10.4f} {sat:>4} {db:>8.2f}{flag}")

    # Runs the generator made, so a short file cannot pass
    if worst.keys() != {32, 64, 128, 256, 512}:
        print("missing FFT sizes:", sorted(worst))
        failed += 1

    print()
    print("Worst error power below the reference, per FFT size")
    print(f"{'D':>4} {'dB':>8}")
    for points in sorted(worst):
        print(f"{points:>4} {worst[points]:>8.2f}")

    print()
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
