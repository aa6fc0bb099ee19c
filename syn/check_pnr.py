#!/usr/bin/env python3
# ============================================================================
# check_pnr.py : routing, DRC and slack checks of finished layouts
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

SIGNOFF_NETS = re.compile(r"^unrouted_nets\s+(\d+)$")
SIGNOFF_SLACK = re.compile(r"^(setup_ws|hold_ws)\s+(\S+)\s+(-?\d+(\.\d+)?|none)$")
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)")
DRC_VIOLATION = re.compile(r"^\s*violation type:")


def check_design(work, nickname):
    reports = work / "reports" / "asap7" / nickname / "base"
    logs = work / "logs" / "asap7" / nickname / "base"
    failures = []
    results = []

    # Routed nets and slack per corner
    signoff = reports / "6_signoff.rpt"
    if not signoff.is_file():
        return [f"{signoff}: missing"], results
    unrouted = None
    slack = {}
    for number, line in enumerate(signoff.read_text().splitlines(), 1):
        if not line.strip():
            continue
        nets = SIGNOFF_NETS.match(line)
        corner = SIGNOFF_SLACK.match(line)
        if nets:
            unrouted = int(nets.group(1))
        elif corner:
            slack[(corner.group(1), corner.group(2))] = corner.group(3)
        else:
            failures.append(f"{signoff}:{number}: cannot parse '{line.strip()}'")
    if unrouted is None:
        failures.append(f"{signoff}: no unrouted_nets line")
    else:
        results.append(("unrouted nets", str(unrouted)))
        if unrouted != 0:
            failures.append(f"{nickname}: {unrouted} nets are not routed")
    for check in ("setup_ws", "hold_ws"):
        for corner in CORNERS:
            value = slack.get((check, corner))
            results.append((f"{check} {corner} (ps)", str(value)))
            if value is None or value == "none":
                failures.append(f"{nickname}: no {check} at {corner}")
            elif float(value) < 0:
                failures.append(f"{nickname}: {check} at {corner} is {value} ps")

    # Router violations, from its log and its DRC report
    route_log = logs / "5_2_route.log"
    if not route_log.is_file():
        failures.append(f"{route_log}: missing")
    else:
        counts = ROUTE_VIOLATIONS.findall(route_log.read_text())
        if not counts:
            failures.append(f"{route_log}: no violation count")
        else:
            results.append(("router violations", counts[-1]))
            if int(counts[-1]) != 0:
                failures.append(f"{nickname}: router ends with {counts[-1]} violations")
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        failures.append(f"{drc_report}: missing")
    else:
        lines = [line for line in drc_report.read_text().splitlines() if line.strip()]
        listed = sum(1 for line in lines if DRC_VIOLATION.match(line))
        if lines and listed == 0:
            failures.append(f"{drc_report}: cannot parse '{lines[0].strip()}'")
        elif listed:
            failures.append(f"{nickname}: {listed} DRC violations in {drc_report.name}")

    return failures, results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", help="flow work folder")
    parser.add_argument("nicknames", nargs="+", help="design nicknames, blocks first")
    args = parser.parse_args()

    work = Path(args.work)
    all_failures = []
    print(f"{'design':<24} {'check':<24} {'result':>10}")
    print("-" * 60)
    for nickname in args.nicknames:
        failures, results = check_design(work, nickname)
        for name, value in results:
            print(f"{nickname:<24} {name:<24} {value:>10}")
        all_failures.extend(failures)
    print("-" * 60)
    for failure in all_failures:
        print(f"FAIL: {failure}")
    if all_failures:
        return 1
    print("pnr-check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
