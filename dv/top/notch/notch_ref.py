#!/usr/bin/env python3
"""Double-precision model of the notch filters, which bounds the figures measured on the design."""

import math
import sys

import numpy as np

W_ONE = 1 << 24
W_MAX = 7 * (1 << 20) / W_ONE
COEF_DELAY = 3
WARM_UP = 3

# Figures that the specification states for RADIUS 6, STEP 18, a tone of 8 levels at
# +2.000 MHz in noise of 3 levels rms and a start value of 1.900 MHz
SPEC_CONVERGED_HZ = 2000.0
SPEC_CONVERGED_BY = 1500
SPEC_HOLD_HZ = 10000.0
SPEC_HOLD_FROM = 2000
SPEC_SUPPRESSION_DB = 30.0
SPEC_WINDOW = (10000, 20000)

# How far the design may fall behind the double-precision filter on the same samples
SUPPRESSION_MARGIN_DB = 3.0
CONVERGENCE_MARGIN = 300
TRACKING_MARGIN_HZ = 2000.0
SNR_MARGIN_DB = 0.5
SNR_GAIN_MIN_DB = 3.0


def fail(message):
    print(f"CHECK FAILED: {message}")
    sys.exit(1)


def read(path):
    data = dict(notch={}, tone={}, tone2={}, samples={}, freq={}, chan={}, code={}, dump={}, case="")
    try:
        lines = open(path).read().splitlines()
    except OSError as err:
        fail(f"cannot read {path}: {err}")
    samples = {}
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if not fields:
            continue
        kind, values = fields[0], fields[1:]
        try:
            if kind == "case":
                data["case"] = values[0]
            elif kind == "notch":
                port, k, en, radius, step, start = map(int, values)
                data["notch"][(port, k)] = dict(en=en, radius=radius, step=step, start=start)
            elif kind in ("tone", "tone2"):
                port = int(values[0])
                data[kind][port] = tuple(map(float, values[1:]))
            elif kind == "sample":
                port, n = int(values[0]), int(values[1])
                samples.setdefault(port, []).append((n, float(values[2]), int(values[3]), int(values[4])))
            elif kind == "freq":
                port, k, n, value = map(int, values)
                data["freq"].setdefault((port, k), []).append((n, value))
            elif kind == "chan":
                ch, port = int(values[0]), int(values[1])
                start, carr_phase, carr_rate, code_phase, code_rate, length, shift = map(int, values[3:10])
                data["chan"][ch] = dict(port=port, kind=values[2], start=start, carr_phase=carr_phase,
                                        carr_rate=carr_rate, code_phase=code_phase, code_rate=code_rate,
                                        len=length, shift=shift)
            elif kind == "code":
                data["code"][int(values[0])] = np.array([int(c) for c in values[1]], dtype=np.int64)
            elif kind == "dump":
                ch, end, first, value_i, value_q = map(int, values)
                data["dump"].setdefault(ch, []).append((end, first, value_i, value_q))
            else:
                raise ValueError(f"unknown record {kind}")
        except (ValueError, IndexError) as err:
            fail(f"{path}:{number}: cannot parse ({err}): {line}")
    for port, rows in samples.items():
        rows.sort()
        if [row[0] for row in rows] != list(range(len(rows))):
            fail(f"port {port}: sample numbers are not consecutive from 0")
        times = np.array([row[1] for row in rows])
        levels = np.array([complex(2 * row[2] - 15, 2 * row[3] - 15) for row in rows])
        data["samples"][port] = (times, levels)
    if not data["samples"]:
        fail("no samples")
    return data


def tone_phase(tone, times):
    # Tone phase in cycles at each sample, and its frequency in cycles per sample
    amplitude, freq, sweep = tone[0], tone[1], tone[2] if len(tone) > 2 else 0.0
    phase = freq * times + 0.5 * sweep * times ** 2
    period = np.median(np.diff(times))
    return phase, (freq + sweep * times) * period


def notch_chain(levels, settings):
    """Both notches of a port in double precision; returns the output and each live frequency."""
    out = levels.astype(np.complex128)
    traces = {}
    for k in (0, 1):
        s = settings.get(k)
        if s is None or not s["en"]:
            continue
        rho = 1.0 - 2.0 ** -s["radius"]
        gain = 2.0 ** (-4 - s["step"])
        w = s["start"] / W_ONE
        history = [w] * COEF_DELAY
        t = 0j
        trace = np.empty(len(out))
        result = np.empty(len(out), dtype=np.complex128)
        for n, x in enumerate(out):
            if n < WARM_UP:
                result[n] = x
                trace[n] = w
                continue
            p = complex(math.cos(2 * math.pi * history[-1]), math.sin(2 * math.pi * history[-1])) * t
            e = x - p
            t = rho * p + (1.0 - rho) * x
            w = min(max(w + (e * p.conjugate()).imag * gain, -W_MAX), W_MAX)
            history = [w] + history[:-1]
            result[n] = e
            trace[n] = w
        out = result
        traces[k] = trace
    return out, traces


