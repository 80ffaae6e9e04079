#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs, applied to copies)."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
# Survivors proved equivalent, each with its miter in dv/mutants/equiv/<id>.sby
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")
# Survivors waived with a reason, at most two
WAIVED = os.path.join(ROOT, "dv", "mutants", "waived.txt")
WAIVED_MAX = 2
EQUIV_DIR = os.path.join(ROOT, "dv", "mutants", "equiv")
PROOF_TIMEOUT = 300
WORK = os.path.join(ROOT, "build", "mutants")
# Simulator build options, passed in by the Makefile
SIM_BUILD = os.environ.get("SIM_BUILD", "")
SIM_CPP = os.environ.get("SIM_CPP", "")
SIM_SV = os.environ.get("SIM_SV", "")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("'0", "'1"),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|priority)\b|valid|ready|state|enable|_en\b|"
    r"ptr|count|full|empty|pending|done|req|grant|arm|start|stop|abort|last"
)

SKIP_START = (
    "//", "input", "output", "inout", "logic", "localparam", "parameter",
    "typedef", "module", "import", "endmodule", ".", "`", "assert", "cover",
    "bind", "function", "endfunction", "int ", "genvar", "wire", "reg ",
)

# Unit of each RTL folder and the unit test that is meant to catch its faults
UNITS = {
    "rtl/front/": ("front", "unit:front"),
    "rtl/host/": ("host", "unit:host"),
    "rtl/common/": ("common", "unit:common"),
    "rtl/sync/": ("sync", "unit:sync"),
    "rtl/acq/": ("acq", "unit:acq"),
}
LOOP_UNITS = [
    ("csl_loop_disc", "loopdisc", "unit:loopdisc"),
    ("csl_loop_cordic", "loopdisc", "unit:loopdisc"),
    ("csl_loop_div", "loopdisc", "unit:loopdisc"),
]
TRACK_UNITS = [
    ("csl_nco", "nco", "unit:nco"),
    ("csl_codegen", "codegen", "unit:codegen"),
    ("csl_lfsr", "codegen", "unit:codegen"),
    ("csl_code_mem", "codegen", "unit:codegen"),
    ("csl_corr", "corr", "unit:corr"),
    ("csl_integ", "corr", "unit:corr"),
    ("csl_dump", "corr", "unit:corr"),
    ("csl_meas", "corr", "unit:corr"),
]


def unit_of(path):
    for prefix, value in UNITS.items():
        if path.startswith(prefix):
            return value
    if path.startswith("rtl/loop/"):
        name = os.path.basename(path)
        for prefix, unit, test in LOOP_UNITS:
            if name.startswith(prefix):
                return unit, test
        return "loop", "unit:loop"
    if path.startswith("rtl/track/"):
        name = os.path.basename(path)
        for prefix, unit, test in TRACK_UNITS:
            if name.startswith(prefix):
                return unit, test
        return "track", "unit:track"
    return None


def candidates():
    found = []
    for folder, _, files in os.walk(os.path.join(ROOT, "rtl")):
        for name in sorted(files):
            path = os.path.relpath(os.path.join(folder, name), ROOT)
            if not name.endswith(".sv") or path.startswith("rtl/chk/"):
                continue
            if name in ("csl_pkg.sv", "csl_baseband.sv") or unit_of(path) is None:
                continue
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    line = text.rstrip("\n")
                    code = line.split("//")[0]
                    if not code.strip() or code.strip().startswith(SKIP_START):
                        continue
                    # Reset polarity and loop bounds give no useful fault
                    if "rst_n" in code or code.strip().startswith("for "):
                        continue
                    for old, new in OPERATORS:
                        if old in code:
                            kind = "control" if CONTROL_WORDS.search(code) else "data"
                            found.append((path, number, line, old, new, kind))
                            break
    return found


def shuf(items, count, seed):
    """Pick with coreutils shuf so the draw is reproducible from the seed."""
    if not items:
        return []
    # A byte stream from the seed, so shuf's choice is spread and repeatable
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        for block in range(4096):
            source.write(hashlib.sha256(b"%d:%d" % (seed, block)).digest())
    try:
        lines = "\n".join(str(index) for index in range(len(items))) + "\n"
        picked = subprocess.run(
            ["shuf", "-n", str(count), "--random-source=" + source.name],
            input=lines, capture_output=True, text=True, check=True,
        ).stdout.split()
    finally:
        os.unlink(source.name)
    return [items[int(index)] for index in picked]


