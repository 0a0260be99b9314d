#!/usr/bin/env python3
"""Regression runner"""

import argparse
import concurrent.futures
import fcntl
import json
import os
import re
import shlex
import subprocess
import sys
import threading
import time

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SIM = os.path.join(REPO, "tools", "sim")
PASS_LINE = "TEST PASSED"
FAIL_MARK = "TEST FAILED"
STATUSES = ("pass", "known")
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")
DEFAULT_TIMEOUT = 300


SLOTS = os.environ.get("CI_SLOTS", "")


class ListError(Exception):
    pass


class Slot:
    """One of the job slots that the stages of a CI run share

    CI_SLOTS names a folder with one file a slot, and a job holds its slot by an
    exclusive lock on the file. The kernel drops the lock when the holder exits,
    however it exits, so a stage that dies gives its slots back. Without CI_SLOTS
    every job runs at once, as --jobs allows.
    """

    def __init__(self):
        self.handle = None

    def take(self, wait=True):
        """Lock a free slot, waiting for one unless told not to; True once held"""
        if not SLOTS:
            return True
        names = sorted(os.listdir(SLOTS))
        while True:
            for name in names:
                handle = open(os.path.join(SLOTS, name), "a")
                try:
                    fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                except BlockingIOError:
                    handle.close()
                    continue
                self.handle = handle
                return True
            if not wait:
                return False
            time.sleep(0.5)

    def give_back(self):
        if self.handle:
            self.handle.close()
            self.handle = None

    def __enter__(self):
        self.take()
        return self

    def __exit__(self, *details):
        self.give_back()


class Test:
    def __init__(self, line_number):
        self.line_number = line_number
        self.name = ""
        self.sources = []
        self.top = ""
        self.seed = 1
        self.status = "pass"
        self.plusargs = []
        self.defines = []
        self.params = []
        self.random_part = ""
        self.timeout = DEFAULT_TIMEOUT
        self.post = ""
        self.outcome = ""
        self.detail = ""
        self.seconds = 0.0
        self.cpu_seconds = 0.0
        self.folder = ""

    def build_key(self):
        return (tuple(self.sources), self.top, tuple(self.defines),
                tuple(self.params))


def parse_line(text, line_number):
    test = Test(line_number)

    # Split off the post-run check, which takes the rest of the line
    post_match = re.search(r"(^|\s)post=", text)
    if post_match:
        test.post = text[post_match.end():].strip()
        text = text[:post_match.start()]
        if not test.post:
            raise ListError("empty post= command")

    words = shlex.split(text)
    if len(words) < 5:
        raise ListError("expected name, sources, top, seed and status")
    test.name, sources, test.top, seed, test.status = words[:5]
    if not NAME_PATTERN.match(test.name):
        raise ListError("test name %r has characters other than "
                        "letters, digits, '_', '.' and '-'" % test.name)
    test.sources = [source for source in sources.split(",") if source]
    try:
        test.seed = int(seed, 0)
    except ValueError:
        raise ListError("seed %r is not an integer" % seed)
    if test.status not in STATUSES:
        raise ListError("status %r is neither 'pass' nor 'known'" % test.status)

    for word in words[5:]:
        if word.startswith("+"):
            test.plusargs.append(word)
            continue
        key, _, value = word.partition("=")
        if not value:
            raise ListError("option %r has no value" % word)
        if key == "dut":
            test.random_part = value
        elif key == "define":
            test.defines.append(value)
        elif key == "param":
            test.params.append(value)
        elif key == "timeout":
            test.timeout = float(value)
        else:
            raise ListError("unknown option %r" % key)
    return test


def read_list(path):
    tests = []
    seen = {}
    with open(path) as handle:
        for line_number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            try:
                test = parse_line(text, line_number)
            except (ListError, ValueError) as error:
                raise ListError("%s:%d: %s" % (path, line_number, error))
            if test.name in seen:
                raise ListError("%s:%d: test %s is already defined on line %d"
                                % (path, line_number, test.name, seen[test.name]))
            seen[test.name] = line_number
            tests.append(test)
    return tests


def sim_command(test, root, log, build_only=False):
    command = [SIM, "--root", root, "--top", test.top, "--seed", str(test.seed),
               "--log", log]
    for source in test.sources:
        command += ["--source", source]
    for define in test.defines:
        command += ["--define", define]
    for param in test.params:
        command += ["--param", param]
    if build_only:
        return command + ["--build-only"]
    if test.random_part:
        command += ["--random-part", test.random_part]
    command += ["--timeout", str(test.timeout), "--"]
    command += test.plusargs + ["+outdir=" + test.folder]
    return command


