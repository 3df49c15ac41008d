#!/usr/bin/env python3
# ============================================================================
# acq_fft_cases.py : transform test frames and their NumPy transforms
# ============================================================================

import argparse
import pathlib

import numpy as np

AMPLITUDE = {"impulse": 2047, "tone": 1800, "noise": 2047, "wide": 32767}
FRACTION_BITS = 8


def frame(kind, size, index, rng):
    n = np.arange(size)
    if kind == "impulse":
        x = np.zeros(size, complex)
        x[rng.integers(size)] = complex(*rng.integers(-2047, 2048, 2))
        if index % 2:
            x[rng.integers(size)] += complex(*rng.integers(-2047, 2048, 2))
    elif kind == "tone":
        cycles = rng.integers(size) + (0.5 * (index % 2)) + rng.uniform(0, 0.3)
        phase = rng.uniform(0, 2 * np.pi)
        x = AMPLITUDE[kind] * np.exp(2j * np.pi * cycles * n / size + 1j * phase)
    elif kind in ("noise", "wide"):
        limit = AMPLITUDE[kind]
        x = rng.integers(-limit, limit + 1, size) + 1j * rng.integers(-limit, limit + 1, size)
    elif kind == "overflow":
        # A quiet frame, then a loud tone that the quiet frame's levels do not cover
        level = 40 if index == 0 else 30000
        x = level * np.exp(2j * np.pi * 3 * n / size)
    else:
        raise SystemExit(f"unknown kind {kind}")
    return np.round(x.real).astype(np.int64), np.round(x.imag).astype(np.int64)


def write_points(path, re, im, width):
    mask = (1 << width) - 1
    digits = width // 4
    with open(path, "w") as out:
        for a, b in zip(re, im):
            out.write(f"{int(b) & mask:0{digits}x}{int(a) & mask:0{digits}x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--kind", required=True)
    parser.add_argument("--log2", type=int, required=True)
    parser.add_argument("--frames", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    size = 1 << args.log2
    rng = np.random.default_rng([args.seed, args.log2, len(args.kind)])
    folder = pathlib.Path(args.out)

    # Points are {q, i} a line in natural order. The references hold 256 times
    # the FFT and N times the inverse FFT of the same points.
    for index in range(args.frames):
        re, im = frame(args.kind, size, index, rng)
        x = re + 1j * im
        write_points(folder / f"input_{index}.hex", re, im, 16)
        for name, spectrum in (("forward", np.fft.fft(x)), ("inverse", np.fft.ifft(x) * size)):
            scaled = np.round(spectrum * (1 << FRACTION_BITS))
            write_points(folder / f"{name}_{index}.hex", scaled.real, scaled.imag, 64)


if __name__ == "__main__":
    main()
