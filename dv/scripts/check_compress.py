#!/usr/bin/env python3
"""Check the pulse compressor's exported outputs against a direct float64 correlation."""

import argparse
import os
import sys

import numpy as np

LENGTH = 1024
HOP = 512
LATENCY = 3328
OUT_LIMIT = 16383
VALUE_BOUND = 1.0 / 16.0
OUTPUT_BOUND = 0.5625
MODEL_TOLERANCE = 1.0e-6


def rev(addr):
    return int(f"{addr:010b}"[::-1], 2)


REVERSE = np.array([rev(a) for a in range(LENGTH)])


def out_part(v):
    """Round half to even, then clamp to the symmetric 15-bit range, with the clamp flag."""
    rounded = np.round(v)
    clamped = np.abs(rounded) > OUT_LIMIT
    return np.clip(rounded, -OUT_LIMIT, OUT_LIMIT).astype(np.int64), clamped


def load_table(path, columns):
    table = np.loadtxt(path, comments="#", ndmin=2)
    if table.size == 0:
        return np.zeros((0, columns))
    if table.shape[1] != columns:
        raise ValueError(f"{path}: {table.shape[1]} columns, expected {columns}")
    return table


def load(dump):
    pulses = []
    with open(os.path.join(dump, "pulses.txt")) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = [int(v) for v in line.split()]
            index, ring, width, taps, cset, shift, t0, version, abandoned = fields[:9]
            pulses.append(dict(index=index, ring=ring, width=width, taps=taps, set=cset, shift=shift,
                               t0=t0, version=version, abandoned=abandoned, scatterers=fields[9:]))
    inputs = load_table(os.path.join(dump, "input.txt"), 8).astype(np.int64)
    model = load_table(os.path.join(dump, "model.txt"), 6)
    outputs = load_table(os.path.join(dump, "output.txt"), 13).astype(np.int64)
    sets = {}
    for pulse in pulses:
        if pulse["version"] not in sets:
            words = load_table(os.path.join(dump, f"h_{pulse['version']}.txt"), 2)
            if len(words) != LENGTH:
                raise ValueError(f"set file h_{pulse['version']}.txt holds {len(words)} words")
            sets[pulse["version"]] = words[:, 0] + 1j * words[:, 1]
    return pulses, inputs, model, outputs, sets


def reference(memory):
    """h_H(j) = (1/1024) sum_f conj(H(f)) e^(+2 pi i j f / 1024), with H(f) at address rev(f)."""
    spectrum = memory[REVERSE]
    return np.fft.ifft(np.conj(spectrum))