def read_table(path=TABLE):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [item for item in candidates() if (item[0], item[2]) not in taken
            and (not args.under or item[0].startswith(tuple(args.under)))]
    control = [item for item in pool if item[5] == "control"]
    data = [item for item in pool if item[5] == "data"]
    half = args.count // 2
    picked = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + 1)
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for path, number, line, old, new, kind in picked:
        unit, test = unit_of(path)
        rows.append({
            "id": "m%02d" % next_id, "unit": unit, "kind": kind, "file": path,
            "line": number, "old": line.strip(),
            "new": line.replace(old, new, 1).strip(), "test": test,
        })
        next_id += 1
    write_table(rows)
    print("table has %d rows" % len(rows))
    return 0


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    hint = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda found: abs(found - hint))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def prove(row, tree, method):
    """Run the miter of the original and the mutated copy in tree with sby."""
    template = os.path.join(EQUIV_DIR, row["id"] + ".sby")
    if method != "sby":
        return False, "no runner for proof method " + method
    if not os.path.exists(template):
        return False, "no proof " + os.path.relpath(template, ROOT)
    work = os.path.join(WORK, row["id"] + "_proof")
    shutil.rmtree(work, ignore_errors=True)

    # Both copies get the same views, for example a data output masked by its valid
    views = [view for view in read_table(os.path.join(EQUIV_DIR, "views.tsv"))
             if view["id"] == row["id"]]
    for side, source in (("gold", ROOT), ("gate", tree)):
        shutil.copytree(os.path.join(source, "rtl"), os.path.join(work, side, "rtl"))
        for view in views:
            if not apply(view, os.path.join(work, side)):
                return False, "view line not found in " + view["file"]

    with open(template) as handle:
        text = handle.read()
    places = {"{gold}": os.path.join(work, "gold"), "{gate}": os.path.join(work, "gate"),
              "{top}": os.path.join(EQUIV_DIR, "top.v")}
    for key, value in places.items():
        text = text.replace(key, value)
    with open(os.path.join(work, "proof.sby"), "w") as handle:
        handle.write(text)

    # sby leaves solvers behind when it is killed, so the time-out ends its whole group
    start = time.monotonic()
    try:
        process = subprocess.Popen(["sby", "-j", "1", "-f", "proof.sby"], cwd=work,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   start_new_session=True)
    except OSError as error:
        return False, "sby does not start: %s" % error
    try:
        output = process.communicate(timeout=PROOF_TIMEOUT)[0]
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, 9)
        process.communicate()
        return False, "proof time-out after %d s" % PROOF_TIMEOUT
    seconds = time.monotonic() - start
    with open(os.path.join(work, "proof.log"), "w") as handle:
        handle.write(output)
    results = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    if process.returncode == 0 and results and set(results) == {"PASS"}:
        return True, "proof passed in %.0f s" % seconds
    return False, "proof %s in %.0f s" % ("/".join(results) or "error", seconds)


def copy_tree(row, items):
    tree = os.path.join(WORK, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in items:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, item),
                            ignore=shutil.ignore_patterns("__pycache__"))
        elif os.path.exists(source):
            shutil.copy(source, tree)
    return tree


