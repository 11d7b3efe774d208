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


def ports(netlist, top):
    """Bit names of the top module's inputs and outputs"""
    match = re.search(rf"^module {re.escape(top)}\b(.*?)^endmodule", netlist, re.MULTILINE | re.DOTALL)
    if not match:
        return set(), set()
    found = {"input": set(), "output": set()}
    declaration = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", re.MULTILINE)
    for kind, high, low, names in declaration.findall(match.group(1)):
        for name in (word.strip() for word in names.split(",")):
            if high:
                first, last = sorted((int(high), int(low)))
                found[kind].update(f"{name}[{bit}]" for bit in range(first, last + 1))
            else:
                found[kind].add(name)
    return found["input"], found["output"]


def main():
    if len(sys.argv) not in (3, 4, 5):
        print("usage: pnr_report.py REPORTS_DIR LOGS_DIR [TOP [MACROS]]")
        sys.exit(2)
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    top = sys.argv[3] if len(sys.argv) > 3 else "clb_top"
    expected_macros = int(sys.argv[4]) if len(sys.argv) > 4 else 1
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

    # Check that every port but the clock has a minimum and a maximum delay
    inputs, outputs = ports(read(results / "6_final.v"), top)
    if not inputs or not outputs:
        fail(f"no ports of {top} in 6_final.v")
    delays = set(re.findall(r"^set_(input|output)_delay \S+ -clock \[get_clocks \{i_clk\}\] -(min|max) -add_delay "
                            r"\[get_ports \{([^}]+)\}\]$", final_sdc, re.MULTILINE))
    missing = []
    for kind, names in (("input", inputs - {"i_clk"}), ("output", outputs)):
        for name in sorted(names):
            for side in ("min", "max"):
                if (kind, side, name) not in delays:
                    missing.append(f"{side} {kind} delay on {name}")
    if missing:
        fail(f"{len(missing)} port delays missing, first {missing[0]}")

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
    print(f"port delays       min and max on {len(inputs) - 1} inputs and {len(outputs)} outputs")
    print("reset             timed after placement")

    # Judge
    faults = []
    if expected_macros and macros < expected_macros:
        faults.append("no RAM macro was placed")
    if not expected_macros and macros:
        faults.append(f"{macros:.0f} macros in a block that has none")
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
