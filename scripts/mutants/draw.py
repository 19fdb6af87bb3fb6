#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and write the mutant table
# ============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys

# ============================================================================
# Units, files and draw settings
# ============================================================================

# Unit test of each RTL file. Common wrappers go to the unit whose test
# elaborates their logic. cist_ram_1rw, cist_sync and cist_async_fifo have no
# such test yet, so they stay out until one lands.
UNIT_FILES = {
    "unit-seq-fm":     ["rtl/global/cist_sequencer.sv",
                        "rtl/global/cist_fault_mgr.sv",
                        "rtl/global/cist_fault_mgr_map.sv"],
    "unit-cluster":    ["rtl/cluster/cist_cluster_tester.sv",
                        "rtl/cluster/cist_cluster_sched.sv",
                        "rtl/cluster/cist_ring_stop.sv",
                        "rtl/cluster/cist_verdict.sv",
                        "rtl/cluster/cist_buf_bank.sv",
                        "rtl/common/cist_rr_arb.sv"],
    "unit-core-slice": ["rtl/core/cist_core_slice.sv",
                        "rtl/core/cist_core_iso.sv",
                        "rtl/core/cist_core_steer.sv",
                        "rtl/core/cist_core_steer_rd.sv",
                        "rtl/core/cist_core_steer_wr.sv",
                        "rtl/core/cist_core_burst.sv",
                        "rtl/core/cist_core_scratch.sv",
                        "rtl/core/cist_line_buf.sv",
                        "rtl/core/cist_misr.sv"],
    "unit-regfile":    ["rtl/global/cist_regfile.sv"],
    "unit-lib-fetch":  ["rtl/global/cist_lib_fetch.sv",
                        "rtl/global/cist_lib_ar.sv",
                        "rtl/common/cist_crc32c.sv",
                        "rtl/common/cist_ram_1r1w.sv"],
    "unit-ring-head":  ["rtl/global/cist_ring_head.sv",
                        "rtl/common/cist_fifo.sv"],
    "unit-wrapper":    ["rtl/wrapper/cist_wrapper.sv",
                        "rtl/wrapper/cist_wrapper_tap.sv",
                        "rtl/wrapper/cist_wrapper_cdc.sv",
                        "rtl/common/cist_async_fifo.sv",
                        "rtl/common/cist_sync.sv"],
    "lbist-own":       ["rtl/lbist/cist_lbist_occ.sv",
                        "rtl/lbist/cist_lbist_boundary.sv"],
    "lbist-regfile":   ["rtl/lbist/cist_lbist_regfile.sv"],
    "lbist-ctrl":      ["rtl/lbist/cist_lbist_ctrl.sv"],
    "lbist-decomp":    ["rtl/lbist/cist_lbist_decomp.sv"],
    "lbist-resp":      ["rtl/lbist/cist_lbist_resp.sv"],
    "lbist-stream":    ["rtl/lbist/cist_lbist_stream.sv"],
}

# Test of each unit where it is not the unit's own name. The subsystem's
# units other than the partition domain are run by its top-level suite.
UNIT_TEST = {
    "lbist-own":     "unit-lbist-own",
    "lbist-regfile": "lbist-top",
    "lbist-ctrl":    "lbist-top",
    "lbist-decomp":  "lbist-top",
    "lbist-resp":    "lbist-top",
    "lbist-stream":  "lbist-top",
}

# The logic BIST subsystem is drawn on its own, so the manager's draws keep
# their units
SUBSYSTEM_UNITS = [unit for unit in UNIT_FILES if unit.startswith("lbist-")]

TABLE        = "dv/mutants/mutants.tsv"
FIRST_SEED   = "cist mutant draw 1"
FIRST_COUNT  = 30
HEADER       = ["# Deliberate test bugs. Each row is applied to a copy of the "
                "repository by scripts/mutants/run.sh, never to the product.",
                "# A survivor's note reads 'equivalent: reason' when a proof "
                "shows it equal to the RTL, or 'waived: reason'."]
COLUMNS      = ["id", "unit", "file", "line", "class", "old", "new", "test",
                "note"]

CONTROL_WORDS = {"valid", "ready", "req", "gnt", "grant", "state", "count",
                 "cnt", "en", "enable", "flag"}

# Every test kills a flipped reset, a loop bound only moves an index out of
# range, and unused_* sinks only quiet lint, so none of them is drawn.
RESET_TEST = re.compile(r"^\s*(end\s+else\s+)?if\s*\(\s*!\s*\w*rst_ni\s*\)\s*begin")

DECL_START = re.compile(
    r"^(logic|wire|input|output|inout|localparam|parameter|typedef|module|"
    r"import|genvar|int|bit)\b")

# ============================================================================
# Operators
# ============================================================================

