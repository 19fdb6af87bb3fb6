#!/usr/bin/env python3
# ============================================================================
# cov_report.py : per-file coverage figures and cover point check
# ============================================================================

import argparse
import collections
import re
import sys

LIMIT = 90.0


def read_points(path):
    with open(path, encoding="latin-1") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
            yield fields, int(count)


def span_lines(span):
    for part in span.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------


def read_exclusions(path):
    records = []
    record = {}
    with open(path) as text:
        for line in text:
            line = line.rstrip("\n")
            if line.startswith("#"):
                continue
            if not line.strip():
                if record:
                    records.append(record)
                record = {}
                continue
            key, _, value = line.partition(":")
            if key.startswith(" ") and "reason" in record:
                record["reason"] += " " + line.strip()
            else:
                record[key.strip()] = value.strip()
    if record:
        records.append(record)
    return records


def resolve(records):
    ranges = collections.defaultdict(list)
    errors = []
    for record in records:
        name = record.get("file", "?")
        if not record.get("reason"):
            errors.append(f"{name}: exclusion without a reason")
            continue
        try:
            with open(name) as text:
                source = text.read().splitlines()
        except OSError:
            errors.append(f"{name}: no such file")
            continue

        start = 0
        if record.get("after"):
            anchors = [i for i, text in enumerate(source) if record["after"] in text]
            if len(anchors) != 1:
                errors.append(f"{name}: '{record['after']}' found {len(anchors)} times")
                continue
            start = anchors[0] + 1
        firsts = [i for i in range(start, len(source)) if record["from"] in source[i]]
        if not firsts or (not record.get("after") and len(firsts) != 1):
            errors.append(f"{name}: '{record['from']}' found {len(firsts)} times")
            continue
        first = last = firsts[0]
        if record.get("to"):
            ends = [i for i in range(first, len(source)) if record["to"] in source[i]]
            if not ends:
                errors.append(f"{name}: '{record['to']}' not found after '{record['from']}'")
                continue
            last = ends[0]
        ranges[name].append((first + 1, last + 1, record.get("arm")))
    return ranges, errors


def excluded(ranges, name, line, arm=None):
    return any(first <= line <= last and (only is None or only == arm)
               for first, last, only in ranges.get(name, ()))


def read_scope(path, root):
    names = set()
    with open(path) as text:
        for line in text:
            line = line.split("//")[0].strip()
            if line.startswith(root) and line.endswith((".sv", ".v")):
                names.add(line)
    return names


# ----------------------------------------------------------------------------
# Cover point names
# ----------------------------------------------------------------------------


def cover_names(path):
    with open(path) as source:
        text = re.sub(r"//[^\n]*", "", source.read())
    pattern = re.compile(r"\bcovergroup\s+(?P<group>\w+)"
                         r"|(?P<point>\w+)\s*:\s*coverpoint\b"
                         r"|(?P<cross>\w+)\s*:\s*cross\b"
                         r"|\bbins\s+(?P<bin>\w+)\s*="
                         r"|(?P<label>\w+)\s*:\s*cover\s+property\b")
    properties, bins, crosses = [], [], []
    group = point = None
    for match in pattern.finditer(text):
        if match["group"]:
            group = match["group"]
        elif match["point"]:
            point = match["point"]
        elif match["cross"]:
            crosses.append(f"{group}.{match['cross']}")
        elif match["bin"]:
            bins.append(f"{group}.{point}.{match['bin']}")
        else:
            properties.append(match["label"])
    return properties, bins, crosses


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------


