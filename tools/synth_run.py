#!/usr/bin/env python3
"""Runs gatesyn on each top with tools/synth.tcl and writes REPORT.md."""

import argparse
import hashlib
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Instances of csl_baseband and the units they hold
UNIT_INSTANCES = {
    "u_front": "csl_front",
    "u_track": "csl_track",
    "u_host": "csl_host",
    "u_sync": "csl_sync",
    "u_loop": "csl_loop",
    "u_acq": "csl_acq",
    "u_reset_sync": "csl_reset_sync",
}

REPORTS = ["results.txt", "estimate.txt", "cells.txt", "memories.txt", "paths.txt",
           "endpoints.txt", "latches.txt", "netlist.v"]

RESULT_RE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met with (\d+) ps to spare|missed by (\d+) ps)")
REACH_RE = re.compile(r"\[FLOW-040\] .*; the period comes to (\d+) ps under a clock of (\d+) ps")
CONSTANT_RE = re.compile(r"\[FLOW-050\] (\d+) register bits are constants")
PROOF_RE = re.compile(r"\[PROOF-001\] self-check: (\w+)")
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$")
ESTIMATE_PATH_RE = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$")
LATCH_CELL_RE = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(D[HL]Lx\w*)$")
MACRO_CELL_RE = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(fake\w+)$")


class RunError(Exception):
    pass


def read_report(out, name):
    path = out / name
    if not path.is_file() or path.stat().st_size == 0:
        raise RunError(f"{name} is missing or empty")
    return path.read_text()


def unit_of(name, top):
    if top != "csl_baseband":
        return top
    if "." not in name.split("/")[0]:
        return "ports"
    return UNIT_INSTANCES.get(name.split(".")[0], "csl_baseband")


def parse_log(text):
    found = {"errors": [], "sdc": [], "index": []}
    for line in text.splitlines():
        if line.startswith("ERROR"):
            found["errors"].append(line)
        elif "[SDC-" in line and line.startswith("Warning"):
            found["sdc"].append(line)
        elif "[SV-276]" in line:
            found["index"].append(line.split("] ", 1)[1])
    result = RESULT_RE.search(text)
    if not result:
        raise RunError("no result note (FLOW-040) in the log")
    found["cells"] = int(result.group(1))
    found["registers"] = int(result.group(2))
    found["area"] = float(result.group(3))
    found["period"] = int(result.group(4))
    if result.group(6) is not None:
        found["estimate_slack"] = int(result.group(6))
    else:
        found["estimate_slack"] = -int(result.group(7))
    constant = CONSTANT_RE.search(text)
    found["constant_bits"] = int(constant.group(1)) if constant else 0
    proof = PROOF_RE.search(text)
    found["self_check"] = proof.group(1) if proof else "not reported"
    found["out_of_reach"] = "[FLOW-042]" in text
    return found


def parse_results(text):
    values = {}
    for line in text.splitlines():
        for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
            if line.startswith(key + " "):
                values[key] = line[len(key) + 1:].strip()
    missing = [key for key in ("cells", "area", "worst slack") if key not in values]
    if missing:
        raise RunError(f"results.txt lacks {', '.join(missing)}")
    return values


def parse_paths(text):
    paths = []
    current = None
    for line in text.splitlines():
        if line.startswith("Endpoint "):
            match = ENDPOINT_RE.match(line)
            if not match:
                raise RunError(f"paths.txt: cannot read '{line}'")
            current = {"end": match.group(1), "slack": float(match.group(2))}
            paths.append(current)
        elif line.startswith("Startpoint ") and current is not None:
            current["start"] = line.split()[1].rstrip(",")
        elif "arrival at" in line and current is not None:
            current["arrival"] = float(line.split()[0])
    for path in paths:
        if "start" not in path or "arrival" not in path:
            raise RunError(f"paths.txt: path to {path['end']} has no start or arrival")
    return paths


def parse_endpoints(text, top):
    units = {}
    for line in text.splitlines():
        if not line.strip():
            continue
        match = ENDPOINT_RE.match(line)
        if not match:
            raise RunError(f"endpoints.txt: cannot read '{line}'")
        end, slack, start = match.group(1), float(match.group(2)), match.group(3) or "-"
        unit = units.setdefault(unit_of(end, top), {"count": 0, "failing": 0, "worst": None})
        unit["count"] += 1
        if slack < 0:
            unit["failing"] += 1
        if unit["worst"] is None or slack < unit["worst"][0]:
            unit["worst"] = (slack, end, start)
    if not units:
        raise RunError("endpoints.txt holds no endpoint")
    return units