# Each entry: name, pattern of one site, replacement. Patterns are tried on
# the code part of a line, with comments and strings removed.
OPERATORS = [
    ("eq-to-ne",    re.compile(r"(?<![=!<>])==(?!=)"),    "!="),
    ("ne-to-eq",    re.compile(r"!=(?!=)"),               "=="),
    ("and-to-or",   re.compile(r"&&"),                    "||"),
    ("or-to-and",   re.compile(r"\|\|"),                  "&&"),
    ("add-to-sub",  re.compile(r"(?<= )\+(?= )"),         "-"),
    ("sub-to-add",  re.compile(r"(?<= )-(?= )"),          "+"),
    ("lt-to-le",    re.compile(r"(?<= )<(?= )"),          "<="),
    ("le-to-lt",    re.compile(r"(?<= )<=(?= )"),         "<"),
    ("gt-to-ge",    re.compile(r"(?<= )>(?= )"),          ">="),
    ("ge-to-gt",    re.compile(r"(?<= )>=(?= )"),         ">"),
    ("one-to-zero", re.compile(r"1'b1"),                  "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"),                  "1'b1"),
    ("drop-not",    re.compile(r"!(?!=)"),                ""),
    ("drop-inv",    re.compile(r"~"),                     ""),
    ("bor-to-band", re.compile(r"(?<![|])\|(?![|=-])"),   "&"),
    ("band-to-bor", re.compile(r"(?<![&])&(?![&])"),      "|"),
    ("xor-to-or",   re.compile(r"(?<!~)\^(?!~)"),         "|"),
]


def code_part(text):
    text = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group(0)), text)
    cut = text.find("//")
    return text if cut < 0 else text[:cut] + " " * (len(text) - cut)


def paren_depth_at(code, position):
    return code[:position].count("(") - code[:position].count(")")


def sites(code, in_assign):
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in pattern.finditer(code):
            # A nonblocking assignment is not a compare
            if name == "le-to-lt" and not in_assign and \
                    paren_depth_at(code, match.start()) <= 0:
                continue
            found.append((match.start(), match.end(), name, replacement))
    found.sort()
    return found


# ============================================================================
# Line classes
# ============================================================================

def one_bit_names(paths):
    names = set()
    for path in paths:
        with open(path) as source:
            for line in source:
                code = code_part(line).strip()
                match = re.match(r"^(input|output)?\s*logic\s+([^\[]*?);?,?$",
                                 code)
                if match:
                    for name in re.split(r"[,\s]+", match.group(2)):
                        if re.fullmatch(r"[A-Za-z_]\w*", name):
                            names.add(name)
    return names


def is_control_name(target, flags):
    for name in re.findall(r"[A-Za-z_]\w*", target):
        if name in flags or CONTROL_WORDS & set(name.lower().split("_")):
            return True
    return False


def statement_target(code):
    match = re.match(r"^\s*assign\s+([\w.\[\]:+\-*' ]+?)\s*=[^=]", code)
    if match:
        return match.group(1)
    match = re.match(r"^\s*\.(\w+)\s*\(", code)
    if match:
        return match.group(1)
    match = re.match(r"^\s*(?:end\s+else\s+)?([\w.]+(?:\[[^\]]*\])*(?:\.\w+)?)"
                     r"\s*(<=|=)(?!=)", code)
    if match and match.group(1) not in ("if", "for", "case"):
        return match.group(1)
    return None


def candidates(path, unit, flags):
    with open(path) as source:
        lines = source.read().split("\n")
    codes = [code_part(line) for line in lines]

    # Always blocks and their state machines
    block_of = [None] * len(lines)
    block_targets = {}
    depth = 0
    block = None
    for number, code in enumerate(codes):
        if block is None and re.match(r"^\s*always(_ff|_comb|_latch)?\b", code):
            block = number
            depth = 0
            block_targets[block] = set()
        if block is not None:
            block_of[number] = block
            target = statement_target(code)
            if target:
                block_targets[block].add(target)
            depth += len(re.findall(r"\bbegin\b", code))
            depth -= len(re.findall(r"\bend\b", code))
            if depth <= 0 and (re.search(r"\bend\b|;", code)):
                block = None
    state_blocks = {start for start, targets in block_targets.items()
                    if any("state" in t.split(".")[0].split("_")
                           for t in targets)}

    # Candidate lines
    statement = None
    found = []
    for number, code in enumerate(codes):
        stripped = code.strip()
        target = statement_target(code)
        starts = target is not None
        if starts:
            statement = target
        in_assign = re.match(r"^\s*assign\b", code) is not None or \
            (not starts and statement is not None)
        skip = (not stripped or '"' in code or "$" in code
                or (statement or "").startswith("unused")
                or DECL_START.match(stripped) or RESET_TEST.match(code)
                or re.match(r"^\s*for\s*\(", code)
                or (block_of[number] is None and
                    re.search(r"begin\s*:\s*\w+\s*$|\bgenvar\b", code)))
        if not skip:
            places = sites(code, in_assign)
            if places:
                guard = target or statement
                if guard is None:
                    for later in codes[number + 1:]:
                        guard = statement_target(later)
                        if guard:
                            break
                # Control: state machine, state read, or handshake, count,
                # enable or one-bit flag target
                control = (block_of[number] in state_blocks or
                           re.search(r"\b(\w+_)?state(_\w+)?\b", code) or
                           is_control_name(guard or "", flags))
                # Fault: the site picked by the line number, so a redraw
                # gives the same one
                start, end, name, replacement = \
                    places[(number + 1) % len(places)]
                new = lines[number][:start] + replacement + lines[number][end:]
                found.append({
                    "unit": unit, "file": path, "line": number + 1,
                    "class": "control" if control else "data",
                    "old": lines[number].strip(), "new": new.strip(),
                    "operator": name})
        if ";" in code or re.search(r"\bbegin\b|\bend\b", code):
            statement = None
    return found


