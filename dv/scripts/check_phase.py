#!/usr/bin/env python3
"""Check the sample path and the demodulated phase against float64 on exported stimulus."""

import argparse
import os
import sys

import numpy as np
from scipy import signal

HB1 = [39738, -8870, 2222, -322]
HB2 = [41373, -12891, 6747, -3903, 2275, -1272, 661, -307, 120, -35]

STEP_RMS_TARGET = 1.0e-3
STEP_PEAK_TARGET = 4.0e-3
FADE_MARGIN = 0.03
COMP_LENGTH = 1024
COMP_HOP = 512
COMP_ERROR = 0.5625


def halfband(taps):
    """Return the full impulse response of a half-band filter, centre 2^16, scaled to unity DC gain."""
    n = 2 * len(taps) - 1
    h = np.zeros(2 * n + 1)
    h[n] = 65536.0
    for k, g in enumerate(taps, start=1):
        h[n + 2 * k - 1] = g
        h[n - 2 * k + 1] = g
    return h / 131072.0


def band_figures(h, pass_edge, stop_edge):
    """Return passband ripple and stopband attenuation in dB, edges as fractions of the sample rate."""
    w, resp = signal.freqz(h, worN=8192, fs=1.0)
    mag = np.abs(resp)
    passband = mag[w <= pass_edge]
    stopband = mag[w >= stop_edge]
    ripple = 20 * np.log10(passband.max() / passband.min())
    atten = -20 * np.log10(stopband.max())
    return ripple, atten


def load(dump):
    with open(f"{dump}/adc.txt") as f:
        start = int(f.readline())
        codes = np.loadtxt(f, dtype=np.int64, ndmin=2)
    with open(f"{dump}/pulses.txt") as f:
        f.readline()
        cycle_r, nco_inc, win_offset, win_length, mf_shift, fade = (int(v) for v in f.readline().split())
        launches = [int(line) for line in f if line.strip()]
    coef = np.loadtxt(f"{dump}/coef.txt", dtype=np.int64, ndmin=2)
    steps = np.loadtxt(f"{dump}/steps.txt", comments="#", ndmin=2)
    cfg = dict(cycle_r=cycle_r, nco_inc=nco_inc, win_offset=win_offset, win_length=win_length,
               mf_shift=mf_shift, fade=fade, chirp=False)

    # A chirp-mode export adds the compressor settings and H in memory order
    if os.path.exists(f"{dump}/chirp.txt"):
        with open(f"{dump}/chirp.txt") as f:
            f.readline()
            fields = f.readline().split()
            h_mem = np.loadtxt(f, dtype=np.int64, ndmin=2)
        cfg.update(chirp=True, comp_bins=int(fields[0]), comp_shift=int(fields[1]), front_rms=float(fields[3]),
                   comp_sigmas=float(fields[4]), h_mem=h_mem[:, 0] + 1j * h_mem[:, 1])
    return start, codes, cfg, launches, coef, steps


def reverse10(a):
    return int(f"{a:010b}"[::-1], 2)


def reference(cfg):
    """Return h_H, the reference that the loaded H stands for."""
    spectrum = np.array([cfg["h_mem"][reverse10(f)] for f in range(COMP_LENGTH)])
    return np.fft.ifft(np.conj(spectrum))


