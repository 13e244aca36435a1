#!/usr/bin/env python3
"""Acquisition FFT outputs against the definition in NumPy and a double-precision FFT."""

import sys

import numpy as np

RMS_LIMIT = 10.0
MAX_LIMIT = 250.0


def fail(message):
    print(f"CHECK FAILED: {message}")
    sys.exit(1)


def round_away(x):
    return np.where(x >= 0, np.floor(x + 0.5), -np.floor(-x + 0.5)).astype(np.int64)


def bitrev(points):
    bits = points.bit_length() - 1
    return np.array([int(format(t, f"0{bits}b")[::-1], 2) for t in range(points)])


def transform(re, im, mask, points):
    """The pipeline's in-place definition: paired butterflies, -j, rounding, twiddles."""
    stages = points.bit_length() - 1
    angle = 2 * np.pi * np.arange(points) / points
    tc = round_away(16384 * np.cos(angle))
    ts = round_away(16384 * np.sin(angle))
    xr = np.array(re, dtype=np.int64)
    xi = np.array(im, dtype=np.int64)
    for s in range(stages):
        size = points >> s
        half = size // 2
        xr = xr.reshape(-1, size)
        xi = xi.reshape(-1, size)
        ar, ai = xr[:, :half], xi[:, :half]
        br, bi = xr[:, half:], xi[:, half:]
        if s % 2 == 1:
            second = (np.arange(xr.shape[0]) % 2 == 1)[:, None]
            br, bi = np.where(second, bi, br), np.where(second, -br, bi)
        outs = [ar + br, ai + bi, ar - br, ai - bi]
        if (mask >> s) & 1:
            outs = [(v + 1) >> 1 for v in outs]
        # A shifted 65,535 gives 32,768, which the 16-bit array cannot hold
        outs = [np.clip(v, -32768, 32767) for v in outs]
        xr = np.concatenate([outs[0], outs[2]], axis=1).reshape(-1)
        xi = np.concatenate([outs[1], outs[3]], axis=1).reshape(-1)
        block = points >> (s - 1) if s > 0 else 0
        if s % 2 == 1 and block >= 8:
            local = np.arange(points) % block
            b1 = local // (block // 2)
            b2 = (local // (block // 4)) % 2
            r = local % (block // 4)
            e = (r * (b1 + 2 * b2) * (points // block)) % points
            a, b = xr, xi
            xr = np.clip((a * tc[e] + b * ts[e] + (1 << 13)) >> 14, -32768, 32767)
            xi = np.clip((b * tc[e] - a * ts[e] + (1 << 13)) >> 14, -32768, 32767)
    return xr, xi


def main():
    if len(sys.argv) != 2:
        fail("usage: fft_check.py RECORDS")
    points = None
    jobs = {}
    inputs = {}
    outputs = {}
    try:
        lines = open(sys.argv[1]).read().splitlines()
    except OSError as err:
        fail(f"cannot read {sys.argv[1]}: {err}")
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if not fields:
            continue
        try:
            if fields[0] == "points":
                points = int(fields[1])
            elif fields[0] == "job":
                jobs[int(fields[1])] = int(fields[2])
            elif fields[0] in ("in", "out"):
                job, pos, re, im = map(int, fields[1:5])
                table = inputs if fields[0] == "in" else outputs
                table.setdefault(job, {})[pos] = (re, im)
            else:
                raise ValueError(f"unknown record {fields[0]}")
        except (ValueError, IndexError) as err:
            fail(f"{sys.argv[1]}:{number}: cannot parse ({err}): {line}")
    if points is None or not jobs:
        fail("no transforms in the records")
    order = bitrev(points)
    worst_rms = 0.0
    worst_max = 0.0
    for job, mask in sorted(jobs.items()):
        if len(inputs.get(job, {})) != points or len(outputs.get(job, {})) != points:
            fail(f"transform {job}: {len(inputs.get(job, {}))} inputs and {len(outputs.get(job, {}))} outputs")
        x = np.array([inputs[job][i] for i in range(points)], dtype=np.int64)
        y = np.array([outputs[job][t] for t in range(points)], dtype=np.int64)
        dr, di = transform(x[:, 0], x[:, 1], mask, points)
        differ = np.count_nonzero((dr != y[:, 0]) | (di != y[:, 1]))
        if differ:
            fail(f"transform {job}: {differ} outputs differ from the definition")
        scale = 2.0 ** -bin(mask & (points - 1)).count("1")
        exact = np.fft.fft(x[:, 0] + 1j * x[:, 1])[order] * scale
        error = np.concatenate([y[:, 0] - exact.real, y[:, 1] - exact.imag])
        rms = float(np.sqrt(np.mean(error ** 2)))
        peak = float(np.max(np.abs(error)))
        size = float(np.sqrt(np.mean(np.concatenate([exact.real, exact.imag]) ** 2)))
        print(f"transform {job}: error {rms:.2f} LSB rms, {peak:.0f} LSB at most, outputs {size:.0f} rms")
        worst_rms = max(worst_rms, rms)
        worst_max = max(worst_max, peak)
    print(f"{len(jobs)} transforms of {points} points: worst error {worst_rms:.2f} LSB rms "
          f"(limit {RMS_LIMIT:.0f}), {worst_max:.0f} LSB at most (limit {MAX_LIMIT:.0f})")
    if worst_rms > RMS_LIMIT or worst_max > MAX_LIMIT:
        fail("error against the double-precision FFT is over the bound")
    print("fft_check: bit-exact to the definition and within the bound")


if __name__ == "__main__":
    main()
