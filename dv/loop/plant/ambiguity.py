"""Testbench logs of the plant runs, and the ambiguity-valid flag against the plant's true delay."""

import os
import sys

import numpy as np

# Columns of lock_events.txt after the case and update number
EVENT_AV = 0
EVENT_REJUMP = 4
EVENT_STOP = 6
EVENT_COLUMNS = 12
# Columns of fixed_errors.txt after the case and update number
ERROR_RANGE = 2
ERROR_COLUMNS = 6
REPORTED = 20


def fail(message):
    print(f"CHECK FAILED: {message}")
    sys.exit(1)


def read_rows(path, columns, kind):
    """Rows of a testbench log as (case, update) -> values, every line parsed."""
    rows = {}
    try:
        lines = open(path).read().splitlines()
    except OSError as exc:
        fail(f"cannot read {path}: {exc}")
    for number, line in enumerate(lines, 1):
        fields = line.split()
        try:
            if len(fields) != columns:
                raise ValueError("field count")
            key = (int(fields[0]), int(fields[1]))
            if key in rows:
                raise ValueError("repeated update")
            rows[key] = [kind(v) for v in fields[2:]]
        except ValueError:
            fail(f"{path}:{number}: cannot parse '{line}'")
    return rows


def read_logs(folder):
    errors = read_rows(os.path.join(folder, "fixed_errors.txt"), ERROR_COLUMNS, float)
    events = read_rows(os.path.join(folder, "lock_events.txt"), EVENT_COLUMNS, int)
    return errors, events


def check_flag(cases, errors, events, label):
    """Every dump with the flag set must have its combined range within half a
    sub-chip of the true delay (half a chip without a subcarrier). Prints each
    violation, up to REPORTED of them, and returns their number."""
    bad = []
    checked = flagged = 0
    for row, case in enumerate(cases.channels):
        half = 0.5 / max(int(cases.ratio[row]), 1)
        steps = sorted(step for c, step in errors if c == case)
        if not steps or steps != list(range(len(steps))):
            fail(f"{label}: case {cases.name[row]}: records missing or out of order")
        for step in steps:
            if (case, step) not in events:
                fail(f"{label}: case {cases.name[row]} update {step}: no lock supervisor fields")
            checked += 1
            if events[(case, step)][EVENT_AV] != 1:
                continue
            flagged += 1
            err = errors[(case, step)][ERROR_RANGE]
            if not np.isfinite(err) or abs(err) >= half:
                bad.append((cases.name[row], cases.seed[row], step + 1, err, half))
    if len(events) != checked:
        fail(f"{label}: {len(events) - checked} lock supervisor rows without a record")
    first = {}
    for name, seed, update, err, half in bad:
        first.setdefault(name, (seed, update, err, half, sum(b[0] == name for b in bad)))
    for name, (seed, update, err, half, count) in list(first.items())[:REPORTED]:
        print(f"FLAG {label}: case {name}, seed {seed}, ambiguity valid at update {update} with the combined "
              f"range {err:+.4f} chips off (limit {half:.2f}), {count} such dumps in the trial")
    print(f"{label}: ambiguity-valid flag checked on {checked} dumps, set on {flagged}, "
          f"{len(bad)} set with the combined range half a sub-chip or more off ({len(first)} trials)")
    return len(bad)
