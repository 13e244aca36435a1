#!/usr/bin/env python3
"""Nulling targets of beam 0 against a double-precision power-inversion beam of the same samples.

The testbench writes the 4-bit samples of every element over the measured window, beam 0's
buffer samples as the model predicts them (bit-exact to the design's dumps), and the truth of
every satellite. The bound is w = R^-1 e_ref with R the sample covariance of the same 4-bit
samples, and z = w^H x.

Each stream has a twin, made from the same noise draws without the satellites. The signal power
of a stream is taken from its prompt correlations minus those of its twin, which removes nearly
all of the noise from that estimate, and the noise power from off-peak correlations of the
stream itself, so that a few milliseconds give a spread of a few tenths of a dB.

The verdict goes to --verdict as one word. A target is met, missed, or unmet only on the spread
condition ("spread"). A loss or gain that misses its limit by less than its own estimate spread,
with that spread over the condition, cannot be told from one that meets it, and gives
"within-spread". Every verdict but "met" exits 1, and a run that reaches none writes no word.
"""

import argparse
import math
import sys

import numpy as np

DUMP_SAMPLES = 32736
NOISE_DELAYS = 128
NOISE_DELAY_STEP = 37
T1_LIMIT_DB = 1.0
T1_SPREAD_DB = 0.2
T2_LIMIT_DB = 15.0
T3_LIMIT_S = 1.0e-3
T3_BAND_DB = 1.0
POWER_BLOCK = 1023


def fail(message):
    print(f"CHECK FAILED: {message}")
    sys.exit(1)


class Outcome:
    """Misses of one target, worst first: missed, within-spread, spread."""

    def __init__(self, target):
        self.target = target
        self.missed = self.within = self.spread = False

    def spread_unmet(self, what, spread):
        if not spread < T1_SPREAD_DB:
            print(f"TARGET {self.target} SPREAD UNMET: {what}, limit {T1_SPREAD_DB} dB")
            self.spread = True

    def figure(self, what, shortfall, spread):
        """A figure short of its limit by shortfall dB, with its estimate spread."""
        if not math.isfinite(shortfall) or not math.isfinite(spread):
            print(f"TARGET {self.target} MISSED: {what}, not a finite figure")
            self.missed = True
        elif shortfall <= 0.0:
            return
        elif shortfall < spread and not spread < T1_SPREAD_DB:
            print(f"TARGET {self.target} WITHIN SPREAD: {what}, missed by {shortfall:.2f} dB, spread {spread:.2f} dB")
            self.within = True
        else:
            print(f"TARGET {self.target} MISSED: {what}")
            self.missed = True

    def verdict(self):
        if self.missed:
            return "missed"
        if self.within:
            return "within-spread"
        return "spread" if self.spread else "met"


def read_case(path):
    case = dict(sats=[], elements=None, ref=0, t0=None, period=None, switch=None, name="")
    rounds = []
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
            if kind == "r":
                rounds.append("".join(values))
            elif kind == "case":
                case["name"] = values[0]
            elif kind == "elements":
                case["elements"] = int(values[0])
            elif kind == "ref":
                case["ref"] = int(values[0])
            elif kind == "window":
                case["t0"], case["period"] = float(values[0]), float(values[1])
            elif kind == "switch":
                case["switch"] = int(values[0])
            elif kind == "sat":
                ident, length = int(values[0]), int(values[1])
                chip_rate, code_phase0, carr_freq, carr_phase0, az, el = map(float, values[2:8])
                code_bits = int(values[8], 16)
                chips = np.array([(code_bits >> k) & 1 for k in range(length)], dtype=np.int8)
                case["sats"].append(dict(id=ident, len=length, chip_rate=chip_rate,
                                         code_phase0=code_phase0, carr_freq=carr_freq,
                                         carr_phase0=carr_phase0, az=az, el=el,
                                         chips=1.0 - 2.0 * chips))
            elif kind == "jammer":
                continue
            else:
                raise ValueError(f"unknown line kind {kind}")
        except (ValueError, IndexError) as err:
            fail(f"{path}:{number}: unparsed line ({err}): {line}")
    if case["elements"] is None or case["t0"] is None or not rounds:
        fail(f"{path}: header or samples missing")

    # Round lines: 2P hex digits of element codes (I then Q per element), then the beam's
    # erased flag and codes as three hex digits, then the same for the twin
    p = case["elements"]
    half = 2 * p + 3
    if any(len(r) != 2 * half for r in rounds):
        fail(f"{path}: a round line has the wrong width")
    digits = np.frombuffer("".join(rounds).encode(), dtype=np.uint8).reshape(len(rounds), 2 * half)
    values = np.where(digits >= ord("a"), digits - ord("a") + 10, digits - ord("0")).astype(np.int32)
    levels = 2.0 * values - 15.0
    for prefix, base in (("", 0), ("twin_", half)):
        case[prefix + "x"] = levels[:, base:base + 2 * p:2].T + 1j * levels[:, base + 1:base + 2 * p:2].T
        erased = values[:, base + 2 * p] != 0
        beam = levels[:, base + 2 * p + 1] + 1j * levels[:, base + 2 * p + 2]
        beam[erased] = 0.0
        case[prefix + "beam"] = beam
        case[prefix + "erased"] = int(erased.sum())
    return case


def bound_beam(x, ref):
    r = (x @ x.conj().T) / x.shape[1]
    e = np.zeros(x.shape[0], dtype=complex)
    e[ref] = 1.0
    w = np.linalg.solve(r, e)
    return w.conj() @ x, w


def replica(sat, t, delay_chips=0.0):
    phase = sat["code_phase0"] + sat["chip_rate"] * t - delay_chips
    chip = np.floor(phase).astype(np.int64) % sat["len"]
    carrier = np.exp(2j * np.pi * (sat["carr_phase0"] + sat["carr_freq"] * t))
    return sat["chips"][chip] * carrier


