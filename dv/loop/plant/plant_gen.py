#!/usr/bin/env python3
"""Correlation surfaces, tap noise and loop cases of the correlation-level plant."""

import argparse
import math
import os
import sys

import numpy as np

SAMPLE_RATE = 32.736e6
CARRIER_RATIO = 1540
UPDATE_S = 1e-3

# Front-end bandwidth, two-sided, in chip rates (4.092 MHz)
BAND_CHIPS = 4.0

# Surface grid in chips: code delay over [-2, 2], subcarrier delay over one
# subcarrier period and wrapped, because the surface is periodic in it
GRID_STEP = 1.0 / 128
TC_POINTS = 513
TS_POINTS = 128
TC_FIRST = -2.0
TS_FIRST = -0.5
FREQ_NODES = 256

KINDS = ("bpsk", "boc_sin", "boc_cos")
BOC_RATIO = {"bpsk": 0, "boc_sin": 2, "boc_cos": 2}
TRACK_CONV = 0
TRACK_DE = 1
TRACK_BJ = 2

# Rate units (2^-48 cycle per sample) per discriminator unit (2^-17 cycle)
PHASE_UNITS = 2.0 ** 31 / SAMPLE_RATE


def subcarrier(kind, u):
    frac = np.mod(u, 1.0)
    if kind == "boc_sin":
        return np.where(frac < 0.5, 1.0, -1.0)
    if kind == "boc_cos":
        return np.where((frac < 0.25) | (frac >= 0.75), 1.0, -1.0)
    return np.ones_like(frac)


def pulse_spectrum(kind, code_delay, sc_delay, freqs):
    """Fourier transform of one chip p0(t - code_delay) s(t - sc_delay).

    The chip is piecewise constant, so its transform is exact as a sum over
    its pieces. Time is in chips and frequency in chip rates.
    """
    edges = [code_delay, code_delay + 1.0]
    cuts = {"bpsk": (), "boc_sin": (0.0, 0.5), "boc_cos": (0.25, 0.75)}[kind]
    for base in cuts:
        first = math.ceil(code_delay - sc_delay - base)
        for k in range(first - 1, first + 3):
            t = sc_delay + base + k
            if code_delay < t < code_delay + 1.0:
                edges.append(t)
    edges = np.array(sorted(edges))
    signs = subcarrier(kind, 0.5 * (edges[:-1] + edges[1:]) - sc_delay)
    w = 2j * np.pi * freqs[:, None]
    return ((np.exp(-w * edges[None, :-1]) - np.exp(-w * edges[None, 1:])) / w) @ signs


def band_nodes(nodes=FREQ_NODES):
    x, w = np.polynomial.legendre.leggauss(nodes)
    return BAND_CHIPS / 2 * x, BAND_CHIPS / 2 * w


def surface_exact(kind, tc, ts, nodes=FREQ_NODES):
    """q(tc, ts) at single points: the band-limited integral of P(f) M*(f)."""
    freqs, weights = band_nodes(nodes)
    signal = pulse_spectrum(kind, 0.0, 0.0, freqs)
    return np.array([np.real(np.sum(weights * signal * np.conj(pulse_spectrum(kind, c, s, freqs))))
                     for c, s in zip(tc, ts)])


def surface_table(kind):
    """q on the grid, rows in code delay and columns in subcarrier delay.

    This is the frequency-domain method of "Advanced Receiver Design for
    Modernised GNSS Signals", Appendix B, on a finer grid. The replica's spectrum is a code-delay phase ramp times the spectrum of a
    chip whose subcarrier is offset by ts - tc, so one product per offset and
    one matrix product give every row.
    """
    freqs, weights = band_nodes()
    signal = pulse_spectrum(kind, 0.0, 0.0, freqs)
    tc = TC_FIRST + GRID_STEP * np.arange(TC_POINTS)
    ramp = np.exp(2j * np.pi * np.outer(freqs, tc))
    if kind == "bpsk":
        return np.real((weights * signal * np.conj(signal)) @ ramp)[:, None]
    offsets = GRID_STEP * np.arange(TS_POINTS)
    rows = np.array([weights * signal * np.conj(pulse_spectrum(kind, 0.0, d, freqs)) for d in offsets])
    slices = np.real(rows @ ramp)
    shift = round((TS_FIRST - TC_FIRST) / GRID_STEP)
    i, j = np.meshgrid(np.arange(TC_POINTS), np.arange(TS_POINTS), indexing="ij")
    return slices[(j - i + shift) % TS_POINTS, i]


