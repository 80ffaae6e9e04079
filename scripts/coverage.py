#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL from the coverage runs."""

import argparse
import collections
import fnmatch
import glob
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(folder):
    """Counts of every point over all runs, keyed by source position, not by
    instance, so a line is hit when any instance in any test hits it."""
    counts = collections.defaultdict(int)
    files = sorted(glob.glob(os.path.join(folder, "*.dat*")))
    for path in files:
        with open(path, errors="replace") as handle:
            header = handle.readline()
            if not header.startswith("# SystemC::Coverage"):
                raise ValueError("%s is not a coverage file" % path)
            for line in handle:
                match = POINT.match(line.rstrip("\n"))
                if not match:
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                              if "\x02" in item)
                key = (os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT),
                       int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                       fields.get("o", ""), fields.get("page", ""))
                counts[key] += int(match.group(2))
    return files, counts


def read_exclusions(path):
    """Excluded files or lines, each with its reason."""
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                raise ValueError("%s:%d: exclusion without a reason" % (path, number))
            place = words[0]
            file_name, _, lines = place.partition(":")
            span = None
            if lines:
                first, _, last = lines.partition("-")
                span = (int(first), int(last or first))
            rules.append((file_name, span, words[1], [0]))
    return rules


def excluded(rules, file_name, line):
    for rule in rules:
        pattern, span, _, used = rule
        if not fnmatch.fnmatch(file_name, pattern):
            continue
        if span is None or span[0] <= line <= span[1]:
            used[0] += 1
            return True
    return False


def read_known(path, doc):
    """Misses that the known-issues list describes: 'line', 'branch' or a cover
    point's name, then the reason."""
    known = {}
    if not path or not os.path.isfile(path):
        return known
    text = open(doc).read() if os.path.isfile(doc) else ""
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                raise ValueError("%s: %s has no reason" % (path, words[0]))
            if words[0] not in ("line", "branch") and words[0] not in text:
                raise ValueError("%s: %s is not in %s" % (path, words[0], doc))
            known[words[0]] = words[1]
    return known


def planned_cover_points(doc):
    """Names of the cover points in the test plan's table (``csl_cov_...``)."""
    with open(doc) as handle:
        return sorted(set(re.findall(r"``(cov_[a-z0-9_]+)``", handle.read())))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="folder of the runs' coverage files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="document with the cover point table")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--known", default="", help="misses listed as known issues")
    parser.add_argument("--issues", default="doc/known_issues.rst")
    parser.add_argument("--report", required=True, help="report to write")
    args = parser.parse_args()

    files, counts = read_points(args.dir)
    if not files:
        print("FAIL coverage: no coverage file in %s" % args.dir)
        return 1
    rules = read_exclusions(args.exclusions)
    known = read_known(args.known, os.path.join(ROOT, args.issues))

    totals = {"line": [0, 0], "branch": [0, 0]}
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = collections.defaultdict(list)
    covers = collections.defaultdict(int)
    for (file_name, line, _, kind, comment, page), count in counts.items():
        if page.startswith("v_user"):
            name = comment.split(".")[-1] or page.split("/")[-1]
            covers[name] += count
            continue
        if kind not in totals or not file_name.startswith("rtl/"):
            continue
        if excluded(rules, file_name, line):
            continue
        for bucket in (totals[kind], per_file[file_name][kind]):
            bucket[1] += 1
            bucket[0] += count > 0
        if count == 0:
            missed[file_name].append("%d %s %s" % (line, kind, comment))

    planned = planned_cover_points(args.plan)
    status = 0
    lines = ["Coverage of the RTL over %d coverage files" % len(files), ""]

    def miss(name, text):
        """A miss fails the target unless the known-issues list holds it."""
        nonlocal status
        if name in known:
            lines.append("  KNOWN MISS %s; known issue: %s" % (text, known[name]))
        else:
            lines.append("  MISS %s" % text)
            status = 1

    for kind in ("line", "branch"):
        hit, total = totals[kind]
        percent = 100.0 * hit / total if total else 0.0
        lines.append("%s coverage: %d of %d points, %.1f%% (minimum %.0f%%)"
                     % (kind, hit, total, percent, args.minimum))
        if total == 0:
            lines.append("  MISS no %s points" % kind)
            status = 1
        elif percent < args.minimum:
            miss(kind, "%s coverage below %.0f%%" % (kind, args.minimum))
        elif kind in known:
            lines.append("  %s is listed as a known miss and now meets the minimum" % kind)
    lines.append("")
    lines.append("cover points of the test plan:")
    if not planned:
        lines.append("  none found in %s" % args.plan)
        status = 1
    for name in planned:
        count = covers.get(name)
        if count is None:
            lines.append("  %s: not in the build" % name)
            status = 1
        else:
            lines.append("  %s: %d" % (name, count))
            if count == 0:
                miss(name, "%s never hit" % name)
    unused = [rule for rule in rules if rule[3][0] == 0]
    for rule in unused:
        lines.append("exclusion matched nothing: %s" % rule[0])
    lines.append("")
    lines.append("per file (line hit/total, branch hit/total):")
    for file_name in sorted(per_file):
        entry = per_file[file_name]
        lines.append("  %s: %d/%d, %d/%d" % (file_name, entry["line"][0], entry["line"][1],
                                            entry["branch"][0], entry["branch"][1]))
    lines.append("")
    lines.append("missed points:")
    for file_name in sorted(missed):
        for point in missed[file_name]:
            lines.append("  %s:%s" % (file_name, point))

    with open(args.report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    head = lines[: lines.index("per file (line hit/total, branch hit/total):")]
    print("\n".join(head))
    print("report: %s" % args.report)
    print("coverage %s" % ("met" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