def dumps_of(stream, ref, dumps):
    n = dumps * DUMP_SAMPLES
    return (stream[:n] * ref[:n].conj()).reshape(dumps, DUMP_SAMPLES).sum(axis=1)


def snr(stream, twin, sat, t, dumps):
    """Post-correlation SNR of 1 ms dumps in dB and the spread of the estimate in dB."""
    prompt = dumps_of(stream, replica(sat, t), dumps) - dumps_of(twin, replica(sat, t), dumps)
    noise_power = np.mean([np.abs(dumps_of(stream, replica(sat, t, NOISE_DELAY_STEP * (q + 1)), dumps)) ** 2
                           for q in range(NOISE_DELAYS)])
    residual = np.mean(np.abs(prompt - prompt.mean()) ** 2) * dumps / (dumps - 1)
    signal_power = abs(prompt.mean()) ** 2 - residual / dumps
    if signal_power <= 0.0 or noise_power <= 0.0:
        return -math.inf, math.inf
    spread = 10.0 / math.log(10.0) * math.sqrt(2.0 * residual / (dumps * signal_power) +
                                              1.0 / (dumps * NOISE_DELAYS))
    return 10.0 * math.log10(signal_power / noise_power), spread


def target_snr(case, args):
    x, beam = case["x"], case["beam"]
    t = case["t0"] + case["period"] * np.arange(x.shape[1])
    dumps = x.shape[1] // DUMP_SAMPLES
    if dumps < 2:
        fail(f"{x.shape[1]} samples make fewer than two dumps")
    bound, w = bound_beam(x, case["ref"])
    bound_twin = w.conj() @ case["twin_x"]
    ref = case["ref"]
    print(f"{case['name']}: {x.shape[1]} rounds, {dumps} dumps of 1 ms, {case['erased']} erased beam samples")
    print("bound weights: " + " ".join(f"{v.real:+.4f}{v.imag:+.4f}j" for v in w / w[case['ref']]))
    outcome = Outcome(args.target)
    for sat in case["sats"]:
        s_beam, spread_beam = snr(beam, case["twin_beam"], sat, t, dumps)
        s_bound, spread_bound = snr(bound, bound_twin, sat, t, dumps)
        s_ref, spread_ref = snr(x[ref], case["twin_x"][ref], sat, t, dumps)
        loss = s_bound - s_beam
        gain = s_beam - s_ref
        print(f"sat {sat['id']} (az {sat['az']:.0f}, el {sat['el']:.0f}): beam 0 {s_beam:.2f} dB "
              f"(spread {spread_beam:.2f} dB), bound {s_bound:.2f} dB (spread {spread_bound:.2f} dB), "
              f"element {ref} {s_ref:.2f} dB (spread {spread_ref:.2f} dB); loss {loss:.2f} dB, "
              f"gain over the element {gain:.2f} dB")
        if args.target == 1:
            outcome.figure(f"sat {sat['id']} loss {loss:.2f} dB, limit {T1_LIMIT_DB} dB",
                           loss - T1_LIMIT_DB, spread_beam)
            outcome.spread_unmet(f"sat {sat['id']} estimate spread {spread_beam:.2f} dB", spread_beam)
        if args.target == 2:
            spread = max(spread_beam, spread_ref)
            outcome.figure(f"sat {sat['id']} gain {gain:.2f} dB, limit {T2_LIMIT_DB} dB", T2_LIMIT_DB - gain, spread)
            outcome.spread_unmet(f"sat {sat['id']} estimate spreads {spread_beam:.2f} and {spread_ref:.2f} dB", spread)
    return outcome.verdict()


def target_power(case):
    beam = case["beam"]
    switch = case["switch"]
    if switch is None:
        fail("no switch-on round in the case")
    blocks = (beam.shape[0] - switch) // POWER_BLOCK
    power = (np.abs(beam[switch:switch + blocks * POWER_BLOCK]) ** 2).reshape(blocks, POWER_BLOCK).mean(axis=1)
    final = power[-blocks // 4:].mean()
    outside = np.nonzero(np.abs(10.0 * np.log10(power / final)) > T3_BAND_DB)[0]
    settle = 0.0 if outside.size == 0 else (outside[-1] + 1) * POWER_BLOCK * case["period"]
    before = (np.abs(beam[max(0, switch - 8 * POWER_BLOCK):switch]) ** 2).mean()
    print(f"{case['name']}: beam 0 power {10 * math.log10(before):.2f} dB before the switch, "
          f"final {10 * math.log10(final):.2f} dB (code levels squared), within {T3_BAND_DB} dB of final "
          f"from {settle * 1e3:.3f} ms after the switch, limit {T3_LIMIT_S * 1e3:.1f} ms")
    if blocks * POWER_BLOCK * case["period"] < 2 * T3_LIMIT_S:
        fail("the run after the switch is shorter than twice the limit")
    if not settle <= T3_LIMIT_S:
        print(f"TARGET 3 MISSED: settled {settle * 1e3:.3f} ms after the switch")
        return "missed"
    return "met"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("path")
    parser.add_argument("--target", type=int, choices=(1, 2, 3), required=True)
    parser.add_argument("--verdict", help="file for the verdict word")
    args = parser.parse_args()
    case = read_case(args.path)
    verdict = target_power(case) if args.target == 3 else target_snr(case, args)
    print(f"TARGET {args.target} {verdict.upper()}")
    if args.verdict:
        with open(args.verdict, "w") as out:
            out.write(verdict + "\n")
    sys.exit(0 if verdict == "met" else 1)


if __name__ == "__main__":
    main()