def interpolate(table, tc, ts):
    """Bilinear lookup, zero beyond the code-delay range, wrapped in ts."""
    x = (np.asarray(tc, float) - TC_FIRST) / GRID_STEP
    inside = (x >= 0) & (x <= TC_POINTS - 1)
    x = np.clip(x, 0, TC_POINTS - 1 - 1e-9)
    i = np.floor(x).astype(int)
    fx = x - i
    if table.shape[1] == 1:
        return np.where(inside, (1 - fx) * table[i, 0] + fx * table[i + 1, 0], 0.0)
    y = np.mod((np.asarray(ts, float) - TS_FIRST) / GRID_STEP, TS_POINTS)
    j = np.floor(y).astype(int) % TS_POINTS
    fy = y - np.floor(y)
    k = (j + 1) % TS_POINTS
    value = ((1 - fx) * ((1 - fy) * table[i, j] + fy * table[i, k])
             + fx * ((1 - fy) * table[i + 1, j] + fy * table[i + 1, k]))
    return np.where(inside, value, 0.0)


def tap_covariance(kind, taps):
    """Noise covariance of the taps, per unit of unfiltered noise variance.

    Each entry is the band-limited inner product of two tap replicas, taps
    given as (code offset in chips, subcarrier offset in sub-chips). An early
    tap leads, so its replica sits at minus its offset. Appendix A of the
    same document takes q at the tap separations instead, which is the same
    only for taps that differ in code and subcarrier delay alike.
    """
    freqs, weights = band_nodes()
    ratio = max(BOC_RATIO[kind], 1)
    spectra = np.array([pulse_spectrum(kind, -c, -s / ratio, freqs) for c, s in taps])
    return np.real((spectra * weights) @ np.conj(spectra).T)


def noise_factor(cov):
    """Cholesky factor of the tap covariance.

    Taps can be exactly dependent: with sine phasing, a chip edge moved by
    as much as the subcarrier leaves four taps summing to zero. Such a matrix
    gets a diagonal load of 1e-12 first.
    """
    try:
        return np.linalg.cholesky(cov)
    except np.linalg.LinAlgError:
        return np.linalg.cholesky(cov + 1e-12 * np.eye(len(cov)))


def slope(func, step=0.01):
    return (func(step) - func(-step)) / (2 * step)


def gain_word(value):
    """Gain as a 16-bit mantissa above 2^14 and a power of two."""
    if value == 0:
        return 0, 0
    exp = math.floor(math.log2(abs(value))) - 14
    mant = round(value / 2.0 ** exp)
    if abs(mant) > 32767:
        exp += 1
        mant = round(value / 2.0 ** exp)
    if not -16 <= exp <= 15:
        raise ValueError(f"gain {value} out of range")
    return mant, exp


# Loop design
PLL_BW = 15.0
FLL_ASSIST_BW = 2.0
FLL_PULLIN_BW = 10.0
CODE_BW = 1.0
SC_BW = 1.0
FLL_THR = round(0.1 * 2 ** 17)
FLL_COUNT = 100
AID_SHIFT = 10
AID_CODE = round(2 ** 26 / CARRIER_RATIO)
ALPHA = 655
BETA = 1311
NARROW = 32
STEP_LOG2 = 3

# Tap tables in 2^-8 chip and 2^-8 sub-chip: DLL taps a quarter chip out and
# SLL taps a quarter sub-chip out. The cosine-phased surface is flat in code
# delay a quarter chip out, so its DLL taps sit an eighth out.
TAPS = {
    ("bpsk", TRACK_CONV): [(0, 0), (64, 0), (-64, 0), (128, 0), (-128, 0), (32, 0), (-32, 0), (192, 0)],
    ("boc_sin", TRACK_DE): [(0, 0), (64, 0), (-64, 0), (0, 64), (0, -64), (128, 256), (-128, -256), (32, 64)],
    ("boc_cos", TRACK_DE): [(0, 0), (32, 0), (-32, 0), (0, 64), (0, -64), (128, 256), (-128, -256), (64, 128)],
}

