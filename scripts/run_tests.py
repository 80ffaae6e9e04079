#!/usr/bin/env python3
"""Build and run the unit tests and the top-level tests."""

import argparse
import concurrent.futures
import glob
import os
import shlex
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
INCLUDE_DIRS = ["include", "dv/tb", "dv/model", "dv/siggen", "dv/tests"]
MACRO_MODELS = ["dv/macros/csl_macro_pkg.sv", "dv/macros/csl_sram_model.sv",
                "dv/macros/csl_regfile_model.sv"]
# Unit builds that may run at once; each uses every job, set in main()
BUILD_SLOTS = threading.Semaphore(1)


def read_lines(path):
    """Non-empty lines of a list file, without comments."""
    lines = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                lines.append(line)
    return lines


def file_list(path):
    """Entries of a .f file, without // comments."""
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line:
                entries.append(line)
    return entries


# Process groups of the commands now running
RUNNING = set()
RUNNING_LOCK = threading.Lock()


def kill_group(group):
    try:
        os.killpg(group, signal.SIGKILL)
    except ProcessLookupError:
        pass


def stop_on_signal(number, frame):
    # Each command runs in its own session and misses the terminal's or the CI's signal,
    # so its group is killed here. The exit is immediate because the worker threads would
    # otherwise go on to start the tests still queued.
    with RUNNING_LOCK:
        for group in list(RUNNING):
            kill_group(group)
        print("stopped by signal %d" % number, flush=True)
        os._exit(128 + number)


def run(command, log_path, timeout, cwd=ROOT, coverage=None):
    """Run a command into a log; returns (ok, reason). With coverage, the run
    writes its coverage counters to that file."""
    env = None
    if coverage:
        env = dict(os.environ, CSL_COVERAGE_FILE=coverage)
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        # Kill the whole process group on a time-out, because killing the build command
        # alone leaves make and the compilers below it running.
        with RUNNING_LOCK:
            try:
                process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                           stdin=subprocess.DEVNULL, env=env, start_new_session=True)
            except OSError as error:
                return False, str(error)
            RUNNING.add(process.pid)
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_group(process.pid)
            process.wait()
            return False, "timed out after %d s" % timeout
        finally:
            with RUNNING_LOCK:
                RUNNING.discard(process.pid)
    if returncode != 0:
        return False, "exit code %d" % returncode
    return True, ""


def include_flags():
    flags = []
    for folder in INCLUDE_DIRS:
        flags += ["-CFLAGS", "-I" + os.path.join(ROOT, folder)]
    return flags


def macro_files(listed):
    """Macro models the simulator needs beside a unit's own list, unless it names its own."""
    models = MACRO_MODELS + sorted(glob.glob("dv/macros/fake*.sv", root_dir=ROOT))
    listed_names = {os.path.basename(entry) for entry in listed}
    return [model for model in models if os.path.basename(model) not in listed_names]


class Results:

    def __init__(self):
        self.passed = []
        self.failed = []
        self.known = []

    def record(self, name, ok, reason, log, known_reason=None):
        if ok:
            self.passed.append(name)
            note = " (listed as a known failure, now passes)" if known_reason else ""
            print("PASS %s%s" % (name, note), flush=True)
        elif known_reason is not None:
            self.known.append(name)
            print("KNOWN FAILURE %s: %s (%s); known issue: %s" % (name, reason, log, known_reason),
                  flush=True)
        else:
            self.failed.append(name)
            print("FAIL %s: %s (%s)" % (name, reason, log), flush=True)


