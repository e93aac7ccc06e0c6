#!/usr/bin/env python3
"""Judge each unit's layout from the OpenROAD flow's reports, one row per unit."""
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NUMBER = r"-?\d+(?:\.\d+)?"
# The requirements' 600 MHz clock, as the constraints give it
CLOCK_PERIOD_PS = 1667.0
# Names shown in a one-line reason
SHOWN = 3


class ReportError(Exception):
    pass


def read(path):
    try:
        return path.read_text()
    except OSError as error:
        raise ReportError(f"missing report {path}: {error.strerror}")


def corner_sections(path):
    """Split the corner report into its sections, by their header lines."""
    sections = {}
    name = None
    for line in read(path).splitlines():
        header = re.fullmatch(r"== (.+)", line.strip())
        if header:
            name = header.group(1)
            if name in sections:
                raise ReportError(f"{path}: section '{name}' twice")
            sections[name] = []
        elif name is None:
            if line.strip():
                raise ReportError(f"{path}: line before the first section: {line!r}")
        else:
            sections[name].append(line)
    if "end" not in sections:
        raise ReportError(f"{path}: no end line, the report was cut short")
    return sections


def endpoint_slacks(path, sections, name):
    """Slacks of an endpoint table from report_checks -format end; none where no path was found."""
    if name not in sections:
        raise ReportError(f"{path}: no section '{name}'")
    slacks = []
    for line in sections[name]:
        text = line.strip()
        if not text or set(text) <= {"-"} or text == "No paths found.":
            continue
        if re.match(r"(Endpoint|Required|(max|min)_delay/(setup|hold) group )", text):
            continue
        row = re.fullmatch(rf"(\S+)(?: \([^)]*\))?\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s*\(?(?:VIOLATED|MET)?\)?", text)
        if not row:
            raise ReportError(f"{path}: cannot parse line in '{name}': {line!r}")
        slacks.append(float(row.group(4)))
    return slacks


def nets(path, sections):
    if "nets" not in sections:
        raise ReportError(f"{path}: no section 'nets'")
    values = {}
    for line in sections["nets"]:
        text = line.strip()
        if not text:
            continue
        row = re.fullmatch(r"(routed|unrouted|wiring faults) (\d+)", text)
        if not row:
            raise ReportError(f"{path}: cannot parse line in 'nets': {line!r}")
        values[row.group(1)] = int(row.group(2))
    for key in ("routed", "unrouted", "wiring faults"):
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    return values


def section_lines(path, sections, name):
    if name not in sections:
        raise ReportError(f"{path}: no section '{name}'")
    return [line.strip() for line in sections[name] if line.strip()]


def count_line(path, name, counts, key, listed):
    """The one count line of a section, which must agree with the lines it counts."""
    if len(counts.get(key, [])) != 1:
        raise ReportError(f"{path}: {len(counts.get(key, []))} '{key}' lines in '{name}'")
    count = counts[key][0]
    if count != listed:
        raise ReportError(f"{path}: '{key}' says {count} in '{name}', which lists {listed}")
    return count


def counted(items, one, many):
    """'2 inputs lack a delay: a (min), b (max)', with at most SHOWN names."""
    text = f"{len(items)} {one if len(items) == 1 else many}: " + ", ".join(items[:SHOWN])
    return text + (f" and {len(items) - SHOWN} more" if len(items) > SHOWN else "")


def clock_problems(path, sections):
    """Every clock must run at the required period."""
    clocks = {}
    for line in section_lines(path, sections, "clocks"):
        row = re.fullmatch(rf"clock (\S+) ({NUMBER})", line)
        if not row:
            raise ReportError(f"{path}: cannot parse line in 'clocks': {line!r}")
        clocks[row.group(1)] = float(row.group(2))
    if not clocks:
        return ["no clock in the constraints"]
    return [f"clock {name} has a period of {period:g} ps, not {CLOCK_PERIOD_PS:g} ps"
            for name, period in clocks.items() if abs(period - CLOCK_PERIOD_PS) > 0.001]


def port_delay_problems(path, sections):
    """Every input but the clock, and every output, needs a min and a max delay."""
    lacking = {"input": [], "output": []}
    counts = {}
    for line in section_lines(path, sections, "port delays"):
        port = re.fullmatch(r"(input|output) (\S+) lacks( max)?( min)?", line)
        count = re.fullmatch(r"(inputs|outputs) lacking a delay (\d+)", line)
        if port and (port.group(3) or port.group(4)):
            limits = " and ".join(limit.strip() for limit in port.group(3, 4) if limit)
            lacking[port.group(1)].append(f"{port.group(2)} ({limits})")
        elif count:
            counts.setdefault(count.group(1), []).append(int(count.group(2)))
        else:
            raise ReportError(f"{path}: cannot parse line in 'port delays': {line!r}")
    problems = []
    for direction, ports in lacking.items():
        if count_line(path, "port delays", counts, f"{direction}s", len(ports)):
            problems.append(counted(ports, f"{direction} lacks a delay", f"{direction}s lack a delay"))
    return problems


