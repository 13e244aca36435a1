#!/usr/bin/env python3
"""Post-correlation SNR loss of the engine dumps against a double-precision correlation."""

import math
import sys

import numpy as np

LOSS_LIMIT_DB = 0.15
DUMPS_NEEDED = 200
PHASE_ONE = 1 << 48
TAPS = 8


def fail(message):
    print(f"CHECK FAILED: {message}")
    sys.exit(1)


def read_records(path):
    chans, taps, codes, dumps, words, groups = {}, {}, {}, {}, {}, {}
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
        except ValueError as err:
            fail(f"{path}:{number}: cannot parse ({err}): {line}")
    for ch, setup in chans.items():
        setup["group"] = groups.get(ch, "")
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


def channel(ch, setup, tap_table, codes, dump_list, words, cos_table, sin_table):
    last = dump_list[-1]["index"]
    count = last - setup["target"] + 1
    k = np.arange(count, dtype=np.uint64)
    mask = np.uint64(PHASE_ONE - 1)
    carr = (np.uint64(setup["carr_phase"]) + k * np.uint64(setup["carr_rate"] % PHASE_ONE)) & mask
    span = setup["len"] * PHASE_ONE
    epoch, code = code_track(setup["code_phase"], setup["code_rate"], span, count)
    chip = (code >> np.uint64(48)).astype(np.int64)
    frac = (code & np.uint64(PHASE_ONE - 1)).astype(np.int64)
    bits = code_bits(codes, setup["slot"], setup["len"])
    level_i, level_q = samples_of(words, setup["port"], setup["target"], count)

    trig = (carr >> np.uint64(43)).astype(np.int64)
    wipe_i = level_i * cos_table[trig] + level_q * sin_table[trig]
    wipe_q = level_q * cos_table[trig] - level_i * sin_table[trig]
    theta = 2 * np.pi * carr.astype(np.float64) / PHASE_ONE
    ideal = (level_i + 1j * level_q) * np.exp(-1j * theta)

    # Dump boundaries from the epoch count, independently of the model
    closes = [setup["target"]]
    for number in range(1, len(dump_list) + 1):
        hits = np.nonzero(epoch >= number * setup["int_epochs"])[0]
        closes.append(setup["target"] + (int(hits[0]) if hits.size else count))
    mismatches = 0
    design = []
    reference = []
    for number, record in enumerate(dump_list):
        if record["index"] != closes[number + 1] or record["epoch"] != (number + 1) * setup["int_epochs"]:
            fail(f"ch {ch} dump {number} at {record['index']} epoch {record['epoch']}, "
                 f"expected {closes[number + 1]} epoch {(number + 1) * setup['int_epochs']}")
        start = closes[number] - setup["target"]
        stop = closes[number + 1] - setup["target"]
        row_design = []
        row_reference = []
        for tap in range(TAPS):
            code_ofs, _ = tap_table[tap]
            shift_chips = (frac[start:stop] + (code_ofs << 40)) >> 48
            replica = 1 - 2 * bits[(chip[start:stop] + shift_chips) % setup["len"]]
            sums = (int(np.sum(wipe_i[start:stop] * replica)), int(np.sum(wipe_q[start:stop] * replica)))
            scale = 1 << (7 - setup["shift"])
            for part in (np.cumsum(wipe_i[start:stop] * replica), np.cumsum(wipe_q[start:stop] * replica)):
                if np.max(np.abs(part)) * scale >= (1 << 30) - 4 * 450 * scale:
                    fail(f"ch {ch} dump {number} comes near saturation; the figure needs unclamped dumps")
            expected = [value >> setup["shift"] for value in sums]
            seen = record["taps"][2 * tap:2 * tap + 2]
            if expected != seen:
                mismatches += 1
                print(f"ch {ch} dump {number} tap {tap}: design {seen}, integer recomputation {expected}")
            row_design.append(complex(seen[0], seen[1]) * (1 << setup["shift"]))
            row_reference.append(np.sum(ideal[start:stop] * replica))
        design.append(row_design)
        reference.append(row_reference)
    return mismatches, np.array(design), np.array(reference), [d["first"] for d in dump_list]


