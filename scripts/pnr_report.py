#!/usr/bin/env python3
"""Layout sign-off figures"""

import argparse
import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")
FIGURE_LINE = re.compile(r"^(instances|macros|nets_unrouted) (\d+)$")
CORNER_LINE = re.compile(
    r"^corner (\w+) (setup|hold) worst_slack (-?\d+(?:\.\d+)?|none) failing_ends (\d+)$")
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")


def fail(problems, text):
    print(f"pnr_report: FAIL {text}")
    problems.append(text)


def read_signoff(path, problems):
    figures = {}
    slacks = {}
    if not path.is_file():
        fail(problems, f"missing report {path}")
        return figures, slacks
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        figure = FIGURE_LINE.match(line)
        corner = CORNER_LINE.match(line)
        if figure:
            figures[figure.group(1)] = int(figure.group(2))
        elif corner:
            name, side, slack, failing = corner.groups()
            slacks[(name, side)] = (None if slack == "none" else float(slack), int(failing))
        else:
            fail(problems, f"unparsed line {path.name}:{number}: {line}")
    return figures, slacks


def read_drc(path, problems):
    if not path.is_file():
        fail(problems, f"missing report {path}")
        return None
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        fail(problems, f"unparsed metrics {path}: {error}")
        return None
    if "detailedroute__route__drc_errors" not in metrics:
        fail(problems, f"no router DRC count in {path}")
        return None
    return metrics["detailedroute__route__drc_errors"]


def elapsed_seconds(log_dir):
    total = 0.0
    for log in sorted(log_dir.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED_LINE.match(line)
            if match:
                hours, minutes, seconds = match.groups()
                total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", help="label of the layout in the printout")
    parser.add_argument("reports", type=pathlib.Path, help="reports folder of the flow")
    parser.add_argument("logs", type=pathlib.Path, help="logs folder of the flow")
    args = parser.parse_args()
    problems = []

    # Read the sign-off figures
    figures, slacks = read_signoff(args.reports / "signoff.rpt", problems)
    for key in ("instances", "macros", "nets_unrouted"):
        if key not in figures:
            fail(problems, f"no {key} figure in signoff.rpt")
        else:
            print(f"{args.name}: {key} {figures[key]}")
    if figures.get("nets_unrouted", 0) != 0:
        fail(problems, f"{figures['nets_unrouted']} nets not routed")

    # Read the router's DRC count
    drc = read_drc(args.logs / "5_2_route.json", problems)
    if drc is not None:
        print(f"{args.name}: router_drc_violations {drc}")
        if drc != 0:
            fail(problems, f"{drc} router DRC violations")

    # Check slack at both corners
    for corner in CORNERS:
        for side in SIDES:
            if (corner, side) not in slacks:
                fail(problems, f"no {side} slack for corner {corner}")
                continue
            slack, failing = slacks[(corner, side)]
            shown = "none" if slack is None else f"{slack:.3f} ps"
            print(f"{args.name}: {corner} {side} worst slack {shown}, failing ends {failing}")
            if slack is None:
                fail(problems, f"no timed {side} path at corner {corner}")
            elif slack < 0 or failing:
                fail(problems, f"negative {side} slack at corner {corner}")

    # Check that every port has its delays and every end is timed
    setup_report = args.reports / "signoff_setup.rpt"
    if not setup_report.is_file():
        fail(problems, f"missing report {setup_report}")
    else:
        lines = [line for line in setup_report.read_text().splitlines() if line.strip()]
        print(f"{args.name}: constraint warnings {len(lines)}")
        for line in lines[:20]:
            print(f"  {line}")
        if lines:
            fail(problems, "ports without delays or untimed ends")

    print(f"{args.name}: flow time {elapsed_seconds(args.logs) / 60:.1f} min")
    print(f"{args.name}: {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
