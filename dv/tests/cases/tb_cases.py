#!/usr/bin/env python3
# ============================================================================
# tb_cases.py : builds the testbench's own two snippet images
# ============================================================================

import struct
import subprocess
import sys
from pathlib import Path

MASK64 = (1 << 64) - 1
TEST_BASE = 0x00_8000_0000
SCR_BASE = 0x00_8001_0000
ENTRY_OFF = 0x20
JUMP_SELF = 0x0000006F

# Name, library index, scratch template, template offset, image length
TEMPLATE = bytes.fromhex("efcdab8967452301" "1032547698badcfe" "0f1e2d3c4b5a6978" "8877665544332211")
CASES = [
    ("tb_basic", 0, TEMPLATE, 0x80, 0xA0),
    ("tb_loop", 1, bytes.fromhex("0300000000000000") * 2 + TEMPLATE[:16], 0x80, 0xA0),
]


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0x82F63B78 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def misr_step(state, word):
    return (((state << 1) & MASK64) ^ (0x1B if state >> 63 else 0) ^ word) & MASK64


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# ----------------------------------------------------------------------------
# Just enough RV64IM for the two cases
# ----------------------------------------------------------------------------
def execute(image):
    scratch = bytearray(1024)
    template_off = struct.unpack_from("<Q", image, 0)[0] >> 32 & 0xFFFF
    template_len = struct.unpack_from("<Q", image, 0)[0] >> 48
    scratch[:template_len] = image[template_off:template_off + template_len]
    regs = [0] * 32
    pc = TEST_BASE + ENTRY_OFF
    trace = []

    while True:
        insn = struct.unpack_from("<I", image, pc - TEST_BASE)[0]
        if insn == JUMP_SELF:
            return trace
        opcode = insn & 0x7F
        rd = (insn >> 7) & 31
        funct3 = (insn >> 12) & 7
        rs1 = regs[(insn >> 15) & 31]
        rs2 = regs[(insn >> 20) & 31]
        funct7 = insn >> 25
        imm_i = signed(insn >> 20, 12)
        imm_s = signed(((insn >> 25) << 5) | ((insn >> 7) & 31), 12)
        imm_b = signed((((insn >> 31) & 1) << 12) | (((insn >> 7) & 1) << 11) |
                       (((insn >> 25) & 0x3F) << 5) | (((insn >> 8) & 0xF) << 1), 13)
        next_pc = pc + 4
        value = None
        kind, addr, data, size = "-", 0, 0, 0

        if opcode == 0x13:
            value = {0: rs1 + imm_i, 1: rs1 << (imm_i & 63), 7: rs1 & (imm_i & MASK64)}[funct3]
        elif opcode == 0x37:
            value = signed(insn & 0xFFFFF000, 32)
        elif opcode == 0x33:
            operations = {
                (0, 0): lambda: rs1 + rs2,
                (0x20, 0): lambda: rs1 - rs2,
                (0, 4): lambda: rs1 ^ rs2,
                (1, 0): lambda: rs1 * rs2,
                (1, 1): lambda: (signed(rs1, 64) * signed(rs2, 64)) >> 64,
                (1, 5): lambda: rs1 // rs2 if rs2 else MASK64,
                (1, 7): lambda: rs1 % rs2 if rs2 else rs1,
            }
            value = operations[(funct7, funct3)]()
        elif opcode == 0x03:
            size = 1 << (funct3 & 3)
            addr = (rs1 + imm_i) & MASK64
            data = int.from_bytes(scratch[addr - SCR_BASE:addr - SCR_BASE + size], "little")
            value = data if funct3 & 4 else signed(data, 8 * size)
            kind = "L"
        elif opcode == 0x23:
            size = 1 << funct3
            addr = (rs1 + imm_s) & MASK64
            data = rs2 & ((1 << (8 * size)) - 1)
            scratch[addr - SCR_BASE:addr - SCR_BASE + size] = data.to_bytes(size, "little")
            kind = "S"
        elif opcode == 0x63:
            if (rs1 == rs2) == (funct3 == 0):
                next_pc = pc + imm_b
        elif opcode != 0x0F:
            sys.exit(f"instruction {insn:08x} at {pc:x} is outside the subset")

        written = value is not None and rd != 0
        if written:
            regs[rd] = value & MASK64
        trace.append((pc, insn, rd if written else 0, int(written), regs[rd] if written else 0,
                      kind, addr, data, size))
        pc = next_pc


def signature(trace):
    retire, store = 0, 0
    for pc, _, rd, wen, wdata, kind, addr, data, size in trace:
        retire = misr_step(misr_step(retire, pc ^ (wen << 63) ^ (rd << 58)), wdata if wen else 0)
        if kind == "S":
            shift = addr & 7
            strobe = ((1 << size) - 1) << shift
            mask = sum(0xFF << (8 * i) for i in range(8) if strobe >> i & 1)
            store = misr_step(misr_step(store, (addr & ((1 << 40) - 1)) << 16 | strobe),
                              (data << (8 * shift)) & mask)
    return retire ^ ((store & 0xFFFFFFFF) << 32 | store >> 32)


def build(directory, name, index, template, template_off, length):
    elf = directory / f"{name}.elf"
    subprocess.check_call(["riscv64-unknown-elf-gcc", "-march=rv64im", "-mabi=lp64", "-nostdlib",
                           "-Wl,-Ttext=0x80000000", "-o", str(elf), str(directory / f"{name}.S")])
    code = subprocess.check_output(["riscv64-unknown-elf-objcopy", "-O", "binary", str(elf),
                                    "/dev/stdout"])
    elf.unlink()

    image = bytearray(length)
    image[ENTRY_OFF:len(code)] = code[ENTRY_OFF:]
    image[template_off:template_off + len(template)] = template
    struct.pack_into("<Q", image, 0, template_off << 32 | len(template) << 48)
    trace = execute(image)
    limit = 8 * len(trace) + 4000
    golden = signature(trace)
    struct.pack_into("<QQQQ", image, 0,
                     index | ENTRY_OFF << 16 | template_off << 32 | len(template) << 48,
                     len(trace) | limit << 32, golden, 0)

    with open(directory / f"{name}.img.hex", "w") as handle:
        for offset in range(0, length, 8):
            handle.write("%016x\n" % struct.unpack_from("<Q", image, offset)[0])
    with open(directory / f"{name}.meta", "w") as handle:
        for key, value in (("length", length), ("crc", crc32c(image)), ("entry_off", ENTRY_OFF),
                           ("tmpl_off", template_off), ("tmpl_len", len(template)),
                           ("retire_count", len(trace)), ("cycle_limit", limit),
                           ("golden", golden)):
            handle.write(f"{key} 0x{value:x}\n")
    with open(directory / f"{name}.trace", "w") as handle:
        for entry in trace:
            handle.write("%016x %08x %02x %x %016x %s %010x %016x %x\n" % entry)


def main():
    directory = Path(__file__).resolve().parent
    with open(directory / "tb_library.lst", "w") as handle:
        for name, index, template, template_off, length in CASES:
            build(directory, name, index, template, template_off, length)
            handle.write(f"{index} {name}\n")


if __name__ == "__main__":
    main()