# False-lock trials. Taps 5 and 6 are the side taps of the false-lock monitor,
# moved in code and subcarrier together to where the peak lies when the
# channel holds a false lock: 0.8 chip and 1.6 sub-chips in double-estimator
# mode, one chip and two sub-chips in bump-jumping mode. In bump-jumping mode
# every tap moves code and subcarrier together, with the very early and very
# late taps one sub-chip out. Tap 7 is the noise tap.
FALSE_LOCK_TAPS = {
    TRACK_DE: [(0, 0), (64, 0), (-64, 0), (0, 64), (0, -64), (208, 416), (-208, -416), (768, 0)],
    TRACK_BJ: [(0, 0), (32, 64), (-32, -64), (128, 256), (-128, -256), (256, 512), (-256, -512), (768, 0)],
}

# Double-estimator trials with FOUR_POINT: taps 1 to 4 are the corners a
# quarter chip and a quarter sub-chip out, and the monitor's taps are those of
# the double estimator
FOUR_POINT_TAPS = [(0, 0), (64, 64), (64, -64), (-64, 64), (-64, -64), (208, 416), (-208, -416), (768, 0)]
FOUR_POINT = 1 << 5

# Static one-path multipath of "Advanced Receiver Design for Modernised GNSS
# Signals", sections 5.5, 5.5.2 and 6.9, as relative amplitude and delay in
# chips: the delays where the DET code loop locks falsely from a large initial
# error, then the cases where the bump-jumping channel does. The amplitude of
# -0.5 is a second path in anti-phase. The trials take the cases in turn.
FALSE_LOCK_PATHS = ((0.5, 0.45), (0.5, 0.6), (0.5, 0.7), (0.5, 0.85), (-0.5, 0.75))
FALSE_LOCK_CN0 = 40.0
FALSE_LOCK_TRIALS = 200
FALSE_LOCK_UPDATES = 400
FALSE_LOCK_CHANNELS = 96

# Settings of the false-lock trials: DLL and SLL bandwidths in Hz, the
# DLL-to-SLL correction, the lock supervisor and the BJ threshold. The DLL is
# wider than the reference's 1 Hz so that it pulls in from a quarter chip or
# more within the 200 updates, and the SLL is wider than the accuracy cases'
# so that it settles within them after a correction. The monitor and code-lock
# settings are the specification's for BOCs(1,1) at 40 dB-Hz with 1 ms dumps.
FL_CODE_BW = 10.0
FL_SC_BW = 6.0
FL_CONFIRM = 5
FL_RJ_LIMIT = 8
FL_ALPHA = 1311
BJ_THR = 11
FL_CN0_LOG2 = 4
FL_CN0_OFS = 300
FL_CL_ON = 34
FL_CL_OFF = 32
# FL_RATIO, FL_SKEW and FL_THR of each mode
FL_MONITOR = {TRACK_DE: (48, 0, 12), TRACK_BJ: (56, 48, 16)}
PROFILE_FIELDS = ("KP1", "KP2", "KP3", "KF0", "KF1", "KF2", "KD1", "KD2", "KS1", "KS2")


def carrier_gains(assist):
    """Third-order PLL (b3 = 2.4, a3 = 1.1), with a second-order FLL assist
    and a first-order FLL for pull-in.

    The accuracy cases run without the assist: each fold of a noisy FLL
    discriminator at 35 dB-Hz leaves a half-cycle step in its integrators.
    """
    w0 = PLL_BW / 0.7845
    wf = FLL_ASSIST_BW / 0.53 if assist else 0.0
    return dict(KP1=2.4 * w0 * PHASE_UNITS,
                KP2=1.1 * w0 ** 2 * UPDATE_S * PHASE_UNITS,
                KP3=w0 ** 3 * UPDATE_S ** 2 * PHASE_UNITS,
                KF0=4 * FLL_PULLIN_BW * PHASE_UNITS,
                KF1=math.sqrt(2) * wf * PHASE_UNITS,
                KF2=wf ** 2 * UPDATE_S * PHASE_UNITS)


def rate_gain(bandwidth, disc_slope):
    """First-order loop, K = 4 Bn: rate in 2^-48 per sample per 2^-14 of discriminator."""
    return 4 * bandwidth * 2.0 ** 34 / (SAMPLE_RATE * disc_slope)