def requantize(values):
    # Buffer levels of a filtered output in levels
    def one(part):
        code = np.clip(np.floor((1024.0 * part + 16384.0) / 2048.0), 0, 15)
        return 2 * code - 15
    return one(values.real) + 1j * one(values.imag)


def wipe_table():
    index = np.arange(32)
    cos_table = np.round(15 * np.cos(2 * np.pi * (index + 0.5) / 32))
    sin_table = np.round(15 * np.sin(2 * np.pi * (index + 0.5) / 32))
    return cos_table - 1j * sin_table


def channel_track(chan, count):
    # Carrier angle, wipe-off index and code chip of each sample from the START on
    carr = [(chan["carr_phase"] + n * chan["carr_rate"]) % (1 << 48) for n in range(count)]
    code = [(chan["code_phase"] + n * chan["code_rate"]) % (chan["len"] << 48) for n in range(count)]
    theta = 2 * np.pi * np.array(carr, dtype=np.float64) / 2.0 ** 48
    trig = np.array([c >> 43 for c in carr], dtype=np.int64)
    chips = np.array([c >> 48 for c in code], dtype=np.int64)
    return theta, trig, chips


def windows(data, ch):
    rows = data["dump"].get(ch, [])
    begin = data["chan"][ch]["start"]
    spans = []
    for end, first, value_i, value_q in rows:
        spans.append((begin, end, first, complex(value_i, value_q)))
        begin = end
    return spans


def correlate(values, chan, replica, begin, end, exact, table):
    theta, trig, _ = chan["track"]
    k0, k1 = begin - chan["start"], end - chan["start"]
    part = values[begin:end] * replica[k0:k1]
    if exact:
        return np.sum(part * np.exp(-1j * theta[k0:k1]))
    return np.sum(part * table[trig[k0:k1]])


