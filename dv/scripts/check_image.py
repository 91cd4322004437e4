#!/usr/bin/env python3
"""Compute the image rejection of the downconverter from the half-band coefficients in the RTL."""

import argparse
import re
import sys

import numpy as np

from check_phase import halfband

FS1 = 3200.0 / 3.0
FS2 = FS1 / 2.0
FS3 = FS1 / 4.0
IF_MHZ = 200.0
BAND_MHZ = 0.19 * FS2
SER_PER_SAMPLE = 4
CARRIER = 1.0 - 1.0 / 32768.0

STEP_RMS_TARGET = 1.0e-3
STEP_PEAK_TARGET = 4.0e-3


def read_coefficients(package):
    """Return the half-band pair coefficients declared in the downconverter package."""
    text = open(package).read()
    sets = []
    for name in ("Hb1Coef", "Hb2Coef"):
        match = re.search(name + r"\[\w+\]\s*=\s*'\{(.*?)\};", text, re.S)
        if match is None:
            raise ValueError(f"{name} not found in {package}")
        values = [int(v.replace("17'sd", "")) for v in re.sub(r"\s", "", match.group(1)).split(",")]
        sets.append(values)
    return sets


def gain(taps, freq, rate):
    """Return the zero-phase response of a symmetric filter at freq, both in MHz."""
    offset = np.arange(len(taps)) - (len(taps) - 1) / 2.0
    freq = np.atleast_1d(freq)
    return np.cos(2.0 * np.pi * np.outer(freq / rate, offset)) @ taps


def template(gate_bins, shape, phase=0):
    """Return the matched-filter coefficients that the testbench writes for the pulse."""
    half = gate_bins / 32.0
    scale = 1400.0 * 16.0 / gate_bins
    tau = 16.0 - np.arange(32) - phase / 16.0
    weight = np.clip(half + 0.5 - np.abs(tau), 0.0, 1.0)
    if shape == "gauss":
        sigma = gate_bins / 16.0 / 2.3548200450309493
        weight = np.exp(-tau * tau / (2.0 * sigma * sigma))
    return np.floor(scale * weight + 0.5)


def mf_gain(coef, freq):
    """Return the matched filter's response magnitude at freq in MHz, at the bin rate."""
    taps = np.arange(32)
    return np.abs(np.exp(-2j * np.pi * np.outer(np.atleast_1d(freq) / FS3, taps)) @ coef)


def rejection_table(h1, h2, coef):
    """Return the wanted and image gains over the band for baseband frequency f."""
    f = np.linspace(-BAND_MHZ, BAND_MHZ, 8001)
    wanted = np.abs(gain(h1, f, FS1) * gain(h2, f, FS2))
    image = np.abs(gain(h1, 2 * IF_MHZ + f, FS1) * gain(h2, FS2 / 4.0 - f, FS2))
    wanted_mf = wanted * mf_gain(coef, f)
    image_mf = image * mf_gain(coef, FS3 / 2.0 - f)
    return f, wanted, image, wanted_mf, image_mf


def downconvert(codes, phase0, c0, bins, coef, h1, h2):
    """Run mixer, half-bands and matched filter in float64 on real samples, lane 0 of cycle c at index 2c."""
    n = np.arange(len(codes))
    theta = 2.0 * np.pi * (3.0 / 16.0) * n + phase0
    mixed = 2.0 * CARRIER * 4.0 * codes * np.exp(-1j * theta)
    return filters(mixed, c0, bins, coef, h1, h2)


def filters(mixed, c0, bins, coef, h1, h2):
    """Filter mixer output at the converter rate down to the matched filter's output of each bin."""
    reach1 = (len(h1) - 1) // 2
    reach2 = (len(h2) - 1) // 2
    cycles = len(mixed) // 2
    y1 = np.zeros(cycles, dtype=complex)
    for c in range(reach1, cycles - reach1):
        y1[c] = mixed[2 * c - reach1:2 * c + reach1 + 1] @ h1
    out = np.zeros(bins, dtype=complex)
    for b in range(bins):
        acc = 0.0
        for t in range(32):
            cs = c0 + 2 * (b + 16 - t)
            acc += coef[t] * (y1[cs - reach2:cs + reach2 + 1] @ h2)
        out[b] = acc / 4096.0
    return out


def pulse(gate_bins, shape):
    """Return the testbench's pulse weights in serializer bins and the offset of the first weight."""
    if shape == "gate":
        return np.ones(gate_bins), 0
    sigma = gate_bins / 2.3548200450309493
    centre = (gate_bins - 1) / 2.0
    reach = int(np.ceil(4.0 * sigma))
    first = int(np.floor(centre)) - reach
    offset = first + np.arange(2 * reach + 2) - centre
    weight = np.sqrt(gate_bins / (sigma * np.sqrt(np.pi))) * np.exp(-offset ** 2 / (2.0 * sigma ** 2))
    return weight, first


def echo(rng, weight, first, length, rms, gate_bins):
    """Return the field of Rayleigh scatterers from the fiber start on, one value per serializer bin."""
    sigma = rms / np.sqrt(gate_bins)
    scatter = sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return np.convolve(scatter, weight)[-first:length - first]


