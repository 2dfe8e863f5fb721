#!/usr/bin/env python3
# ==========================================================================
# kx_stream.py : Spike commit log to conditional branch stream
# ==========================================================================

import re
import sys

COMMIT = re.compile(r"core\s+\d+: \d+ 0x([0-9a-f]+) \(0x([0-9a-f]+)\)( .*)?$")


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


def convert(log_path, stream_path):
    pending = None
    lines = 0
    branches = 0

    with open(log_path) as log, open(stream_path, "w") as stream:
        for number, line in enumerate(log, 1):
            match = COMMIT.match(line.rstrip("\n"))
            if not match:
                sys.exit(f"{log_path}:{number}: unparsed line: {line.rstrip()}")
            pc = int(match.group(1), 16)
            insn = int(match.group(2), 16)
            lines += 1

            # The branch before this instruction resolves on its PC
            if pending:
                branch_pc, size, offset = pending
                taken = pc != branch_pc + size
                if taken and pc != branch_pc + offset:
                    sys.exit(f"{log_path}:{number}: branch at {branch_pc:#x} went to {pc:#x}, "
                             f"neither its target nor the next instruction")
                stream.write(f"{branch_pc:x} {int(taken)} {int(offset < 0)}\n")
                branches += 1
                pending = None

            offset = branch_offset(insn)
            if offset is not None:
                pending = (pc, 4 if insn & 3 == 3 else 2, offset)

    if pending:
        sys.exit(f"{log_path}: the log ends on the branch at {pending[0]:#x}")
    if branches == 0:
        sys.exit(f"{log_path}: no conditional branch in {lines} instructions")
    print(f"{stream_path}: {branches} branches in {lines} instructions")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: kx_stream.py commit.log branches.stream")
    convert(sys.argv[1], sys.argv[2])
