#!/usr/bin/env python3
"""Independent recomputation of engine dumps with BOC, overlay, tap offsets and saturation."""

import sys

import numpy as np

# Keep the source tree free of bytecode from the import below
sys.dont_write_bytecode = True
from snr import PHASE_ONE, TAPS, code_bits, code_track, fail, read_records, samples_of, wipe_tables

MASK64 = (1 << 64) - 1


def read_modes(path):
    modes = {}
    for line in open(path):
        fields = line.split()
        if fields and fields[0] == "chan":
            if len(fields) != 23:
                fail(f"channel record without its mode fields: {line.strip()}")
            values = list(map(int, fields[1:]))
            modes[values[0]] = dict(track=values[11], boc=values[12], cos=values[13],
                                    ovl_en=values[14], ovl_len=values[15], ovl_slot=values[16],
                                    ovl_offset=values[17], sc_phase=values[18], sc_rate=values[19],
                                    sc_step_en=values[20], sc_rate_en=values[21])
    return modes


def check_channel(ch, setup, mode, tap_table, codes, dump_list, words, cos_table, sin_table):
    last = dump_list[-1]["index"]
    count = last - setup["target"] + 1
    k = np.arange(count, dtype=np.uint64)
    carr = (np.uint64(setup["carr_phase"]) + k * np.uint64(setup["carr_rate"] % PHASE_ONE)) \
        & np.uint64(PHASE_ONE - 1)
    span = setup["len"] * PHASE_ONE
    epoch, code = code_track(setup["code_phase"], setup["code_rate"], span, count)
    chip = (code >> np.uint64(48)).astype(np.int64)
    frac = (code & np.uint64(PHASE_ONE - 1)).astype(np.int64)
    if mode["track"] == 1:
        # START hands the subcarrier over from the code unless the command
        # gives its own step or rate
        start_phase = mode["boc"] * setup["code_phase"]
        if mode["sc_step_en"]:
            start_phase += mode["sc_phase"]
        start_rate = mode["boc"] * setup["code_rate"]
        if mode["sc_rate_en"]:
            start_rate = mode["sc_rate"]
        subcarrier = np.uint64(start_phase & MASK64) + k * np.uint64(start_rate % PHASE_ONE)
    else:
        # Slaved to the epoch-extended code phase, modulo 2^64
        extended = epoch.astype(np.uint64) * np.uint64(span) + code
        subcarrier = np.uint64(mode["boc"]) * extended
    bits = code_bits(codes, setup["slot"], setup["len"])
    overlay = np.zeros(count, dtype=np.int64)
    if mode["ovl_en"]:
        overlay_bits = code_bits(codes, mode["ovl_slot"], mode["ovl_len"])
        overlay = overlay_bits[(epoch % mode["ovl_len"] + mode["ovl_offset"]) % mode["ovl_len"]]
    level_i, level_q = samples_of(words, setup["port"], setup["target"], count)
    trig = (carr >> np.uint64(43)).astype(np.int64)
    wipe_i = level_i * cos_table[trig] + level_q * sin_table[trig]
    wipe_q = level_q * cos_table[trig] - level_i * sin_table[trig]

    replicas = []
    for tap in range(TAPS):
        code_ofs, sc_ofs = tap_table[tap]
        a = bits[(chip + ((frac + (code_ofs << 40)) >> 48)) % setup["len"]]
        s = np.zeros(count, dtype=np.int64)
        if mode["boc"]:
            shifted = subcarrier + np.uint64((sc_ofs << 40) & MASK64)
            bit48 = ((shifted >> np.uint64(48)) & np.uint64(1)).astype(np.int64)
            bit47 = ((shifted >> np.uint64(47)) & np.uint64(1)).astype(np.int64)
            s = bit48 ^ bit47 if mode["cos"] else bit48
        replicas.append(1 - 2 * (a ^ overlay ^ s))

    mismatches = 0
    begin = 0
    last_epoch = 0
    for number, record in enumerate(dump_list):
        hits = np.nonzero(epoch - last_epoch >= setup["int_epochs"])[0]
        hits = hits[hits >= begin]
        if not hits.size:
            fail(f"ch {ch} dump {number} not found in the samples")
        stop = int(hits[0])
        if record["index"] != setup["target"] + stop or record["epoch"] != epoch[stop]:
            fail(f"ch {ch} dump {number} at {record['index']} epoch {record['epoch']}, expected "
                 f"{setup['target'] + stop} epoch {epoch[stop]}")
        expected = []
        saturated = 0
        # Vectors are aligned to multiples of four in the port's index
        first_n = setup["target"] + begin
        edges = [0] + list(range((4 - first_n % 4) % 4 or 4, stop - begin, 4))
        edges = sorted(set(e for e in edges if e < stop - begin))
        for tap in range(TAPS):
            for wipe in (wipe_i, wipe_q):
                products = wipe[begin:stop] * replicas[tap][begin:stop]
                total = 0
                if products.size:
                    for vector in np.add.reduceat(products, edges):
                        total += int(vector) << (7 - setup["shift"])
                        if total > (1 << 30) - 1 or total < -(1 << 30):
                            total = max(min(total, (1 << 30) - 1), -(1 << 30))
                            saturated = 1
                expected.append(total >> 7)
        if saturated != record["sat"]:
            mismatches += 1
            print(f"ch {ch} dump {number}: SAT {record['sat']}, recomputed {saturated}")
        if expected != record["taps"]:
            mismatches += 1
            print(f"ch {ch} dump {number}: design {record['taps']}\n    recomputed {expected}")
        begin = stop
        last_epoch = epoch[stop]
    return mismatches, len(dump_list)


def main():
    if len(sys.argv) != 2:
        fail("usage: model_check.py RECORDS")
    path = sys.argv[1]
    chans, taps, codes, dumps, words = read_records(path)
    modes = read_modes(path)
    cos_table, sin_table = wipe_tables()
    mismatches = 0
    checked = 0
    for ch in sorted(chans):
        if ch not in dumps or ch not in taps or len(taps[ch]) != TAPS:
            fail(f"channel {ch} has no dumps or an incomplete tap table")
        bad, number = check_channel(ch, chans[ch], modes[ch], taps[ch], codes, dumps[ch], words,
                                    cos_table, sin_table)
        mismatches += bad
        checked += number
    if mismatches:
        fail(f"{mismatches} of {checked} dumps differ from the recomputation")
    print(f"{checked} dumps of {len(chans)} channels match the recomputation")
    print("MODEL CHECK PASSED")


if __name__ == "__main__":
    main()