def run_one(row, timeout, equivalent):
    """Apply one mutant to a copy of the tree and run its test there."""
    tree = copy_tree(row, ("rtl", "dv", "scripts", "tools", "lint", "include", "doc", "Makefile"))
    if not apply(row, tree):
        return row, "gone", "line not found"
    # A row with a proof is decided by it; its test runs only if the proof fails
    proof_reason = ""
    if row["id"] in equivalent:
        proved, proof_reason = prove(row, tree, equivalent[row["id"]]["method"])
        if proved:
            shutil.rmtree(tree, ignore_errors=True)
            return row, "equivalent", proof_reason + ", test not run"
    kind, name = row["test"].split(":", 1)
    select = ["--units", name] if kind == "unit" else ["--tests", name]
    command = [sys.executable, os.path.join(tree, "scripts", "run_tests.py"),
               "--build", os.path.join(tree, "build"), "--jobs", "1",
               "--run-timeout", str(timeout),
               "--sim", SIM_BUILD, "--sim-cpp", SIM_CPP, "--sim-sv", SIM_SV] + select
    try:
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True,
                                timeout=timeout + 1500)
    except subprocess.TimeoutExpired:
        return row, "survived", "wall-clock time-out, no kill"
    output = result.stdout
    if re.search(r"^FAIL \S+: build ", output, re.M):
        return row, "unbuilt", "does not build"
    # The runner's own wall-clock limit is no kill either; the cycle watchdog is
    if re.search(r"^FAIL \S+.*: timed out after", output, re.M):
        return row, "survived", "test run timed out, no kill"
    if result.returncode != 0 and re.search(r"^FAIL ", output, re.M):
        shutil.rmtree(tree, ignore_errors=True)
        return row, "killed", "test failed"
    if result.returncode == 0 and re.search(r"^PASS ", output, re.M):
        verdict, reason = "survived", "test passed"
        if row["id"] in equivalent:
            reason = "test passed, " + proof_reason
        shutil.rmtree(tree, ignore_errors=True)
        return row, verdict, reason
    return row, "error", "runner output not understood"


def run(args):
    selected = [row for row in read_table() if not args.units or row["unit"] in args.units]
    if not selected:
        print("no mutants selected")
        return 1
    equivalent = {row["id"]: row for row in read_table(EQUIVALENT)}
    waived = {row["id"]: row for row in read_table(WAIVED)}
    if len(waived) > WAIVED_MAX:
        print("%d mutants waived, at most %d allowed" % (len(waived), WAIVED_MAX))
        return 1
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        def timed(row):
            start = time.time()
            return run_one(row, args.timeout, equivalent) + (time.time() - start,)

        futures = [pool.submit(timed, row) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, reason, seconds = future.result()
            if verdict == "survived" and row["id"] in waived:
                verdict, reason = "waived", reason + "; waived: " + waived[row["id"]]["reason"]
            counts[verdict] = counts.get(verdict, 0) + 1
            print("%s %s (%s, %s, %.0f s): %s -> %s" % (row["id"], verdict.upper(), row["test"],
                                                       reason, seconds, row["old"], row["new"]),
                  flush=True)
    print("mutants: " + ", ".join("%d %s" % (count, verdict)
                                  for verdict, count in sorted(counts.items())))
    return 0 if set(counts) <= {"killed", "equivalent", "waived"} else 1


def prove_only(args):
    """Run only the proofs of the given mutants, without their tests."""
    equivalent = {row["id"]: row for row in read_table(EQUIVALENT)}
    rows = [row for row in read_table() if row["id"] in args.ids]
    if len(rows) != len(args.ids):
        print("not in the table: " + " ".join(sorted(set(args.ids) - {row["id"] for row in rows})))
        return 1
    status = 0
    for row in rows:
        tree = copy_tree(row, ("rtl",))
        if row["id"] not in equivalent:
            proved, reason = False, "not listed in " + os.path.relpath(EQUIVALENT, ROOT)
        elif apply(row, tree):
            proved, reason = prove(row, tree, equivalent[row["id"]]["method"])
        else:
            proved, reason = False, "line not found"
        shutil.rmtree(tree, ignore_errors=True)
        verdict = "EQUIVALENT" if proved else "NOT PROVED"
        print("%s %s (%s)" % (row["id"], verdict, reason), flush=True)
        status |= 0 if proved else 1
    return status


def main():
    global WORK
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, default=1)
    drawing.add_argument("--under", nargs="*", help="draw only from files under these paths")
    running = commands.add_parser("run")
    running.add_argument("--units", nargs="*")
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--jobs", type=int, default=2)
    proving = commands.add_parser("prove")
    proving.add_argument("--ids", nargs="+", required=True)
    for command in (running, proving):
        command.add_argument("--work", default=WORK, help="folder of the mutated copies")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    WORK = os.path.abspath(args.work)
    if args.command == "prove":
        return prove_only(args)
    if not SIM_BUILD:
        print("SIM_BUILD is not set; run this through make mutants")
        return 1
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
