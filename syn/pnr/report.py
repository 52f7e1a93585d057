#!/usr/bin/env python3
"""Layout summary and pass or fail from the flow's reports."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DELAYS = {"max": "setup", "min": "hold"}
# Recovery and removal checks of the reset pins form their own path group
ASYNC_GROUP = "asynchronous"
ASYNC_CHECKS = {"max": "recovery", "min": "removal"}


def fail(message):
    print(f"pnr report: FAILED, {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def main():
    if len(sys.argv) != 3:
        fail("usage: report.py FLOW_FOLDER TOP")
    flow = Path(sys.argv[1])
    top = sys.argv[2]
    reports = flow / "reports" / "asap7" / top / "base"
    logs = flow / "logs" / "asap7" / top / "base"

    # Read nets and slacks per corner
    figures = {}
    slacks = {}
    section = None
    for number, line in enumerate(read(reports / "6_signoff.rpt").splitlines(), 1):
        words = line.split()
        if not words or re.fullmatch(r"-+", line.strip()) or words == ["Group", "Slack"]:
            continue
        if line.startswith("[WARNING "):
            print(f"pnr report: note, {line}")
            continue
        if len(words) == 2 and words[0] in ("signal_nets", "unrouted_nets") and words[1].isdigit():
            figures[words[0]] = int(words[1])
            continue
        if len(words) == 3 and words[0] == "corner" and words[2] in DELAYS:
            section = (words[1], words[2])
            slacks.setdefault(section, {})
            continue
        if len(words) == 2 and section and re.fullmatch(r"-?[0-9]+(\.[0-9]+)?", words[1]):
            slacks[section][words[0]] = float(words[1])
            continue
        fail(f"6_signoff.rpt line {number} not understood: {line!r}")
    for name in ("signal_nets", "unrouted_nets"):
        if name not in figures:
            fail(f"6_signoff.rpt gives no {name}")
    for corner in CORNERS:
        for delay in DELAYS:
            if not slacks.get((corner, delay)):
                fail(f"6_signoff.rpt has no {DELAYS[delay]} slack at corner {corner}")
            if ASYNC_GROUP not in slacks[(corner, delay)]:
                fail(f"6_signoff.rpt has no {ASYNC_CHECKS[delay]} check at corner {corner}")

    # Read the router's last violation count
    counts = re.findall(r"Number of violations = ([0-9]+)\.", read(logs / "5_2_route.log"))
    if not counts:
        fail("5_2_route.log gives no violation count")
    violations = int(counts[-1])
    drc_lines = [line for line in read(reports / "5_route_drc.rpt").splitlines() if line.strip()]
    if violations == 0 and drc_lines:
        fail("the router counts no violation but 5_route_drc.rpt lists some")

    # Read size and area
    metrics = json.loads(read(logs / "6_report.json"))
    sizes = {}
    for key in ("finish__design__instance__count__stdcell", "finish__design__instance__count__macros",
                "finish__design__instance__area", "finish__design__core__area"):
        if key not in metrics:
            fail(f"6_report.json has no {key}")
        sizes[key.split("__", 1)[1]] = metrics[key]

    # Summarize
    print(f"pnr report: {top}")
    print(f"  standard cells {sizes['design__instance__count__stdcell']}, "
          f"macros {sizes['design__instance__count__macros']}")
    print(f"  cell area {sizes['design__instance__area']:.0f} um2 in a core of "
          f"{sizes['design__core__area']:.0f} um2")
    print(f"  signal nets {figures['signal_nets']}, unrouted {figures['unrouted_nets']}")
    print(f"  router violations {violations}")
    problems = []
    for corner in CORNERS:
        for delay, check in DELAYS.items():
            group, worst = min(slacks[(corner, delay)].items(), key=lambda item: item[1])
            print(f"  {corner} {check} worst slack {worst:.2f} ps ({group}), "
                  f"{ASYNC_CHECKS[delay]} {slacks[(corner, delay)][ASYNC_GROUP]:.2f} ps")
            if worst < 0:
                problems.append(f"{check} slack {worst:.2f} ps at {corner}")
    if figures["unrouted_nets"]:
        problems.append(f"{figures['unrouted_nets']} nets unrouted")
    if violations:
        problems.append(f"{violations} router violations")
    if problems:
        fail(", ".join(problems))
    print("pnr report: passed")


if __name__ == "__main__":
    main()
