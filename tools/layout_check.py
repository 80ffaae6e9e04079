#!/usr/bin/env python3
"""Reads the layout reports of a unit and fails on a missing or unmet figure."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
GROUP_SLACK_RE = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)\s*$")
ROUTE_VIOLATIONS_RE = re.compile(r"Number of violations = (\d+)")
PORT_RE = re.compile(r"^\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*(\w+)\s*;", re.MULTILINE)
PORT_DELAY_RE = re.compile(r"^set_(input|output)_delay\s.*-(min|max)\s.*\[get_ports \{([^}]+)\}\]",
                           re.MULTILINE)
COLUMNS = ["unit", "cells", "area_um2", "routed", "unrouted_nets", "drc", "ports_without_delays",
           "setup_WC", "hold_WC", "setup_BC", "hold_BC", "equivalence", "flow_s", "equiv_s"]


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def sections(text):
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None and line.strip():
            found[name].append(line)
    return found


def value(lines, key, section):
    for line in lines:
        words = line.split()
        if len(words) == 2 and words[0] == key:
            return words[1]
    raise Missing(f"section {section} has no {key}")


def worst_slack(lines, section):
    slacks = [float(match.group(2)) for match in map(GROUP_SLACK_RE.match, lines) if match]
    if not slacks:
        raise Missing(f"section {section} holds no slack")
    return min(slacks)


def keyed(text):
    values = {}
    for line in text.splitlines():
        if " " in line:
            key, rest = line.split(" ", 1)
            values[key] = rest.strip()
    return values


def check_unit(unit, unit_dir):
    base = f"asap7/{unit}/base"
    flow = unit_dir / "flow"
    row = {"unit": unit}

    # Size, routing and slack from the report script
    report = sections(read(flow / "reports" / base / "csl_signoff.rpt"))
    for name in ["size", "routing"] + [f"{check} {corner}" for corner in CORNERS
                                      for check in ("setup", "hold")]:
        if name not in report:
            raise Missing(f"csl_signoff.rpt has no section {name}")
    row["cells"] = int(value(report["size"], "cells", "size"))
    row["area_um2"] = float(value(report["size"], "area", "size"))
    row["unrouted_nets"] = int(value(report["routing"], "unrouted", "routing"))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            row[f"{check}_{corner}"] = worst_slack(report[f"{check} {corner}"], f"{check} {corner}")

    # Every port but the clock needs a min and a max delay
    ports = []
    for match in PORT_RE.finditer(read(flow / "results" / base / "6_final.v")):
        direction, high, low, name = match.groups()
        if name == "clk":
            continue
        if high is None:
            ports.append((direction, name))
        else:
            step = 1 if int(high) >= int(low) else -1
            ports += [(direction, f"{name}[{bit}]") for bit in range(int(low), int(high) + step, step)]
    if not ports:
        raise Missing("6_final.v declares no port")
    delays = set()
    for match in PORT_DELAY_RE.finditer(read(flow / "results" / base / "6_final.sdc")):
        for port in match.group(3).split():
            delays.add((match.group(1), match.group(2), port))
    row["ports_without_delays"] = sum(1 for direction, port in ports
                                      if (direction, "min", port) not in delays
                                      or (direction, "max", port) not in delays)

    # Violations left by the router, from its last iteration
    counts = ROUTE_VIOLATIONS_RE.findall(read(flow / "logs" / base / "5_2_route.log"))
    if not counts:
        raise Missing("5_2_route.log gives no count of violations")
    row["drc"] = int(counts[-1])
    row["routed"] = "yes" if (flow / "results" / base / "6_final.gds").is_file() else "no GDS"

    equiv = keyed(read(unit_dir / "equiv.txt"))
    if "result" not in equiv:
        raise Missing("equiv.txt has no result")
    row["equivalence"] = equiv["result"]
    if equiv.get("control") == "rule off" and equiv["result"] == "proved":
        row["equivalence"] = "proved without the control rule"
    row["equiv_s"] = equiv.get("seconds", "-")

    flow_time = re.search(r"flow seconds ([\d.]+)", read(unit_dir / "flow_time.txt"))
    if not flow_time:
        raise Missing("flow_time.txt has no time")
    row["flow_s"] = flow_time.group(1)

    problems = []
    if row["routed"] != "yes":
        problems.append("no GDS")
    if row["unrouted_nets"]:
        problems.append(f"{row['unrouted_nets']} unrouted nets")
    if row["ports_without_delays"]:
        problems.append(f"{row['ports_without_delays']} ports lack a min or max delay")
    if row["drc"]:
        problems.append(f"{row['drc']} router violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if row[f"{check}_{corner}"] < 0:
                problems.append(f"negative {check} slack at {corner}")
    if not row["equivalence"].startswith("proved"):
        problems.append(f"equivalence {row['equivalence']}")
    return row, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit")
    parser.add_argument("--dir", type=Path)
    parser.add_argument("--summary", type=Path, help="folder of all units, prints their table")
    parser.add_argument("--units", default="")
    args = parser.parse_args()

    if args.summary:
        print(" | ".join(COLUMNS))
        status = 0
        for unit in args.units.split():
            check = args.summary / unit / "check.txt"
            if not check.is_file():
                print(f"{unit} | not run")
                status = 1
                continue
            lines = check.read_text().splitlines()
            print(lines[0])
            if lines[1:] != ["outcome pass"]:
                status = 1
        sys.exit(status)

    out = args.dir / "check.txt"
    try:
        row, problems = check_unit(args.unit, args.dir)
    except (Missing, ValueError) as error:
        out.write_text(f"{args.unit} | report unreadable: {error}\noutcome fail\n")
        print(f"{args.unit}: {error}")
        sys.exit(1)
    line = " | ".join(str(row[column]) for column in COLUMNS)
    outcome = "pass" if not problems else "fail: " + ", ".join(problems)
    out.write_text(f"{line}\noutcome {outcome}\n")
    print(line)
    print(f"{args.unit}: {outcome}")
    sys.exit(0 if not problems else 1)


if __name__ == "__main__":
    main()
