#!/usr/bin/env python3
# ==========================================================================
# kx_stream.py : Spike commit log to conditional branch stream
# ==========================================================================

import re
import sys
from array import array

COMMIT = re.compile(r"core\s+\d+: \d+ 0x([0-9a-f]+) \(0x([0-9a-f]+)\)( .*)?$")

ENTRIES_MIN      = 100
ENTRIES_MIN_LONG = 30
LONG_TRIP        = 1000

CALL   = 1
RETURN = 2


def sign(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


# Offset of a conditional branch, or None for any other instruction
def branch_offset(insn):
    if insn & 3 == 3:
        if insn & 0x7F != 0x63 or (insn >> 12) & 7 in (2, 3):
            return None
        imm = (((insn >> 31) & 1) << 12 | ((insn >> 7) & 1) << 11 |
               ((insn >> 25) & 0x3F) << 5 | ((insn >> 8) & 0xF) << 1)
        return sign(imm, 13)
    if insn & 3 != 1 or (insn >> 13) & 7 not in (6, 7):
        return None
    imm = (((insn >> 12) & 1) << 8 | ((insn >> 5) & 3) << 6 | ((insn >> 2) & 1) << 5 |
           ((insn >> 10) & 3) << 3 | ((insn >> 3) & 3) << 1)
    return sign(imm, 9)


# Call or return by the link-register convention, else 0
def jump_kind(insn):
    link = (1, 5)
    if insn & 3 == 3:
        opcode = insn & 0x7F
        rd     = (insn >> 7) & 31
        rs1    = (insn >> 15) & 31
        if opcode == 0x6F:
            return CALL if rd in link else 0
        if opcode == 0x67:
            if rd in link:
                return CALL
            return RETURN if rd == 0 and rs1 in link else 0
        return 0
    if insn & 3 == 2 and (insn >> 2) & 31 == 0 and (insn >> 7) & 31 != 0:
        funct4 = (insn >> 12) & 0xF
        rs1    = (insn >> 7) & 31
        if funct4 == 0b1001:
            return CALL
        if funct4 == 0b1000 and rs1 in link:
            return RETURN
    return 0


# --------------------------------------------------------------------------
# Log parse
# --------------------------------------------------------------------------

# PC and instruction of one commit line. Lines of the usual shape are split
# without the expression, which takes most of the time on long logs.
def fields(line):
    parts = line.split(None, 5)
    if (len(parts) >= 5 and parts[0] == "core" and parts[1][-1:] == ":" and parts[2].isdigit() and
            parts[3][:2] == "0x" and parts[4][:3] == "(0x" and parts[4][-1:] == ")"):
        try:
            return int(parts[3], 16), int(parts[4][1:-1], 16)
        except ValueError:
            return None, None
    match = COMMIT.match(line.rstrip("\n"))
    if not match:
        return None, None
    return int(match.group(1), 16), int(match.group(2), 16)


def parse(log_path):
    pcs     = array("Q")
    taken   = array("b")
    targets = array("Q")
    jumps   = []
    pending = None
    lines   = 0

    with open(log_path) as log:
        for number, line in enumerate(log, 1):
            pc, insn = fields(line)
            if pc is None:
                sys.exit(f"{log_path}:{number}: unparsed line: {line.rstrip()}")
            lines += 1

            # The branch before this instruction resolves on its PC
            if pending:
                branch_pc, size, offset = pending
                went = pc != branch_pc + size
                if went and pc != branch_pc + offset:
                    sys.exit(f"{log_path}:{number}: branch at {branch_pc:#x} went to {pc:#x}, "
                             f"neither its target nor the next instruction")
                pcs.append(branch_pc)
                taken.append(int(went))
                targets.append(branch_pc + offset)
                pending = None

            offset = branch_offset(insn)
            if offset is not None:
                pending = (pc, 4 if insn & 3 == 3 else 2, offset)
            else:
                kind = jump_kind(insn)
                if kind:
                    jumps.append((len(pcs), kind))

    if pending:
        sys.exit(f"{log_path}: the log ends on the branch at {pending[0]:#x}")
    if len(pcs) == 0:
        sys.exit(f"{log_path}: no conditional branch in {lines} instructions")
    return pcs, taken, targets, jumps, lines


# --------------------------------------------------------------------------
# Loop sites
# --------------------------------------------------------------------------

class Site:
    def __init__(self, pc, target):
        self.pc      = pc
        self.target  = target
        self.runs    = 0
        self.taken   = 0
        self.entries = 0
        self.exits   = 0
        self.trips   = {}
        self.inside  = False
        self.depth   = 0
        self.count   = 0


# The loop direction of a site is its more frequent direction, taken on a
# tie. Execution is inside the loop from an execution in that direction
# until an execution in the other direction (an exit through the branch), a
# return from the site's frame, or an execution of an enclosing backward
# branch (target before the site's target, PC after the site) in the same
# frame, which is how an early break or return is seen. Back edges that
# share one target belong to one loop and do not end each other's entries.
def mark(pcs, taken, targets, jumps):
    sites = {}
    for i in range(len(pcs)):
        if targets[i] < pcs[i]:
            site = sites.get(pcs[i])
            if site is None:
                site = sites[pcs[i]] = Site(pcs[i], targets[i])
            site.runs  += 1
            site.taken += taken[i]
    for site in sites.values():
        site.loop_dir = int(2 * site.taken >= site.runs)

    exit_flag  = array("b", bytes(len(pcs)))
    entry_flag = array("b", bytes(len(pcs)))
    inside     = {}
    depth      = 0
    jump_at    = 0

    for i in range(len(pcs)):
        while jump_at < len(jumps) and jumps[jump_at][0] == i:
            if jumps[jump_at][1] == CALL:
                depth += 1
            else:
                for site in inside.pop(depth, []):
                    site.inside = False
                depth -= 1
            jump_at += 1

        site = sites.get(pcs[i])
        if site is None:
            continue

        frame = inside.get(depth, [])
        kept  = []
        for other in frame:
            if other is not site and site.target < other.target and site.pc > other.pc:
                other.inside = False
            elif other is not site:
                kept.append(other)
        inside[depth] = kept

        if not site.inside or site.depth != depth:
            site.entries += 1
            entry_flag[i] = 1
            site.count = 0
        if taken[i] == site.loop_dir:
            site.count += 1
            site.inside = True
            site.depth  = depth
            inside[depth].append(site)
        else:
            site.exits += 1
            exit_flag[i] = 1
            site.trips[site.count] = site.trips.get(site.count, 0) + 1
            site.inside = False
    return sites, exit_flag, entry_flag


# One site of a kernel, the pass loop that repeats the work, may be entered
# once. Every other site must meet the entry count of its longest trip.
def length_rule(sites):
    faults = []
    once   = [site for site in sites.values() if site.entries == 1]
    for site in sites.values():
        longest = max(site.trips) if site.trips else 0
        need = ENTRIES_MIN_LONG if longest > LONG_TRIP else ENTRIES_MIN
        if site.entries == 1 and len(once) == 1:
            continue
        if site.entries < need:
            faults.append(f"site {site.pc:#x} entered {site.entries} times, fewer than {need}")
    return faults


def trip_text(site):
    if not site.trips:
        return "none"
    low  = min(site.trips)
    high = max(site.trips)
    return f"{low}" if low == high else f"{low}..{high}"


# --------------------------------------------------------------------------
# Stream
# --------------------------------------------------------------------------

def convert(log_path, stream_path):
    pcs, taken, targets, jumps, lines = parse(log_path)
    sites, exit_flag, entry_flag = mark(pcs, taken, targets, jumps)

    # One line per branch: PC, taken, backward, exit, entry
    with open(stream_path, "w") as stream:
        for i in range(len(pcs)):
            stream.write(f"{pcs[i]:x} {taken[i]} {int(targets[i] < pcs[i])} {exit_flag[i]} {entry_flag[i]}\n")

    print(f"{stream_path}: {len(pcs)} branches in {lines} instructions")
    print(f"{'site':>12}  {'dir':>3}  {'runs':>8}  {'entries':>7}  {'exits':>7}  trip")
    for site in sorted(sites.values(), key=lambda s: s.pc):
        print(f"{site.pc:#12x}  {'T' if site.loop_dir else 'N':>3}  {site.runs:8d}  {site.entries:7d}  "
              f"{site.exits:7d}  {trip_text(site)}")

    faults = length_rule(sites)
    for fault in faults:
        print(f"length rule: {fault}")
    if faults:
        sys.exit(f"{log_path}: {len(faults)} loop sites break the length rule")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: kx_stream.py commit.log branches.stream")
    convert(sys.argv[1], sys.argv[2])
