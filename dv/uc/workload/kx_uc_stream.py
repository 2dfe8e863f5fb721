#!/usr/bin/env python3
# ==========================================================================
# kx_uc_stream.py : Spike commit log to micro-op cache block stream
# ==========================================================================

import re
import sys

COMMIT = re.compile(r"core\s+\d+: \d+ 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")

WINDOW_BYTES = 32
LINE_BYTES   = 64
LINE_UOPS    = 6
RUN_UOPS     = 18


# --------------------------------------------------------------------------
# Decoder model
# --------------------------------------------------------------------------

def insn_size(insn):
    return 4 if insn & 3 == 3 else 2


def uop_count(insn):
    count = UOP_COUNTS.get(insn)
    if count is None:
        count = UOP_COUNTS[insn] = decode_count(insn)
    return count


UOP_COUNTS = {}


def decode_count(insn):
    if insn & 3 == 3:
        opcode = insn & 0x7F
        rd     = (insn >> 7) & 31
        funct3 = (insn >> 12) & 7
        funct7 = insn >> 25
        if opcode == 0x2F:
            return 3
        if opcode in (0x33, 0x3B) and funct7 == 1:
            return 3 if funct3 >= 4 else 2
        if opcode in (0x23, 0x27, 0x43, 0x47, 0x4B, 0x4F):
            return 2
        if opcode in (0x6F, 0x67) and rd != 0:
            return 2
        if opcode == 0x0F and funct3 == 1:
            return 2
        return 1
    quadrant = insn & 3
    funct3   = (insn >> 13) & 7
    if quadrant in (0, 2) and funct3 >= 5:
        return 2
    if quadrant == 2 and (insn >> 12) & 0xF == 0b1001 and (insn >> 7) & 31 and not (insn >> 2) & 31:
        return 2
    return 1


# Payload of micro-op index of an instruction: encoding in bits 63:32, the
# instruction's micro-op count in bits 15:8 and the index in bits 7:0
def payloads(insn):
    count = uop_count(insn)
    return [insn << 32 | count << 8 | index for index in range(count)]


def is_fence_i(insn):
    return insn & 0x707F == 0x100F


# --------------------------------------------------------------------------
# Log parse
# --------------------------------------------------------------------------

