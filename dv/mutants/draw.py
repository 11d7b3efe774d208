#!/usr/bin/env python3
"""Draw mutant lines from the RTL and pick a fault for each."""

import re
import subprocess
import sys

# Units and the files that make them up
UNITS = {
    "clb_link": ["clb_link.sv", "clb_link_rsp.sv", "clb_link_lcrd.sv", "clb_link_return.sv"],
    "clb_axi_in": ["clb_axi_req.sv", "clb_split.sv", "clb_axi_wdat.sv", "clb_axi_resp.sv"],
    "clb_check": ["clb_check.sv", "clb_check_regs.sv", "clb_check_match.sv", "clb_check_commit.sv"],
    "clb_hazard": ["clb_hazard.sv"],
    "clb_rd_trk": ["clb_rd_trk.sv", "clb_rd_free.sv", "clb_rd_pend.sv", "clb_rd_order.sv",
                   "clb_rd_receive.sv", "clb_rd_rob.sv"],
    "clb_wr_trk": ["clb_wr_trk.sv", "clb_wr_req.sv", "clb_wr_age.sv", "clb_wr_rr.sv", "clb_wr_ack.sv"],
}
PER_UNIT = 5

# The system MMU's units, and how many of its 30 rows each one gets
MMU_UNITS = {
    "clb_mmu_req": ["clb_mmu_req.sv", "clb_mmu_req_idt.sv", "clb_mmu_req_age.sv", "clb_mmu_req_walk.sv",
                    "clb_mmu_req_entry.sv", "clb_mmu_req_issue.sv", "clb_mmu_req_fault.sv",
                    "clb_mmu_req_oldest.sv"],
    "clb_mmu_ptw": ["clb_mmu_ptw.sv", "clb_mmu_ptw_prefetch.sv", "clb_mmu_ptw_port.sv", "clb_mmu_ptw_slot.sv",
                    "clb_mmu_ptw_step.sv", "clb_mmu_ptw_fill.sv", "clb_mmu_ptw_cfg.sv", "clb_mmu_ptw_rr.sv"],
    "clb_mmu_tlb": ["clb_mmu_tlb.sv", "clb_mmu_tlb_port.sv", "clb_mmu_tlb_alloc.sv", "clb_mmu_fill.sv"],
    "clb_mmu_wcache": ["clb_mmu_wcache.sv"],
    "clb_mmu_regs": ["clb_mmu_regs.sv", "clb_mmu_regs_fault.sv"],
    "clb_mmu_resp": ["clb_mmu_resp.sv", "clb_reg_slice.sv"],
    "clb_mmu_wdat": ["clb_mmu_wdat.sv"],
}
MMU_COUNTS = {"clb_mmu_req": 6, "clb_mmu_ptw": 6, "clb_mmu_tlb": 4, "clb_mmu_wcache": 4, "clb_mmu_regs": 4,
              "clb_mmu_resp": 3, "clb_mmu_wdat": 3}

# The home node's units, and how many of its 30 rows each one gets
HN_UNITS = {
    "clb_hn_io_port": ["clb_hn_io_port.sv", "clb_hn_io_credit.sv", "clb_hn_io_beat.sv"],
    "clb_hn_cpu_port": ["clb_hn_cpu_port.sv"],
    "clb_hn_ingress": ["clb_hn_ingress.sv", "clb_hn_ingress_park.sv"],
    "clb_hn_sf": ["clb_hn_sf.sv"],
    "clb_hn_pipe": ["clb_hn_pipe.sv", "clb_hn_pipe_plan.sv"],
    "clb_hn_trk": ["clb_hn_trk.sv", "clb_hn_trk_age.sv", "clb_hn_trk_cam.sv"],
    "clb_hn_snp": ["clb_hn_snp.sv"],
    "clb_hn_dbuf": ["clb_hn_dbuf.sv", "clb_hn_dbuf_src.sv", "clb_hn_dbuf_bank.sv", "clb_hn_dbuf_sink.sv"],
    "clb_hn_mem": ["clb_hn_mem.sv"],
    "clb_hn_rsp": ["clb_hn_rsp.sv", "clb_hn_rsp_line.sv"],
    "clb_hn_regs": ["clb_hn_regs.sv"],
}
HN_COUNTS = {"clb_hn_io_port": 3, "clb_hn_cpu_port": 3, "clb_hn_ingress": 3, "clb_hn_sf": 1, "clb_hn_pipe": 4,
             "clb_hn_trk": 5, "clb_hn_snp": 3, "clb_hn_dbuf": 2, "clb_hn_mem": 2, "clb_hn_rsp": 2,
             "clb_hn_regs": 2}

# Names that mark a line as control logic
CONTROL = re.compile(
    r"valid|ready|fire|grant|busy|stop|state|count|ptr|head|tail|elder|hold|sent|retry|credit|done|"
    r"empty|full|pick|sel|mask|ack|pend|lock|avail|take|want|first|last|rst|free|alloc|commit|pop|push|"
    r"settle|resend|open|fail|pass|go|space|ok|_r\s*<=\s*[^;]*\?")

