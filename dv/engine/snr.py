#!/usr/bin/env python3
"""Post-correlation SNR loss of the engine dumps against a double-precision correlation."""

import math
import sys

import numpy as np

LOSS_LIMIT_DB = 0.15
DUMPS_NEEDED = 200
PHASE_ONE = 1 << 48
TAPS = 8
IRWIN_HALL_TERMS = 12


def fail(message):
    print(f"CHECK FAILED: {message}")
    sys.exit(1)


def read_records(path):
    chans, taps, codes, dumps, words, groups = {}, {}, {}, {}, {}, {}
    owners = {}
    try:
        lines = open(path).read().splitlines()
    except OSError as err:
        fail(f"cannot read {path}: {err}")
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if not fields:
            continue
        kind, values = fields[0], fields[1:]
        try:
            if kind == "seed":
                continue
            if kind == "chan":
                ch, port, slot, length, shift, target, carr_phase, carr_rate, code_phase, code_rate, int_epochs = map(int, values[:11])
                chans[ch] = dict(port=port, slot=slot, len=length, shift=shift, target=target,
                                 carr_phase=carr_phase, carr_rate=carr_rate,
                                 code_phase=code_phase, code_rate=code_rate, int_epochs=int_epochs)
            elif kind == "group":
                groups[int(values[0])] = values[1]
            elif kind == "owner":
                key, ch, first, end = map(int, values)
                owners.setdefault(ch, []).append((first, end, key))
            elif kind == "signal":
                chans[int(values[0])]["signal"] = (float(values[1]), float(values[2]))
            elif kind == "tap":
                ch, tap, code_ofs, sc_ofs = map(int, values)
                taps.setdefault(ch, {})[tap] = (code_ofs, sc_ofs)
            elif kind == "code":
                codes[(int(values[0]), int(values[1]))] = int(values[2], 16)
            elif kind == "dump":
                ch, index, epoch, first, version, sat = map(int, values[:6])
                tap_values = list(map(int, values[6:]))
                if len(tap_values) != 2 * TAPS:
                    raise ValueError("tap count")
                dumps.setdefault(ch, []).append(dict(index=index, epoch=epoch, first=first, sat=sat,
                                                     taps=tap_values))
            elif kind == "word":
                words[(int(values[0]), int(values[1]))] = int(values[2], 16)
            else:
                raise ValueError(f"unknown record {kind}")
        except (ValueError, KeyError) as err:
            fail(f"{path}:{number}: cannot parse ({err}): {line}")
    for ch, setup in chans.items():
        setup["group"] = groups.get(ch, "")
    # Jobs that share a channel own the dumps inside their sample spans
    for ch, spans in owners.items():
        for record in dumps.pop(ch, []):
            keys = [key for first, end, key in spans if first < record["index"] < end]
            if len(keys) != 1:
                fail(f"dump of channel {ch} at {record['index']} belongs to {len(keys)} jobs")
            dumps.setdefault(keys[0], []).append(record)
    for name, table in (("chan", chans), ("tap", taps), ("code", codes), ("dump", dumps),
                        ("word", words)):
        if not table:
            fail(f"no {name} records in {path}")
    return chans, taps, codes, dumps, words


def wipe_tables():
    index = np.arange(32)
    cos_table = np.array([int(round(15 * math.cos(2 * math.pi * (i + 0.5) / 32))) for i in index])
    sin_table = np.array([int(round(15 * math.sin(2 * math.pi * (i + 0.5) / 32))) for i in index])
    # Printed table, typed in
    printed_cos = [15, 14, 13, 12, 10, 7, 4, 1, -1, -4, -7, -10, -12, -13, -14, -15,
                -15, -14, -13, -12, -10, -7, -4, -1, 1, 4, 7, 10, 12, 13, 14, 15]
    printed_sin = [1, 4, 7, 10, 12, 13, 14, 15, 15, 14, 13, 12, 10, 7, 4, 1,
                -1, -4, -7, -10, -12, -13, -14, -15, -15, -14, -13, -12, -10, -7, -4, -1]
    if list(cos_table) != printed_cos or list(sin_table) != printed_sin:
        fail("wipe-off table formula and printed table differ")
    return cos_table, sin_table


def samples_of(words, port, first, count):
    first_word = first // 16
    last_word = (first + count - 1) // 16
    raw = bytearray()
    for index in range(first_word, last_word + 1):
        if (port, index) not in words:
            fail(f"sample word {index} of port {port} missing")
        raw += words[(port, index)].to_bytes(18, "little")
    bits = np.unpackbits(np.frombuffer(bytes(raw), dtype=np.uint8), bitorder="little")
    values = bits.reshape(-1, 16, 9).astype(np.int64) @ (1 << np.arange(9))
    values = values.reshape(-1)[first - 16 * first_word:][:count]
    erased = (values >> 8) & 1
    levels_i = np.where(erased, 0, 2 * ((values >> 4) & 0xF) - 15)
    levels_q = np.where(erased, 0, 2 * (values & 0xF) - 15)
    return levels_i, levels_q


