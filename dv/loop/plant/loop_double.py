#!/usr/bin/env python3
"""The loop engine's loops in double precision, closed on the correlation-level plant."""

import math
import os
import sys

import numpy as np

SAMPLE_RATE = 32.736e6
CODE_LEN = 1023
BLOCK = 256
TAPS = 8
EPOCH_SAMPLES = 32736
NOISE_PER_DUMP = 16384.0
CARRIER_RATIO = 1540
PHASE_ONE = 2.0 ** 48
CODE_RATE_NOMINAL = 2.0 ** 43
KINDS = ("bpsk", "boc_sin", "boc_cos")
TC_POINTS = 513
TS_POINTS = 128
TC_FIRST = -2.0
TS_FIRST = -0.5
GRID_STEP = 1.0 / 128
PROFILE_FIELDS = ("KP1", "KP2", "KP3", "KF0", "KF1", "KF2", "KD1", "KD2", "KS1", "KS2")
TRACK_DE = 1

GOLDEN = np.uint64(0x9E3779B97F4A7C15)


def signed(value, bits):
    return value - ((value >> (bits - 1)) << bits)


class Cases:
    """Channels, tap tables, noise factors and loop profiles from cases.txt."""

    def __init__(self, path):
        self.profiles = {}
        rows, taps, chol = {}, {}, {}
        with open(path) as text:
            for line in text:
                fields = line.split()
                if not fields or fields[0] == "end":
                    continue
                if fields[0] == "profile":
                    self.profiles[int(fields[1])] = [int(w, 16) for w in fields[2:]]
                elif fields[0] == "case":
                    rows[int(fields[1])] = fields[2:]
                elif fields[0] == "taps":
                    values = list(map(int, fields[2:]))
                    taps[int(fields[1])] = (values[0::2], values[1::2])
                elif fields[0] == "chol":
                    factor = np.zeros((TAPS, TAPS))
                    factor[np.tril_indices(TAPS)] = list(map(float, fields[3:]))
                    chol.setdefault(int(fields[1]), {})[int(fields[2])] = factor
                else:
                    raise ValueError(f"{path}: unknown line '{fields[0]}'")
        self.channels = sorted(rows)
        if not self.channels or set(taps) != set(rows) or set(chol) != set(rows):
            raise ValueError(f"{path}: incomplete case list")
        columns = list(zip(*(rows[c] for c in self.channels)))
        self.name = list(columns[0])
        self.kind, self.ratio, self.track, self.loop0, self.loop1 = (np.array(col, int) for col in columns[1:6])
        self.cn0 = np.array(columns[6], float)
        self.seed = [int(v) for v in columns[7]]
        (self.carr_cmd_hz, self.doppler, self.doppler_rate, self.doppler_jerk, self.phase0, self.code_err0,
         self.mp_delay, self.mp_amp, self.mp_phase) = (np.array(col, float) for col in columns[8:17])
        self.accuracy = np.array(columns[17], int).astype(bool)
        self.warmup = np.array(columns[18], int)
        self.updates = np.array(columns[19], int)
        self.code_ofs = np.array([taps[c][0] for c in self.channels], float)
        self.sc_ofs = np.array([taps[c][1] for c in self.channels], float)
        self.chol = [chol[c] for c in self.channels]

    def gains(self, row):
        """Real gains m 2^k of a channel's profile, and its other words."""
        words = self.profiles[self.loop0[row] & 7]
        out = {name: signed(w & 0xFFFF, 16) * 2.0 ** signed((w >> 16) & 0x1F, 5)
               for name, w in zip(PROFILE_FIELDS, words)}
        out["FLL_THR"] = words[10] & 0xFFFF
        out["FLL_COUNT"] = (words[10] >> 16) & 0xFF
        out["BETA"] = (words[11] >> 16) & 0xFFFF
        out["NARROW"] = words[12] & 0x7FF
        out["STEP_LOG2"] = (words[12] >> 16) & 0x7
        return out


def carrier_rate_word(hz):
    """Carrier command rate as the testbench programs it."""
    return math.floor(hz / SAMPLE_RATE * PHASE_ONE + 0.5)


def read_tables(folder):
    tables = {}
    for kind in KINDS:
        with open(os.path.join(folder, f"q_{kind}.hex")) as text:
            bits = np.array([int(line, 16) for line in text if line.strip()], np.uint64)
        tables[kind] = bits.view(np.float64).reshape(TC_POINTS, -1)
    return tables


