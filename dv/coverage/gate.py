#!/usr/bin/env python3
"""Coverage gate on the output of verilator_coverage."""

import argparse
import os
import sys

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0


def read_file_list(path):
    """Return the source files named in a Verilog file list."""
    names = []
    with open(path) as listing:
        for raw in listing:
            line = raw.split("//", 1)[0].split("#", 1)[0].strip()
            if not line or line.startswith("+") or line.startswith("-"):
                continue
            names.append(os.path.normpath(line))
    if not names:
        raise ValueError(f"{path}: names no source files")
    return names


def listed_name(name, listed):
    """Return the file of the list that a record's path names, or None."""
    name = os.path.normpath(name)
    for item in listed:
        if name == item or name.endswith("/" + item):
            return item
    return None


def read_info(path, listed):
    """Sum the line and branch records of the listed RTL files in an lcov file."""
    files = {}
    current = None
    with open(path) as info:
        for number, raw in enumerate(info, 1):
            line = raw.strip()
            if not line or line.startswith("TN:") or line in ("end_of_record",):
                continue
            if line.startswith("SF:"):
                name = listed_name(line[3:], listed)
                current = None
                if name is not None:
                    current = files.setdefault(name, [0, 0, 0, 0])
                continue
            key, _, value = line.partition(":")
            if key in ("LF", "LH", "BRF", "BRH", "FNF", "FNH", "FN", "FNDA"):
                continue
            if key == "DA":
                fields = value.split(",")
                if len(fields) < 2:
                    raise ValueError(f"{path}:{number}: cannot read {line}")
                if current is not None:
                    current[0] += 1
                    current[1] += int(fields[1]) > 0
            elif key == "BRDA":
                fields = value.split(",")
                if len(fields) != 4:
                    raise ValueError(f"{path}:{number}: cannot read {line}")
                if current is not None:
                    current[2] += 1
                    current[3] += fields[3] not in ("-", "0")
            else:
                raise ValueError(f"{path}:{number}: unknown record {line}")
    return files


def read_points(path):
    """Return cover point name to hit count from a coverage database."""
    points = {}
    with open(path) as data:
        for number, raw in enumerate(data, 1):
            if not raw.startswith("C '"):
                continue
            body, _, count = raw.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\001"):
                if item:
                    key, _, value = item.partition("\002")
                    fields[key] = value
            kind = fields.get("t")
            if kind == "user":
                name = fields.get("o", "")
            elif kind == "covergroup":
                name = fields.get("h", "")
            else:
                continue
            if not name:
                raise ValueError(f"{path}:{number}: cover point without a name")
            points[name] = points.get(name, 0) + int(count)
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scope", default="bridge")
    parser.add_argument("--files", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--info", action="append", default=[])
    parser.add_argument("--data", action="append", default=[])
    args = parser.parse_args()
    ok = True
    listed = read_file_list(args.files)
    scope = args.scope

    # Line and branch figures per build
    for item in args.info:
        build, _, path = item.partition("=")
        files = read_info(path, listed)
        if not files:
            print(f"coverage {scope} {build}: no records of the files of {args.files} in {path}")
            ok = False
            continue
        print(f"coverage {scope} {build}: file lines hit/total branches hit/total")
        totals = [0, 0, 0, 0]
        for name in sorted(files):
            lines, lines_hit, branches, branches_hit = files[name]
            print(f"  {name:32s} {lines_hit:5d}/{lines:<5d} {percent(lines_hit, lines):6.1f}%"
                  f" {branches_hit:5d}/{branches:<5d} {percent(branches_hit, branches):6.1f}%")
            totals = [a + b for a, b in zip(totals, files[name])]
        line_pct = percent(totals[1], totals[0])
        branch_pct = percent(totals[3], totals[2])
        line_ok = totals[0] > 0 and line_pct >= LINE_GOAL
        branch_ok = totals[2] > 0 and branch_pct >= BRANCH_GOAL
        print(f"coverage {scope} {build}: lines {totals[1]}/{totals[0]} {line_pct:.1f}% "
              f"(goal {LINE_GOAL:.0f}%) {'PASS' if line_ok else 'FAIL'}")
        print(f"coverage {scope} {build}: branches {totals[3]}/{totals[2]} {branch_pct:.1f}% "
              f"(goal {BRANCH_GOAL:.0f}%) {'PASS' if branch_ok else 'FAIL'}")
        ok = ok and line_ok and branch_ok

    # Cover points of the test plan
    if not os.path.isfile(args.points):
        print(f"cover points {scope}: {args.points} is missing FAIL")
        return 1
    counts = {}
    for item in args.data:
        build, _, path = item.partition("=")
        counts[build] = read_points(path)
    builds = sorted(counts)
    wanted = {}
    with open(args.points) as plan:
        for number, raw in enumerate(plan, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != 2 or fields[1] not in ("either", "both", "large", "small"):
                print(f"{args.points}:{number}: cannot read {raw.rstrip()}")
                ok = False
                continue
            wanted[fields[0]] = fields[1]
    found = set()
    for build in builds:
        found.update(counts[build])
    for name in sorted(found - set(wanted)):
        print(f"cover point {name}: in the database but not in {args.points}")
        ok = False
    if not wanted:
        print(f"cover points {scope}: {args.points} lists no cover points FAIL")
        ok = False
    print(f"cover points {scope}: name need " + " ".join(builds))
    missed = 0
    for name, need in wanted.items():
        if name not in found:
            print(f"  {name}: not in the database FAIL")
            ok = False
            missed += 1
            continue
        hits = {b: counts[b].get(name) for b in builds}
        if need == "either":
            good = any(hits[b] for b in builds)
        elif need == "both":
            good = all(hits[b] for b in ("large", "small") if b in counts) and \
                all(b in counts for b in ("large", "small"))
        else:
            good = bool(hits.get(need))
        shown = " ".join("-" if hits[b] is None else str(hits[b]) for b in builds)
        print(f"  {name} {need} {shown} {'hit' if good else 'MISSED'}")
        if not good:
            missed += 1
            ok = False
    print(f"cover points {scope}: {len(wanted) - missed} of {len(wanted)} hit as needed")
    return 0 if ok else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        sys.exit(1)
