#!/usr/bin/env python3
# ============================================================================
# check_signature.py : second computation of trace signatures
# ============================================================================

import sys

MASK64 = (1 << 64) - 1


def step(state, word):
    feedback = 0x1B if state >> 63 else 0
    return ((state << 1) & MASK64) ^ feedback ^ word


def signature(path):
    retire = 0
    store = 0
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            pc, rd, wen, wdata = (int(fields[i], 16) for i in (0, 2, 3, 4))
            write = 1 if (wen and rd != 0) else 0
            retire = step(step(retire, pc ^ (write << 63) ^ ((rd if write else 0) << 58)),
                          wdata if write else 0)
            if fields[5] == "S":
                addr, data, size = (int(fields[i], 16) for i in (6, 7, 8))
                offset = addr & 7
                strobes = ((1 << size) - 1) << offset
                lanes = (data << (8 * offset)) & (((1 << (8 * size)) - 1) << (8 * offset))
                store = step(step(store, (addr & 0xFF_FFFF_FFFF) << 16 | strobes), lanes)
    swapped = (store >> 32) | ((store & 0xFFFFFFFF) << 32)
    return retire ^ swapped


def main():
    # Arguments are pairs of trace and golden file
    pairs = list(zip(sys.argv[1::2], sys.argv[2::2]))
    if not pairs or len(sys.argv) % 2 == 0:
        sys.exit("usage: check_signature.py TRACE GOLDEN [TRACE GOLDEN ...]")
    failures = 0
    for trace, golden_path in pairs:
        with open(golden_path) as handle:
            golden = int(handle.read().split()[0], 16)
        computed = signature(trace)
        verdict = "ok" if computed == golden else "MISMATCH"
        failures += computed != golden
        print(f"{trace} computed {computed:#018x} golden {golden:#018x} {verdict}")
    print(f"{'FAIL' if failures else 'PASS'} ref-signature-cross")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
