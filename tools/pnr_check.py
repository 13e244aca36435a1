#!/usr/bin/env python3
"""Checks the reports of one routed unit and prints its figures.

Fails on a missing report or section, a line it cannot read, negative setup
or hold slack at either corner, an unrouted net, a router DRC violation, or a
crossing bound that is missed or absent where the unit has synchronizers.
"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CROSSING_BOUND = 2500.0
# The required time of a bounded path is the bound less the capture flop's
# setup time, which some slow-corner flops of the library give as negative, so
# a path that carries the bound can be required a few ps past it. A required
# time further out means that the bound did not reach the path.
SETUP_ALLOWANCE = 20.0
SYNC_NAME = re.compile(r"u_(wr|rd)_ptr_sync|u_mark_sync")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text()


def sections(text):
    """Splits signoff.rpt into its sections; every section must be closed by the end marker."""
    found = {}
    current = None
    for line in text.splitlines():
        match = re.fullmatch(r"section (\w+)", line)
        if match:
            current = match.group(1)
            if current in found:
                raise CheckError(f"section {current} twice in signoff.rpt")
            found[current] = []
        elif current is None:
            raise CheckError(f"line before the first section in signoff.rpt: {line!r}")
        else:
            found[current].append(line)
    for name in ("slack", "crossings", "routing", "end"):
        if name not in found:
            raise CheckError(f"section {name} missing from signoff.rpt")
    return found


def parse_slack(lines):
    """Worst slack per corner and check, over all path groups."""
    worst = {}
    key = None
    for line in lines:
        if not line.strip() or re.fullmatch(r"-+", line.strip()) or re.fullmatch(r"Group\s+Slack", line.strip()):
            continue
        match = re.fullmatch(r"corner (\w+) (setup|hold)", line)
        if match:
            key = (match.group(1), match.group(2))
            if key in worst:
                raise CheckError(f"corner {key} twice in the slack section")
            worst[key] = None
            continue
        match = re.fullmatch(r"(\S.*?)\s+(-?\d+(\.\d+)?)", line.strip())
        if match and key is not None:
            value = float(match.group(2))
            worst[key] = value if worst[key] is None else min(worst[key], value)
            continue
        raise CheckError(f"unparsed line in the slack section: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if worst.get((corner, check)) is None:
                raise CheckError(f"no {check} slack at corner {corner}")
    return worst


def parse_crossings(lines):
    """Endpoints of the crossing paths: (name, required, actual, slack)."""
    flops = None
    endpoints = []
    for line in lines:
        text = line.strip()
        if not text or re.fullmatch(r"-+", text) or re.fullmatch(r"Required\s+Actual", text) \
                or re.fullmatch(r"Endpoint\s+Delay\s+Delay\s+Slack", text) \
                or re.fullmatch(r"max_delay/setup group \S.*", text):
            continue
        match = re.fullmatch(r"flops (\d+)", text)
        if match:
            flops = int(match.group(1))
            continue
        match = re.fullmatch(r"(\S+) \(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)", text)
        if match:
            endpoints.append((match.group(1), float(match.group(2)), float(match.group(3)),
                              float(match.group(4))))
            continue
        raise CheckError(f"unparsed line in the crossings section: {line!r}")
    if flops is None:
        raise CheckError("flop count missing from the crossings section")
    return flops, endpoints


def parse_routing(lines):
    nets = unrouted = None
    names = []
    for line in lines:
        match = re.fullmatch(r"nets (\d+)", line)
        if match:
            nets = int(match.group(1))
            continue
        match = re.fullmatch(r"unrouted nets (\d+)", line)
        if match:
            unrouted = int(match.group(1))
            continue
        match = re.fullmatch(r"unrouted (\S+)", line)
        if match:
            names.append(match.group(1))
            continue
        raise CheckError(f"unparsed line in the routing section: {line!r}")
    if nets is None or unrouted is None:
        raise CheckError("net counts missing from the routing section")
    return nets, unrouted, names


def route_drc(logs, reports):
    metrics = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in metrics:
        raise CheckError("DRC count missing from 5_2_route.json")
    errors = metrics["detailedroute__route__drc_errors"]
    counts = re.findall(r"Number of violations = (\d+)\.", read(logs / "5_2_route.log"))
    if not counts:
        raise CheckError("no violation count in 5_2_route.log")
    if int(counts[-1]) != errors:
        raise CheckError(f"5_2_route.log ends at {counts[-1]} violations, the metrics at {errors}")
    listed = len(re.findall(r"^\s*violation type", read(reports / "5_route_drc.rpt"), re.MULTILINE))
    antenna = metrics.get("detailedroute__antenna__violating__nets")
    if antenna is None:
        raise CheckError("antenna count missing from 5_2_route.json")
    return errors, listed, antenna


def cell_counts(logs):
    text = read(logs / "6_report.log")
    block = text.split("Cell type report:", 1)
    if len(block) < 2:
        raise CheckError("cell type report missing from 6_report.log")
    counts = {}
    for line in block[1].splitlines()[1:]:
        match = re.fullmatch(r"\s+(.+?)\s+(\d+)\s+([\d.]+)", line)
        if not match:
            break
        counts[match.group(1)] = (int(match.group(2)), float(match.group(3)))
    if "Total" not in counts:
        raise CheckError("total missing from the cell type report")
    total, area = counts["Total"]
    physical = sum(counts.get(kind, (0, 0.0))[0] for kind in ("Fill cell", "Tap cell"))
    return total - physical, area - sum(counts.get(kind, (0, 0.0))[1] for kind in ("Fill cell", "Tap cell"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--size", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--logs", required=True, type=Path)
    parser.add_argument("--results", required=True, type=Path)
    args = parser.parse_args()
    tag = f"pnr {args.unit} ({args.size})"
    faults = []

    try:
        found = sections(read(args.reports / "signoff.rpt"))
        if any(line.strip() for line in found["end"]):
            raise CheckError("text after the end of signoff.rpt")
        worst = parse_slack(found["slack"])
        flops, endpoints = parse_crossings(found["crossings"])
        nets, unrouted, unrouted_names = parse_routing(found["routing"])
        errors, listed, antenna = route_drc(args.logs, args.reports)
        cells, area = cell_counts(args.logs)
        synchronized = bool(SYNC_NAME.search(read(args.netlist)))
        if not (args.results / "6_final.v").is_file():
            raise CheckError("routed netlist 6_final.v missing")
    except CheckError as error:
        print(f"{tag}: FAILED ({error})")
        return 1

    print(f"{tag}: {cells} cells, area {area:.1f} um2 without fill and tap cells")
    for corner in CORNERS:
        setup = worst[(corner, "setup")]
        hold = worst[(corner, "hold")]
        print(f"{tag}: {corner} worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
        for check, value in (("setup", setup), ("hold", hold)):
            if value < 0:
                faults.append(f"negative {check} slack at {corner}")

    print(f"{tag}: {nets} nets, {unrouted} unrouted, {errors} router DRC violations "
          f"({listed} listed), {antenna} nets with antenna violations")
    if unrouted:
        faults.append(f"{unrouted} unrouted nets, first {unrouted_names[:3]}")
    if errors or listed:
        faults.append(f"{errors} router DRC violations")

    if synchronized and flops == 0:
        faults.append("the netlist has synchronizers but no crossing flop was found")
    if flops:
        reached = {name.rsplit("/", 1)[0] for name, _, _, _ in endpoints}
        late = [name for name, required, _, slack in endpoints
                if slack < 0 or required > CROSSING_BOUND + SETUP_ALLOWANCE]
        if len(reached) != flops:
            faults.append(f"{flops} crossing flops but {len(reached)} bounded paths")
        if late:
            faults.append(f"{len(late)} crossing paths past the bound, first {late[0]}")
        worst_crossing = max(actual for _, _, actual, _ in endpoints) if endpoints else float("nan")
        print(f"{tag}: {flops} synchronizer inputs bounded to {CROSSING_BOUND:.0f} ps, "
              f"longest {worst_crossing:.1f} ps, {len(late)} past the bound")
    else:
        print(f"{tag}: no clock domain crossing")

    if faults:
        print(f"{tag}: FAILED ({'; '.join(faults)})")
        return 1
    print(f"{tag}: layout checks pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