def case_bytes(test, root):
    """Bytes of the scenario files that a test reads through +case="""
    size = 0
    for plusarg in test.plusargs:
        if not plusarg.startswith("+case="):
            continue
        folder = os.path.join(root, plusarg[len("+case="):])
        if os.path.isdir(folder):
            size += sum(os.path.getsize(os.path.join(folder, entry))
                        for entry in os.listdir(folder))
    return size


def read_history(path):
    """Seconds that each test took in an earlier run, from its results file"""
    try:
        with open(path) as handle:
            rows = json.load(handle)
        return {row["name"]: float(row["seconds"]) for row in rows
                if row.get("outcome") == "PASS"}
    except (OSError, ValueError, TypeError, KeyError):
        return {}


def expected_cost(test, root, history):
    """Sort key that puts the longest tests first

    An earlier run's time ranks a test where there is one. Without it, the unit tests
    go first, because a few of them run as long as the larger top-level scenarios
    while all of them together take little. The top-level tests follow, largest
    scenario first, which tracks their run time.
    """
    if test.name in history:
        return (2, history[test.name])
    size = case_bytes(test, root)
    if not size:
        return (1, test.timeout)
    return (0, size)


def run_command(command, **options):
    """Run a command and return (exit status, CPU seconds of it and its children)"""
    process = subprocess.Popen(command, **options)
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def check_build(tests, root, folder):
    """Elaborate one build and return (ok, log path)"""
    index = sorted(test.name for test in tests)[0]
    log = os.path.join(folder, "build_%s.log" % index)
    command = sim_command(tests[0], root, log, build_only=True)
    with Slot():
        status = subprocess.call(command, stdout=subprocess.DEVNULL,
                                 stderr=subprocess.STDOUT)
    return status == 0, log


def judge_log(log):
    """Return the failure reason of a simulation log, or an empty string"""
    if not os.path.isfile(log):
        return "no log"
    passed = False
    with open(log, errors="replace") as handle:
        for line in handle:
            stripped = line.strip()
            if FAIL_MARK in stripped:
                return "testbench reported failure"
            if stripped == PASS_LINE:
                passed = True
    return "" if passed else "no '%s' line" % PASS_LINE


def run_post(test, root, log):
    values = {"name": test.name, "dir": test.folder, "log": log,
              "seed": str(test.seed)}
    command = test.post
    for key, value in values.items():
        command = command.replace("{%s}" % key, value)
    environment = dict(os.environ)
    environment.update(TEST_NAME=test.name, TEST_DIR=test.folder,
                       TEST_LOG=log, TEST_SEED=str(test.seed))
    venv = os.path.join(REPO, "build", "venv", "bin")
    if os.path.isdir(venv):
        environment["PATH"] = venv + os.pathsep + environment["PATH"]
    post_log = os.path.join(test.folder, "post.log")
    with open(post_log, "w") as handle:
        handle.write("# %s\n" % command)
        handle.flush()
        try:
            status = subprocess.call(["bash", "-c", command], cwd=root,
                                     stdout=handle, stderr=subprocess.STDOUT,
                                     env=environment, timeout=test.timeout)
        except subprocess.TimeoutExpired:
            return "post check timed out"
    return "" if status == 0 else "post check exit %d" % status


def run_test(test, root):
    with Slot():
        return run_test_in_slot(test, root)


def run_test_in_slot(test, root):
    os.makedirs(test.folder, exist_ok=True)
    log = os.path.join(test.folder, "sim.log")
    if os.path.exists(log):
        os.remove(log)
    start = time.monotonic()
    status, test.cpu_seconds = run_command(sim_command(test, root, log),
                                           stdout=subprocess.DEVNULL,
                                           stderr=subprocess.STDOUT)
    test.seconds = time.monotonic() - start
    if status < 0:
        status = 128 - status

    # Classify the run
    if status == 124:
        test.outcome, test.detail = "TIMEOUT", "wall-clock limit of %g s" % test.timeout
    elif status >= 128:
        test.outcome, test.detail = "CRASH", "simulator ended by signal %d" % (status - 128)
    elif not os.path.isfile(log):
        test.outcome, test.detail = "FAIL", "no log"
    else:
        reason = judge_log(log)
        if status != 0:
            reason = "simulator exit %d" % status + ("; " + reason if reason else "")
        if not reason and test.post:
            reason = run_post(test, root, log)
        test.outcome = "FAIL" if reason else "PASS"
        test.detail = reason
    return test


