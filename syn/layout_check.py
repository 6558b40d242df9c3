#!/usr/bin/env python3
"""Sign-off figures of one layout unit from the flow's metrics and OpenSTA."""

import argparse
import json
import os
import re
import sys


NO_PATH = 1e29


class CheckError(Exception):
    pass


def metric(logs, stage, key):
    """Read one metric that the flow wrote for a stage."""
    path = os.path.join(logs, f"{stage}.json")
    with open(path) as handle:
        metrics = json.load(handle)
    if key not in metrics:
        raise CheckError(f"{path}: metric {key} missing")
    return metrics[key]


def corner_slack(path, corner):
    """Read the whole-design and routing lines that syn/sta.tcl prints."""
    design = None
    unextracted = None
    checks = None
    ended = False
    with open(path) as handle:
        for line in handle:
            match = re.match(r"qd-design setup (\S+) hold (\S+) tns (\S+) violations (\d+)", line)
            if match:
                design = (float(match.group(1)), float(match.group(2)))
            match = re.match(r"qd-routing unextracted (\d+)", line)
            if match:
                unextracted = int(match.group(1))
            match = re.match(r"qd-checks (\d+)", line)
            if match:
                checks = int(match.group(1))
            if line.strip() == f"qd-end {corner}":
                ended = True
    if design is None or unextracted is None or checks is None or not ended:
        raise CheckError(f"{path}: timing run of corner {corner} missing or unfinished")
    return design, unextracted, checks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", required=True)
    parser.add_argument("--logs", required=True, help="flow log folder of the design")
    parser.add_argument("--sta-ss", required=True)
    parser.add_argument("--sta-ff", required=True)
    args = parser.parse_args()

    # Collect the figures
    drc = int(metric(args.logs, "5_2_route", "detailedroute__route__drc_errors"))
    global_nets = int(metric(args.logs, "5_1_grt", "globalroute__route__net"))
    detail_nets = int(metric(args.logs, "5_2_route", "detailedroute__route__net"))
    cells = int(metric(args.logs, "6_report", "finish__design__instance__count__stdcell"))
    area = float(metric(args.logs, "6_report", "finish__design__instance__area__stdcell"))
    route_log = os.path.join(args.logs, "5_2_route.log")
    with open(route_log) as handle:
        completed = "Complete detail routing" in handle.read()
    if not completed:
        raise CheckError(f"{route_log}: detailed routing did not complete")
    corners = {}
    unextracted = 0
    checks = 0
    for corner, path in (("SS", args.sta_ss), ("FF", args.sta_ff)):
        corners[corner], count, warnings = corner_slack(path, corner)
        unextracted = max(unextracted, count)
        checks = max(checks, warnings)

    # Judge them
    # The repair after global routing inserts and removes buffers, so the
    # detailed router can see a different net count than the global router.
    # A net left open shows as a loaded net without parasitics instead.
    failures = []
    print(f"pnr: {args.design} {cells} standard cells, {area:.1f} um2, {drc} DRC violations, "
          f"{detail_nets} nets routed in detail ({global_nets} at global routing), "
          f"{unextracted} loaded nets without parasitics, "
          f"{checks} unconstrained or unclocked timing checks")
    if drc != 0:
        failures.append("DRC violations")
    if unextracted != 0:
        failures.append("nets left unrouted")
    if checks != 0:
        failures.append("unconstrained or unclocked logic")
    for corner, (setup, hold) in corners.items():
        print(f"pnr: {args.design} corner {corner} setup slack {setup:.1f} ps, "
              f"hold slack {hold:.1f} ps")
        if setup < 0:
            failures.append(f"setup at {corner}")
        if hold < 0:
            failures.append(f"hold at {corner}")
        # OpenSTA reports about 1e30 when no path is timed at all
        if setup >= NO_PATH or hold >= NO_PATH:
            failures.append(f"no timed path at {corner}")
    if failures:
        print(f"FAIL pnr {args.design} ({', '.join(failures)})")
        return 1
    print(f"PASS pnr {args.design}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CheckError, OSError, ValueError) as error:
        print(f"FAIL pnr check: {error}")
        sys.exit(1)
