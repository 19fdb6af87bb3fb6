#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout sign-off table of the units
# ============================================================================

import argparse
import os
import re
import sys

# ============================================================================
# Report files and figures
# ============================================================================

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")

SIGNOFF_KEYS = ["cells", "macros", "area_um2", "core_um2", "utilisation",
                "signal_nets", "unrouted"]
for corner in CORNERS:
    for check in ("setup", "hold"):
        SIGNOFF_KEYS += [f"{check}_worst_{corner}", f"{check}_total_{corner}"]

# Units with the wrapper clock also report their clock crossing
CROSSING_KEYS = ["pointer_skew_limit"]
for corner in CORNERS:
    CROSSING_KEYS += [f"crossing_ends_{corner}", f"crossing_unbounded_{corner}",
                      f"pointers_{corner}", f"pointers_timed_{corner}",
                      f"pointer_skew_{corner}"]

RUN_TIME_KEYS = ["synthesis", "layout"]


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing file {path}")
    with open(path, encoding="utf-8") as handle:
        return handle.read().splitlines()


def read_figures(path, keys):
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        match = re.fullmatch(r"(\w+)\s+(-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        figures[match.group(1)] = float(match.group(2))
    for key in keys:
        if key not in figures:
            raise ReportError(f"{path}: no '{key}' line")
    return figures


# The router writes one entry per violation: a "violation type" line and
# indented lines that give its nets and box. A clean run leaves the file empty.
def count_violations(path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


# The power grid step warns once for each crossing where a via finds no room
# (PDN-0110, "No via inserted between M4 and M5 at ...") and once for each
# crossing where it takes the vias out again (PDN-0195, "Removing 2 via(s)
# between M4 and M5 at ..."). Either leaves that crossing unconnected.
def missing_vias(path):
    return sum(1 for line in read_lines(path)
               if re.search(r"\bPDN-0(110|195)\b", line))


# Extraction in the final report warns once for each net whose metal touches
# another net (RCX-0572) and then stops with a count of the faults (RCX-0577).
# The router can leave such a short behind, so the log is read even when the
# route report is empty. A log without a finished extraction (RCX-0443) fails
# the unit, because then nothing was checked.
def extraction_faults(path):
    touching = 0
    stopped = 0
    finished = False
    for line in read_lines(path):
        if re.search(r"\bRCX-0572\b", line):
            touching += 1
        elif re.search(r"\bRCX-0577\b", line):
            count = re.search(r"\]\s+(\d+)\b", line)
            stopped = max(stopped, int(count.group(1)) if count else 1)
        elif re.search(r"\bRCX-0443\b", line):
            finished = True
    faults = max(touching, stopped)
    if faults == 0 and not finished:
        raise ReportError(f"{path}: no finished extraction")
    return faults


# Ports of the routed netlist, one name per bit, and the clock ports
def netlist_ports(path):
    ports = set()
    for number, line in enumerate(read_lines(path), 1):
        match = re.match(r"\s*(input|output|inout)\b(.*);", line)
        if not match:
            continue
        declared = re.fullmatch(r"\s*(?:\[(\d+):(\d+)\])?\s*\\?(\S+)\s*", match.group(2))
        if not declared:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        high, low, name = declared.groups()
        if high is None:
            ports.add(name)
        else:
            first, last = sorted((int(high), int(low)))
            ports.update(f"{name}[{bit}]" for bit in range(first, last + 1))
    if not ports:
        raise ReportError(f"{path}: no ports")
    return ports


# Each data port needs a minimum and a maximum delay. The written constraints
# give one port per command. Clock ports are left out, also the outputs that
# carry a generated clock.
def ports_without_delays(netlist, constraints):
    ports = netlist_ports(netlist)
    clocks = set()
    delays = {}
    for number, line in enumerate(read_lines(constraints), 1):
        if line.startswith(("create_clock", "create_generated_clock")):
            clocks.update(re.findall(r"get_ports \{([^}]+)\}", line))
        elif line.startswith(("set_input_delay", "set_output_delay")):
            match = re.search(r" -(min|max) .*\[get_ports \{([^}]+)\}\]$", line)
            if not match:
                raise ReportError(f"{constraints}:{number}: cannot parse '{line}'")
            delays.setdefault(match.group(2), set()).add(match.group(1))
    return sorted(port for port in ports - clocks if delays.get(port) != {"min", "max"})


def constraint_clocks(path):
    clocks = set()
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("create_clock"):
            match = re.search(r" -name (\S+)", line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            clocks.add(match.group(1))
    return clocks


# Every path between the domains ends in a bound that is met, and every Gray
# pointer has all its bits timed, with a spread under the limit.
def crossing_met(row):
    for corner in CORNERS:
        worst = row.get(f"crossing_worst_{corner}")
        if (row[f"crossing_ends_{corner}"] == 0 or worst is None or worst < 0
                or row[f"crossing_unbounded_{corner}"] != 0
                or row[f"pointers_{corner}"] == 0
                or row[f"pointers_timed_{corner}"] != row[f"pointers_{corner}"]
                or row[f"pointer_skew_{corner}"] >= row["pointer_skew_limit"]):
            return False
    return True


def unit_row(build, unit):
    work = os.path.join(build, unit)
    reports = os.path.join(work, "reports", PLATFORM, unit, VARIANT)
    results = os.path.join(work, "results", PLATFORM, unit, VARIANT)
    logs = os.path.join(work, "logs", PLATFORM, unit, VARIANT)

    constraints = os.path.join(results, "6_1_fill.sdc")
    crossing = "wrck" in constraint_clocks(constraints)
    keys = SIGNOFF_KEYS + (CROSSING_KEYS if crossing else [])

    # Extraction faults stop the final report before the sign-off figures.
    faults = extraction_faults(os.path.join(logs, "6_report.log"))
    try:
        row = read_figures(os.path.join(reports, "6_signoff.rpt"), keys)
    except ReportError as error:
        if faults:
            raise ReportError(f"{faults} extraction faults in 6_report.log, {error}")
        raise
    row["extraction"] = faults
    row["drc"] = count_violations(os.path.join(reports, "5_route_drc.rpt"))
    row["no_via"] = missing_vias(os.path.join(logs, "2_4_floorplan_pdn.log"))
    row["undelayed"] = len(ports_without_delays(os.path.join(results, "6_final.v"),
                                                constraints))
    row["crossing"] = crossing
    row.update(read_figures(os.path.join(work, "run_time.txt"), RUN_TIME_KEYS))

    slacks = [row[f"{check}_{kind}_{corner}"] for corner in CORNERS
              for check in ("setup", "hold") for kind in ("worst", "total")]
    row["pass"] = (min(slacks) >= 0 and row["drc"] == 0 and row["unrouted"] == 0
                   and row["undelayed"] == 0 and row["no_via"] == 0
                   and row["extraction"] == 0
                   and (crossing_met(row) if crossing else True))
    return row


# ============================================================================
# Table
# ============================================================================

COLUMNS = [("unit", 20, "{}"), ("cells", 7, "{:.0f}"), ("area um2", 9, "{:.0f}"),
           ("util %", 6, "{:.1f}")]
for corner in CORNERS:
    COLUMNS += [(f"setup {corner}", 15, None), (f"hold {corner}", 13, None)]
COLUMNS += [("crossing", 12, None), ("ptr skew", 8, None),
            ("drc", 4, "{:.0f}"), ("unrouted", 8, "{:.0f}"), ("no delay", 8, "{:.0f}"),
            ("no via", 6, "{:.0f}"), ("rcx", 3, "{:.0f}"), ("time s", 9, None),
            ("result", 6, "{}")]


def slack_cell(row, check, corner):
    return f"{row[f'{check}_worst_{corner}']:.1f}/{row[f'{check}_total_{corner}']:.1f}"


# Worst slack of the crossing bounds over both corners, or what keeps the
# crossing from being bounded
def crossing_cell(row):
    if not row["crossing"]:
        return "-"
    if min(row[f"crossing_ends_{corner}"] for corner in CORNERS) == 0:
        return "none"
    unbounded = max(row[f"crossing_unbounded_{corner}"] for corner in CORNERS)
    if unbounded:
        return f"{unbounded:.0f} unbounded"
    return f"{min(row[f'crossing_worst_{corner}'] for corner in CORNERS):.1f}"


def skew_cell(row):
    if not row["crossing"]:
        return "-"
    if any(row[f"pointers_timed_{corner}"] != row[f"pointers_{corner}"]
           or row[f"pointers_{corner}"] == 0 for corner in CORNERS):
        return "untimed"
    return f"{max(row[f'pointer_skew_{corner}'] for corner in CORNERS):.1f}"


def format_row(unit, row):
    values = [unit, row["cells"], row["area_um2"], row["utilisation"]]
    for corner in CORNERS:
        values += [slack_cell(row, "setup", corner), slack_cell(row, "hold", corner)]
    values += [crossing_cell(row), skew_cell(row), row["drc"], row["unrouted"],
               row["undelayed"], row["no_via"], row["extraction"], f"{row['synthesis']:.0f}+{row['layout']:.0f}",
               "pass" if row["pass"] else "MISS"]
    cells = []
    for (name, width, form), value in zip(COLUMNS, values):
        text = form.format(value) if form else value
        cells.append(text.ljust(width) if name == "unit" else text.rjust(width))
    return " ".join(cells)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="folder of the unit layouts")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = " ".join(name.ljust(width) if name == "unit" else name.rjust(width)
                      for name, width, _ in COLUMNS)
    print("Slack is worst/total in ps. \"no delay\" counts data ports without both a minimum")
    print("and a maximum delay. \"no via\" counts power grid vias that were not placed.")
    print("\"rcx\" counts nets that extraction found touching another net.")
    print("\"crossing\" is the worst slack of the bounds on paths between clk and wrck,")
    print("and \"ptr skew\" the widest spread of the latest arrivals over the bits of a")
    print("Gray pointer in ps, both over the two corners. The spread must stay under a")
    print("clk period.")
    print("Time is synthesis+layout.")
    print(header)
    print("-" * len(header))

    errors = []
    failed = []
    for unit in args.units:
        try:
            row = unit_row(args.build, unit)
        except ReportError as error:
            errors.append(f"{unit}: {error}")
            print(f"{unit:<20} no figures")
            continue
        print(format_row(unit, row))
        if not row["pass"]:
            failed.append(unit)

    for error in errors:
        print(f"pnr_report: {error}", file=sys.stderr)
    if failed:
        print(f"pnr_report: criteria missed by {' '.join(failed)}", file=sys.stderr)
    return 1 if errors or failed else 0


if __name__ == "__main__":
    sys.exit(main())