def profile(kind, track, assist, adapt, table, taps=None, code_bw=CODE_BW, sc_bw=SC_BW, four_point=False):
    """Gains of one profile from the discriminator slopes at the origin."""
    taps = taps or TAPS[(kind, track)]
    d = (NARROW if adapt else taps[1][0]) / 256
    ratio = max(BOC_RATIO[kind], 1)
    joint = 1.0 if track == TRACK_BJ else 0.0
    x = taps[3][1] / 256

    def code_disc(e):
        if four_point:
            # Sums over both subcarrier offsets, over twice the prompt
            early = sum(interpolate(table, e - d, v / ratio) for v in (-x, x))
            late = sum(interpolate(table, e + d, v / ratio) for v in (-x, x))
            return (early - late) / (2 * interpolate(table, e, 0.0))
        early = interpolate(table, e - d, joint * (e - d))
        late = interpolate(table, e + d, joint * (e + d))
        return (early - late) / interpolate(table, e, joint * e)

    def sc_disc(e):
        if four_point:
            early = sum(interpolate(table, c, (e - x) / ratio) for c in (-d, d))
            late = sum(interpolate(table, c, (e + x) / ratio) for c in (-d, d))
            return (early - late) / (2 * interpolate(table, 0.0, e / ratio))
        early, late = interpolate(table, 0.0, (e - x) / ratio), interpolate(table, 0.0, (e + x) / ratio)
        return (early - late) / interpolate(table, 0.0, e / ratio)

    gains = carrier_gains(assist)
    code_slope = slope(code_disc)
    sc_slope = slope(sc_disc) if track == TRACK_DE else 0.0
    gains.update(KD1=rate_gain(code_bw, code_slope), KD2=0.0,
                 KS1=rate_gain(sc_bw, sc_slope) if sc_slope else 0.0, KS2=0.0)
    return gains, code_slope, sc_slope


def case(name, kind, track, cn0, accuracy=False, fll=False, doppler=0.0, rate=0.0, cmd_error=0.0,
         mp_delay=0.0, mp_amp=0.0, adapt=False):
    return dict(name=name, kind=kind, track=track, cn0=cn0, accuracy=accuracy, fll=fll, doppler=doppler,
                rate=rate, cmd_error=cmd_error, mp_delay=mp_delay, mp_amp=mp_amp, adapt=adapt)


# One channel each. The accuracy cases carry the requirement's target; the
# others check the plant with the other surface, carrier dynamics, static
# multipath and adaptive spacing against the double-precision loops.
CASES = [
    case("bpsk_35", "bpsk", TRACK_CONV, 35.0, accuracy=True),
    case("bpsk_40", "bpsk", TRACK_CONV, 40.0, accuracy=True),
    case("bpsk_45", "bpsk", TRACK_CONV, 45.0, accuracy=True),
    case("bocs_de_35", "boc_sin", TRACK_DE, 35.0, accuracy=True),
    case("bocs_de_40", "boc_sin", TRACK_DE, 40.0, accuracy=True),
    case("bocs_de_45", "boc_sin", TRACK_DE, 45.0, accuracy=True),
    case("bocc_de_40", "boc_cos", TRACK_DE, 40.0),
    case("bocs_de_dyn", "boc_sin", TRACK_DE, 45.0, fll=True, doppler=1500.0, rate=50.0, cmd_error=25.0),
    case("bpsk_dyn", "bpsk", TRACK_CONV, 45.0, fll=True, doppler=-800.0, rate=-30.0, cmd_error=-20.0),
    case("bocs_de_mp", "boc_sin", TRACK_DE, 45.0, mp_delay=0.1, mp_amp=0.5),
    case("bocs_de_adapt", "boc_sin", TRACK_DE, 45.0, mp_delay=0.1, mp_amp=0.5, adapt=True),
]

WARMUP = 2000
UPDATES = 20000


def write_hex(path, values):
    bits = np.asarray(values, np.float64).ravel().view(np.uint64)
    with open(path, "w") as out:
        out.writelines(f"{int(b):016x}\n" for b in bits)