def code_bits(codes, slot, length):
    bits = np.zeros(length, dtype=np.int64)
    for chip in range(length):
        key = (slot, chip // 256)
        if key not in codes:
            fail(f"code word {chip // 256} of slot {slot} missing")
        bits[chip] = (codes[key] >> (chip % 256)) & 1
    return bits


def code_track(phase, rate, span, count, chunk=32768):
    # Epoch count and code phase per sample, in chunks that fit 64 bits
    epoch = np.empty(count, dtype=np.int64)
    code = np.empty(count, dtype=np.uint64)
    for first in range(0, count, chunk):
        size = min(chunk, count - first)
        base = phase + first * rate
        position = np.uint64(base % span) + np.arange(size, dtype=np.uint64) * np.uint64(rate)
        epoch[first:first + size] = base // span + (position // np.uint64(span)).astype(np.int64)
        code[first:first + size] = position % np.uint64(span)
    return epoch, code


def irwin_hall_cdf(x):
    # Sum of twelve uniforms, the testbench's Gaussian; the upper half by symmetry
    x = np.asarray(x, dtype=np.float64)
    low = np.minimum(x, IRWIN_HALL_TERMS - x)
    low = np.clip(low, 0.0, IRWIN_HALL_TERMS / 2)
    total = np.zeros_like(low)
    for k in range(IRWIN_HALL_TERMS // 2 + 1):
        term = (-1) ** k * math.comb(IRWIN_HALL_TERMS, k) * np.clip(low - k, 0.0, None) ** IRWIN_HALL_TERMS
        total += term
    total /= math.factorial(IRWIN_HALL_TERMS)
    return np.where(x <= IRWIN_HALL_TERMS / 2, total, 1.0 - total)


def adc_moments(sigma, amplitude, points=4001):
    # Mean and mean square of the 4-bit level for a noise-free input s, over
    # the testbench's noise: level 2c - 15 with c = clamp(floor((s + n) / 2 + 8))
    grid = np.linspace(-amplitude, amplitude, points) if amplitude > 0 else np.zeros(1)
    at_least = np.ones((17, grid.size))
    at_least[16] = 0.0
    for code in range(1, 16):
        at_least[code] = 1.0 - irwin_hall_cdf((2 * code - 16 - grid) / sigma + IRWIN_HALL_TERMS / 2)
    levels = 2 * np.arange(16) - 15
    chance = at_least[:16] - at_least[1:]
    mean = levels @ chance
    square = (levels ** 2) @ chance
    if grid.size == 1:
        return lambda s: np.full_like(s, mean[0]), lambda s: np.full_like(s, square[0])
    return (lambda s: np.interp(s, grid, mean)), (lambda s: np.interp(s, grid, square))


def dump_terms(key, setup, tap_table, codes, record, words, cos_table, sin_table):
    """Noise energies of one dump, normalized by the reference's expected noise."""
    count = record["index"] - setup["target"]
    if count <= 0:
        fail(f"job {key}: dump at {record['index']} before its START")
    if record["epoch"] != setup["int_epochs"]:
        fail(f"job {key}: dump at epoch {record['epoch']}, expected {setup['int_epochs']}")
    amplitude, sigma = setup["signal"]
    k = np.arange(count, dtype=np.uint64)
    carr = (np.uint64(setup["carr_phase"]) + k * np.uint64(setup["carr_rate"] % PHASE_ONE)) \
        & np.uint64(PHASE_ONE - 1)
    span = setup["len"] * PHASE_ONE
    epoch, code = code_track(setup["code_phase"], setup["code_rate"], span, count + 1)
    # The integration closes exactly at the dump's sample, not a sample earlier
    if epoch[count] != setup["int_epochs"] or epoch[count - 1] != setup["int_epochs"] - 1:
        fail(f"job {key}: the epoch count does not reach {setup['int_epochs']} at the dump")
    chip = (code[:count] >> np.uint64(48)).astype(np.int64)
    frac = (code[:count] & np.uint64(PHASE_ONE - 1)).astype(np.int64)
    bits = code_bits(codes, setup["slot"], setup["len"])
    level_i, level_q = samples_of(words, setup["port"], setup["target"], count)
    samples = level_i + 1j * level_q

    theta = 2 * np.pi * carr.astype(np.float64) / PHASE_ONE
    rotation = np.exp(-1j * theta)
    trig = (carr >> np.uint64(43)).astype(np.int64)
    table = cos_table[trig] - 1j * sin_table[trig]

    # Expected samples and their variance under the testbench's noise
    mean_of, square_of = adc_moments(sigma, amplitude)
    signal = amplitude * (1 - 2 * bits[chip])
    expected = mean_of(signal * np.cos(theta)) + 1j * mean_of(signal * np.sin(theta))
    variance = (square_of(signal * np.cos(theta)) + square_of(signal * np.sin(theta))
                - np.abs(expected) ** 2)
    reference_noise_scale = float(np.sum(variance))
    gain = np.mean(table / rotation)

    wipe_i = level_i * cos_table[trig] + level_q * sin_table[trig]
    wipe_q = level_q * cos_table[trig] - level_i * sin_table[trig]
    scale = 1 << setup["shift"]
    reference_energy = np.zeros(TAPS)
    design_energy = np.zeros(TAPS)
    mismatches = 0
    for tap in range(TAPS):
        code_ofs, _ = tap_table[tap]
        replica = 1 - 2 * bits[(chip + ((frac + (code_ofs << 40)) >> 48)) % setup["len"]]
        sums = (int(np.sum(wipe_i * replica)), int(np.sum(wipe_q * replica)))
        for part in (np.cumsum(wipe_i * replica), np.cumsum(wipe_q * replica)):
            if np.max(np.abs(part)) * (1 << (7 - setup["shift"])) >= (1 << 30) - 4 * 450 * 128:
                fail(f"job {key} comes near saturation; the figure needs unclamped dumps")
        seen = record["taps"][2 * tap:2 * tap + 2]
        if [value >> setup["shift"] for value in sums] != seen:
            mismatches += 1
            print(f"job {key} tap {tap}: design {seen}, integer recomputation "
                  f"{[value >> setup['shift'] for value in sums]}")
        design = complex(seen[0], seen[1]) * scale
        reference = np.sum(samples * rotation * replica)
        reference_signal = np.sum(expected * rotation * replica)
        design_signal = np.sum(expected * table * replica)
        reference_energy[tap] = abs(reference - reference_signal) ** 2 / reference_noise_scale
        design_energy[tap] = abs(design - design_signal) ** 2 / (abs(gain) ** 2 * reference_noise_scale)
    return mismatches, reference_energy, design_energy, gain, count


def table_loss_db(cos_table, sin_table):
    # Wipe-off table alone, averaged over a uniform carrier phase
    theta = (np.arange(32 * 1024) + 0.5) * 2 * np.pi / (32 * 1024)
    index = np.arange(32 * 1024) // 1024
    weight = cos_table[index] - 1j * sin_table[index]
    gain = np.mean(weight * np.exp(1j * theta))
    return 10 * math.log10(np.mean(np.abs(weight) ** 2) / abs(gain) ** 2)


def main():
    if len(sys.argv) != 2:
        fail("usage: snr.py RECORDS")
    path = sys.argv[1]
    chans, taps, codes, dumps, words = read_records(path)
    cos_table, sin_table = wipe_tables()
    jobs = sorted(key for key in chans if "signal" in chans[key])
    if len(jobs) != DUMPS_NEEDED:
        fail(f"{len(jobs)} jobs with a signal, {DUMPS_NEEDED} needed")
    reference = []
    design = []
    lengths = []
    phases = []
    mismatches = 0
    for key in jobs:
        if len(dumps.get(key, [])) != 1 or key not in taps or len(taps[key]) != TAPS:
            fail(f"job {key} has {len(dumps.get(key, []))} dumps or an incomplete tap table")
        bad, ref_energy, des_energy, gain, count = dump_terms(
            key, chans[key], taps[key], codes, dumps[key][0], words, cos_table, sin_table)
        mismatches += bad
        reference.append(ref_energy)
        design.append(des_energy)
        lengths.append(count)
        phases.append(math.degrees(np.angle(gain)))
    if mismatches:
        fail(f"{mismatches} dump taps differ from the integer recomputation")
    reference = np.array(reference)
    design = np.array(design)
    lengths = np.array(lengths)

    # The reference noise must match its prediction, or the signal model is wrong
    mean_reference = float(np.mean(reference))
    print(f"reference noise over its prediction: {mean_reference:.3f} (all taps), "
          f"{float(np.mean(reference[:, 0])):.3f} (prompt)")
    if not 0.85 <= mean_reference <= 1.15:
        fail(f"reference noise is {mean_reference:.3f} of its prediction")

    loss_all = 10 * math.log10(np.sum(design) / np.sum(reference))
    loss_prompt = 10 * math.log10(np.sum(design[:, 0]) / np.sum(reference[:, 0]))
    short = lengths < 32736
    for name, rows in (("under 1 ms", short), ("1 ms and longer", ~short)):
        if np.any(rows):
            print(f"{name}: {int(np.sum(rows))} dumps, loss "
                  f"{10 * math.log10(np.sum(design[rows]) / np.sum(reference[rows])):.4f} dB")
    print(f"integration lengths {lengths.min()} to {lengths.max()} samples, "
          f"median {int(np.median(lengths))}; coherent phase error of the design "
          f"{np.max(np.abs(phases)):.2f} degrees at most")
    print(f"make snr: post-correlation SNR loss over {len(jobs)} random dumps: {loss_all:.4f} dB "
          f"(all eight correlators), {loss_prompt:.4f} dB (prompt), limit {LOSS_LIMIT_DB} dB; "
          f"the wipe-off table alone costs {table_loss_db(cos_table, sin_table):.4f} dB")
    if loss_all > LOSS_LIMIT_DB or loss_prompt > LOSS_LIMIT_DB:
        fail(f"loss above {LOSS_LIMIT_DB} dB")
    print("SNR PASSED")


if __name__ == "__main__":
    main()