def main():
    if len(sys.argv) != 2:
        fail("usage: notch_ref.py RECORDS")
    data = read(sys.argv[1])
    table = wipe_table()
    outputs = {}
    traces = {}
    for port, (times, levels) in data["samples"].items():
        settings = {k: s for (p, k), s in data["notch"].items() if p == port}
        outputs[port], traces[port] = notch_chain(levels, settings)
    checks = 0

    # Frequencies read from the design against the tone and the double-precision filter
    for (port, k), reads in sorted(data["freq"].items()):
        setting = data["notch"][(port, k)]
        tone = data["tone"].get(port) if k == 0 else data["tone2"].get(port, data["tone"].get(port))
        if not setting["en"] or tone is None or k not in traces[port]:
            continue
        times = data["samples"][port][0]
        _, tone_freq = tone_phase(tone, times)
        hz = 1.0 / np.median(np.diff(times))
        grid = [n for n, _ in reads if n < len(times)]
        design = np.array([value / W_ONE for n, value in reads if n < len(times)])
        double = np.array([traces[port][k][n - 1] for n in grid])
        target = np.array([tone_freq[n - 1] for n in grid])
        design_error = np.abs(design - target) * hz
        double_error = np.abs(double - target) * hz
        grid = np.array(grid)

        def converged(error):
            hits = np.nonzero(error <= SPEC_CONVERGED_HZ)[0]
            return int(grid[hits[0]]) if hits.size else None

        design_at, double_at = converged(design_error), converged(double_error)
        settle = grid >= 3 * SPEC_HOLD_FROM // 2
        print(f"port {port} notch {k}: within {SPEC_CONVERGED_HZ:.0f} Hz after {design_at} samples "
              f"(double precision {double_at}); largest error from sample {3 * SPEC_HOLD_FROM // 2} on "
              f"{design_error[settle].max():.0f} Hz (double precision {double_error[settle].max():.0f} Hz)")
        if double_at is None:
            fail(f"port {port} notch {k}: the double-precision filter never converges; the case is wrong")
        if design_at is None or design_at > double_at + CONVERGENCE_MARGIN:
            fail(f"port {port} notch {k}: converged after {design_at} samples, double precision {double_at}")
        if design_error[settle].max() > double_error[settle].max() + TRACKING_MARGIN_HZ:
            fail(f"port {port} notch {k}: tracking error {design_error[settle].max():.0f} Hz")
        if data["case"] == "one" and port == 0 and k == 0:
            hold = grid >= SPEC_HOLD_FROM
            if design_at > SPEC_CONVERGED_BY or design_error[hold].max() > SPEC_HOLD_HZ:
                fail(f"specified convergence missed: {design_at} samples, "
                     f"{design_error[hold].max():.0f} Hz from sample {SPEC_HOLD_FROM} on")
        checks += 1

    # Tone detectors: tone power in the buffer against the input codes
    for ch, chan in sorted(data["chan"].items()):
        port = chan["port"]
        times, levels = data["samples"][port]
        chan["track"] = channel_track(chan, len(times) - chan["start"])
        if not chan["kind"].startswith("tone"):
            continue
        ones = np.ones(len(times) - chan["start"])
        spans = [s for s in windows(data, ch) if SPEC_WINDOW[0] <= s[0] and s[1] <= SPEC_WINDOW[1]]
        if len(spans) < 4:
            fail(f"channel {ch}: {len(spans)} dumps inside samples {SPEC_WINDOW}")
        scale = 1 << chan["shift"]
        measured_out = sum(s[3] for s in spans) * scale
        measured_in = sum(correlate(levels, chan, ones, s[0], s[1], False, table) for s in spans)
        double_in = sum(correlate(levels, chan, ones, s[0], s[1], True, table) for s in spans)
        double_out = sum(correlate(requantize(outputs[port]), chan, ones, s[0], s[1], True, table)
                         for s in spans)
        double_filter = sum(correlate(outputs[port], chan, ones, s[0], s[1], True, table) for s in spans)
        measured = 20 * math.log10(abs(measured_in) / max(abs(measured_out), 1e-9))
        predicted = 20 * math.log10(abs(double_in) / max(abs(double_out), 1e-9))
        before = 20 * math.log10(abs(double_in) / max(abs(double_filter), 1e-9))
        # Suppression at which the remaining tone equals the expected noise in the same sum;
        # beyond it the figures of the design and of the double filter are both noise
        inside = np.concatenate([requantize(outputs[port])[s[0]:s[1]] for s in spans])
        floor = 10 * math.log10(abs(double_in) ** 2 / (inside.size * np.mean(np.abs(inside) ** 2)))
        required = min(predicted, floor - 6.0) - SUPPRESSION_MARGIN_DB
        print(f"channel {ch} ({chan['kind']} on port {port}): tone {measured:.1f} dB down in the buffer "
              f"over samples {spans[0][0]} to {spans[-1][1]}, double precision {predicted:.1f} dB "
              f"({before:.1f} dB before requantization), noise floor of the sum {floor:.1f} dB")
        if chan["kind"] == "tone_clean":
            continue
        if measured < required:
            fail(f"channel {ch}: suppression {measured:.1f} dB, at least {required:.1f} dB required")
        if data["case"] == "one" and port == 0 and measured < SPEC_SUPPRESSION_DB:
            fail(f"specified suppression missed: {measured:.1f} dB")
        checks += 1

    # Tracked satellite: SNR with the notch on one port and off on the other
    snr = {}
    for ch, chan in sorted(data["chan"].items()):
        if chan["kind"] != "sat":
            continue
        port = chan["port"]
        times, levels = data["samples"][port]
        replica = 1 - 2 * data["code"][ch][chan["track"][2]]
        spans = [s for s in windows(data, ch) if not s[2]]
        if len(spans) < 20:
            fail(f"channel {ch}: only {len(spans)} dumps for the SNR")
        measured = np.array([s[3] for s in spans])
        buffered = requantize(outputs[port])
        double = np.array([correlate(buffered, chan, replica, s[0], s[1], True, table) for s in spans])

        def estimate(values):
            mean = np.mean(values)
            return 10 * math.log10(abs(mean) ** 2 / np.mean(np.abs(values - mean) ** 2))

        snr[port] = (estimate(measured), estimate(double))
        print(f"channel {ch} (satellite on port {port}): SNR {snr[port][0]:.2f} dB over {len(spans)} dumps, "
              f"double precision {snr[port][1]:.2f} dB")
        if abs(snr[port][0] - snr[port][1]) > SNR_MARGIN_DB:
            fail(f"channel {ch}: SNR {snr[port][0]:.2f} dB against {snr[port][1]:.2f} dB")
        checks += 1
    if data["case"] == "snr":
        if set(snr) != {0, 1}:
            fail("the SNR case needs a satellite channel on each port")
        gain, predicted = snr[0][0] - snr[1][0], snr[0][1] - snr[1][1]
        print(f"notch on against off: {gain:.2f} dB, double precision {predicted:.2f} dB")
        if gain < SNR_GAIN_MIN_DB or gain < predicted - 2 * SNR_MARGIN_DB:
            fail(f"the notch gains {gain:.2f} dB of SNR")

    if checks == 0:
        fail("nothing was checked")
    print(f"NOTCH REFERENCE PASSED ({checks} checks)")


if __name__ == "__main__":
    main()