def unit_test(folder, args, results, known, extra=None, tag=""):
    name = os.path.basename(folder.rstrip("/"))
    label = "unit/" + name + (" " + " ".join(extra) if extra else "")
    out = os.path.join(args.build, "unit", name + tag)
    os.makedirs(out, exist_ok=True)
    build_log = os.path.join(out, "build.log")
    run_log = os.path.join(out, "run.log")

    top_path = os.path.join(folder, "TOP")
    if not os.path.isfile(top_path):
        results.record(label, False, "no TOP file", folder)
        return
    top = open(top_path).read().strip()
    # Absolute paths, so that __FILE__ in a harness names its folder whatever
    # folder the simulator compiles from
    harness = sorted(glob.glob(os.path.join(ROOT, folder, "*.cpp")))
    testbench = os.path.join(folder, "tb.sv")
    start = time.time()

    if top == "none":
        # C++ only, built with the model and the signal generator
        if not os.path.isfile(os.path.join(folder, "tb.cpp")):
            results.record(label, False, "TOP is none but there is no tb.cpp", folder)
            return
        sources = harness + sorted(glob.glob("dv/model/*.cpp", root_dir=ROOT))
        sources += sorted(glob.glob("dv/siggen/*.cpp", root_dir=ROOT))
        binary = os.path.join(out, "tb")
        command = [args.cxx, "-std=c++17", "-O2", "-o", binary]
        command += ["-I" + os.path.join(ROOT, folder_name) for folder_name in INCLUDE_DIRS]
        command += [os.path.join(ROOT, source) for source in sources]
    else:
        list_path = os.path.join(folder, "files.f")
        if not os.path.isfile(list_path):
            results.record(label, False, "no files.f", folder)
            return
        listed = file_list(list_path)
        command = shlex.split(args.sim) + ["--top-module", top, "-Mdir", out, "-o", "tb"]
        command += ["-f", list_path] + macro_files(listed)
        if os.path.isfile(testbench):
            command += shlex.split(args.sim_sv) + [testbench]
        elif os.path.isfile(os.path.join(folder, "tb.cpp")):
            command += shlex.split(args.sim_cpp) + include_flags() + harness
            # C++ sources from outside the folder, such as the model and the signal generator
            sources_path = os.path.join(folder, "sources.f")
            if os.path.isfile(sources_path):
                command += [os.path.join(ROOT, source) for source in file_list(sources_path)]
        else:
            results.record(label, False, "neither tb.cpp nor tb.sv", folder)
            return
        binary = os.path.join(out, "tb")

    with BUILD_SLOTS:
        ok, reason = run(command, build_log, args.build_timeout)
    if not ok:
        results.record(label, False, "build " + reason, build_log, known.get(label))
        return
    coverage = coverage_file(args, "unit_" + name + tag)
    plusargs = list(args.plusargs)
    if coverage and os.path.isfile(testbench):
        # An SV testbench's own main writes the counters where this plusarg says
        plusargs.append("+verilator+coverage+file+" + coverage)
    ok, reason = run([os.path.abspath(binary)] + (extra or []) + plusargs, run_log,
                     args.run_timeout, coverage=coverage)
    results.record(label, ok, reason or "", run_log, known.get(label))
    print("  %s took %.1f s" % (label, time.time() - start), flush=True)


def coverage_file(args, name):
    """Coverage file of one run, or None outside the coverage build."""
    if not args.coverage:
        return None
    os.makedirs(args.coverage, exist_ok=True)
    return os.path.join(args.coverage, name + ".dat")


def known_failures(results):
    """Known failures with their reasons; each must be in doc/known_issues.rst.
    A line is a name and its reason, or a whole run label, a tab and the reason."""
    path = os.path.join(ROOT, "dv/tests/known_failures.txt")
    known = {}
    if not os.path.isfile(path):
        return known
    doc_path = os.path.join(ROOT, "doc/known_issues.rst")
    doc = open(doc_path).read() if os.path.isfile(doc_path) else ""
    for line in read_lines(path):
        if "\t" in line:
            words = [word.strip() for word in line.split("\t", 1)]
        else:
            words = line.split(None, 1)
        reason = words[1] if len(words) > 1 else ""
        if not reason:
            results.record("known_failures.txt " + words[0], False, "no reason given", path)
            continue
        if words[0] not in doc:
            results.record("known_failures.txt " + words[0], False,
                           "not described in doc/known_issues.rst", path)
            continue
        known[words[0]] = reason
    return known


