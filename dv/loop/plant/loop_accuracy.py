#!/usr/bin/env python3
"""Code jitter and double-estimator bias of the loop engine against the double-precision loops."""

import math
import os
import sys

import numpy as np

# Keep the source tree free of bytecode from the import below
sys.dont_write_bytecode = True
from ambiguity import check_flag, read_logs
from loop_double import Cases, Plant, TAPS, Update, fold, normals, read_tables, run

JITTER_LIMIT_DB = 0.5
BIAS_LIMIT_CHIPS = 0.002
LOCK_LIMIT_CYCLES = 0.05
TAP_TOLERANCE = 2
TAP_LIMIT = (1 << 23) - 1


def fail(message):
    print(f"CHECK FAILED: {message}")
    sys.exit(1)


def read_fixed(path, cases):
    """Errors of the testbench run: code, subcarrier, range and carrier per dump."""
    count = len(cases.channels)
    total = cases.warmup + cases.updates
    err = {key: [np.full(total[i], np.nan) for i in range(count)] for key in ("code", "sc", "range", "carr")}
    index = {ch: i for i, ch in enumerate(cases.channels)}
    try:
        lines = open(path).read().splitlines()
    except OSError as exc:
        fail(f"cannot read {path}: {exc}")
    for number, line in enumerate(lines, 1):
        fields = line.split()
        try:
            if len(fields) != 6:
                raise ValueError("field count")
            ch, step = int(fields[0]), int(fields[1])
            values = list(map(float, fields[2:6]))
            row = index[ch]
            for key, value in zip(("code", "sc", "range", "carr"), values):
                err[key][row][step] = value
        except (ValueError, IndexError, KeyError):
            fail(f"{path}:{number}: cannot parse '{line}'")
    for i, name in enumerate(cases.name):
        missing = int(np.sum(np.isnan(err["range"][i])))
        if missing:
            fail(f"{name}: {missing} of {total[i]} updates missing from {path}")
    return err


def replay(folder, cases, tables):
    """Run the NumPy plant on the updates the testbench applied and compare its taps.

    Both plants draw the same noise, so the taps differ only by rounding.
    Returns the largest difference in LSB and the number of dumps compared.
    """
    path = os.path.join(folder, "plant_trace.txt")
    taps, updates, indexes = {}, {}, {}
    try:
        for number, line in enumerate(open(path), 1):
            fields = line.split()
            if fields[0] == "T":
                ch, step, index = map(int, fields[1:4])
                values = list(map(int, fields[4:]))
                if len(values) != 2 * TAPS:
                    raise ValueError("tap count")
                taps[(ch, step)] = np.array(values[0::2]) + 1j * np.array(values[1::2])
                indexes[(ch, step)] = index
            elif fields[0] == "A":
                ch, step, rate_en, carr, code, sc, step_en, code_step, sc_step, spacing_en, spacing = \
                    map(int, fields[1:])
                adapt = (cases.loop0[cases.channels.index(ch)] >> 6) & 1
                if step_en or not rate_en or (spacing_en and not adapt):
                    fail(f"channel {ch} update {step}: no rates, or steps or spacing in a case without "
                         "jumps, corrections or adaptive spacing")
                updates[(ch, step)] = (carr, code, sc, spacing_en, spacing)
            else:
                raise ValueError(fields[0])
    except (OSError, ValueError, IndexError) as exc:
        fail(f"cannot read {path}: {exc}")
    steps = min(sum(1 for key in taps if key[0] == ch) for ch in cases.channels)
    if steps == 0:
        fail(f"{path} holds no traced dumps")
    plant = Plant(cases, tables)
    noise = np.stack([normals(seed, steps) for seed in cases.seed], axis=1)
    start = np.zeros(len(cases.channels), np.int64)
    pending = None
    worst = 0.0
    for step in range(steps):
        values, start = plant.dump(start, pending, noise[step])
        expected = np.clip(np.round(values.real), -TAP_LIMIT - 1, TAP_LIMIT) \
            + 1j * np.clip(np.round(values.imag), -TAP_LIMIT - 1, TAP_LIMIT)
        for row, ch in enumerate(cases.channels):
            if indexes[(ch, step)] != start[row]:
                fail(f"{cases.name[row]} dump {step}: the testbench closed at sample {indexes[(ch, step)]}, "
                     f"the NumPy plant at {start[row]}")
            gap = taps[(ch, step)] - expected[row]
            diff = max(np.max(np.abs(gap.real)), np.max(np.abs(gap.imag)))
            worst = max(worst, diff)
            if diff > TAP_TOLERANCE:
                fail(f"{cases.name[row]} dump {step}: taps differ from the NumPy plant by {diff:.0f} LSB")
        if step + 1 < steps:
            if any((ch, step) not in updates for ch in cases.channels):
                fail(f"update {step} missing from {path}")
            given = np.array([updates[(ch, step)] for ch in cases.channels], float).T
            pending = Update(given[0], given[1], given[2], given[3] != 0, given[4])
    return worst, steps


