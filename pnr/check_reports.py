#!/usr/bin/env python3
"""Check the reports of one routed unit and print its row of the layout table."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIGNOFF_KEYS = (
    [f"slack_{kind}_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
    + ["nets_unrouted", "cells", "macros", "cell_area", "die_area"]
)
FINISH_SECTIONS = ("finish report_tns", "finish report_wns", "finish report_worst_slack")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path.name}")
    return path.read_text()


def signoff_figures(reports):
    figures = {}
    for number, line in enumerate(read(reports / "6_signoff.rpt").splitlines(), 1):
        match = re.fullmatch(r"([a-z_A-Z]+) (-?[0-9]+(?:\.[0-9]+)?|none)", line)
        if not match or match.group(1) not in SIGNOFF_KEYS:
            raise CheckError(f"6_signoff.rpt line {number} not understood: {line!r}")
        if match.group(2) == "none":
            raise CheckError(f"6_signoff.rpt: no timed path for {match.group(1)}")
        figures[match.group(1)] = float(match.group(2))
    missing = [key for key in SIGNOFF_KEYS if key not in figures]
    if missing:
        raise CheckError(f"6_signoff.rpt lacks {', '.join(missing)}")
    return figures


def route_violations(reports):
    # An entry starts with "violation type:" and goes on in indented lines
    count = 0
    for number, line in enumerate(read(reports / "5_route_drc.rpt").splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif count > 0 and (line[:1] in (" ", "\t") or line.strip() == ""):
            continue
        elif line.strip() == "":
            continue
        else:
            raise CheckError(f"5_route_drc.rpt line {number} not understood: {line!r}")
    return count


def finish_worst_slack(reports):
    text = read(reports / "6_finish.rpt")
    for section in FINISH_SECTIONS:
        if not re.search(rf"(?m)^{re.escape(section)}$", text):
            raise CheckError(f"6_finish.rpt lacks section {section!r}")
    match = re.search(r"(?m)^worst slack max (-?[0-9.]+)$", text)
    if not match:
        raise CheckError("6_finish.rpt: worst setup slack not found")
    return float(match.group(1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("size", help="configuration the unit was built in")
    parser.add_argument("reports", type=Path, help="the flow's report folder of the unit")
    args = parser.parse_args()

    # Each report is read on its own, so that a row shows what there is
    failures = []
    figures = {}
    violations = None
    finish_setup = None
    for name, read_part in (
        ("signoff", signoff_figures),
        ("route", route_violations),
        ("finish", finish_worst_slack),
    ):
        try:
            value = read_part(args.reports)
        except CheckError as error:
            failures.append(str(error))
            continue
        if name == "signoff":
            figures = value
        elif name == "route":
            violations = value
        else:
            finish_setup = value

    if violations:
        failures.append(f"{violations} router DRC violations")
    if figures:
        if figures["nets_unrouted"]:
            failures.append(f"{int(figures['nets_unrouted'])} unrouted nets")
        for corner in CORNERS:
            for kind in ("setup", "hold"):
                slack = figures[f"slack_{kind}_{corner}"]
                if slack < 0:
                    failures.append(f"{kind} slack {slack:.2f} ps at {corner}")
        worst_setup = min(figures[f"slack_setup_{corner}"] for corner in CORNERS)
        if finish_setup is not None and abs(worst_setup - finish_setup) > 1.0:
            failures.append(
                f"worst setup slack {worst_setup:.2f} ps disagrees with 6_finish.rpt ({finish_setup:.2f} ps)"
            )

    def figure(key, form):
        return form.format(figures[key]) if key in figures else "none"

    row = [
        args.unit,
        args.size,
        figure("cells", "{:,.0f}"),
        figure("macros", "{:.0f}"),
        figure("cell_area", "{:,.0f}"),
        figure("die_area", "{:,.0f}"),
        "none" if violations is None else f"{violations:,}",
    ] + [
        figure(f"slack_{kind}_{corner}", "{:.1f}")
        for corner in CORNERS
        for kind in ("setup", "hold")
    ]
    print(" | ".join(row))
    for failure in failures:
        print(f"pnr check: {args.unit}: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