def parse_estimate(text):
    paths = []
    for line in text.splitlines():
        match = ESTIMATE_PATH_RE.match(line)
        if match:
            paths.append({"start": match.group(1), "end": match.group(2),
                          "slack": float(match.group(6))})
    if not paths:
        raise RunError("estimate.txt holds no path")
    return paths


def parse_cells(text):
    latch_cells = 0
    macros = {}
    for line in text.splitlines():
        match = LATCH_CELL_RE.match(line)
        if match:
            latch_cells += int(match.group(1))
        match = MACRO_CELL_RE.match(line)
        if match:
            macros[match.group(2)] = int(match.group(1))
    return latch_cells, macros


def parse_latches(text):
    first = text.splitlines()[0].split()
    if len(first) != 2 or first[0] != "latches":
        raise RunError("latches.txt: cannot read its first line")
    return int(first[1])


def gatesyn(top, args, out, goal):
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)
    command = ["gatesyn", "tools/synth.tcl", top, args.list, args.sdc, str(out),
               str(args.threads), args.dont_use, args.lefs, args.libs, args.parameters, goal]
    if args.stages and goal == "balanced":
        command.append(str(out / "stages"))
    (out / "command.txt").write_text(shlex.join(command) + "\n")
    started = time.monotonic()
    with open(out / "synth.log", "w") as log:
        try:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            raise RunError(f"timed out after {args.timeout} s")
        except OSError as error:
            raise RunError(f"could not start gatesyn: {error}")
    if status != 0:
        raise RunError(f"exit code {status}, see {out / 'synth.log'}")
    return time.monotonic() - started


def least_period(top, args):
    out = args.out / top / "speed"
    gatesyn(top, args, out, "speed")
    reach = REACH_RE.search((out / "synth.log").read_text())
    if not reach:
        raise RunError("the speed build gave no period (FLOW-040)")
    return int(reach.group(1))


def run_top(top, args):
    out = args.out / top
    seconds = gatesyn(top, args, out, "balanced")
    log_text = (out / "synth.log").read_text()
    run = parse_log(log_text)
    if run["errors"]:
        raise RunError(f"{len(run['errors'])} error lines in the log")
    for name in REPORTS:
        read_report(out, name)
    run["seconds"] = seconds
    run["results"] = parse_results(read_report(out, "results.txt"))
    run["paths"] = parse_paths(read_report(out, "paths.txt"))
    run["units"] = parse_endpoints(read_report(out, "endpoints.txt"), top)
    run["estimate_paths"] = parse_estimate(read_report(out, "estimate.txt"))
    run["latch_cells"], run["macros"] = parse_cells(read_report(out, "cells.txt"))
    run["latches"] = parse_latches(read_report(out, "latches.txt"))
    run["netlist_sha256"] = hashlib.sha256((out / "netlist.v").read_bytes()).hexdigest()
    return run


def problems_of(run):
    problems = []
    if run["latches"] or run["latch_cells"]:
        problems.append(f"{max(run['latches'], run['latch_cells'])} latches")
    if run["estimate_slack"] < 0:
        problems.append(f"clock missed by {-run['estimate_slack']} ps (estimate)")
    if run["out_of_reach"]:
        problems.append("clock out of reach (FLOW-042)")
    if run["sdc"]:
        problems.append(f"{len(run['sdc'])} constraint warnings")
    return problems


def short(name):
    return f"`{name}`" if len(name) < 70 else f"`{name[:67]}...`"