def surface(stack, kind, tc, ts):
    """Bilinear lookup as the testbench does it: zero beyond the code-delay
    range, periodic in the subcarrier delay."""
    x = (tc - TC_FIRST) / GRID_STEP
    inside = (x >= 0) & (x <= TC_POINTS - 1)
    x = np.clip(x, 0, TC_POINTS - 1)
    i = np.minimum(np.floor(x).astype(int), TC_POINTS - 2)
    fx = x - i
    y = np.mod((ts - TS_FIRST) / GRID_STEP, TS_POINTS)
    j = np.floor(y).astype(int)
    fy = y - j
    j %= TS_POINTS
    k = (j + 1) % TS_POINTS
    value = ((1 - fx) * ((1 - fy) * stack[kind, i, j] + fy * stack[kind, i, k])
             + fx * ((1 - fy) * stack[kind, i + 1, j] + fy * stack[kind, i + 1, k]))
    return np.where(inside, value, 0.0)


def splitmix(z):
    z = (z ^ (z >> np.uint64(30))) * np.uint64(0xBF58476D1CE4E5B9)
    z = (z ^ (z >> np.uint64(27))) * np.uint64(0x94D049BB133111EB)
    return z ^ (z >> np.uint64(31))


def normals(seed, dumps):
    """Sixteen standard normals per dump, I of taps 0 to 7 and then Q.

    splitmix64 at counter 16 d + k + 1 from a hashed seed, then Box-Muller on
    pairs, the same draws as the testbench's plant.
    """
    counter = np.arange(1, 16 * dumps + 1, dtype=np.uint64)
    with np.errstate(over="ignore"):
        base = splitmix(np.array([seed], np.uint64) + GOLDEN)
        raw = splitmix(base + counter * GOLDEN)
    uniform = (((raw >> np.uint64(11)).astype(np.float64) + 0.5) * 2.0 ** -53).reshape(dumps, 8, 2)
    radius = np.sqrt(-2.0 * np.log(uniform[:, :, 0]))
    angle = 2.0 * np.pi * uniform[:, :, 1]
    out = np.empty((dumps, 16))
    out[:, 0::2] = radius * np.cos(angle)
    out[:, 1::2] = radius * np.sin(angle)
    return out


def fold(cycles):
    return np.mod(cycles + 0.25, 0.5) - 0.25


class Update:
    """Loop rates in 2^-48 units per sample and the spacing, for every channel."""

    def __init__(self, carr, code, sc, spacing_en, spacing):
        self.carr, self.code, self.sc = carr, code, sc
        self.spacing_en, self.spacing = spacing_en, spacing