def top_tests(args, results, known, pool):
    """Build the top level, then give its runs to the pool; returns their futures."""
    list_path = os.path.join(ROOT, args.list)
    test_sources = sorted(glob.glob("dv/tests/*.cpp", root_dir=ROOT))
    if not os.path.isfile(list_path) or not test_sources:
        print("SKIPPED top-level tests: dv/tests/tests.txt or dv/tests/*.cpp does not exist yet "
              "(this is not a pass)", flush=True)
        return []
    tests = read_lines(list_path)
    if args.tests:
        listed = {line.split()[0] for line in tests}
        for name in args.tests.split():
            if name != "none" and name not in listed:
                results.record("top/" + name, False, "not in " + args.list, list_path)
        tests = [line for line in tests if line.split()[0] in args.tests.split()]
    if not tests:
        print("SKIPPED top-level tests: dv/tests/tests.txt lists no test (this is not a pass)",
              flush=True)
        return []

    out = os.path.join(args.build, args.top_folder)
    os.makedirs(out, exist_ok=True)
    build_log = os.path.join(out, "build.log")
    sources = []
    for folder in ("dv/tb", "dv/model", "dv/siggen", "dv/tests"):
        sources += sorted(glob.glob(folder + "/*.cpp", root_dir=ROOT))
    command = shlex.split(args.top_sim or args.sim) + ["--top-module", "csl_baseband", "-Mdir", out, "-o", "csl_tb"]
    command += ["-f", "rtl/csl_baseband_sim.f"] + shlex.split(args.sim_cpp) + include_flags()
    command += [os.path.join(ROOT, source) for source in sources]
    threads = []
    if args.threads:
        threads = ["--threads", str(args.threads)]
        command += threads
    start = time.time()
    ok, reason = run(command, build_log, args.build_timeout)
    print("  top-level build took %.1f s" % (time.time() - start), flush=True)
    if not ok:
        for line in tests:
            name = line.split()[0]
            results.record("top/" + name, False, "build " + reason, build_log,
                           known.get(line, known.get(name)))
        return []

    binary = os.path.abspath(os.path.join(out, "csl_tb"))

    def run_one(index, line):
        words = line.split()
        log = os.path.join(out, "%03d_%s.log" % (index, words[0]))
        ok, reason = run([binary, "--test", words[0]] + words[1:] + threads + args.plusargs, log,
                         args.run_timeout, coverage=coverage_file(args, "%03d_%s" % (index, words[0])))
        results.record("top/" + line, ok, reason, log, known.get(line, known.get(words[0])))

    return [pool.submit(run_one, index, line) for index, line in enumerate(tests)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build", help="build folder")
    parser.add_argument("--sim", required=True, help="simulator build command with its options")
    parser.add_argument("--sim-cpp", required=True, help="options for a C++ harness")
    parser.add_argument("--sim-sv", required=True, help="options for an SV testbench")
    parser.add_argument("--cxx", default="g++")
    parser.add_argument("--jobs", type=int, default=2, help="top-level tests run at once")
    parser.add_argument("--units", default="", help="unit test folders to run (default all)")
    parser.add_argument("--no-top", action="store_true", help="leave out the top-level tests")
    parser.add_argument("--tests", default="", help="top-level tests to run (default all)")
    parser.add_argument("--list", default="dv/tests/tests.txt", help="list of top-level tests")
    parser.add_argument("--top-folder", default="tb", help="folder of the top-level build under --build")
    parser.add_argument("--top-sim", default="", help="build command of the top level, if not --sim")
    parser.add_argument("--threads", type=int, default=0,
                        help="simulation threads of the top-level build and its runs (default: none given)")
    parser.add_argument("--no-units", action="store_true", help="leave out the unit tests")
    parser.add_argument("--unit-list", default="",
                        help="list of unit runs, a folder name and its arguments a line")
    parser.add_argument("--ram-seed", default="", help="seed of the RAM models' start contents")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="extra plusarg for every test binary, for example +long")
    parser.add_argument("--coverage", default="",
                        help="folder for the coverage counters of every run (coverage build only)")
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--run-timeout", type=int, default=600)
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    args.coverage = os.path.abspath(args.coverage) if args.coverage else ""
    args.plusargs = ["+csl_ram_seed=" + args.ram_seed] if args.ram_seed else []
    args.plusargs += args.plusarg

    results = Results()
    wanted = args.units.split()
    folders = sorted(path for path in glob.glob(os.path.join(ROOT, "dv/unit/*")) if os.path.isdir(path))
    if wanted:
        missing = [name for name in wanted if not os.path.isdir(os.path.join(ROOT, "dv/unit", name))]
        for name in missing:
            results.record("unit/" + name, False, "no such folder", "dv/unit")
        folders = [path for path in folders if os.path.basename(path) in wanted]
    if (args.tests and not wanted) or args.no_units:
        folders = []
    # Unit tests are listed as unit/<name>
    known = known_failures(results)
    # Unit builds run two at a time on four jobs or more, since each uses every
    # job; unit runs and top-level runs take one job each from a shared pool
    global BUILD_SLOTS
    BUILD_SLOTS = threading.Semaphore(max(1, args.jobs // 4))
    runs = [(os.path.relpath(folder, ROOT), None, "") for folder in folders]
    if args.unit_list:
        for index, line in enumerate(read_lines(os.path.join(ROOT, args.unit_list))):
            words = line.split()
            if not os.path.isdir(os.path.join(ROOT, "dv/unit", words[0])):
                results.record("unit/" + line, False, "no such folder", args.unit_list)
                continue
            runs.append((os.path.join("dv/unit", words[0]), words[1:], "_long%d" % index))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(unit_test, folder, args, results, known, extra, tag)
                   for folder, extra, tag in runs]
        if args.no_top or (wanted and not args.tests):
            print("SKIPPED top-level tests: not asked for", flush=True)
        else:
            futures += top_tests(args, results, known, pool)
        for future in futures:
            future.result()

    total = len(results.passed) + len(results.failed) + len(results.known)
    if results.known:
        print("known failures: " + " ".join(results.known))
    if results.failed:
        print("unexpected failures: " + " ".join(results.failed))
    summary = "%d passed, %d failed" % (len(results.passed), len(results.failed) + len(results.known))
    os.makedirs(args.build, exist_ok=True)
    with open(os.path.join(args.build, "test_summary.txt"), "w") as handle:
        handle.write(summary + "\n")
    print(summary)
    if total == 0:
        print("no test ran", file=sys.stderr)
        return 1
    return 1 if results.failed else 0


if __name__ == "__main__":
    signal.signal(signal.SIGINT, stop_on_signal)
    signal.signal(signal.SIGTERM, stop_on_signal)
    sys.exit(main())