def endpoint_problems(path, sections):
    """Every timing endpoint must be constrained."""
    endpoints = []
    counts = {}
    for line in section_lines(path, sections, "unconstrained endpoints"):
        endpoint = re.fullmatch(r"endpoint (\S+)", line)
        count = re.fullmatch(r"unconstrained endpoints (\d+)", line)
        if endpoint:
            endpoints.append(endpoint.group(1))
        elif count:
            counts.setdefault("unconstrained endpoints", []).append(int(count.group(1)))
        else:
            raise ReportError(f"{path}: cannot parse line in 'unconstrained endpoints': {line!r}")
    if count_line(path, "unconstrained endpoints", counts, "unconstrained endpoints", len(endpoints)):
        return [counted(endpoints, "unconstrained endpoint", "unconstrained endpoints")]
    return []


def constraint_problems(path, sections):
    """Reasons to fail from the clocks, port delays and endpoints; a section that cannot be read is one."""
    problems = []
    for check in (clock_problems, port_delay_problems, endpoint_problems):
        try:
            problems += check(path, sections)
        except ReportError as error:
            problems.append(str(error))
    return problems


def drc_count(path):
    """Violations left by the detailed router; its report lists one per 'violation type' line."""
    count = 0
    for line in read(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"\s|srcs:|bbox|comment", line):
            raise ReportError(f"{path}: cannot parse line: {line!r}")
    return count


def cells_and_area(path):
    """Standard cells (taps and buffers too, no fill) and macros, and their area."""
    try:
        metrics = json.loads(read(path))
    except ValueError as error:
        raise ReportError(f"{path}: not JSON: {error}")
    try:
        cells = int(metrics["finish__design__instance__count__stdcell"])
        cells += int(metrics["finish__design__instance__count__macros"])
        return cells, float(metrics["finish__design__instance__area"])
    except (KeyError, TypeError, ValueError) as error:
        raise ReportError(f"{path}: no cell count or area: {error}")


def check_unit(work, name):
    base = Path("asap7") / name / "base"
    reports = work / name / "reports" / base
    logs = work / name / "logs" / base
    corner_path = reports / "6_corners.rpt"
    sections = corner_sections(corner_path)
    row = {"unit": name}
    row["cells"], row["area"] = cells_and_area(logs / "6_report.json")
    for corner in CORNERS:
        worst_setup = endpoint_slacks(corner_path, sections, f"{corner} setup worst")
        failing_setup = endpoint_slacks(corner_path, sections, f"{corner} setup violations")
        worst_hold = endpoint_slacks(corner_path, sections, f"{corner} hold worst")
        endpoint_slacks(corner_path, sections, f"{corner} hold violations")
        if not worst_setup or not worst_hold:
            raise ReportError(f"{corner_path}: no timed path at corner {corner}")
        row[f"wns_{corner}"] = min(worst_setup)
        row[f"tns_{corner}"] = sum(slack for slack in failing_setup if slack < 0)
        row[f"hold_{corner}"] = min(worst_hold)
    net_counts = nets(corner_path, sections)
    row["unrouted"] = net_counts["unrouted"]
    row["wiring"] = net_counts["wiring faults"]
    row["drc"] = drc_count(reports / "5_route_drc.rpt")
    row["problems"] = constraint_problems(corner_path, sections)
    timing_ok = all(row[f"wns_{corner}"] >= 0 and row[f"hold_{corner}"] >= 0 for corner in CORNERS)
    row["pass"] = (timing_ok and row["unrouted"] == 0 and row["wiring"] == 0 and row["drc"] == 0
                   and not row["problems"])
    return row


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="build/pnr", help="folder that holds one flow work folder per unit")
    parser.add_argument("--units", action="append",
                        help="a list of units, one 'name module' a line (repeated for each block; "
                        "syn/units.txt and syn/est_units.txt by default)")
    parser.add_argument("names", nargs="*", help="units to check; all of the lists by default")
    args = parser.parse_args()
    args.units = args.units or ["syn/units.txt", "syn/est_units.txt"]

    listed = []
    for units in args.units:
        listed += [line.split()[0] for line in Path(units).read_text().splitlines()
                   if line.strip() and not line.startswith("#")]
    names = args.names or listed
    unknown = [name for name in names if name not in listed]
    if unknown:
        sys.exit(f"ERROR: not in {' '.join(args.units)}: {' '.join(unknown)}")

    columns = ("unit", "cells", "area um2", "WNS WC", "TNS WC", "WNS BC", "TNS BC", "hold WC", "hold BC",
               "DRC", "unrouted", "result")
    print(("{:<16}" + "{:>10}" * (len(columns) - 1)).format(*columns))
    failed = 0
    for name in names:
        try:
            row = check_unit(Path(args.work), name)
        except ReportError as error:
            print(f"{name:<16}" + " " * 90 + "FAIL")
            print(f"  {error}")
            failed += 1
            continue
        unrouted = row["unrouted"] + row["wiring"]
        print(f"{name:<16}{row['cells']:>10}{row['area']:>10.0f}"
              f"{row['wns_WC']:>10.1f}{row['tns_WC']:>10.1f}{row['wns_BC']:>10.1f}{row['tns_BC']:>10.1f}"
              f"{row['hold_WC']:>10.1f}{row['hold_BC']:>10.1f}{row['drc']:>10}{unrouted:>10}"
              f"{'PASS' if row['pass'] else 'FAIL':>10}")
        for problem in row["problems"]:
            print(f"  {problem}")
        failed += not row["pass"]
    print(f"{len(names) - failed} of {len(names)} units pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