def build(out_dir, seed, updates, warmup):
    os.makedirs(out_dir, exist_ok=True)
    tables = {kind: surface_table(kind) for kind in KINDS}
    for kind, table in tables.items():
        write_hex(os.path.join(out_dir, f"q_{kind}.hex"), table)

    # Interpolation and quadrature errors at random points
    rng = np.random.default_rng(12345)
    report = []
    for kind, table in tables.items():
        tc = rng.uniform(-1.5, 1.5, 400)
        ts = rng.uniform(-0.5, 0.5, 400)
        exact = surface_exact(kind, tc, ts)
        near = (np.abs(tc) < 0.5) & (np.abs(ts) < 0.25)
        error = np.abs(interpolate(table, tc, ts) - exact)
        coarse = np.max(np.abs(surface_exact(kind, tc[:40], ts[:40], FREQ_NODES // 2) - exact[:40]))
        report.append(f"{kind}: q(0,0) {interpolate(table, 0.0, 0.0):.5f}, interpolation error "
                      f"{np.max(error):.1e} ({np.max(error[near]):.1e} near the peak), quadrature error "
                      f"{coarse:.0e}")

    lines = []
    profiles = {}
    for c in CASES:
        key = (c["kind"], c["track"], c["fll"], c["adapt"])
        if key in profiles:
            continue
        gains, code_slope, sc_slope = profile(*key, tables[c["kind"]])
        words = [gain_word(gains[f]) for f in PROFILE_FIELDS]
        fields = [((e & 0x1F) << 16) | (m & 0xFFFF) for m, e in words]
        # The double estimator's side taps watch the ambiguity with the false-lock trials' monitor,
        # with no stop on re-jumps and no code-lock thresholds, so that the flag check of every
        # dump covers these cases too
        de = key[1] == TRACK_DE
        lock0 = FL_CONFIRM << 24 if de else 0
        lock1 = FL_MONITOR[TRACK_DE][2] << 16 if de else 0
        fields += [(FLL_COUNT << 16) | FLL_THR, (BETA << 16) | ALPHA, (STEP_LOG2 << 16) | NARROW, 0, lock0, lock1]
        profiles[key] = len(profiles)
        lines.append(f"profile {profiles[key]} " + " ".join(f"{w:08x}" for w in fields))
        label = " ".join([c["kind"], "DE" if c["track"] == TRACK_DE else "conv"] + ["FLL"] * c["fll"]
                         + ["adaptive"] * c["adapt"])
        report.append(f"profile {profiles[key]} ({label}): slopes {code_slope:.4f} per chip, "
                      f"{sc_slope:.4f} per sub-chip; "
                      + ", ".join(f"{f} {m}*2^{e}" for f, (m, e) in zip(PROFILE_FIELDS, words) if m))

    for ch, c in enumerate(CASES):
        kind = c["kind"]
        taps = TAPS[(kind, c["track"])]
        loop0 = (profiles[(kind, c["track"], c["fll"], c["adapt"])] | (c["fll"] << 3) | (c["adapt"] << 6)
                 | (1 << 7))
        loop1 = (AID_SHIFT << 16) | AID_CODE
        case_rng = np.random.default_rng([seed, ch])
        phase0 = case_rng.uniform(0, 1)
        code_err0 = case_rng.uniform(-0.05, 0.05)
        case_seed = int(case_rng.integers(1, 2 ** 62))
        lines.append(f"case {ch} {c['name']} {KINDS.index(kind)} {BOC_RATIO[kind]} {c['track']} {loop0} {loop1} "
                     f"{c['cn0']:.17g} {case_seed} {c['doppler'] + c['cmd_error']:.17g} {c['doppler']:.17g} "
                     f"{c['rate']:.17g} 0 {phase0:.17g} {code_err0:.17g} {c['mp_delay']:.17g} "
                     f"{c['mp_amp']:.17g} 0 {int(c['accuracy'])} {warmup} {updates} {ch} 0 "
                     f"{FL_MONITOR[TRACK_DE][0] if c['track'] == TRACK_DE else 0:x}")
        lines.append(f"taps {ch} " + " ".join(f"{code} {sc}" for code, sc in taps))

        # Noise factor of the tap table, and of each spacing that adaptive spacing can reach
        spacings = [0]
        if c["adapt"]:
            spacings += list(range(NARROW, abs(taps[1][0]) + 1, 1 << STEP_LOG2))
        for spacing in spacings:
            placed = [(math.copysign(spacing, code) if spacing and 1 <= j <= 4 and code else code, sc)
                      for j, (code, sc) in enumerate(taps)]
            factor = noise_factor(tap_covariance(kind, [(code / 256, sc / 256) for code, sc in placed]))
            lines.append(f"chol {ch} {spacing} "
                         + " ".join(f"{factor[i, j]:.17g}" for i in range(8) for j in range(i + 1)))
    lines.append("end")
    with open(os.path.join(out_dir, "cases.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")
    return report


def build_false_lock(out_dir, seed, trials, four_point=False):
    """Seeded trials of BOCs(1,1) in double-estimator and bump-jumping mode,
    each on one multipath case from a large initial code error. With
    four_point, the same trials in double-estimator mode with FOUR_POINT
    discriminators instead."""
    os.makedirs(out_dir, exist_ok=True)
    tables = {kind: surface_table(kind) for kind in KINDS}
    for kind, table in tables.items():
        write_hex(os.path.join(out_dir, f"q_{kind}.hex"), table)
    kind = "boc_sin"
    ratio = BOC_RATIO[kind]
    lines, report = [], []
    loop0 = {}
    tracks = (TRACK_DE,) if four_point else (TRACK_DE, TRACK_BJ)
    tap_table = {TRACK_DE: FOUR_POINT_TAPS} if four_point else FALSE_LOCK_TAPS
    for number, track in enumerate(tracks):
        taps = tap_table[track]
        gains, code_slope, sc_slope = profile(kind, track, False, False, tables[kind], taps, FL_CODE_BW, FL_SC_BW,
                                              four_point)
        words = [gain_word(gains[f]) for f in PROFILE_FIELDS]
        fields = [((e & 0x1F) << 16) | (m & 0xFFFF) for m, e in words]
        lock0 = (FL_CONFIRM << 24) | FL_CN0_LOG2
        lock1 = (FL_RJ_LIMIT << 24) | (FL_MONITOR[track][2] << 16) | (FL_CL_OFF << 8) | FL_CL_ON
        fields += [(FLL_COUNT << 16) | FLL_THR, FL_ALPHA, 0, BJ_THR if track == TRACK_BJ else 0, lock0, lock1]
        lines.append(f"profile {number} " + " ".join(f"{w:08x}" for w in fields))
        loop0[track] = number | (1 << 7) | ((1 << 9) if track == TRACK_DE else 0) | (FOUR_POINT if four_point else 0)
        report.append(f"false-lock profile {number} ({'DE' if track == TRACK_DE else 'BJ'}"
                      f"{', four-point' if four_point else ''}): slopes {code_slope:.4f} "
                      f"per chip, {sc_slope:.4f} per sub-chip")
    loop1 = (AID_SHIFT << 16) | AID_CODE
    for track in tracks:
        ratio_word, skew, _ = FL_MONITOR[track]
        loop3 = (skew << 16) | ratio_word
        taps = tap_table[track]
        factor = noise_factor(tap_covariance(kind, [(code / 256, sc / 256) for code, sc in taps]))
        chol = " ".join(f"{factor[i, j]:.17g}" for i in range(8) for j in range(i + 1))
        label = ("de4" if four_point else "de") if track == TRACK_DE else "bj"
        for trial in range(trials):
            case_id = trial + (0 if track == TRACK_DE else trials)
            rng = np.random.default_rng([seed, trial])
            amp, delay = FALSE_LOCK_PATHS[trial % len(FALSE_LOCK_PATHS)]
            path = f"{'p' if amp > 0 else 'm'}{round(delay * 100):03d}"
            error = rng.uniform(0.5, 1.0) * rng.choice((-1.0, 1.0))
            phase0 = rng.uniform(0, 1)
            case_seed = int(rng.integers(1, 2 ** 62))
            ch = case_id % FALSE_LOCK_CHANNELS
            lines.append(f"case {case_id} {label}_{path}_{trial:03d} {KINDS.index(kind)} {ratio} "
                         f"{track} {loop0[track]} {loop1} {FALSE_LOCK_CN0:.17g} {case_seed} 0 0 0 0 {phase0:.17g} "
                         f"{error:.17g} {delay:.17g} {amp:.17g} 0 0 0 {FALSE_LOCK_UPDATES} {ch} {FL_CN0_OFS:x} {loop3:x}")
            lines.append(f"taps {case_id} " + " ".join(f"{code} {sc}" for code, sc in taps))
            lines.append(f"chol {case_id} 0 {chol}")
    lines.append("end")
    with open(os.path.join(out_dir, "cases.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")
    return report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out_dir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--updates", type=int, default=UPDATES)
    parser.add_argument("--warmup", type=int, default=WARMUP)
    parser.add_argument("--false-lock", action="store_true")
    parser.add_argument("--trials", type=int, default=FALSE_LOCK_TRIALS)
    parser.add_argument("--four-point", action="store_true")
    args = parser.parse_args()
    try:
        if args.false_lock:
            report = build_false_lock(args.out_dir, args.seed, args.trials, args.four_point)
        else:
            report = build(args.out_dir, args.seed, args.updates, args.warmup)
    except (OSError, ValueError, np.linalg.LinAlgError) as err:
        print(f"plant_gen: {err}")
        return 1
    for line in report:
        print("plant:", line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