# PC, instruction and the stores of one commit line as (address, bytes).
# Spike prints a store as "mem address data" with as many data digits as
# the store writes, and a load as "mem address" alone.
def fields(line):
    match = COMMIT.match(line.rstrip("\n"))
    if not match:
        return None
    pc    = int(match.group(1), 16)
    insn  = int(match.group(2), 16)
    stores = []
    if "mem" not in match.group(3):
        return pc, insn, stores
    words = match.group(3).split()
    for i, word in enumerate(words):
        if word != "mem" or i + 1 >= len(words):
            continue
        if i + 2 < len(words) and words[i + 2].startswith("0x"):
            data = words[i + 2][2:]
            stores.append((int(words[i + 1], 16), int(data, 16), len(data) // 2))
    return pc, insn, stores


# The log ends at the exit spin, the first instruction that is its own successor
def parse(log_path):
    trace = []
    with open(log_path) as log:
        for number, line in enumerate(log, 1):
            item = fields(line)
            if item is None:
                sys.exit(f"{log_path}:{number}: unparsed line: {line.rstrip()}")
            if trace and trace[-1][0] == item[0]:
                return trace
            trace.append(item)
    sys.exit(f"{log_path}: the log ends before the exit spin")


# --------------------------------------------------------------------------
# Blocks
# --------------------------------------------------------------------------

class Stats:
    def __init__(self):
        self.insns       = 0
        self.uops        = 0
        self.blocks      = 0
        self.invals      = 0
        self.rewritten   = 0
        self.long_runs   = 0
        self.cross_trims = 0
        self.no_fill     = 0
        self.count_hist  = [0, 0, 0, 0]


# A block ends at a taken branch or jump, at the end of its window, after a
# fence.i (the next fetch is a new one) and after a store to code.
def blocks(trace, stats):
    code_lines = set()
    for pc, insn, _ in trace:
        code_lines.add(pc // LINE_BYTES)
        code_lines.add((pc + insn_size(insn) - 1) // LINE_BYTES)

    written = {}
    block   = []
    for i, (pc, insn, stores) in enumerate(trace):
        size = insn_size(insn)

        # The bytes executed at a rewritten address must be the ones stored
        fresh = False
        if written:
            for byte in range(size):
                if pc + byte in written and written[pc + byte] != (insn >> (8 * byte)) & 0xFF:
                    sys.exit(f"instruction {i} at {pc:#x} ({insn:#x}) does not hold the bytes stored to it")
            fresh = any(pc + byte in written for byte in range(size))
        block.append((pc, insn, fresh))

        lines = []
        for address, data, width in stores:
            for byte in range(width):
                if (address + byte) // LINE_BYTES in code_lines:
                    written[address + byte] = (data >> (8 * byte)) & 0xFF
            for line in range(address // LINE_BYTES, (address + width - 1) // LINE_BYTES + 1):
                if line in code_lines and line not in lines:
                    lines.append(line)

        last = i + 1 == len(trace)
        if not last:
            next_pc = trace[i + 1][0]
            ends = (next_pc != pc + size or next_pc // WINDOW_BYTES != block[0][0] // WINDOW_BYTES or
                    is_fence_i(insn) or lines)
        if last or ends:
            sequential = not last and next_pc == pc + size and not is_fence_i(insn) and not lines
            yield ("block", block, sequential)
            block = []
        for line in lines:
            stats.invals += 1
            yield ("inval", line, None)


def shape_of(block, sequential, stats):
    window = block[0][0] // WINDOW_BYTES
    entry  = block[0][0] % WINDOW_BYTES
    exit   = WINDOW_BYTES - 1 if sequential else block[-1][0] % WINDOW_BYTES
    upper  = window & 1

    # An instruction of an upper window that ends past the line is never
    # filled, so the run stops before it.
    insns    = []
    fill_end = 0
    filling  = True
    for pc, insn, _ in block:
        offset = pc % WINDOW_BYTES
        end    = offset + insn_size(insn)
        if upper and end > WINDOW_BYTES:
            filling = False
            stats.cross_trims += 1
        if filling:
            fill_end = end
        insns.append((offset, insn, int(filling)))
    return (window, entry, exit, fill_end, tuple(insns))


# --------------------------------------------------------------------------
# Stream
# --------------------------------------------------------------------------

# Shape lines define a block once: window, entry, exit, fill end and its
# instructions, each as offset, fill flag, written flag (2 when the
# instruction also ends past its window) and three payloads.
# Trace lines replay blocks by shape number with the rewritten flag, and
# invalidations by line address.
def convert(log_path, stream_path):
    trace = parse(log_path)
    stats = Stats()
    stats.insns = len(trace)
    written_pcs = set()
    for pc, insn, stores in trace:
        for address, _, width in stores:
            written_pcs.update(range(address, address + width))

    shapes = {}
    with open(stream_path, "w") as stream:
        for kind, item, sequential in blocks(trace, stats):
            if kind == "inval":
                stream.write(f"i {item:x}\n")
                continue

            shape = shape_of(item, sequential, stats)
            number = shapes.get(shape)
            if number is None:
                number = shapes[shape] = len(shapes)
                window, entry, exit, fill_end, insns = shape
                stream.write(f"s {number} {window:x} {entry} {exit} {fill_end} {len(insns)}\n")
                for offset, insn, filling in insns:
                    pcs = range((window * WINDOW_BYTES) + offset, (window * WINDOW_BYTES) + offset + insn_size(insn))
                    mark = int(any(pc in written_pcs for pc in pcs))
                    if mark and offset + insn_size(insn) > WINDOW_BYTES:
                        mark = 2
                    slots = payloads(insn) + [0] * (3 - uop_count(insn))
                    stream.write(f"u {offset} {filling} {mark} {uop_count(insn)} " +
                                 " ".join(f"{slot:016x}" for slot in slots) + "\n")
                run = sum(uop_count(insn) for _, insn, filling in insns if filling)
                stats.long_runs += run > RUN_UOPS

            fresh = any(entry[2] for entry in item)
            if fresh:
                stats.rewritten += 1
            stats.blocks += 1
            for _, insn, _ in item:
                stats.uops += uop_count(insn)
                stats.count_hist[uop_count(insn)] += 1
            if shape[3] == 0:
                stats.no_fill += 1
            stream.write(f"b {number} {int(fresh)}\n")

    print(f"{stream_path}: {stats.insns} instructions, {stats.uops} micro-ops, {stats.blocks} blocks, "
          f"{len(shapes)} shapes")
    print(f"micro-ops per instruction: 1: {stats.count_hist[1]}, 2: {stats.count_hist[2]}, 3: {stats.count_hist[3]}")
    print(f"invalidations {stats.invals}, blocks holding a rewritten instruction {stats.rewritten}")
    print(f"shapes over {RUN_UOPS} micro-ops {stats.long_runs}, blocks trimmed at the line end {stats.cross_trims}, "
          f"blocks without a fill {stats.no_fill}")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: kx_uc_stream.py commit.log blocks.stream")
    convert(sys.argv[1], sys.argv[2])
