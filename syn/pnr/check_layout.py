#!/usr/bin/env python3
# ============================================================================
# check_layout.py : Pass or fail of one routed unit from its reports
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

SECTIONS = ("slack", "port_clock", "size", "routing")
CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line:
            continue
        match = re.fullmatch(r"\[(\w+)\]", line)
        if match:
            current = sections.setdefault(match.group(1), [])
        elif current is None:
            raise Missing(f"line outside a section in {path}: {line}")
        else:
            current.append(line.split())
    for name in SECTIONS:
        if not sections.get(name):
            raise Missing(f"no section {name} in {path}")
    return sections


def read_corner_pairs(rows, first, second, what):
    """Rows of CORNER FIRST A SECOND B, as {corner: (A, B)} for every corner"""
    pairs = {}
    for row in rows:
        if len(row) != 5 or row[1] != first or row[3] != second:
            raise Missing(f"unparsed {what} line: {' '.join(row)}")
        pairs[row[0]] = (float(row[2]), float(row[4]))
    for corner in CORNERS:
        if corner not in pairs:
            raise Missing(f"no {what} of corner {corner}")
    return pairs


def read_values(rows, keys):
    values = {}
    for row in rows:
        if len(row) != 2:
            raise Missing(f"unparsed line: {' '.join(row)}")
        values[row[0]] = float(row[1])
    for key in keys:
        if key not in values:
            raise Missing(f"no value {key}")
    return values


def count_drc(path):
    # The router writes one block per violation, each opened by its type
    if not path.is_file():
        raise Missing(f"no router DRC report {path}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type:"))


def read_equivalence(path):
    if not path.is_file():
        raise Missing(f"no equivalence log {path}")
    lines = path.read_text().splitlines()
    if not lines or not re.fullmatch(r"exit \d+", lines[-1]):
        raise Missing(f"no exit status in {path}")
    status = int(lines[-1].split()[1])
    return {0: "equal", 1: "not equal", 2: "no answer"}.get(status, f"refused ({status})")


def read_stamp(path):
    try:
        return int(path.read_text())
    except (OSError, ValueError):
        return None


def run_time(folder):
    start = read_stamp(folder / "start")
    end = read_stamp(folder / "end")
    if end is None:
        end = read_stamp(folder / "layout.done")
    return end - start if start is not None and end is not None else None


def proof_time(folder):
    layout = read_stamp(folder / "layout.done")
    end = read_stamp(folder / "end")
    return end - layout if layout is not None and end is not None else None


def check_unit(unit, folder):
    reports = folder / "reports" / "asap7" / unit / "base"
    figures = {"unit": unit, "time": run_time(folder), "proof_time": proof_time(folder)}
    faults = []
    try:
        sections = read_sections(reports / "6_signoff.rpt")
        slacks = read_corner_pairs(sections["slack"], "setup", "hold", "slack")
        port_clock = read_corner_pairs(sections["port_clock"], "early", "late", "port clock latency")
        size = read_values(sections["size"], ("cells", "area", "core", "utilization"))
        routing = read_values(sections["routing"], ("unrouted", "wiring_faults"))
        figures.update(slacks=slacks, port_clock=port_clock, size=size, routing=routing)
        figures["drc"] = count_drc(reports / "5_route_drc.rpt")
        figures["equivalence"] = read_equivalence(folder / "equivalence.log")
    except Missing as missing:
        faults.append(str(missing))
    except (OSError, ValueError) as error:
        faults.append(f"unreadable report: {error}")

    # Pass criteria
    if "slacks" in figures:
        for corner in CORNERS:
            for side, check in enumerate(("setup", "hold")):
                if figures["slacks"][corner][side] < 0:
                    faults.append(f"{check} slack {figures['slacks'][corner][side]} ps at {corner}")
        if figures["routing"]["unrouted"] > 0:
            faults.append(f"{figures['routing']['unrouted']:.0f} unrouted nets")
        if figures["routing"]["wiring_faults"] > 0:
            faults.append(f"{figures['routing']['wiring_faults']:.0f} wiring faults")
    if figures.get("drc", 0) > 0:
        faults.append(f"{figures['drc']} router DRC violations")
    if figures.get("equivalence", "equal") != "equal":
        faults.append(f"equivalence {figures['equivalence']}")
    figures["faults"] = faults
    return figures


ROW = "{:<12} {:>9} {:>11} {:>5} {:>8} {:>8} {:>8} {:>8} {:>13} {:>13} {:>5} {:<10} {:>6} {:>6}  {}"


def format_row(figures):
    def slack(corner, side):
        value = figures.get("slacks", {}).get(corner)
        return f"{value[side]:+.1f}" if value else "-"

    def port_clock(corner):
        value = figures.get("port_clock", {}).get(corner)
        return f"{value[0]:.1f}/{value[1]:.1f}" if value else "-"

    def minutes(seconds):
        return f"{seconds / 60:.1f}" if seconds is not None else "-"

    size = figures.get("size", {})
    return ROW.format(
        figures["unit"],
        f"{size['cells']:.0f}" if size else "-",
        f"{size['area']:.1f}" if size else "-",
        f"{size['utilization']:.1f}" if size else "-",
        slack("WC", 0), slack("WC", 1), slack("BC", 0), slack("BC", 1),
        port_clock("WC"), port_clock("BC"),
        figures.get("drc", "-"),
        figures.get("equivalence", "-"),
        minutes(figures["proof_time"]),
        minutes(figures["time"]),
        "pass" if not figures["faults"] else "FAIL: " + "; ".join(figures["faults"]),
    )


HEADER = ROW.format(
    "unit", "cells", "area_um2", "util", "WC_setup", "WC_hold", "BC_setup", "BC_hold",
    "io_clk_WC", "io_clk_BC", "DRC", "equiv", "eq_min", "min", "result")


def main():
    parser = argparse.ArgumentParser()
    group = parser.add_mutually_exclusive_group(required=True)
    group.add_argument("--unit", help="unit name, followed by its layout folder")
    group.add_argument("--summary", help="folder of all layouts, followed by the unit names")
    parser.add_argument("rest", nargs="+")
    args = parser.parse_args()

    if args.unit:
        units = [(args.unit, Path(args.rest[0]))]
    else:
        units = [(unit, Path(args.summary) / unit) for unit in args.rest]

    print(HEADER)
    failed = False
    for unit, folder in units:
        figures = check_unit(unit, folder)
        print(format_row(figures))
        failed |= bool(figures["faults"])
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