class Plant:
    """Every channel's true signal, kept as errors against its NCOs, and the
    NCOs in double precision. Updates apply at the pass start after a dump."""

    def __init__(self, cases, tables):
        self.cases = cases
        bpsk = np.repeat(tables["bpsk"], TS_POINTS, axis=1)
        self.stack = np.stack([bpsk, tables["boc_sin"], tables["boc_cos"]])
        count = len(cases.channels)
        self.de = cases.track == TRACK_DE
        self.ratio = np.maximum(cases.ratio, 1)
        self.code = np.zeros(count)
        self.err_code = cases.code_err0.copy()
        self.err_sc = cases.ratio * cases.code_err0
        self.err_carr = cases.phase0.copy()
        self.rate_code = np.zeros(count)
        self.rate_sc = np.zeros(count)
        self.rate_carr = np.zeros(count)
        self.spacing = np.zeros(count)
        carr_words = [carrier_rate_word(f) for f in cases.carr_cmd_hz]
        self.carr_cmd = np.array(carr_words, float)
        self.code_cmd = np.array([math.floor(w / CARRIER_RATIO + 0.5) for w in carr_words], float)
        self.noise_scale = NOISE_PER_DUMP / math.sqrt(EPOCH_SAMPLES)
        self.amplitude = self.noise_scale * np.sqrt(2 * 10 ** (cases.cn0 / 10) / SAMPLE_RATE)
        self.tap_index = np.arange(TAPS)

    def doppler_cycles(self, start, stop):
        c = self.cases
        t0, t1 = start / SAMPLE_RATE, stop / SAMPLE_RATE
        dt = t1 - t0
        return (c.doppler * dt + c.doppler_rate * dt * (t1 + t0) / 2
                + c.doppler_jerk * dt * (t1 * t1 + t1 * t0 + t0 * t0) / 6)

    def segment(self, start, stop):
        """Advance over [start, stop) at the rates in use; return the
        segment's length, mean errors, carrier rotation and code offsets."""
        length = (stop - start).astype(float)
        cycles = self.doppler_cycles(start, stop)
        d_code = -(self.code_cmd + self.rate_code) * length / PHASE_ONE + cycles / CARRIER_RATIO
        d_sc = np.where(self.de, -(self.cases.ratio * self.code_cmd + self.rate_sc) * length / PHASE_ONE
                        + self.cases.ratio * cycles / CARRIER_RATIO, self.cases.ratio * d_code)
        d_carr = cycles - (self.carr_cmd + self.rate_carr) * length / PHASE_ONE
        mean_code = self.err_code + d_code / 2
        mean_sc = self.err_sc + d_sc / 2
        rotation = np.exp(2j * np.pi * (self.err_carr + d_carr / 2)) * np.sinc(d_carr)
        self.err_code = self.err_code + d_code
        self.err_sc = self.err_sc + d_sc
        self.err_carr = self.err_carr + d_carr
        self.err_carr -= np.floor(self.err_carr + 0.5)
        self.code = self.code + (CODE_RATE_NOMINAL + self.code_cmd + self.rate_code) * length / PHASE_ONE
        return length, mean_code, mean_sc, rotation, self.code_offsets()

    def code_offsets(self):
        """Tap code offsets in 2^-8 chip, taps 1 to 4 moved to the spacing in double-estimator mode."""
        ofs = self.cases.code_ofs
        moved = ((self.de & (self.spacing != 0))[:, None] & (self.tap_index >= 1) & (self.tap_index <= 4)
                 & (ofs != 0))
        return np.where(moved, np.sign(ofs) * self.spacing[:, None], ofs)

    def correlate(self, mean_code, mean_sc, code_ofs):
        """Noiseless taps per unit amplitude, direct path and second path,
        for segments stacked along the first axis."""
        c = self.cases
        tc = mean_code[..., None] - code_ofs / 256
        ts = (mean_sc[..., None] - c.sc_ofs / 256) / self.ratio[:, None]
        delay = c.mp_delay[:, None]
        both = surface(self.stack, c.kind[:, None], np.stack([tc, tc - delay]), np.stack([ts, ts - delay]))
        path2 = c.mp_amp[:, None] * np.exp(2j * np.pi * c.mp_phase[:, None])
        return both[0] + path2 * both[1]

    def dump(self, start, update, noise):
        """One integration from the last dump to the next epoch: the rest of
        the pass at the old rates, the update, then the new rates. Returns the
        taps and the epoch sample."""
        pass_start = (start // BLOCK + 1) * BLOCK
        parts = [self.segment(start, pass_start)]
        if update is not None:
            self.rate_carr, self.rate_code, self.rate_sc = update.carr, update.code, update.sc
            self.spacing = np.where(update.spacing_en, update.spacing, self.spacing)
        speed = (CODE_RATE_NOMINAL + self.code_cmd + self.rate_code) / PHASE_ONE
        stop = pass_start + np.ceil((CODE_LEN - self.code) / speed).astype(np.int64)
        parts.append(self.segment(pass_start, stop))
        self.code -= CODE_LEN

        length, mean_code, mean_sc, rotation, ofs = (np.stack(item) for item in zip(*parts))
        signal = np.sum((length * rotation)[..., None] * self.correlate(mean_code, mean_sc, ofs), axis=0)
        total = np.sum(length, axis=0)
        factor = np.array([self.cases.chol[row][int(s)] for row, s in enumerate(self.spacing)])
        noise_i = np.einsum("cjk,ck->cj", factor, noise[:, :8])
        noise_q = np.einsum("cjk,ck->cj", factor, noise[:, 8:])
        sigma = self.noise_scale * np.sqrt(total)
        return self.amplitude[:, None] * signal + sigma[:, None] * (noise_i + 1j * noise_q), stop


def range_error(cases, err_code, err_sc):
    """Combined-range error in chips: the subcarrier error plus the whole
    sub-chips that the code estimate puts it off by; the code error for BPSK."""
    whole = np.floor(cases.ratio * err_code - err_sc + 0.5)
    return np.where(cases.track == TRACK_DE, (err_sc + whole) / np.maximum(cases.ratio, 1), err_code)


class Loops:
    """Discriminators and filters of every channel in double precision."""

    def __init__(self, cases):
        self.cases = cases
        count = len(cases.channels)
        gains = [cases.gains(row) for row in range(count)]
        self.gain = {name: np.array([g[name] for g in gains], float) for name in gains[0]}
        self.fll = (cases.loop0 >> 3) & 1 == 1
        self.adapt = (cases.loop0 >> 6) & 1 == 1
        self.order3 = (cases.loop0 >> 7) & 1 == 1
        self.code_order2 = (cases.loop0 >> 8) & 1 == 1
        self.aid = (cases.loop1 & 0xFFFF) / 2.0 ** (16 + ((cases.loop1 >> 16) & 0xF))
        self.de = cases.track == TRACK_DE
        self.w1, self.w2, self.u, self.v = (np.zeros(count) for _ in range(4))
        self.count = np.zeros(count)
        self.prev = np.zeros(count)
        self.prev_valid = np.zeros(count, bool)
        self.sf = np.minimum(np.abs(cases.code_ofs[:, 1]), 2047)

    @staticmethod
    def dot(early, late, prompt):
        power = np.abs(prompt) ** 2
        value = np.real((early - late) * np.conj(prompt)) / np.where(power > 0, power, 1.0)
        return np.where(power > 0, np.clip(value * 2 ** 14, -32767, 32767), 0.0)

    def update(self, taps):
        g = self.gain
        angle = np.angle(taps[:, 0]) / (2 * np.pi)
        e_p = fold(angle) * 2 ** 17
        e_f = np.where(self.prev_valid, fold(angle - self.prev) * 2 ** 17, 0.0)
        self.prev = angle
        self.prev_valid[:] = True
        d_code = self.dot(taps[:, 1], taps[:, 2], taps[:, 0])
        d_sc = np.where(self.de, self.dot(taps[:, 3], taps[:, 4], taps[:, 0]), 0.0)

        # Carrier: FLL pull-in, then the PLL with its FLL assist
        fll = self.fll.copy()
        self.count = np.where(fll, np.where(np.abs(e_f) <= g["FLL_THR"], np.minimum(self.count + 1, 255), 0),
                              self.count)
        self.fll = fll & (self.count < g["FLL_COUNT"])
        w2 = np.where(self.order3, self.w2 + g["KP3"] * e_p + g["KF2"] * e_f, 0.0)
        w1 = self.w1 + g["KP2"] * e_p + g["KF1"] * e_f + np.where(self.order3, w2, 0.0)
        self.w1 = np.where(fll, self.w1 + g["KF0"] * e_f, w1)
        self.w2 = np.where(fll, 0.0, w2)
        rate_carr = np.where(fll, self.w1, self.w1 + g["KP1"] * e_p)

        # Code and subcarrier, aided by the carrier
        aid_code = rate_carr * self.aid
        self.u = np.where(self.code_order2, self.u + g["KD2"] * d_code, 0.0)
        rate_code = aid_code + self.u + g["KD1"] * d_code
        self.v = np.where(self.de & self.code_order2, self.v + g["KS2"] * d_sc, 0.0)
        rate_sc = np.where(self.de, self.cases.ratio * aid_code + self.v + g["KS1"] * d_sc, 0.0)

        # Adaptive spacing, quantized to the tap-table steps
        adapt = self.de & self.adapt
        self.sf = np.where(adapt, self.sf + (g["NARROW"] - self.sf) * g["BETA"] / 2 ** 16, self.sf)
        step = 2.0 ** g["STEP_LOG2"]
        spacing = np.where(self.sf <= g["NARROW"], g["NARROW"],
                           g["NARROW"] + np.floor((self.sf - g["NARROW"]) / step) * step)
        return Update(rate_carr, rate_code, rate_sc, adapt, spacing)


def run(cases, tables):
    """Closed loops over every channel's warm-up and measured updates.

    Returns per channel the code, subcarrier, combined-range and carrier
    errors at each dump, in chips, sub-chips, chips and cycles.
    """
    total = int(np.max(cases.warmup + cases.updates))
    count = len(cases.channels)
    noise = np.stack([normals(seed, total) for seed in cases.seed], axis=1)
    plant = Plant(cases, tables)
    loops = Loops(cases)
    start = np.zeros(count, np.int64)
    update = None
    err = {key: np.zeros((count, total)) for key in ("code", "sc", "range", "carr")}
    for step in range(total):
        taps, start = plant.dump(start, update, noise[step])
        err["code"][:, step] = plant.err_code
        err["sc"][:, step] = plant.err_sc
        err["range"][:, step] = range_error(cases, plant.err_code, plant.err_sc)
        err["carr"][:, step] = plant.err_carr
        update = loops.update(taps)
    return err


def main():
    if len(sys.argv) != 2:
        print("usage: loop_double.py FOLDER")
        return 2
    cases = Cases(os.path.join(sys.argv[1], "cases.txt"))
    err = run(cases, read_tables(sys.argv[1]))
    for row, name in enumerate(cases.name):
        window = slice(cases.warmup[row], cases.warmup[row] + cases.updates[row])
        print(f"{name:14s} range error mean {np.mean(err['range'][row, window]):+.5f} rms "
              f"{np.std(err['range'][row, window]):.5f} chips, carrier "
              f"{np.std(fold(err['carr'][row, window])):.4f} cycles rms")
    return 0


if __name__ == "__main__":
    sys.exit(main())