def write_report(args, runs, failures):
    lines = ["# Synthesis results", ""]
    libraries = ", ".join(Path(lib).name for lib in args.libs.split())
    lines += [
        f"Each top was synthesized alone at the {args.corner} corner of ASAP7 against "
        f"{Path(args.sdc).name}, with the RAM macros as black boxes timed by their Liberty "
        f"files. The Liberty files, in the order read, were {libraries}.",
        "",
        "The estimated slack is the synthesis estimate of the layout (wires, clock tree "
        "and buffers on large nets), and it decides the outcome. The static slack times "
        "the netlist as written, with ideal clocks, wires by fan-out and no buffers added, "
        "and is given for reference. A top run alone has the port budget of the full "
        "design on its own ports, which is stricter than what its neighbours inside "
        "csl_baseband leave it.",
        "",
        "## Results by top",
        "",
        "| Top | Cells | Registers | Area (um2) | Macros | Estimated slack (ps) | "
        "Static WNS (ps) | Static TNS (ps) | Latches | Time (s) | Outcome |",
        "|---|---|---|---|---|---|---|---|---|---|---|",
    ]
    for top in args.tops:
        if top in failures and top not in runs:
            lines.append(f"| {top} | | | | | | | | | | did not run: {failures[top]} |")
            continue
        run = runs[top]
        macros = sum(run["macros"].values())
        outcome = failures.get(top, "met, no latches")
        lines.append(
            f"| {top} | {run['cells']} | {run['registers']} | {run['area']:.1f} | {macros} | "
            f"{run['estimate_slack']} | {float(run['results']['worst slack']):.1f} | "
            f"{float(run['results'].get('total negative slack', '0')):.1f} | "
            f"{max(run['latches'], run['latch_cells'])} | {run['seconds']:.0f} | {outcome} |")
    lines.append("")

    lines += ["## Latest path of each top (estimate)", "",
              "The least period comes from a second build of the top for speed, with the "
              "port delays kept at the same share of the period.", "",
              "| Top | Slack (ps) | Start | End | Least period (ps) | Fastest clock (MHz) |",
              "|---|---|---|---|---|---|"]
    for top in args.tops:
        if top not in runs:
            continue
        run = runs[top]
        worst = min(run["estimate_paths"], key=lambda path: path["slack"])
        period = run.get("least_period")
        reach = f"{period} | {1e6 / period:.0f}" if period else "not run | not run"
        lines.append(f"| {top} | {worst['slack']:.1f} | {short(worst['start'])} | "
                     f"{short(worst['end'])} | {reach} |")
    lines.append("")

    if "csl_baseband" in runs:
        run = runs["csl_baseband"]
        lines += ["## Static timing by unit inside csl_baseband", "",
                  "Endpoints are counted in the unit that captures them.", "",
                  "| Unit | Endpoints | Failing | Worst slack (ps) | Worst endpoint | From |",
                  "|---|---|---|---|---|---|"]
        for unit in sorted(run["units"]):
            data = run["units"][unit]
            slack, end, start = data["worst"]
            lines.append(f"| {unit} | {data['count']} | {data['failing']} | {slack:.1f} | "
                         f"{short(end)} | {short(start)} |")
        lines += ["", "## Ten worst paths of csl_baseband (static)", "",
                  "| # | Slack (ps) | Arrival (ps) | Start | End |", "|---|---|---|---|---|"]
        for index, path in enumerate(run["paths"], 1):
            lines.append(f"| {index} | {path['slack']:.1f} | {path['arrival']:.1f} | "
                         f"{short(path['start'])} | {short(path['end'])} |")
        lines.append("")

    lines += ["## Notes", ""]
    for top in args.tops:
        if top not in runs:
            continue
        run = runs[top]
        lines.append(f"- {top}: self-check {run['self_check']}, {run['constant_bits']} "
                     f"register bits constant, {len(run['index'])} reads that can pass "
                     f"the end of an array, {len(run['sdc'])} constraint warnings, "
                     f"netlist SHA-256 {run['netlist_sha256']}.")
        for warning in run["sdc"]:
            lines.append(f"  - {warning}")
    lines.append("")
    lines += ["## Outcome", ""]
    if failures:
        for top, reason in failures.items():
            lines.append(f"- {top}: FAILED, {reason}")
    else:
        lines.append("- Every top met the clock by the estimate and has no latches.")
    lines.append("")
    (args.out / "REPORT.md").write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--tops", required=True)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--corner", required=True)
    parser.add_argument("--dont-use", required=True)
    parser.add_argument("--lefs", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--parameters", default="",
                        help="NAME=VALUE settings of the top, space separated")
    parser.add_argument("--reach", action="store_true", help="also build each top for speed")
    parser.add_argument("--stages", action="store_true",
                        help="write the inner stages of each top for the equivalence check")
    args = parser.parse_args()
    args.tops = args.tops.split()
    args.out.mkdir(parents=True, exist_ok=True)

    runs = {}
    failures = {}
    for top in args.tops:
        print(f"=== synthesis of {top}", flush=True)
        try:
            runs[top] = run_top(top, args)
            if args.reach:
                runs[top]["least_period"] = least_period(top, args)
        except RunError as error:
            failures[top] = str(error)
            print(f"{top}: did not complete: {error}", flush=True)
            continue
        problems = problems_of(runs[top])
        if problems:
            failures[top] = "; ".join(problems)
        run = runs[top]
        period = run.get("least_period")
        reach = f"{period} ps" if period else "not run"
        print(f"{top}: {run['cells']} cells, area {run['area']:.1f}, estimated slack "
              f"{run['estimate_slack']} ps, static WNS {run['results']['worst slack']} ps, "
              f"latches {max(run['latches'], run['latch_cells'])}, "
              f"least period {reach}, netlist SHA-256 {run['netlist_sha256'][:16]}", flush=True)

    write_report(args, runs, failures)
    print(f"report in {args.out / 'REPORT.md'}")
    if failures:
        for top, reason in failures.items():
            print(f"FAILED {top}: {reason}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
