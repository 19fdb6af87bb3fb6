#!/usr/bin/env python3
# ============================================================================
# build_image.py : snippet image, header and metadata
# ============================================================================

import argparse
import os
import sys

HEADER_BYTES = 0x20
ENTRY_OFFSET = 0x20
MAX_IMAGE = 4096
MAX_TEMPLATE = 1024
RETIRE_LIMIT = (1 << 20) - 1
CYCLE_LIMIT_MAX = (1 << 22) - 1

# Cycle limit rule: budget per retired instruction plus a fixed margin
CYCLES_PER_RETIRE = 8
CYCLE_MARGIN = 4000


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0x82F63B78 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def align(value, step):
    return (value + step - 1) // step * step


def read_symbols(path):
    symbols = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3:
                symbols[fields[2]] = int(fields[0], 16)
    return symbols


def library_index(path, name):
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and fields[1] == name:
                return int(fields[0])
    raise ValueError(f"{name} is not in {path}")


def build(args):
    with open(args.code, "rb") as handle:
        code = handle.read()
    with open(args.template, "rb") as handle:
        template = handle.read()
    with open(args.trace) as handle:
        retire_count = sum(1 for line in handle if line.strip())
    with open(args.golden) as handle:
        golden = int(handle.read().split()[0], 16)
    symbols = read_symbols(args.symbols)
    index = library_index(args.library, args.name)

    # Layout
    if symbols.get("__text_end", 0) - symbols.get("_start", 0) != len(code):
        raise ValueError("code binary does not match the linked code size")
    code_end = HEADER_BYTES + len(code)
    template_length = align(len(template), 8)
    template_offset = align(code_end, 32) if template_length else 0
    length = align(max(code_end, template_offset + template_length), 16)

    if length > MAX_IMAGE:
        raise ValueError(f"image of {length} bytes exceeds {MAX_IMAGE}")
    if template_length > MAX_TEMPLATE:
        raise ValueError(f"template of {template_length} bytes exceeds {MAX_TEMPLATE}")
    if not 1 <= retire_count <= RETIRE_LIMIT:
        raise ValueError(f"retire count {retire_count} out of range")
    cycle_limit = CYCLES_PER_RETIRE * retire_count + CYCLE_MARGIN
    if cycle_limit > CYCLE_LIMIT_MAX:
        raise ValueError(f"cycle limit {cycle_limit} out of range")

    # Header
    word0 = (index & 0xFF) | ENTRY_OFFSET << 16 | template_offset << 32 | template_length << 48
    word1 = retire_count | cycle_limit << 32
    header = b"".join(word.to_bytes(8, "little") for word in (word0, word1, golden, 0))

    image = bytearray(length)
    image[:HEADER_BYTES] = header
    image[HEADER_BYTES:code_end] = code
    image[template_offset:template_offset + len(template)] = template
    crc = crc32c(image)

    meta = {
        "length": length,
        "crc": crc,
        "entry_off": ENTRY_OFFSET,
        "tmpl_off": template_offset,
        "tmpl_len": template_length,
        "retire_count": retire_count,
        "cycle_limit": cycle_limit,
        "golden": golden,
    }
    words = [int.from_bytes(image[i:i + 8], "little") for i in range(0, length, 8)]
    write_file(args.hex, "".join(f"{word:016x}\n" for word in words))
    write_file(args.meta, "".join(f"{key} {value:#x}\n" for key, value in meta.items()))


def write_file(path, text):
    temporary = path + ".tmp"
    with open(temporary, "w") as handle:
        handle.write(text)
    os.replace(temporary, path)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--library", required=True, help="library list, index and name a line")
    parser.add_argument("--symbols", required=True)
    parser.add_argument("--code", required=True, help="code binary, loaded at the entry offset")
    parser.add_argument("--template", required=True, help="scratch template binary")
    parser.add_argument("--trace", required=True)
    parser.add_argument("--golden", required=True)
    parser.add_argument("--hex", required=True)
    parser.add_argument("--meta", required=True)
    args = parser.parse_args()

    if crc32c(b"123456789") != 0xE3069283:
        sys.exit("CRC-32C check value is wrong")
    try:
        build(args)
    except (OSError, ValueError) as error:
        sys.exit(f"{args.name}: {error}")


if __name__ == "__main__":
    main()
