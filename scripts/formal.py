#!/usr/bin/env python3
"""Run the formal proofs listed in dv/formal/proofs.txt and print one line each."""

import argparse
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


def read_list(path):
    proofs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) not in (3, 4):
            sys.exit(f"{path}:{number}: expected name, sby file, task and optional folder")
        name, sby, task = fields[:3]
        folder = fields[3] if len(fields) == 4 else "."
        proofs.append((name, sby, task, folder))
    return proofs


def options(sby_path, task):
    """Mode and depth of one task, from the [options] section."""
    found = {}
    section = None
    for line in sby_path.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if section != "[options]" or not line or line.startswith("#"):
            continue
        match = re.match(r"(?:(\w+):\s*)?(\w+)\s+(\S+)", line)
        if not match:
            continue
        prefix, key, value = match.groups()
        if prefix is None or prefix == task:
            found[key] = value
    return found.get("mode", "?"), found.get("depth", "?")


def run(proof, build, timeout):
    name, sby, task, folder = proof
    cwd = ROOT / folder
    sby_path = cwd / sby
    mode, depth = options(sby_path, task)
    work = build / name
    command = ["sby", "-f", "-d", str(work), sby]
    if task != "-":
        command.append(task)
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=cwd, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        match = re.search(r"DONE \((\w+), rc=\d+\)", output)
        status = match.group(1) if match else "ERROR"
        if result.returncode != 0 and status == "PASS":
            status = "ERROR"
    except subprocess.TimeoutExpired:
        status = "TIMEOUT"
    seconds = time.monotonic() - start
    return name, mode, depth, status, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--list", default="dv/formal/proofs.txt")
    parser.add_argument("names", nargs="*", help="run only these proofs")
    args = parser.parse_args()

    proofs = read_list(ROOT / args.list)
    if args.names:
        unknown = set(args.names) - {proof[0] for proof in proofs}
        if unknown:
            sys.exit(f"unknown proofs: {' '.join(sorted(unknown))}")
        proofs = [proof for proof in proofs if proof[0] in args.names]
    build = (Path(args.build) / "formal").resolve()
    build.mkdir(parents=True, exist_ok=True)

    failed = 0
    print(f"{'proof':28} {'mode':6} {'depth':>5} {'result':8} {'seconds':>8}", flush=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, mode, depth, status, seconds in pool.map(
                lambda proof: run(proof, build, args.timeout), proofs):
            print(f"{name:28} {mode:6} {depth:>5} {status:8} {seconds:8.1f}", flush=True)
            if status != "PASS":
                failed += 1
    if failed:
        print(f"{failed} of {len(proofs)} proofs did not pass; logs in {build}")
        return 1
    print(f"all {len(proofs)} proofs passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
