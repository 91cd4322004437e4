#!/usr/bin/env python3
"""Check the high-pass decay exported by the dr8 test against SciPy lfilter."""

import argparse
import sys

import numpy as np
from scipy import signal


def load(path):
    with open(path) as f:
        lines = [line for line in f if not line.startswith("#")]
    k, pulses = (int(v) for v in lines[0].split())
    rows = [np.array([int(v) for v in line.split()], dtype=np.int64) for line in lines[1:] if line.strip()]
    return k, pulses, rows


def leak_rule(y0, k, pulses):
    """Replay the specified update with Delta = 0: y <- y - floor((y + 2^(k-1)) / 2^k)."""
    y = np.empty(pulses + 1, dtype=np.int64)
    y[0] = y0
    for n in range(1, pulses + 1):
        y[n] = y[n - 1] - ((y[n - 1] + (1 << (k - 1))) >> k)
    return y


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="run folder holding hp_decay.txt")
    args = parser.parse_args()

    k, pulses, rows = load(f"{args.dump}/hp_decay.txt")
    a = 1.0 - 2.0 ** -k
    band = 2 ** (k - 1)
    print(f"check_highpass: k = {k}, {pulses} quiet pulses, {len(rows)} bins, dead band {band} (2^(k-9) phase LSB)")
    if pulses < 1 or not rows:
        print("check_highpass: FAILED, no decay data")
        return 1

    failures = 0
    worst = 0.0
    for index, row in enumerate(rows):
        if len(row) != pulses + 1:
            print(f"bin {index + 1}: {len(row)} values, expected {pulses + 1}")
            failures += 1
            continue

        # Exact-arithmetic decay of the same state, as the filter's impulse response
        drive = np.zeros(pulses + 1)
        drive[0] = row[0] / a
        exact = signal.lfilter([a], [1.0, -a], drive)
        diff = np.abs(row - exact)
        worst = max(worst, float(diff.max()))
        if diff.max() > band:
            n = int(diff.argmax())
            print(f"bin {index + 1}: y {row[n]} at pulse {n}, lfilter {exact[n]:.1f}, outside the dead band")
            failures += 1

        # Same sequence from the rounding rule
        rule = leak_rule(int(row[0]), k, pulses)
        if not np.array_equal(rule, row):
            n = int(np.nonzero(rule != row)[0][0])
            print(f"bin {index + 1}: y {row[n]} at pulse {n}, rounding rule gives {rule[n]}")
            failures += 1

    settled = sum(1 for row in rows if -band <= row[-1] < band)
    print(f"check_highpass: largest distance from lfilter {worst:.2f}, {settled} of {len(rows)} bins inside the dead band at the end")
    if failures:
        print(f"check_highpass: FAILED with {failures} bins in error")
        return 1
    print("check_highpass: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