def table_loss_db(cos_table, sin_table):
    # Wipe-off table alone, averaged over a uniform carrier phase
    theta = (np.arange(32 * 1024) + 0.5) * 2 * np.pi / (32 * 1024)
    index = np.arange(32 * 1024) // 1024
    weight = cos_table[index] - 1j * sin_table[index]
    gain = np.mean(weight * np.exp(1j * theta))
    return 10 * math.log10(np.mean(np.abs(weight) ** 2) / abs(gain) ** 2)


def snr(values):
    mean = np.mean(values)
    noise = np.mean(np.abs(values - mean) ** 2)
    return abs(mean) ** 2 / noise


def group_loss(name, members, chans, taps, codes, dumps, words, cos_table, sin_table):
    total_design = 0.0
    total_reference = 0.0
    used = 0
    mismatches = 0
    for ch in members:
        if ch not in dumps or ch not in taps or len(taps[ch]) != TAPS:
            fail(f"channel {ch} has no dumps or an incomplete tap table")
        bad, design, reference, first = channel(ch, chans[ch], taps[ch], codes, dumps[ch], words,
                                                cos_table, sin_table)
        mismatches += bad
        # The first integration starts inside a code period, so it is left out
        keep = [i for i, flag in enumerate(first) if not flag][:DUMPS_NEEDED // len(members)]
        prompt_design = design[keep, 0]
        prompt_reference = reference[keep, 0]
        snr_design = snr(prompt_design)
        snr_reference = snr(prompt_reference)
        print(f"{name} ch {ch}: {len(keep)} dumps, SNR {10 * math.log10(snr_reference):.2f} dB double, "
              f"{10 * math.log10(snr_design):.2f} dB design, loss "
              f"{10 * math.log10(snr_reference / snr_design):.4f} dB")
        total_design += snr_design * len(keep)
        total_reference += snr_reference * len(keep)
        used += len(keep)
    if mismatches:
        fail(f"{mismatches} {name} dump taps differ from the integer recomputation")
    if used < DUMPS_NEEDED:
        fail(f"only {used} {name} dumps, {DUMPS_NEEDED} needed")
    return 10 * math.log10(total_reference / total_design), used


def main():
    if len(sys.argv) != 2:
        fail("usage: snr.py RECORDS")
    path = sys.argv[1]
    chans, taps, codes, dumps, words = read_records(path)
    cos_table, sin_table = wipe_tables()
    groups = {}
    for ch in sorted(chans):
        groups.setdefault(chans[ch]["group"], []).append(ch)
    if "1ms" not in groups:
        fail("no channels with 1 ms integrations")
    loss, used = group_loss("1ms", groups["1ms"], chans, taps, codes, dumps, words, cos_table,
                            sin_table)
    print(f"make snr: post-correlation SNR loss over {used} dumps of 1 ms: {loss:.4f} dB "
          f"(limit {LOSS_LIMIT_DB} dB); the wipe-off table alone costs "
          f"{table_loss_db(cos_table, sin_table):.4f} dB")

    # Reported beside the figure and listed as a known issue, not checked
    # against the limit, which is set for the 1 ms dumps.
    if "64us" in groups:
        short, short_used = group_loss("64us", groups["64us"], chans, taps, codes, dumps, words,
                                       cos_table, sin_table)
        print(f"make snr: post-correlation SNR loss over {short_used} dumps of 64 us at "
              f"Doppler within 100 Hz: {short:.4f} dB (known issue, no limit applied)")
    if loss > LOSS_LIMIT_DB:
        fail(f"loss {loss:.4f} dB above {LOSS_LIMIT_DB} dB")
    print("SNR PASSED")


if __name__ == "__main__":
    main()