def relative(path):
    return os.path.relpath(path, os.getcwd())


def main():
    parser = argparse.ArgumentParser(description="Run the tests of a test list.")
    parser.add_argument("--root", default=REPO,
                        help="tree that the sources are read from")
    parser.add_argument("--list", default="",
                        help="test list; ROOT/dv/tests.list by default")
    parser.add_argument("--out", default=os.path.join(REPO, "build", "test"))
    parser.add_argument("--only", action="append", default=[],
                        help="run only this test (repeatable)")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--results", default="",
                        help="JSON results file; OUT/results.json by default")
    parser.add_argument("--history", default="",
                        help="results file of an earlier run, whose times order the "
                             "tests; the results file by default")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    out = os.path.abspath(args.out)
    test_list = args.list or os.path.join(root, "dv", "tests.list")
    try:
        tests = read_list(test_list)
    except (OSError, ListError) as error:
        print("run_tests: %s" % error)
        print("0 passed, 1 failed")
        return 1
    if args.only:
        missing = sorted(set(args.only) - {test.name for test in tests})
        if missing:
            print("run_tests: not in %s: %s" % (relative(test_list), ", ".join(missing)))
            print("0 passed, 1 failed")
            return 1
        tests = [test for test in tests if test.name in args.only]
    if not tests:
        print("run_tests: %s holds no test" % relative(test_list))
        print("0 passed, 1 failed")
        return 1
    for test in tests:
        test.folder = os.path.join(out, test.name)
    os.makedirs(out, exist_ok=True)
    results = args.results or os.path.join(out, "results.json")
    history = read_history(args.history or results)

    # Elaborate every distinct build once
    builds = {}
    for test in tests:
        builds.setdefault(test.build_key(), []).append(test)
    print("run_tests: %d tests in %d builds, %d jobs" % (len(tests), len(builds), args.jobs),
          flush=True)
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        checks = {key: pool.submit(check_build, members, root, out)
                  for key, members in builds.items()}
        runnable = []
        for key, members in builds.items():
            ok, log = checks[key].result()
            if ok:
                runnable += members
                continue
            print("run_tests: build of %s failed, see %s"
                  % (", ".join(test.name for test in members), relative(log)), flush=True)
            for test in members:
                test.outcome, test.detail = "NOBUILD", "build failed: " + relative(log)

    # Run the tests and report each as it ends
    lock = threading.Lock()
    width = len(str(len(tests)))
    finished = []

    def report(test):
        with lock:
            finished.append(test)
            mark = test.outcome
            if test.status == "known" and test.outcome != "PASS":
                mark += "*"
            line = "[%*d/%d] %-8s %s (seed %d, %.1f s, %.1f s CPU)" % (
                width, len(finished), len(tests), mark, test.name, test.seed, test.seconds,
                test.cpu_seconds)
            if test.detail:
                line += ": " + test.detail
            print(line, flush=True)

    for test in tests:
        if test.outcome:
            report(test)
    # Start the longest tests first so that none of them is left to run alone at the end
    runnable.sort(key=lambda test: expected_cost(test, root, history), reverse=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_test, test, root) for test in runnable]
        for future in concurrent.futures.as_completed(futures):
            report(future.result())

    # Summarize
    passed = [test for test in tests if test.outcome == "PASS"]
    failed = [test for test in tests if test.outcome != "PASS" and test.status == "pass"]
    known = [test for test in tests if test.outcome != "PASS" and test.status == "known"]
    fixed = [test for test in passed if test.status == "known"]
    with open(results, "w") as handle:
        json.dump([{"name": test.name, "status": test.status, "outcome": test.outcome,
                    "detail": test.detail, "seconds": round(test.seconds, 2),
                    "cpu_seconds": round(test.cpu_seconds, 2),
                    "seed": test.seed, "folder": test.folder} for test in tests],
                  handle, indent=1)
    print("run_tests: %.0f s wall, %.0f s CPU in the tests, results in %s" % (
        time.monotonic() - start, sum(test.cpu_seconds for test in tests), relative(results)))
    for test in failed:
        print("failed: %s (%s), logs in %s" % (test.name, test.detail, relative(test.folder)))
    for test in known:
        print("known issue: %s (%s)" % (test.name, test.detail))
    for test in fixed:
        print("known issue now passes: %s" % test.name)
    if known:
        print("%d known" % len(known))
    print("%d passed, %d failed" % (len(passed), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