def main():
    if len(sys.argv) != 2:
        print("usage: loop_accuracy.py FOLDER")
        return 2
    folder = sys.argv[1]
    try:
        cases = Cases(os.path.join(folder, "cases.txt"))
        tables = read_tables(folder)
    except (OSError, ValueError) as exc:
        fail(f"cannot read the plant in {folder}: {exc}")
    fixed = read_fixed(os.path.join(folder, "fixed_errors.txt"), cases)
    worst, traced = replay(folder, cases, tables)
    print(f"plant replay: {traced} dumps per channel, taps within {worst:.0f} LSB of the NumPy plant")
    double = run(cases, tables)

    misses = []
    print("Errors in chips over each case's measured updates: the combined range in double-estimator mode,")
    print("the code phase otherwise. ratio dB = 20 log10(rms fixed / rms double), both on the same noise.")
    print(f"{'case':14s} {'C/N0':>5s} {'rms fixed':>10s} {'double':>9s} {'ratio dB':>9s} "
          f"{'mean fixed':>11s} {'double':>9s} {'carrier rms':>12s} {'double':>7s}")
    for i, name in enumerate(cases.name):
        window = slice(cases.warmup[i], cases.warmup[i] + cases.updates[i])
        f_err = fixed["range"][i][window]
        d_err = double["range"][i, window]
        f_std, d_std = np.std(f_err), np.std(d_err)
        f_mean, d_mean = np.mean(f_err), np.mean(d_err)
        f_carr = np.std(fold(fixed["carr"][i][window]))
        d_carr = np.std(fold(double["carr"][i, window]))
        ratio = 20 * math.log10(f_std / d_std) if f_std > 0 and d_std > 0 else math.inf
        de = cases.track[i] == 1
        print(f"{name:14s} {cases.cn0[i]:5.1f} {f_std:10.5f} {d_std:9.5f} {ratio:+9.3f} "
              f"{f_mean:+11.5f} {d_mean:+9.5f} {f_carr:12.4f} {d_carr:7.4f}")
        if not abs(ratio) <= JITTER_LIMIT_DB:
            misses.append(f"{name}: code jitter {ratio:+.3f} dB from double precision (limit {JITTER_LIMIT_DB})")
        if cases.accuracy[i] and de and not abs(f_mean) < BIAS_LIMIT_CHIPS:
            misses.append(f"{name}: double-estimator bias {f_mean:+.5f} chips (limit {BIAS_LIMIT_CHIPS})")
        if not cases.accuracy[i] and not abs(f_mean - d_mean) < BIAS_LIMIT_CHIPS:
            misses.append(f"{name}: mean error {f_mean:+.5f} chips against {d_mean:+.5f} in double precision")
        if not max(f_carr, d_carr) < LOCK_LIMIT_CYCLES:
            misses.append(f"{name}: carrier not locked ({f_carr:.4f}, {d_carr:.4f} cycles rms)")
    logs = read_logs(folder)
    flagged = check_flag(cases, *logs, "loop accuracy")
    if flagged:
        misses.append(f"{flagged} dumps with the ambiguity valid on a combined range half a sub-chip or more off")
    for miss in misses:
        print(f"MISS: {miss}")
    if misses:
        fail(f"{len(misses)} figures miss their limits")
    print(f"loop accuracy: every case within {JITTER_LIMIT_DB} dB of double precision, "
          f"double-estimator bias below {BIAS_LIMIT_CHIPS} chips, no dump with a wrong ambiguity-valid flag")
    return 0


if __name__ == "__main__":
    sys.exit(main())
