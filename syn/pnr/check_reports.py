#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

FIGURES = [
    ("cells", "cells", None),
    ("macros", "register-file macros", None),
    ("area_um2", "cell and macro area (um2)", None),
    ("utilization_percent", "utilization (%)", None),
]
for corner in CORNERS:
    for check in ("setup", "hold"):
        FIGURES.append((f"{check}_wns_{corner}_ps", f"{check} WNS {corner} (ps)", "slack"))
        FIGURES.append((f"{check}_tns_{corner}_ps", f"{check} TNS {corner} (ps)", "slack"))
FIGURES += [
    ("max_slew_violations", "max slew violations", "zero"),
    ("max_capacitance_violations", "max capacitance violations", "zero"),
    ("max_fanout_violations", "max fanout violations", "zero"),
    ("unrouted_nets", "unrouted nets", "zero"),
]

NUMBER = re.compile(r"-?\d+(\.\d+)?$")
HOLD_BUFFERS = re.compile(r"\bRSZ-0032\] Inserted (\d+) hold buffers")


def read_figures(path, faults):
    values = {}
    if not path.is_file():
        faults.append(f"missing report {path}")
        return values
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or not NUMBER.match(words[1]):
            faults.append(f"{path.name}:{number}: unparsed line '{line}'")
            continue
        values[words[0]] = float(words[1])
    return values


def count_drc(path, faults):
    # the router writes one block per violation, each opening with its type
    if not path.is_file():
        faults.append(f"missing report {path}")
        return None
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith((" ", "\t", "srcs:", "bbox")):
            faults.append(f"{path.name}: unparsed line '{line}'")
    return count


def count_hold_buffers(logs, faults):
    # the resizer reports each hold repair with its count, in the log of its step
    if not (logs / "4_1_cts.log").is_file():
        faults.append(f"missing log {logs / '4_1_cts.log'}")
        return None, []
    total = 0
    steps = []
    for path in sorted(logs.glob("[0-9]_*.log")):
        count = sum(int(match.group(1)) for match in HOLD_BUFFERS.finditer(path.read_text()))
        if count:
            steps.append(f"{path.stem} {count}")
        total += count
    return total, steps


def main():
    if len(sys.argv) != 3:
        print("usage: check_reports.py REPORTS_DIR LOGS_DIR", file=sys.stderr)
        return 2
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    faults = []

    values = read_figures(reports / "6_figures.rpt", faults)
    values["drc_violations"] = count_drc(reports / "5_route_drc.rpt", faults)

    rows = FIGURES + [("drc_violations", "router DRC violations", "zero")]
    for key, label, rule in rows:
        value = values.get(key)
        if value is None:
            faults.append(f"missing figure {key}")
            print(f"{label:34s} missing")
            continue
        shown = f"{value:.0f}" if float(value).is_integer() else f"{value:.1f}"
        verdict = ""
        if (rule == "slack" and value < 0) or (rule == "zero" and value != 0):
            faults.append(f"{label}: {shown}")
            verdict = "  FAIL"
        print(f"{label:34s} {shown}{verdict}")

    hold_buffers, steps = count_hold_buffers(logs, faults)
    if hold_buffers is None:
        print(f"{'hold buffers inserted':34s} missing")
    else:
        print(f"{'hold buffers inserted':34s} {hold_buffers}" + (f" ({', '.join(steps)})" if steps else ""))

    for fault in faults:
        print(f"error: {fault}")
    print("layout reports: " + ("failed" if faults else "clean"))
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
