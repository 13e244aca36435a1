#!/usr/bin/env python3
"""Merge the coverage files of a Verilator test run and check the figures.

usage: coverage.py TEST_DIR OUT_DIR
TEST_DIR is the runner's output folder, OUT_DIR holds the merged files and
the file 'start', touched before the run, which tells this run's results
from older ones.
"""
import re
import subprocess
import sys
from pathlib import Path

GOAL = 90.0
EXCLUSIONS = Path("dv/coverage/exclusions.txt")
COVER_FILE = "dv/coverage/grd_cover.sv"
UNHIT = Path("dv/coverage/unhit.list")
POINT = re.compile(r"^C '(.*)' (\d+)$")

# A point is counted once per source location: verilator_coverage adds up the
# points whose keys are equal once the instance and module names are taken out
INSTANCE = re.compile("\x01(h|page)\x02[^\x01']*")


def fail(message):
    print(f"coverage: {message}")
    return 1


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage file")
        for number, line in enumerate(data, 2):
            match = POINT.match(line.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match[1].split("\x01")[1:])
            points.append((line, fields, int(match[2])))
    return header, points


def read_exclusions():
    entries = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not all(parts):
            raise ValueError(f"{EXCLUSIONS}:{number}: want FILE | TEXT | REASON")
        source = Path(parts[0]).read_text().splitlines()
        lines = {str(n) for n, text in enumerate(source, 1) if parts[1] in text}
        if not lines:
            raise ValueError(f"{EXCLUSIONS}:{number}: no line of {parts[0]} holds the text")
        entries.append((number, parts[0], lines))
    return entries


def read_unhit(labels):
    known = {}
    for number, line in enumerate(UNHIT.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 2 or not all(parts) or parts[0] not in labels:
            raise ValueError(f"{UNHIT}:{number}: want LABEL | REASON with a cover point's label")
        known[parts[0]] = parts[1]
    return known


def info_totals(path, kind):
    files = {}
    name = None
    for line in Path(path).read_text().splitlines():
        if line.startswith("SF:"):
            name = line[3:]
            files.setdefault(name, [0, 0])
        elif kind == "line" and line.startswith("DA:"):
            files[name][0] += 1
            files[name][1] += int(line.split(",")[1]) > 0
        elif kind == "branch" and line.startswith("BRDA:"):
            files[name][0] += 1
            files[name][1] += int(line.split(",")[3]) > 0
    return files


def percent(found, hit):
    return 100.0 * hit / found if found else 0.0


def figure(found, hit):
    return f"{hit:5}/{found:<5} {percent(found, hit):5.1f}%" if found else f"{'-':>18}"


def main(test_dir, out_dir):
    test_dir, out_dir = Path(test_dir), Path(out_dir)
    # Every passing run must have left its file. A failing run stops on
    # $fatal, which writes none, so its coverage is named and left out.
    start = (out_dir / "start").stat().st_mtime
    runs = sorted(r for r in test_dir.glob("*/seed_*.result") if r.stat().st_mtime >= start)
    if not runs:
        return fail("no test ran")
    files = []
    status = 0
    for result in runs:
        data = result.with_suffix(".dat")
        run = f"{result.parent.name} {result.stem.replace('_', ' ')}"
        if data.exists():
            files.append(data)
        elif result.read_text().startswith("PASS"):
            status = fail(f"{run} passed but left no coverage file")
        else:
            print(f"coverage: {run} failed and left no coverage file, so it is not counted")
    if not files:
        return fail("no coverage file")

    # Merge, then keep the design's line and branch points and the cover points
    merged = out_dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)
    try:
        header, points = read_points(merged)
        exclusions = read_exclusions()
    except (OSError, ValueError) as error:
        return fail(error)

    used = set()
    design = []
    cover = {}
    for line, fields, count in points:
        source, kind = fields.get("f", ""), fields.get("t", "")
        if kind == "user" and source == COVER_FILE:
            cover[fields["o"]] = cover.get(fields["o"], 0) + count
            continue
        if kind not in ("line", "branch") or not source.startswith("rtl/"):
            continue
        if source.startswith("rtl/macros/"):
            continue
        hits = [n for n, f, lines in exclusions if f == source and fields.get("l") in lines]
        used.update(hits)
        if not hits:
            design.append(INSTANCE.sub("", line))
    for number, source, _ in exclusions:
        if number not in used:
            status = fail(f"{EXCLUSIONS}:{number}: excludes no coverage point of {source}")

    filtered = out_dir / "design.dat"
    filtered.write_text(header + "".join(design))
    totals = {}
    # Lines inside an if or case arm belong to branch points, so the line
    # figure reads the lines of both kinds of point
    for kind, points in (("line", []), ("branch", ["--filter-type", "branch"])):
        info = out_dir / f"{kind}.info"
        subprocess.run(["verilator_coverage"] + points + ["--write-info", str(info), str(filtered)],
                       check=True)
        totals[kind] = info_totals(info, kind)
    subprocess.run(["verilator_coverage", "--annotate", str(out_dir / "annotated"),
                    "--annotate-min", "1", str(filtered)], check=True, stdout=subprocess.DEVNULL)

    # Figures per file, least covered first
    rows = []
    for name in sorted(set(totals["line"]) | set(totals["branch"])):
        line_found, line_hit = totals["line"].get(name, [0, 0])
        branch_found, branch_hit = totals["branch"].get(name, [0, 0])
        rows.append((min(percent(line_found, line_hit) if line_found else 100,
                         percent(branch_found, branch_hit) if branch_found else 100),
                     name, line_hit, line_found, branch_hit, branch_found))
    rows.sort()
    with open(out_dir / "files.txt", "w") as table:
        for _, name, line_hit, line_found, branch_hit, branch_found in rows:
            table.write(f"{name:44} lines {figure(line_found, line_hit)}  "
                        f"branches {figure(branch_found, branch_hit)}\n")
    print(f"coverage: {len(files)} of {len(runs)} runs merged, {len(used)} exclusions, "
          f"rtl/ without rtl/macros/; per file in {out_dir}/files.txt")
    print("least covered files:")
    print("".join((out_dir / "files.txt").read_text().splitlines(True)[:10]), end="")

    for kind in ("line", "branch"):
        found = sum(f for f, _ in totals[kind].values())
        hit = sum(h for _, h in totals[kind].values())
        value = percent(found, hit)
        print(f"{kind} coverage: {value:.1f}% ({hit} of {found}), goal {GOAL:.0f}%")
        if value < GOAL:
            status = fail(f"{kind} coverage below {GOAL:.0f}%")

    # Every cover point of the bound module must be in the database and hit,
    # unless the known-issues list names it with a reason
    labels = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", Path(COVER_FILE).read_text(), re.M)
    known = read_unhit(labels)
    missed = [label for label in labels if cover.get(label, 0) == 0]
    print(f"cover points: {len(labels) - len(missed)} of {len(labels)} hit")
    for label in missed:
        if label in known and label in cover:
            print(f"coverage: cover point {label} never hit, listed in {UNHIT}: {known[label]}")
        else:
            status = fail(f"cover point {label} {'never hit' if label in cover else 'not built'}")
    for label in known:
        if cover.get(label, 0) > 0:
            status = fail(f"cover point {label} is hit but still listed in {UNHIT}")
    return status


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    sys.exit(main(*sys.argv[1:]))