def correlate(x, h_ref, width, taps, shift):
    """Circular correlation of each block in the time domain, first hop kept, scaled by 2^-S."""
    padded = np.zeros(width + 2 * LENGTH, dtype=complex)
    padded[: width + taps - 1] = x[: width + taps - 1]
    taps_conj = np.conj(h_ref)
    y = np.zeros(width, dtype=complex)
    for k in range((width - 1) // HOP + 1):
        # Row m of the view is the block rotated left by m
        block = padded[HOP * k: HOP * k + LENGTH]
        doubled = np.concatenate([block, block])
        rows = np.lib.stride_tricks.as_strided(doubled, shape=(HOP, LENGTH), strides=(doubled.strides[0],) * 2)
        values = rows @ taps_conj
        count = min(HOP, width - HOP * k)
        y[HOP * k: HOP * k + count] = values[:count]
    return y / 2.0 ** shift


def check_loading(dump, fail):
    """Rebuild H from each exported reference by the loading rule and compare it with the bench's H."""
    count = 0
    worst_tap = 0.0
    worst_outside = 0.0
    while os.path.exists(os.path.join(dump, f"reference_{count}.txt")):
        with open(os.path.join(dump, f"reference_{count}.txt")) as handle:
            taps = int(handle.readline())
            rows = np.loadtxt(handle, ndmin=2)
        h = np.zeros(LENGTH, dtype=complex)
        h[:taps] = rows[:taps, 0] + 1j * rows[:taps, 1]
        memory = rows[taps:, 0] + 1j * rows[taps:, 1]
        j = np.arange(LENGTH)
        spectrum = np.conj(np.exp(-2j * np.pi * np.outer(j, j) / LENGTH) @ h)
        wanted = spectrum[REVERSE]
        rounded = np.sign(wanted.real) * np.floor(np.abs(wanted.real) + 0.5) \
            + 1j * np.sign(wanted.imag) * np.floor(np.abs(wanted.imag) + 0.5)
        # A part within 1e-6 of a tie may round either way
        tie = (np.abs(np.abs(wanted.real) % 1 - 0.5) < 1e-6) | (np.abs(np.abs(wanted.imag) % 1 - 0.5) < 1e-6)
        differs = (rounded != memory) & ~tie
        if differs.any() or len(memory) != LENGTH:
            fail(f"reference {count}: H differs from the loading rule at {np.count_nonzero(differs)} addresses")
        if max(np.abs(rounded.real).max(), np.abs(rounded.imag).max()) > 131071:
            fail(f"reference {count}: an H part is outside +-131071")
        h_ref = reference(memory)
        worst_tap = max(worst_tap, float(np.abs(h_ref[:taps] - h[:taps]).max()))
        if taps < LENGTH:
            worst_outside = max(worst_outside, float(np.abs(h_ref[taps:]).max()))
        count += 1
    if count:
        print(f"{count} references: h_H within {worst_tap:.3f} of h on its taps and below {worst_outside:.3f} past them")
        # Each H part is off by at most 1/2, so a tap of h_H by at most sqrt(2)/2
        if worst_tap > 0.71 or worst_outside > 0.71:
            fail("h_H of a loaded reference is not h up to the rounding of H")
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="folder written by the compressor testbench")
    parser.add_argument("--peaks", action="store_true", help="check the peak bin of every point scatterer")
    parser.add_argument("--min-active", type=float, default=0.0,
                        help="least fraction of checked parts that are unclamped and away from zero")
    args = parser.parse_args()
    failures = []

    def fail(text):
        if len(failures) < 20:
            print(f"FAIL: {text}")
        failures.append(text)

    print("loading the exported stimulus and outputs")
    pulses, inputs, model, outputs, sets = load(args.dump)
    if not pulses:
        print("FAIL: no pulse in the export")
        return 1
    check_loading(args.dump, fail)
    by_tick = {int(row[0]): row for row in outputs}
    used_ticks = set()

    worst = 0.0
    model_gap = 0.0
    bins = clamped = edge = zeroed = peaks = parts_checked = active = 0
    for pulse in pulses:
        index, width, taps = pulse["index"], pulse["width"], pulse["taps"]
        rows = inputs[inputs[:, 0] == index]
        if len(rows) != width + taps - 1 or not np.array_equal(rows[:, 1], np.arange(width + taps - 1)):
            fail(f"pulse {index}: {len(rows)} input bins exported, expected {width + taps - 1}")
            continue
        h_ref = reference(sets[pulse["version"]])
        exact = [correlate(rows[:, 2 + 2 * c] + 1j * rows[:, 3 + 2 * c], h_ref, width, taps, pulse["shift"])
                 for c in range(2)]

        # Testbench model against this script
        rows_model = model[model[:, 0] == index]
        if len(rows_model) != width:
            fail(f"pulse {index}: {len(rows_model)} model bins exported, expected {width}")
        else:
            for c in range(2):
                gap = max(np.abs(rows_model[:, 2 + 2 * c] - exact[c].real).max(),
                          np.abs(rows_model[:, 3 + 2 * c] - exact[c].imag).max())
                model_gap = max(model_gap, gap)

        # Flags of each output bin from its input span
        ovr_in = np.array([rows[b: b + taps, 6].any() for b in range(width)])
        zero = np.array([rows[b: b + taps, 7].any() for b in range(width)])
        parts = np.stack([exact[0].real, exact[0].imag, exact[1].real, exact[1].imag], axis=1)
        low, low_clamped = out_part(parts - VALUE_BOUND)
        high, high_clamped = out_part(parts + VALUE_BOUND)

        got_x = np.zeros(width)
        for b in range(width):
            tick = pulse["t0"] + 2 * b + LATENCY
            row = by_tick.get(tick)
            if row is None or row[1] != 1:
                if not pulse["abandoned"]:
                    fail(f"pulse {index} bin {b}: no output in cycle {tick}")
                continue
            used_ticks.add(tick)
            bins += 1
            _, _, sop, eop, ring, bin_field, ovr, xi, xq, yi, yq, sat_event, ovr_event = (int(v) for v in row)
            got = np.array([xi, xq, yi, yq])
            got_x[b] = xi * xi + xq * xq
            if (sop, eop, ring, bin_field) != (int(b == 0), int(b == width - 1), pulse["ring"], b):
                fail(f"pulse {index} bin {b}: header sop {sop} eop {eop} ring {ring} bin {bin_field}")
            if (got == -OUT_LIMIT - 1).any():
                fail(f"pulse {index} bin {b}: a part is -16384")
            if zero[b]:
                zeroed += 1
                sat_must = sat_may = False
                if got.any():
                    fail(f"pulse {index} bin {b}: {got.tolist()}, expected zero for an unsettled input")
            else:
                parts_checked += 4
                if (got < low[b]).any() or (got > high[b]).any():
                    fail(f"pulse {index} bin {b}: {got.tolist()} against exact {np.round(parts[b], 4).tolist()}")
                both = low_clamped[b] & high_clamped[b]
                either = low_clamped[b] | high_clamped[b]
                clamped += int(both.sum())
                edge += int((either & ~both).sum())
                free = ~either
                active += int((free & ((low[b] > 0) | (high[b] < 0))).sum())
                if free.any():
                    worst = max(worst, float(np.abs(got[free] - parts[b][free]).max()))
                sat_must = bool(both.any())
                sat_may = bool(either.any())
            if sat_must and not sat_event:
                fail(f"pulse {index} bin {b}: a clamped part without sat_bin")
            if sat_event and not sat_may:
                fail(f"pulse {index} bin {b}: sat_bin without a clamped part")
            if ovr != int(ovr_in[b] or sat_event) or ovr_event != ovr:
                fail(f"pulse {index} bin {b}: ovr {ovr} ovr_bin {ovr_event}, inputs give {int(ovr_in[b])}")

        # Peak of each point scatterer on its own bin
        if args.peaks and not pulse["abandoned"]:
            for n in pulse["scatterers"]:
                span = range(max(0, n - taps + 1), min(width, n + taps))
                best = max(span, key=lambda b: got_x[b])
                peaks += 1
                if best != n:
                    fail(f"pulse {index}: the scatterer at bin {n} peaks on bin {best}")

    for tick, row in by_tick.items():
        if tick not in used_ticks:
            fail(f"output in cycle {tick} (bin {int(row[5])}, valid {int(row[1])}) that no pulse expects")

    print(f"{len(pulses)} pulses, {bins} bins checked, {clamped} clamped parts, {zeroed} zeroed bins")
    print(f"worst error of an unclamped part {worst:.4f} LSB (bound {OUTPUT_BOUND})")
    if parts_checked:
        print(f"{parts_checked} parts of bins not zeroed: {active / parts_checked:.1%} unclamped and away from zero, "
              f"{(clamped + edge) / parts_checked:.1%} clamped or at the clamp edge")
    if active < args.min_active * parts_checked or (args.min_active > 0 and active == 0):
        fail(f"{active} of {parts_checked} parts unclamped and away from zero, below {args.min_active:.0%}")
    print(f"testbench model against this script: largest difference {model_gap:.3e} LSB")
    if args.peaks:
        print(f"{peaks} scatterer peaks checked")
        if peaks == 0:
            fail("no scatterer peak checked")
    if bins == 0:
        fail("no output bin checked")
    if worst > OUTPUT_BOUND:
        fail(f"worst error {worst:.4f} LSB above {OUTPUT_BOUND}")
    if model_gap > MODEL_TOLERANCE:
        fail("the testbench model and this script disagree")
    print("check_compress: FAILED" if failures else "check_compress: passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
