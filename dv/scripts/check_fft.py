#!/usr/bin/env python3
"""Check the FFT engines' exported blocks against NumPy's transform and the error budget."""

import argparse
import math
import sys

import numpy as np

ENGINES = ("fwd1024", "inv1024", "fwd64", "inv64")
TWIDDLE_FRAC = 22
SLACK = 1.0 + 2.0 ** -20


def bit_reverse(bits):
    index = np.arange(1 << bits)
    result = np.zeros_like(index)
    for k in range(bits):
        result |= ((index >> k) & 1) << (bits - 1 - k)
    return result


def rounding_term(length, frac_bits):
    """Worst case of the product roundings on one output part."""
    total = 0.0
    period = length
    for _ in range(int(math.log2(length)) // 2 - 1):
        total += (period // 4) * math.sqrt(2.0) * 2.0 ** -(frac_bits + 1)
        period //= 4
    return total


def twiddles(period, inverse):
    """Quantized W_period^e, or its conjugate, as integer cos and sin parts."""
    angle = 2.0 * np.pi * np.arange(period) / period
    cos = np.floor((2.0 ** TWIDDLE_FRAC) * np.cos(angle) + 0.5).astype(np.int64)
    sin = np.floor((2.0 ** TWIDDLE_FRAC) * np.sin(angle) + 0.5).astype(np.int64)
    return cos, (sin if inverse else -sin)


def rotate(re, im, cos, sin, shift):
    """Multiply by cos + i sin and round half up by shift bits."""
    half = np.int64(1) << (shift - 1)
    return (re * cos - im * sin + half) >> shift, (im * cos + re * sin + half) >> shift


def model(stream_re, stream_im, length, inverse, frac_bits):
    """Bit-exact radix-2^2 model: forward decimation in frequency, inverse decimation in time.

    Python integers hold the products, because the inverse parts times the twiddles pass 64 bits.
    """
    re = stream_re.astype(object)
    im = stream_im.astype(object)
    pairs = int(math.log2(length)) // 2
    in_frac = frac_bits if inverse else 0
    frac = in_frac
    for pair in range(pairs):
        quarter = length >> (2 * pair + 2) if not inverse else 1 << (2 * pair)
        period = 4 * quarter
        blocks = length // period
        r = re.reshape(blocks, 4, quarter)
        i = im.reshape(blocks, 4, quarter)
        exponent = np.outer([0, 2, 1, 3], np.arange(quarter))

        # Rotate the quarters ahead of an inverse pair
        if inverse and pair > 0:
            cos, sin = twiddles(period, True)
            shift = frac + TWIDDLE_FRAC - frac_bits
            r, i = rotate(r, i, cos[exponent], sin[exponent], shift)
            frac = frac_bits

        # First radix-2 stage, then the second with its trivial rotation of the last quarter
        if inverse:
            u = [(r[:, 0] + r[:, 1], i[:, 0] + i[:, 1]), (r[:, 0] - r[:, 1], i[:, 0] - i[:, 1]),
                 (r[:, 2] + r[:, 3], i[:, 2] + i[:, 3]), (r[:, 2] - r[:, 3], i[:, 2] - i[:, 3])]
            turned = (-u[3][1], u[3][0])
            parts = [(u[0][0] + u[2][0], u[0][1] + u[2][1]), (u[1][0] + turned[0], u[1][1] + turned[1]),
                     (u[0][0] - u[2][0], u[0][1] - u[2][1]), (u[1][0] - turned[0], u[1][1] - turned[1])]
        else:
            a = (r[:, 0] + r[:, 2], i[:, 0] + i[:, 2])
            b = (r[:, 1] + r[:, 3], i[:, 1] + i[:, 3])
            c = (r[:, 0] - r[:, 2], i[:, 0] - i[:, 2])
            d = (r[:, 1] - r[:, 3], i[:, 1] - i[:, 3])
            turned = (d[1], -d[0])
            parts = [(a[0] + b[0], a[1] + b[1]), (a[0] - b[0], a[1] - b[1]),
                     (c[0] + turned[0], c[1] + turned[1]), (c[0] - turned[0], c[1] - turned[1])]
        r = np.stack([part[0] for part in parts], axis=1)
        i = np.stack([part[1] for part in parts], axis=1)

        # Rotate the quarters behind a forward pair, except the last
        if not inverse and pair < pairs - 1:
            cos, sin = twiddles(period, False)
            shift = frac + TWIDDLE_FRAC - frac_bits
            r, i = rotate(r, i, cos[exponent], sin[exponent], shift)
            frac = frac_bits
        re = r.reshape(length)
        im = i.reshape(length)
    return re, im


def load(path):
    """Return the engine header and a list of (header fields, samples) per block."""
    blocks = []
    with open(path, encoding="ascii") as handle:
        words = handle.readline().split()
        if len(words) != 8 or words[0] != "engine":
            raise ValueError(f"{path}: no engine header")
        engine = dict(name=words[1], length=int(words[2]), inverse=int(words[3]), in_width=int(words[4]),
                      out_width=int(words[5]), frac_bits=int(words[6]), latency=int(words[7]))
        length = engine["length"]
        while True:
            line = handle.readline()
            if not line:
                break
            words = line.split()
            if len(words) != 6 or words[0] != "block":
                raise ValueError(f"{path}: unparsed line {line.strip()!r}")
            head = dict(index=int(words[1]), kind=words[2], gap=int(words[3]), first=int(words[4]),
                        out_first=int(words[5]))
            rows = [handle.readline().split() for _ in range(length)]
            if any(len(row) != 4 for row in rows):
                raise ValueError(f"{path}: block {head['index']} is cut short")
            blocks.append((head, np.array(rows, dtype=np.int64)))
    return engine, blocks


def check_engine(path):
    engine, blocks = load(path)
    name = engine["name"]
    length = engine["length"]
    bits = int(math.log2(length))
    frac = engine["frac_bits"]
    inverse = engine["inverse"] == 1
    in_scale = 2.0 ** -frac if inverse else 1.0
    out_scale = 2.0 ** -frac
    rotations = bits // 2 - 1
    rounding = rounding_term(length, frac)
    twiddle = math.sqrt(2.0) * 2.0 ** -(TWIDDLE_FRAC + 1)
    reverse = bit_reverse(bits)
    failures = 0
    peak = 0.0
    peak_ratio = 0.0
    squares = 0.0
    parts = 0
    kinds = {}
    exact_blocks = 0
    out_peak = 0

    if not blocks:
        print(f"{name}: FAIL, no block exported")
        return 1
    for head, rows in blocks:
        stream = (rows[:, 0] + 1j * rows[:, 1]) * in_scale
        out = (rows[:, 2] + 1j * rows[:, 3]) * out_scale

        # Put the input and the output in the contract's order
        if inverse:
            spectrum = np.empty(length, dtype=complex)
            spectrum[reverse] = stream
            exact = np.fft.ifft(spectrum) * length
            samples = spectrum
        else:
            exact = np.fft.fft(stream)[reverse]
            samples = stream

        # Inputs must stay within the engine's range
        part_max = 2 ** (engine["in_width"] - 1)
        if rows[:, :2].max() >= part_max or rows[:, :2].min() < -part_max:
            print(f"{name}: block {head['index']} input outside {engine['in_width']} bits")
            failures += 1
        if inverse and np.abs(rows[:, 0] + 1j * rows[:, 1]).max() > 2.0 ** (engine["in_width"] - 2):
            print(f"{name}: block {head['index']} input magnitude above 2^{engine['in_width'] - 2}")
            failures += 1

        if head["out_first"] - head["first"] != engine["latency"]:
            print(f"{name}: block {head['index']} left after {head['out_first'] - head['first']} cycles, "
                  f"expected {engine['latency']}")
            failures += 1

        # The bit-exact model must match every output
        model_re, model_im = model(rows[:, 0], rows[:, 1], length, inverse, frac)
        mismatches = np.count_nonzero((model_re != rows[:, 2]) | (model_im != rows[:, 3]))
        if mismatches:
            element = int(np.argmax((model_re != rows[:, 2]) | (model_im != rows[:, 3])))
            print(f"{name}: block {head['index']} ({head['kind']}) {mismatches} outputs differ from the bit-exact "
                  f"model, first at element {element}: ({rows[element, 2]}, {rows[element, 3]}) against "
                  f"({model_re[element]}, {model_im[element]})")
            failures += 1
        exact_blocks += mismatches == 0

        bound = SLACK * (rounding + rotations * twiddle * np.abs(samples).sum())
        error = np.concatenate([(out - exact).real, (out - exact).imag])
        worst = np.abs(error).max()
        peak = max(peak, worst)
        peak_ratio = max(peak_ratio, worst / bound)
        squares += float((error ** 2).sum())
        parts += error.size
        kinds[head["kind"]] = kinds.get(head["kind"], 0) + 1
        out_peak = max(out_peak, int(np.abs(rows[:, 2:]).max()))
        if worst > bound:
            element = int(np.abs(error).argmax() % length)
            print(f"{name}: block {head['index']} ({head['kind']}) element {element} error {worst:.4f} "
                  f"above the bound {bound:.4f}")
            failures += 1

    rms = math.sqrt(squares / parts)
    kind_list = ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items()))
    print(f"{name}: {len(blocks)} blocks ({kind_list}), {exact_blocks} equal to the bit-exact model, "
          f"error {peak:.5f} peak and {rms:.5f} RMS, {peak_ratio:.3f} of the bound at most, "
          f"rounding term {rounding:.4f}, largest output part 2^{math.log2(max(out_peak, 1)):.2f} "
          f"in a {engine['out_width']}-bit word")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="dump folder of the run")
    args = parser.parse_args()
    failures = 0
    for name in ENGINES:
        path = f"{args.dump}/{name}.txt"
        print(f"check_fft: reading {path}", flush=True)
        try:
            failures += check_engine(path)
        except (OSError, ValueError) as problem:
            print(f"{name}: FAIL, {problem}")
            failures += 1
    if failures:
        print(f"check_fft: FAIL, {failures} problems")
        return 1
    print("check_fft: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
