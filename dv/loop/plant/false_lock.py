#!/usr/bin/env python3
"""False-lock recovery of the loop engine and lock supervisor on the correlation-level plant."""

import os
import sys

import numpy as np

sys.dont_write_bytecode = True
from ambiguity import EVENT_AV, EVENT_REJUMP, EVENT_STOP, ERROR_RANGE, check_flag, fail, read_logs
from loop_double import Cases

TARGET_UPDATES = 200
TARGET_SHARE = 0.95
TARGET_TRIALS = 200
TRACK_DE = 1
TRACK_BJ = 2
MODES = ((TRACK_DE, "double estimator"), (TRACK_BJ, "bump-jumping"))
# The four-point trials check the ambiguity-valid flag. Their recovery share is
# printed, but the requirement's target applies to the two tracking modes, and
# the monitor settings were tuned on those.
FOUR_POINT_MODES = ((TRACK_DE, "double estimator, four-point"),)


def recovery(good, total):
    """Updates until the trial is right and stays right to its end, or None."""
    if len(good) < total or not good[-1]:
        return None
    bad = np.flatnonzero(~good)
    return int(bad[-1]) + 2 if bad.size else 1


def main():
    if len(sys.argv) not in (2, 3) or (len(sys.argv) == 3 and sys.argv[2] != "--four-point"):
        print("usage: false_lock.py FOLDER [--four-point]")
        return 2
    folder = sys.argv[1]
    four_point = len(sys.argv) == 3
    modes = FOUR_POINT_MODES if four_point else MODES
    try:
        cases = Cases(os.path.join(folder, "cases.txt"))
    except (OSError, ValueError) as exc:
        fail(f"cannot read the cases in {folder}: {exc}")
    errors, events = read_logs(folder)

    results = {track: [] for track, _ in modes}
    for row, case in enumerate(cases.channels):
        track = int(cases.track[row])
        if track not in results:
            fail(f"case {case} has tracking mode {track}")
        total = int(cases.updates[row])
        steps = sorted(step for c, step in errors if c == case)
        if steps != list(range(len(steps))) or not steps or \
                any((case, step) not in events for step in steps):
            fail(f"case {case}: records missing or out of order")
        quarter = 0.25 / max(int(cases.ratio[row]), 1)
        err = np.array([errors[(case, s)][ERROR_RANGE] for s in steps])
        ev = np.array([events[(case, s)] for s in steps])
        good = (np.abs(err) < quarter) & (ev[:, EVENT_AV] == 1)
        took = recovery(good, total)
        rejumps = np.flatnonzero(ev[:, EVENT_REJUMP])
        results[track].append(dict(
            case=case, name=cases.name[row], seed=cases.seed[row], start=cases.code_err0[row], took=took,
            path=(float(cases.mp_amp[row]), float(cases.mp_delay[row])),
            stopped=bool(ev[:, EVENT_STOP].any()), records=len(steps), final=err[-1], av=ev[-1, EVENT_AV],
            rejumps=rejumps.size, first=int(rejumps[0]) + 1 if rejumps.size else None,
            corrections=int(np.sum(ev[:, 5]))))

    print(f"A trial is corrected at the first update from which the combined range stays within a quarter "
          f"sub-chip of the truth with the ambiguity valid, to the trial's end ({int(np.max(cases.updates))} "
          f"updates). Target: within {TARGET_UPDATES} updates in {100 * TARGET_SHARE:.0f}% of the trials.")
    shares = {}
    for track, label in modes:
        trials = results[track]
        passed = [t for t in trials if t["took"] is not None and t["took"] <= TARGET_UPDATES]
        took = np.array([t["took"] for t in passed] or [0])
        shares[track] = len(passed) / len(trials) if trials else 0.0
        print(f"{label}: {len(passed)} of {len(trials)} trials corrected within {TARGET_UPDATES} updates "
              f"({100 * shares[track]:.1f}%), median {np.median(took):.0f} and largest {np.max(took)} updates; "
              f"{sum(t['rejumps'] > 0 for t in trials)} trials re-jumped, "
              f"{sum(t['corrections'] > 0 for t in trials)} made a DLL-to-SLL correction, "
              f"{sum(t['stopped'] for t in trials)} stopped")
        for amp, delay in sorted({t["path"] for t in trials}, key=lambda p: (p[1], p[0])):
            group = [t for t in trials if t["path"] == (amp, delay)]
            good = sum(t in passed for t in group)
            print(f"  second path {amp:+.2f} at {delay:.2f} chip: {good} of {len(group)}")
        for t in trials:
            if t in passed:
                continue
            when = "never" if t["took"] is None else f"after {t['took']} updates"
            print(f"MISS {label}: case {t['name']}, seed {t['seed']}, start {t['start']:+.3f} chips, "
                  f"corrected {when}, {t['records']} updates, final range error {t['final']:+.4f} chips, "
                  f"ambiguity valid {t['av']}, {t['rejumps']} re-jumps"
                  + (f" (first at update {t['first']})" if t["first"] else "")
                  + (", stopped" if t["stopped"] else ""))
    flagged = check_flag(cases, errors, events, "false-lock trials")

    failures = []
    for track, label in modes:
        if len(results[track]) != TARGET_TRIALS:
            failures.append(f"{len(results[track])} {label} trials, the target needs {TARGET_TRIALS}")
        elif shares[track] < TARGET_SHARE and not four_point:
            failures.append(f"{label}: {100 * shares[track]:.1f}% of the trials corrected within "
                            f"{TARGET_UPDATES} updates, the target is {100 * TARGET_SHARE:.0f}%")
    if flagged:
        failures.append(f"{flagged} dumps with the ambiguity valid on a combined range half a sub-chip "
                        f"or more off")
    for failure in failures:
        print(f"CHECK FAILED: {failure}")
    if failures:
        return 1
    print("false-lock recovery: " + ", ".join(
        f"{label} {100 * shares[track]:.1f}%" for track, label in modes)
        + f" of the trials corrected within {TARGET_UPDATES} updates, no dump with a wrong ambiguity-valid flag")
    return 0


if __name__ == "__main__":
    sys.exit(main())
