#!/usr/bin/env python3
"""Layout sign-off figures"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"pnr report: FAIL {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def figure(text, name, source):
    match = re.search(rf"^{re.escape(name)} (-?[0-9.]+)$", text, re.MULTILINE)
    if not match:
        fail(f"no '{name}' in {source}")
    return float(match.group(1))


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py REPORTS_DIR LOGS_DIR")
        sys.exit(2)
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    results = reports.parent.parent.parent.parent / "results" / reports.relative_to(reports.parent.parent.parent)

    # Read the figures written after routing
    signoff = read(reports / "6_signoff.rpt")
    source = "6_signoff.rpt"
    cells = figure(signoff, "cells", source)
    macros = figure(signoff, "macros", source)
    cell_area = figure(signoff, "cell area", source)
    macro_area = figure(signoff, "macro area", source)
    utilization = figure(signoff, "utilization", source)
    signal_nets = figure(signoff, "signal nets", source)
    routed_nets = figure(signoff, "routed nets", source)
    slack = {}
    for corner in CORNERS:
        for check in CHECKS:
            worst = figure(signoff, f"{corner} {check} worst slack", source)
            total = figure(signoff, f"{corner} {check} total negative slack", source)
            slack[corner, check] = (worst, total)

    # Count router violations in the report and in the last pass of the log
    drc_text = read(reports / "5_route_drc.rpt")
    drc_entries = len(re.findall(r"^\s*violation type", drc_text, re.MULTILINE))
    passes = re.findall(r"Number of violations = (\d+)", read(logs / "5_2_route.log"))
    if not passes:
        fail("the route log gives no violation count")
    drc_count = max(drc_entries, int(passes[-1]))

    # Check that the reset was cut before placement and is timed at the end
    placed_sdc = read(results / "3_place.sdc")
    final_sdc = read(results / "6_final.sdc")
    cut = re.compile(r"set_false_path(\\\n)?[^\n]*-from \[get_ports \{?i_rst_n\}?\]")
    if not cut.search(placed_sdc):
        fail("the constraints of placement do not cut the reset")
    if cut.search(final_sdc):
        fail("the final constraints still cut the reset")
    reset_section = signoff.split("reset paths:", 1)[-1]
    if "Slack" not in reset_section or not re.search(r"\(MET\)|\(VIOLATED\)", reset_section):
        fail("no timed path starts at the reset")

    # Print the figures
    print(f"cells             {cells:.0f} standard cells, {macros:.0f} RAM macros")
    print(f"area              {cell_area:.1f} um2 of cells, {macro_area:.1f} um2 of macros")
    print(f"utilization       {utilization:.1f} %")
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slack[corner, check]
            print(f"{corner} {check:5}          worst slack {worst:8.2f} ps, total negative slack {total:.2f} ps")
    print(f"routed nets       {routed_nets:.0f} of {signal_nets:.0f}")
    print(f"router DRC        {drc_count}")
    print("reset             timed after placement")

    # Judge
    faults = []
    if macros < 1:
        faults.append("no RAM macro was placed")
    if routed_nets != signal_nets:
        faults.append(f"{signal_nets - routed_nets:.0f} nets are not routed")
    if drc_count:
        faults.append(f"{drc_count} router DRC violations")
    for (corner, check), (worst, _) in slack.items():
        if worst < 0:
            faults.append(f"negative {check} slack at {corner}")
    if faults:
        fail(", ".join(faults))
    print("pnr report: PASS")


if __name__ == "__main__":
    main()