def compress(x, h_ref, cfg):
    """Correlate one channel block by block with h_H and scale by 2^-COMP_SHIFT, without rounding."""
    length = cfg["win_length"]
    inputs = np.zeros(length + COMP_LENGTH, dtype=complex)
    inputs[: len(x)] = x
    href_f = np.conj(np.fft.fft(h_ref))
    y = np.zeros(length, dtype=complex)
    for k in range((length - 1) // COMP_HOP + 1):
        block = inputs[COMP_HOP * k : COMP_HOP * k + COMP_LENGTH]
        out = np.fft.ifft(np.fft.fft(block) * href_f)
        count = min(COMP_HOP, length - COMP_HOP * k)
        y[COMP_HOP * k : COMP_HOP * k + count] = out[:count]
    return y / 2.0 ** cfg["comp_shift"]


def baseband(start, codes, cfg):
    """Mix the trimmed codes with the ideal NCO and run both half-bands, one output per cycle."""
    if start % 8 != 0:
        raise ValueError("log does not start on lane 0")
    cycles = len(codes) // 2
    first_cycle = start // 8
    c = first_cycle + np.arange(cycles)
    out = []
    for ch in range(2):
        s = 4.0 * codes[: 2 * cycles, ch].reshape(cycles, 2)
        m = np.empty((cycles, 2), dtype=complex)
        for lane in range(2):
            phase = ((2 * (c - cfg["cycle_r"]) + 10 + lane) * cfg["nco_inc"]) % (1 << 32)
            m[:, lane] = s[:, lane] * (32767.0 / 16384.0) * np.exp(-2j * np.pi * phase / 2.0**32)

        # First half-band on the interleaved stream, kept at lane 0
        inter = m.reshape(-1)
        y1_full = signal.lfilter(halfband(HB1), [1.0], inter)
        delay1 = 2 * len(HB1) - 1
        y1 = np.full(cycles, np.nan, dtype=complex)
        y1[: cycles - 4] = y1_full[delay1::2][: cycles - 4]

        # Second half-band at one sample per cycle, every cycle kept
        u_full = signal.lfilter(halfband(HB2), [1.0], np.nan_to_num(y1))
        delay2 = 2 * len(HB2) - 1
        u = np.full(cycles, np.nan, dtype=complex)
        u[: cycles - delay2] = u_full[delay2:]
        out.append(u)
    return first_cycle, out


def matched(first_cycle, u, cfg, coef, launch):
    p = launch + 4 * cfg["win_offset"]
    c0 = p // 8
    if (c0 - cfg["cycle_r"]) % 2:
        c0 -= 1
    a = p - 8 * c0
    length = cfg["win_length"] + (cfg["comp_bins"] - 1 if cfg["chirp"] else 0)
    b = np.arange(length)
    acc = [np.zeros(length, dtype=complex) for _ in u]
    for t in range(32):
        idx = c0 + 2 * (b + 16 - t) - first_cycle
        for ch in range(2):
            acc[ch] += coef[a, t] * u[ch][idx]
    scale = 2.0 ** (12 + cfg["mf_shift"])
    return [np.clip(x.real / scale, -16383, 16383) + 1j * np.clip(x.imag / scale, -16383, 16383) for x in acc]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="folder written by the phase test")
    args = parser.parse_args()
    failed = False

    # Half-band responses from the specified coefficients
    for name, taps, fp, fs in (("first half-band", HB1, 0.1, 0.4), ("second half-band", HB2, 0.19, 0.31)):
        h = halfband(taps)
        ripple, atten = band_figures(h, fp, fs)
        dc = h.sum()
        print(f"{name}: DC gain {dc:.9f}, passband ripple {ripple:.4f} dB, stopband attenuation {atten:.1f} dB")
        if abs(dc - 1.0) > 1e-12:
            print(f"FAIL: {name} DC gain is not 1")
            failed = True

    print("loading the exported stimulus")
    start, codes, cfg, launches, coef, steps = load(args.dump)
    pulses = int(steps[:, 0].max()) + 1
    length = cfg["win_length"]
    if len(launches) < pulses:
        print(f"FAIL: {len(launches)} launches for {pulses} pulses")
        return 1
    table = steps.reshape(pulses, length, -1)

    # Read the stored samples as 15-bit two's complement whatever width they were printed at
    table[:, :, 5:9] = np.mod(table[:, :, 5:9] + 16384, 32768) - 16384

    print("running the float64 sample path")
    first_cycle, u = baseband(start, codes, cfg)
    bins = [matched(first_cycle, u, cfg, coef, launches[n]) for n in range(pulses)]
    tolerance = 2.0
    if cfg["chirp"]:
        h_ref = reference(cfg)
        norm = float(np.sqrt(np.sum(np.abs(h_ref) ** 2)))
        tolerance = COMP_ERROR + cfg["comp_sigmas"] * cfg["front_rms"] * norm / 2.0 ** cfg["comp_shift"]
        print(f"compressing {cfg['comp_bins']} taps at COMP_SHIFT {cfg['comp_shift']}, "
              f"stored-sample tolerance {tolerance:.3f} LSB")
        bins = [[np.clip(y.real, -16383, 16383) + 1j * np.clip(y.imag, -16383, 16383)
                 for y in (compress(x, h_ref, cfg) for x in pulse)] for pulse in bins]

    # Stored samples of the design against float64
    worst = -np.inf
    largest = 0.0
    for n in range(pulses):
        design_x = table[n, :, 5] + 1j * table[n, :, 6]
        design_y = table[n, :, 7] + 1j * table[n, :, 8]
        mag = np.sqrt(np.abs(bins[n][0]) ** 2 + np.abs(bins[n][1]) ** 2)
        for ref, got in ((bins[n][0], design_x), (bins[n][1], design_y)):
            diff = np.maximum(np.abs(got.real - ref.real), np.abs(got.imag - ref.imag))
            worst = max(worst, (diff - (tolerance + 1e-3 * mag)).max())
            largest = max(largest, diff.max())
    print(f"stored samples: largest difference {largest:.3f} LSB, margin to the {tolerance:.3f} LSB + 0.1% tolerance "
          f"{-worst:.3f} LSB")
    if worst > 0.0:
        print("FAIL: stored samples differ from the float64 sample path")
        failed = True

    # Phase steps above the fading threshold
    errors = []
    model_gap = 0.0
    for n in range(1, pulses):
        z = bins[n][0] * np.conj(bins[n - 1][0]) + bins[n][1] * np.conj(bins[n - 1][1])
        ref = np.angle(z)
        design = ((table[n, :, 2] - table[n - 1, :, 2] + 32768) % 65536 - 32768) * 2 * np.pi / 65536
        use = (np.abs(z) > cfg["fade"] * (1 + FADE_MARGIN)) & (table[n, :, 3] == 0) & (table[n, :, 4] == 0)
        use &= np.abs(ref) < np.pi - STEP_PEAK_TARGET
        err = np.angle(np.exp(1j * (design[use] - ref[use])))
        errors.append(err)
        checked = table[n, :, 10] == 1
        model = table[n, :, 9] * 2 * np.pi / 65536
        gap = np.abs(np.angle(np.exp(1j * (model[checked] - ref[checked]))))
        model_gap = max(model_gap, gap.max() if gap.size else 0.0)
    err = np.concatenate(errors)
    rms = float(np.sqrt(np.mean(err**2))) if err.size else float("nan")
    peak = float(np.abs(err).max()) if err.size else float("nan")
    print(f"phase steps over {err.size} bins: RMS {rms * 1e3:.4f} mrad (target 1), peak {peak * 1e3:.4f} mrad (target 4)")
    print(f"testbench model against this script: largest step difference {model_gap * 1e6:.3f} urad")
    if err.size < 1000:
        print("FAIL: too few bins above the fading threshold")
        failed = True
    if not rms <= STEP_RMS_TARGET or not peak <= STEP_PEAK_TARGET:
        print("FAIL: phase step error above the target")
        failed = True
    if model_gap > 1e-6:
        print("FAIL: the testbench model and this script disagree")
        failed = True

    print("check_phase: FAILED" if failed else "check_phase: passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