def measure(path, ranges, points, root, scope):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(collections.Counter)
    user = collections.defaultdict(collections.Counter)
    dropped = set()
    for fields, count in read_points(path):
        name = fields.get("f", "")
        kind = fields.get("t", "")
        arm = fields.get("o")
        if kind in ("user", "covergroup") and name in points:
            user[name][fields["h"] if kind == "covergroup" else arm] += count
            continue
        if not name.startswith(root) or kind not in ("line", "branch"):
            continue
        if scope is not None and name not in scope:
            continue
        line = int(fields["l"])
        if excluded(ranges, name, line, arm):
            dropped.add((name, line, fields.get("n"), arm))
            continue

        # A point covers its own line and its span, as in the lcov view
        for number in {line, *span_lines(fields.get("S", fields["l"]))}:
            if not excluded(ranges, name, number, arm):
                lines[name][number] = max(lines[name].get(number, 0), count)

        # Case items are the arms of a multiway branch
        if kind == "branch" or arm == "case":
            branches[name][(line, fields.get("n"), arm)] += count
    return lines, branches, user, dropped


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, line_hit, line_all, branch_hit, branch_all):
    return (f"{name:44} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}"
            f" {branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}")


def figures(lines, branches, scope):
    rows = [f"{'File':44} {'Lines':>17} {'Branches':>17}"]
    holes = []
    total = [0, 0, 0, 0]
    for name in sorted((scope or set()) - set(lines) - set(branches)):
        rows.append(f"{name:44} {'no points':>17}")
    for name in sorted(set(lines) | set(branches)):
        counts = [sum(1 for count in lines[name].values() if count), len(lines[name]),
                  sum(1 for count in branches[name].values() if count), len(branches[name])]
        total = [sum(pair) for pair in zip(total, counts)]
        rows.append(row(name, *counts))
        holes += [f"{name}:{number} line" for number, count in sorted(lines[name].items())
                  if not count]
        holes += [f"{name}:{line} {arm} (column {column})"
                  for (line, column, arm), count in sorted(branches[name].items()) if not count]
    rows.append(row("Total", *total))
    return rows, holes, percent(total[0], total[1]), percent(total[2], total[3])


def missed_points(path, user):
    properties, bins, crosses = cover_names(path)
    listed = len(properties) + len(bins)
    missed = [label + ("" if label in user else " (not built)")
              for label in properties + bins if not user.get(label)]
    for cross in crosses:
        cells = [label for label in user if label.startswith(cross + ".")]
        listed += len(cells)
        if not cells:
            missed.append(cross + " (not built)")
        missed += [label for label in cells if not user[label]]
    return listed, missed


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", default="manager")
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True, nargs="+")
    parser.add_argument("--out", required=True)
    parser.add_argument("--holes")
    parser.add_argument("--root", default="rtl/")
    parser.add_argument("--scope", help="file list naming the measured files")
    args = parser.parse_args()

    scope = read_scope(args.scope, args.root) if args.scope else None
    ranges, failed = resolve(read_exclusions(args.exclude))
    lines, branches, user, dropped = measure(args.data, ranges, args.points, args.root, scope)
    report, holes, line_total, branch_total = figures(lines, branches, scope)
    listed, missed = 0, []
    for points in args.points:
        count, labels = missed_points(points, user[points])
        listed += count
        missed += labels
    report.insert(0, f"Block: {args.block}")

    report.append(f"Excluded points: {len(dropped)}")
    report.append(f"Cover points: {listed}, not hit: {len(missed)}")
    report += [f"  {label}" for label in missed]
    report.append(f"Uncovered lines and branch arms: {len(holes)}")
    report += [f"  {hole}" for hole in holes]

    if line_total < LIMIT:
        failed.append(f"line coverage {line_total:.1f}% below {LIMIT:.0f}%")
    if branch_total < LIMIT:
        failed.append(f"branch coverage {branch_total:.1f}% below {LIMIT:.0f}%")
    if missed:
        failed.append(f"{len(missed)} cover points not hit")
    report += [f"Error: {text}" for text in failed]
    report.append(("FAIL" if failed else "PASS") + f" coverage {args.block}")

    with open(args.out, "w") as out:
        out.write("\n".join(report) + "\n")
    if args.holes:
        with open(args.holes, "w") as out:
            out.write("\n".join(holes) + "\n")
    print("\n".join(report))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