# ============================================================================
# Draw
# ============================================================================

def random_source(seed, path):
    with open(path, "wb") as out:
        for counter in range(4096):
            out.write(hashlib.sha256(f"{seed}/{counter}".encode()).digest())


def shuffle(keys, seed, work):
    source = os.path.join(work, "random-source.bin")
    random_source(seed, source)
    result = subprocess.run(["shuf", f"--random-source={source}"],
                            input="\n".join(keys) + "\n", text=True,
                            capture_output=True, check=True)
    return result.stdout.split()


# Equal shares per unit, the odd control lines to the first units and the
# odd data lines to the last
def quotas(count, units):
    share = {}
    for kind, order in (("control", units), ("data", units[::-1])):
        for index in range(count // 2):
            unit = order[index % len(order)]
            share[(unit, kind)] = share.get((unit, kind), 0) + 1
    return share


def read_table():
    notes = []
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as table:
            for line in table:
                if line.startswith("#"):
                    notes.append(line.rstrip("\n"))
                elif line.strip() and not line.startswith("id\t"):
                    rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return notes, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default=FIRST_SEED)
    parser.add_argument("--count", type=int, default=FIRST_COUNT)
    parser.add_argument("--units", nargs="+", default=None,
                        help="draw only from these units (a later draw for a new unit)")
    parser.add_argument("--list", action="store_true",
                        help="print the candidate lines and stop")
    args = parser.parse_args()

    every_file = [path for paths in UNIT_FILES.values() for path in paths]
    link_dirs = ["rtl/if", "rtl/lbist/if"]
    flags = one_bit_names(every_file + sorted(
        os.path.join(folder, name) for folder in link_dirs
        for name in os.listdir(folder)))
    units = args.units or [unit for unit in UNIT_FILES
                           if unit != "unit-wrapper" and unit not in SUBSYSTEM_UNITS]
    pool = {}
    for unit, paths in UNIT_FILES.items():
        if unit not in units:
            continue
        for path in paths:
            for row in candidates(path, unit, flags):
                pool[f"{path}:{row['line']}"] = row

    if args.list:
        for key, row in pool.items():
            print("\t".join([row["unit"], row["class"], key, row["operator"],
                             row["old"]]))
        return 0

    # Later draws keep every row and skip lines already drawn
    notes, rows = read_table()
    if any(f'seed "{args.seed}"' in note for note in notes):
        sys.exit(f"seed {args.seed!r} was drawn already; give a new --seed")
    taken = {f"{row['file']}:{row['line']}" for row in rows}

    work = "build/mutants"
    os.makedirs(work, exist_ok=True)
    order = shuffle(sorted(key for key in pool if key not in taken),
                    args.seed, work)

    share = quotas(args.count, units)
    drawn = []
    for key in order:
        row = pool[key]
        slot = (row["unit"], row["class"])
        if share.get(slot, 0) > 0:
            share[slot] -= 1
            drawn.append(row)

    # A unit short of lines gives its share to the next lines of that class
    for key in order:
        row = pool[key]
        short = [slot for slot, left in share.items()
                 if left > 0 and slot[1] == row["class"]]
        if short and row not in drawn:
            share[short[0]] -= 1
            drawn.append(row)
    if len(drawn) < args.count:
        sys.exit(f"only {len(drawn)} of {args.count} lines could be drawn")

    # Rows grouped by unit, numbered after the last row
    units = list(UNIT_FILES)
    drawn.sort(key=lambda row: (units.index(row["unit"]), row["class"],
                                row["file"], row["line"]))
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for offset, row in enumerate(drawn):
        row["id"] = f"m{next_id + offset:02d}"
        row["test"] = UNIT_TEST.get(row["unit"], row["unit"])
        row["unit"] = row["unit"].removeprefix("unit-")
        row["line"] = str(row["line"])
        row["note"] = "-"

    if not notes:
        notes = list(HEADER)
    draws = sum(note.startswith("# Draw") for note in notes)
    notes.append(f'# Draw {draws + 1}: seed "{args.seed}", rows '
                 f'{drawn[0]["id"]} to {drawn[-1]["id"]}')
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as table:
        for note in notes:
            table.write(note + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows + drawn:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(drawn)} rows added to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