# Fault operators, tried in this order until one applies
OPERATORS = [
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
]

STATEMENT = re.compile(r"^\s*(assign\s+\w|[\w\.\[\]\-: +']+\s*<?=\s)")
CONSTANT = re.compile(r"<?=\s*(\d*'[bdh]?[0-9a-fA-F_]+|'[01]|\w+'\(\d+\)|\d+)\s*;")


def candidates(path):
    """Statement lines outside assertion blocks."""
    lines = open(path).read().split("\n")
    out = []
    skip = False
    for number, text in enumerate(lines, 1):
        if text.strip().startswith("`ifndef SYNTHESIS"):
            skip = True
        if skip:
            if text.strip().startswith("`endif"):
                skip = False
            continue
        code = text.split("//")[0]
        if not STATEMENT.match(code) or "localparam" in code or "parameter" in code:
            continue
        # Skip bare constant loads, which are mostly reset values
        if CONSTANT.search(code):
            continue
        out.append((number, text))
    return out


def shuffled(pool):
    """The pool in an order drawn once with shuf."""
    listing = "\n".join(str(i) for i in range(len(pool)))
    picks = subprocess.run(["shuf"], input=listing, text=True, capture_output=True, check=True)
    return [pool[int(i)] for i in picks.stdout.split()]


def mutate(text):
    """The first operator that changes the line, as (label, new text), or None."""
    code = text.split("//")[0]
    for label, pattern, new in OPERATORS:
        if re.search(pattern, code):
            return label, (re.sub(pattern, new, code, count=1) + text[len(code):]).strip()
    return None


def add_rows(unit, count, kind, table):
    """Draw further lines of one unit and kind, leaving out lines whose text the table holds."""
    held = set()
    for row in open(table).read().split("\n"):
        fields = row.split("\t")
        if row and not row.startswith("#") and len(fields) > 7:
            held.add(fields[7])
    pool = []
    for name in {**UNITS, **MMU_UNITS, **HN_UNITS}[unit]:
        for number, text in candidates("rtl/" + name):
            line_kind = "control" if CONTROL.search(text) else "data"
            if line_kind == kind and text.strip() not in held:
                pool.append((name, number, text))
    rows = []
    for name, number, text in shuffled(pool):
        if len(rows) == count:
            break
        fault = mutate(text)
        if fault:
            rows.append((unit, name, number, kind, fault[0], text.strip(), fault[1]))
    return rows


def main(units, counts):
    rows = []
    control_left = sum(counts.values()) // 2
    for position, (unit, files) in enumerate(units.items()):
        per_unit = counts[unit]
        pool = []
        for name in files:
            for number, text in candidates("rtl/" + name):
                kind = "control" if CONTROL.search(text) else "data"
                pool.append((name, number, text, kind))

        # Draw the order of the lines once with shuf
        listing = "\n".join(str(i) for i in range(len(pool)))
        order = [pool[int(i)] for i in subprocess.run(["shuf"], input=listing, text=True,
                                                       capture_output=True, check=True).stdout.split()]

        # Keep half of the whole draw in control logic, letting a unit short of one kind take
        # the other and the units after it make up the difference
        units_left = len(units) - position
        control = min(per_unit, -(-control_left // units_left))
        have = {kind: sum(1 for entry in order if entry[3] == kind) for kind in ("control", "data")}
        control = max(per_unit - have["data"], min(control, have["control"]))
        wanted = {"control": control, "data": per_unit - control}
        control_left -= control

        # Take lines that some operator changes, then fill up with either kind
        taken = 0
        for fill in (False, True):
            for name, number, text, kind in order:
                if taken == per_unit:
                    break
                if (wanted[kind] == 0 and not fill) or any(row[1:3] == (name, number) for row in rows):
                    continue
                code = text.split("//")[0]
                for label, pattern, new in OPERATORS:
                    if re.search(pattern, code):
                        mutated = re.sub(pattern, new, code, count=1) + text[len(code):]
                        rows.append((unit, name, number, kind, label, text.strip(), mutated.strip()))
                        wanted[kind] = max(0, wanted[kind] - 1)
                        taken += 1
                        break
        control_left += wanted["control"]
    for row in rows:
        print("\t".join(str(field) for field in row))


if __name__ == "__main__":
    # draw.py UNIT COUNT KIND TABLE adds rows to an existing table; with no arguments it draws the
    # bridge's table anew, with --mmu the system MMU's and with --hn the home node's
    if len(sys.argv) == 5:
        for added in add_rows(sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]):
            print("\t".join(str(field) for field in added))
    elif sys.argv[1:] == ["--mmu"]:
        main(MMU_UNITS, MMU_COUNTS)
    elif sys.argv[1:] == ["--hn"]:
        main(HN_UNITS, HN_COUNTS)
    else:
        main(UNITS, {unit: PER_UNIT for unit in UNITS})
