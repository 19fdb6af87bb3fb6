#!/usr/bin/env python3
# ============================================================================
# normalise_trace.py : ISA simulator commit log to snippet trace
# ============================================================================

import argparse
import os
import re
import subprocess
import sys

TEST_BASE = 0x00_8000_0000
SCR_BASE = 0x00_8001_0000
SCR_SIZE = 1024
HEADER_BYTES = 0x20
JUMP_SELF = 0x0000006F

LOAD_SIZE = {0: 1, 1: 2, 2: 4, 3: 8, 4: 1, 5: 2, 6: 4}
STORE_SIZE = {0: 1, 1: 2, 2: 4, 3: 8}

# Opcodes and the source registers they read
OP_LOAD = 0x03
OP_FENCE = 0x0F
OP_IMM = 0x13
OP_AUIPC = 0x17
OP_IMM_32 = 0x1B
OP_STORE = 0x23
OP_REG = 0x33
OP_LUI = 0x37
OP_REG_32 = 0x3B
OP_BRANCH = 0x63
OP_JALR = 0x67
OP_JAL = 0x6F

SOURCES = {
    OP_LOAD: (True, False),
    OP_FENCE: (False, False),
    OP_IMM: (True, False),
    OP_AUIPC: (False, False),
    OP_IMM_32: (True, False),
    OP_STORE: (True, True),
    OP_REG: (True, True),
    OP_LUI: (False, False),
    OP_REG_32: (True, True),
    OP_BRANCH: (True, True),
    OP_JALR: (True, False),
    OP_JAL: (False, False),
}

COMMIT = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$")
WRITE = re.compile(r"\s*x(\d+)\s+0x([0-9a-f]+)")
MEMORY = re.compile(r"\s*mem\s+0x([0-9a-f]+)(?:\s+0x([0-9a-f]+))?")


class TraceError(Exception):
    pass


def read_symbols(path):
    symbols = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3:
                symbols[fields[2]] = int(fields[0], 16)
    for name in ("_start", "snippet_last", "__text_end"):
        if name not in symbols:
            raise TraceError(f"symbol {name} missing")
    return symbols


def parse_commit(line):
    match = COMMIT.match(line.strip())
    if not match:
        return None
    priv, pc, insn, rest = match.groups()
    if priv != "3":
        raise TraceError(f"privilege {priv} at pc {pc}")
    entry = {"pc": int(pc, 16), "insn": int(insn, 16), "rd": 0, "wdata": 0,
             "wen": 0, "addr": None, "mdata": None}

    write = WRITE.match(rest)
    if write:
        entry["rd"] = int(write.group(1))
        entry["wdata"] = int(write.group(2), 16)
        entry["wen"] = 1
        rest = rest[write.end():]

    memory = MEMORY.match(rest)
    if memory:
        entry["addr"] = int(memory.group(1), 16)
        if memory.group(2) is not None:
            entry["mdata"] = int(memory.group(2), 16)
        rest = rest[memory.end():]

    if rest.strip():
        raise TraceError(f"unexpected commit fields '{rest.strip()}' at pc {pc}")
    return entry


def in_scratch(addr, size):
    return SCR_BASE <= addr and addr + size <= SCR_BASE + SCR_SIZE


