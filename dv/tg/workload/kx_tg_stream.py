#!/usr/bin/env python3
# ==========================================================================
# kx_tg_stream.py : Spike commit log to predictor block stream
# ==========================================================================

import struct
import sys

LINK = (1, 5)

SHF_EXECINSTR = 0x4
SHT_PROGBITS  = 1


def sign(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


# --------------------------------------------------------------------------
# Decode
# --------------------------------------------------------------------------

# Kind and static target of a control-transfer instruction, or None. The
# target is None for an indirect jump.
def decode(insn, pc):
    if insn & 3 == 3:
        opcode = insn & 0x7F
        rd     = (insn >> 7) & 31
        rs1    = (insn >> 15) & 31
        if opcode == 0x63:
            if (insn >> 12) & 7 in (2, 3):
                return None
            imm = (((insn >> 31) & 1) << 12 | ((insn >> 7) & 1) << 11 |
                   ((insn >> 25) & 0x3F) << 5 | ((insn >> 8) & 0xF) << 1)
            return "cond", pc + sign(imm, 13)
        if opcode == 0x6F:
            imm = (((insn >> 31) & 1) << 20 | ((insn >> 12) & 0xFF) << 12 |
                   ((insn >> 20) & 1) << 11 | ((insn >> 21) & 0x3FF) << 1)
            return ("call" if rd in LINK else "jump"), pc + sign(imm, 21)
        if opcode == 0x67 and (insn >> 12) & 7 == 0:
            if rd in LINK:
                return "call", None
            if rd == 0 and rs1 in LINK:
                return "ret", None
            return "jump", None
        return None

    quadrant = insn & 3
    funct3   = (insn >> 13) & 7
    if quadrant == 1 and funct3 in (6, 7):
        imm = (((insn >> 12) & 1) << 8 | ((insn >> 5) & 3) << 6 | ((insn >> 2) & 1) << 5 |
               ((insn >> 10) & 3) << 3 | ((insn >> 3) & 3) << 1)
        return "cond", pc + sign(imm, 9)
    if quadrant == 1 and funct3 == 5:
        imm = (((insn >> 12) & 1) << 11 | ((insn >> 8) & 1) << 10 | ((insn >> 9) & 3) << 8 |
               ((insn >> 6) & 1) << 7 | ((insn >> 7) & 1) << 6 | ((insn >> 2) & 1) << 5 |
               ((insn >> 11) & 1) << 4 | ((insn >> 3) & 7) << 1)
        return "jump", pc + sign(imm, 12)
    if quadrant == 2 and funct3 == 4 and (insn >> 2) & 31 == 0:
        rs1 = (insn >> 7) & 31
        if rs1 == 0:
            return None
        if (insn >> 12) & 1:
            return "call", None
        return ("ret" if rs1 in LINK else "jump"), None
    return None


def size_of(insn):
    return 4 if insn & 3 == 3 else 2


# --------------------------------------------------------------------------
# Image
# --------------------------------------------------------------------------

# Entry point and the executable sections as (address, bytes)
def read_elf(path):
    with open(path, "rb") as elf:
        image = elf.read()
    if image[:4] != b"\x7fELF" or image[4] != 2 or image[5] != 1:
        sys.exit(f"{path}: not a little-endian ELF64 image")
    entry, = struct.unpack_from("<Q", image, 0x18)
    shoff, = struct.unpack_from("<Q", image, 0x28)
    shentsize, shnum = struct.unpack_from("<HH", image, 0x3A)
    code = []
    for n in range(shnum):
        _, kind, flags, addr, offset, size = struct.unpack_from("<IIQQQQ", image, shoff + n * shentsize)
        if kind == SHT_PROGBITS and flags & SHF_EXECINSTR and size:
            code.append((addr, image[offset:offset + size]))
    if not code:
        sys.exit(f"{path}: no executable section")
    return entry, code


# Linear sweep of the code. The kernels keep no data in executable
# sections, so every halfword that the sweep lands on starts an instruction.
def sweep(code):
    insns = {}
    for base, data in code:
        at = 0
        while at + 2 <= len(data):
            low, = struct.unpack_from("<H", data, at)
            if low & 3 == 3:
                if at + 4 > len(data):
                    break
                insn, = struct.unpack_from("<I", data, at)
            else:
                insn = low
            insns[base + at] = insn
            at += size_of(insn)
    return insns


# --------------------------------------------------------------------------
# Trace
# --------------------------------------------------------------------------

def commits(log_path):
    with open(log_path) as log:
        for number, line in enumerate(log, 1):
            parts = line.split(None, 5)
            if len(parts) < 5 or parts[0] != "core" or not parts[4].startswith("(0x"):
                sys.exit(f"{log_path}:{number}: unparsed line: {line.rstrip()}")
            yield number, int(parts[3], 16), int(parts[4][1:-1], 16)


# Control transfers from the entry point to the exit spin, the first
# instruction that is its own successor, which is kept as the last record
def trace(log_path, entry, insns):
    records  = []
    started  = False
    pending  = None
    count    = 0
    for number, pc, insn in commits(log_path):
        if not started:
            if pc != entry:
                continue
            started = True
        if pending:
            branch_pc, kind, size, target = pending
            if kind == "cond":
                taken = pc != branch_pc + size
                if taken and pc != target:
                    sys.exit(f"{log_path}:{number}: branch at {branch_pc:#x} went to {pc:#x}")
            else:
                taken = True
                if target is not None and pc != target:
                    sys.exit(f"{log_path}:{number}: jump at {branch_pc:#x} went to {pc:#x}")
            records.append((branch_pc, kind, int(taken), target if kind == "cond" else pc))
            pending = None
            if branch_pc == pc:
                return records, count
        if insns.get(pc, insn) != insn:
            sys.exit(f"{log_path}:{number}: {insn:#x} at {pc:#x} differs from the image")
        count += 1
        control = decode(insn, pc)
        if control:
            pending = (pc, control[0], size_of(insn), control[1])
    if not started:
        sys.exit(f"{log_path}: the entry point {entry:#x} never runs")
    sys.exit(f"{log_path}: the log ends before the exit spin")


# --------------------------------------------------------------------------
# Stream
# --------------------------------------------------------------------------

def convert(elf_path, log_path, stream_path):
    entry, code = read_elf(elf_path)
    insns = sweep(code)
    records, count = trace(log_path, entry, insns)

    branches = {}
    for pc, insn in insns.items():
        control = decode(insn, pc)
        if control:
            branches[pc] = (size_of(insn), control[0], control[1])
    for pc, kind, _, _ in records:
        if branches.get(pc, (0, kind))[1] != kind:
            sys.exit(f"{log_path}: {kind} at {pc:#x} is not in the branch map")

    with open(stream_path, "w") as stream:
        stream.write(f"S {entry:x}\n")
        for pc in sorted(branches):
            size, kind, target = branches[pc]
            stream.write(f"M {pc:x} {size} {kind} {'-' if target is None else f'{target:x}'}\n")
        for pc, kind, taken, target in records:
            stream.write(f"B {pc:x} {kind} {taken} {target:x}\n")

    conds = [r for r in records if r[1] == "cond"]
    taken = sum(r[2] for r in conds)
    print(f"{stream_path}: {count} instructions, {len(records)} control transfers, "
          f"{len(conds)} conditional branches ({taken} taken), {len(branches)} static branches")


if __name__ == "__main__":
    if len(sys.argv) != 4:
        sys.exit("usage: kx_tg_stream.py kernel.elf commit.log kernel.stream")
    convert(sys.argv[1], sys.argv[2], sys.argv[3])
