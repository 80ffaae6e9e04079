#!/usr/bin/env python3
"""Read the log of gatesyn lint and decide the elaboration check."""

import argparse
import os
import re
import sys

# Lines that gatesyn lint writes
HEADER = re.compile(r"^generated-by: gatesyn ")
MESSAGE = re.compile(r"^(Note|Warning|ERROR): \[([A-Z]+-\d+)\] (.*)$")

# Findings that fail the check. Every ERROR fails too, and other warnings are
# printed but pass.
FORBIDDEN = re.compile(r"latch|loop|no driver|not driven|undriven|more than one driver"
                       r"|multiple drivers|several drivers", re.IGNORECASE)

# Notes that only describe the run
BENIGN_NOTES = {"BASE-008", "BASE-009"}

# Lists that --lists must write
REPORTS = ["latch.txt", "init.txt", "seq.txt", "unlike.txt"]


def load_waivers(path):
    """Each waiver line: CODE, a regular expression on the message, and a reason."""
    waivers = []
    if not os.path.isfile(path):
        return waivers
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3:
            sys.exit("%s:%d: a waiver needs a code, a pattern and a reason" % (path, number))
        waivers.append((words[0], re.compile(words[1]), words[2]))
    return waivers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log", required=True)
    parser.add_argument("--rc", required=True)
    parser.add_argument("--lists", required=True)
    parser.add_argument("--waivers", required=True)
    args = parser.parse_args()

    problems = []
    if not os.path.isfile(args.log):
        print("elab: FAIL, no log %s" % args.log)
        return 1
    log = open(args.log).read().splitlines()
    rc = open(args.rc).read().strip() if os.path.isfile(args.rc) else "missing"
    if rc != "0":
        problems.append("exit code %s" % rc)
    if not any(HEADER.match(line) for line in log):
        problems.append("no header line, so the log is not from the tool")

    waivers = load_waivers(args.waivers)
    waived = []
    others = []
    for line in log:
        if HEADER.match(line):
            continue
        match = MESSAGE.match(line)
        if not match:
            problems.append("unparsed line: " + line)
            continue
        level, code, text = match.groups()
        if level == "Note" and code in BENIGN_NOTES:
            continue
        if level == "ERROR" or FORBIDDEN.search(text):
            problems.append(line)
            continue
        reason = next((w[2] for w in waivers if w[0] == code and w[1].search(text)), None)
        if reason:
            waived.append("%s (waived: %s)" % (line, reason))
        else:
            others.append(line)

    latch_path = os.path.join(args.lists, "latch.txt")
    for report in REPORTS:
        if not os.path.isfile(os.path.join(args.lists, report)):
            problems.append("missing report " + report)
    if os.path.isfile(latch_path) and open(latch_path).read().strip():
        problems.append("latches listed in " + latch_path)

    for line in waived:
        print("elab: " + line)
    for line in others:
        print("elab: other warning, does not fail the check: " + line)
    for problem in problems:
        print("elab: " + problem)
    if problems:
        print("elab: FAIL, %d problems, %d other warnings (log %s)"
              % (len(problems), len(others), args.log))
        return 1
    print("elab: pass, %d log lines read, %d other warnings, %d waived"
          % (len(log), len(others), len(waived)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