def check_and_format(entry, symbols, written):
    pc = entry["pc"]
    insn = entry["insn"]
    where = f"pc {pc:#x}"
    opcode = insn & 0x7F
    funct3 = (insn >> 12) & 0x7
    code_start = symbols["_start"]

    if insn & 0x3 != 0x3:
        raise TraceError(f"compressed instruction at {where}")
    if not code_start <= pc < symbols["__text_end"]:
        raise TraceError(f"{where} outside the code")
    if opcode not in SOURCES:
        raise TraceError(f"opcode {opcode:#x} outside RV64IM at {where}")

    # Register reads before any write
    reads_rs1, reads_rs2 = SOURCES[opcode]
    for used, register in ((reads_rs1, (insn >> 15) & 0x1F), (reads_rs2, (insn >> 20) & 0x1F)):
        if used and register != 0 and register not in written:
            raise TraceError(f"x{register} read before it is written at {where}")

    if entry["wen"]:
        if entry["rd"] != (insn >> 7) & 0x1F or entry["rd"] == 0:
            raise TraceError(f"write-back register does not match the encoding at {where}")
        written.add(entry["rd"])

    kind, addr, data, size = "-", 0, 0, 0
    if opcode == OP_LOAD:
        size = LOAD_SIZE.get(funct3)
        if size is None or entry["addr"] is None or not entry["wen"]:
            raise TraceError(f"load without address or write-back at {where}")
        addr = entry["addr"]
        image_ok = code_start <= addr and addr + size <= symbols["__text_end"]
        if not (image_ok or in_scratch(addr, size)):
            raise TraceError(f"load from {addr:#x} outside code and scratch at {where}")
        kind, data = "L", entry["wdata"] & ((1 << (8 * size)) - 1)
    elif opcode == OP_STORE:
        size = STORE_SIZE.get(funct3)
        if size is None or entry["addr"] is None or entry["mdata"] is None:
            raise TraceError(f"store without address or data at {where}")
        addr = entry["addr"]
        if not in_scratch(addr, size):
            raise TraceError(f"store to {addr:#x} outside scratch at {where}")
        kind, data = "S", entry["mdata"] & ((1 << (8 * size)) - 1)
    elif entry["addr"] is not None:
        raise TraceError(f"memory access from a non-memory instruction at {where}")

    if size and addr % size:
        raise TraceError(f"misaligned access at {where}")

    return (f"{pc:016x} {insn:08x} {entry['rd']:02x} {entry['wen']:x} "
            f"{entry['wdata']:016x} {kind} {addr:010x} {data:016x} {size:x}")


def normalise(stream, symbols):
    start = symbols["_start"]
    last = symbols["snippet_last"]
    written = set()
    lines = []
    previous = None
    started = False

    for raw in stream:
        entry = parse_commit(raw)
        if entry is None:
            continue
        if not started:
            if entry["pc"] != start:
                continue
            started = True

        # The self loop after the last counted instruction ends the trace
        if lines and previous["pc"] == last:
            if entry["pc"] != last + 4 or entry["insn"] != JUMP_SELF:
                raise TraceError("snippet_last is not followed by its self loop")
            return lines

        lines.append(check_and_format(entry, symbols, written))

        if entry["pc"] == last:
            if previous is None or previous["insn"] & 0x707F != OP_FENCE:
                raise TraceError("snippet_last does not follow a fence")
            if entry["insn"] & 0x7F == OP_STORE:
                raise TraceError("snippet_last is a store")
        previous = entry

    if not started:
        raise TraceError("entry point never reached")
    raise TraceError("log ended before snippet_last and its self loop")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols", required=True, help="nm listing of the snippet ELF")
    parser.add_argument("--out", required=True, help="trace file to write")
    parser.add_argument("--log", help="commit log file, instead of a command")
    parser.add_argument("command", nargs=argparse.REMAINDER,
                        help="simulator command that writes the commit log to stderr")
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command

    try:
        symbols = read_symbols(args.symbols)
        if symbols["_start"] != TEST_BASE + HEADER_BYTES:
            raise TraceError(f"entry {symbols['_start']:#x} is not at the header end")
        if args.log:
            with open(args.log) as stream:
                lines = normalise(stream, symbols)
        elif command:
            lines = run_and_normalise(command, symbols)
        else:
            raise TraceError("give a commit log or a simulator command")
    except TraceError as error:
        sys.exit(f"{args.out}: {error}")

    temporary = args.out + ".tmp"
    with open(temporary, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(temporary, args.out)


# The simulator is stopped once snippet_last and its loop are seen. It is
# killed rather than left to a closed pipe, because a launcher that ignores
# SIGPIPE keeps it looping to its instruction limit.
def run_and_normalise(command, symbols):
    try:
        process = subprocess.Popen(command, stdout=subprocess.DEVNULL,
                                   stderr=subprocess.PIPE, text=True)
    except OSError as error:
        raise TraceError(f"cannot start {command[0]}: {error}")
    try:
        lines = normalise(process.stderr, symbols)
    finally:
        process.kill()
        process.wait()
    return lines


if __name__ == "__main__":
    main()