def echo_run(h1, h2, gate_bins, shape, trials, seed, fade):
    """Measure rotation residual and step error against an image-free chain on synthesized echoes."""
    rng = np.random.default_rng(seed)
    weight, first = pulse(gate_bins, shape)
    coef = template(gate_bins, shape)
    bins = 160
    c0 = 96
    cycles = c0 + 2 * bins + 96
    ser = np.arange(cycles * 2) * SER_PER_SAMPLE
    onset_ser = 8 * c0 + 64
    first_clean = (onset_ser + 2 * gate_bins + 7) // 8 + 53 - c0
    first_clean = (first_clean + 1) // 2
    image_clean = []
    image_onset = []
    errors = []
    for _ in range(trials):
        fields = []
        for _pol in range(2):
            old = echo(rng, weight, first, ser[-1] + 1, 1500.0, gate_bins)
            new = echo(rng, weight, first, ser[-1] + 1, 1500.0, gate_bins)
            field = np.where(ser < 8 * c0, old[ser], 0.0)
            late = ser >= onset_ser
            field[late] = new[(ser[late] - onset_ser)]
            fields.append(field)
        phases = rng.uniform(0.0, 2.0 * np.pi, 2)
        outs = []
        ideals = []
        for phase in phases:
            pols = []
            ideal = []
            for field in fields:
                carrier = np.exp(1j * (2.0 * np.pi * (3.0 / 64.0) * ser + phase))
                codes = np.real(field * carrier)
                pols.append(downconvert(codes, 0.0, c0, bins, coef, h1, h2))
                wanted = 4.0 * CARRIER * field * np.exp(1j * phase)
                ideal.append(filters(wanted, c0, bins, coef, h1, h2))
            outs.append(pols)
            ideals.append(ideal)

        # Image part of every bin, the difference from the image-free chain
        for pol in range(2):
            for run in range(2):
                part = np.abs(outs[run][pol] - ideals[run][pol])
                level = np.sqrt(np.mean(np.abs(ideals[run][pol][first_clean:]) ** 2))
                image_clean.append(np.max(part[first_clean:]) / level)
                image_onset.append(np.max(part[:first_clean]) / level)

        # Phase step of the pair against the image-free chain, on bins above the threshold
        z = sum(outs[1][p] * np.conj(outs[0][p]) for p in range(2))
        z_ideal = sum(ideals[1][p] * np.conj(ideals[0][p]) for p in range(2))
        keep = (np.abs(z) >= fade) & (np.arange(bins) >= first_clean)
        errors.extend(np.angle(z[keep] * np.conj(z_ideal[keep])))
    errors = np.abs(np.array(errors))
    return first_clean, max(image_clean), max(image_onset), errors


def db(value):
    return 20.0 * np.log10(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--package", default="rtl/jd_dc_pkg.sv")
    parser.add_argument("--gate", type=int, default=43, help="pulse width in serializer bins")
    parser.add_argument("--shape", choices=("gate", "gauss"), default="gauss", help="pulse envelope")
    parser.add_argument("--trials", type=int, default=40, help="Rayleigh echoes to draw")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--fade", type=float, default=float(0x100000))
    args = parser.parse_args()

    # Image of the mixer through both half-bands
    hb1_pairs, hb2_pairs = read_coefficients(args.package)
    h1 = halfband(hb1_pairs)
    h2 = halfband(hb2_pairs)
    print(f"check_image: first half-band at the image ({2 * IF_MHZ:.1f} MHz) "
          f"{db(abs(gain(h1, 2 * IF_MHZ, FS1)[0])):.1f} dB, second half-band at fs/4 "
          f"{db(abs(gain(h2, FS2 / 4.0, FS2)[0])):.1f} dB")
    coef = template(args.gate, args.shape)
    f, wanted, image, wanted_mf, image_mf = rejection_table(h1, h2, coef)
    ratio = image / wanted
    ratio_mf = image_mf / np.maximum(wanted_mf, 1e-300)
    centre = len(f) // 2
    worst = np.argmax(ratio)
    print(f"check_image: mixer and half-bands, image rejection {-db(ratio[centre]):.1f} dB at the carrier, "
          f"{-db(ratio[worst]):.1f} dB worst within ±{BAND_MHZ:.1f} MHz (at {f[worst]:+.1f} MHz)")
    usable = wanted_mf >= wanted_mf.max() * 10 ** (-20 / 20)
    worst_mf = np.argmax(np.where(usable, ratio_mf, 0.0))
    print(f"check_image: with the matched filter of the {args.shape} pulse, {-db(ratio_mf[centre]):.1f} dB at the "
          f"carrier, {-db(ratio_mf[worst_mf]):.1f} dB worst where the filter is within 20 dB of its peak "
          f"(at {f[worst_mf]:+.1f} MHz)")

    # Synthesized echoes with a carrier phase shift
    first_clean, clean, onset, errors = echo_run(h1, h2, args.gate, args.shape, args.trials, args.seed, args.fade)
    rms = np.sqrt(np.mean(errors ** 2))
    peak = errors.max()
    print(f"check_image: echo of a {args.shape} pulse of {args.gate} bins, {args.trials} trials, image part "
          f"{db(clean):.1f} dB of the bin RMS from bin {first_clean}, {db(onset):.1f} dB before it at the onset")
    print(f"check_image: step error from the image on {len(errors)} bins above the threshold: "
          f"{rms * 1e3:.3f} mrad RMS, {peak * 1e3:.3f} mrad peak")
    if rms > STEP_RMS_TARGET or peak > STEP_PEAK_TARGET:
        print("check_image: FAIL, the image alone misses the phase target")
        return 1
    print("check_image: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
