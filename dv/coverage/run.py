#!/usr/bin/env python3
"""Line and branch coverage of the RTL under Verilator"""

import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(REPO, "dv"))
sys.path.insert(0, os.path.join(REPO, "dv", "lint"))
import filelist  # noqa: E402
import run_tests  # noqa: E402

COVERAGE_SLOWDOWN = 3
WALL_BACKSTOP = 4


def limit_cpu(seconds):
    """Set the CPU-time limit of this process (SIGXCPU, then SIGKILL 30 s later)"""
    resource.setrlimit(resource.RLIMIT_CPU, (seconds, seconds + 30))

VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
# Compile the models at -O1 rather than Verilator's -Os. With coverage counters in
# every branch, -Os took several times as long on the top-level and scheduler
# testbenches, far more than the runs gain from it.
OPT_FAST = os.environ.get("COVERAGE_OPT_FAST", "-O1")
# Compile through ccache where it is installed. Every build compiles the same
# Verilator runtime, which costs a small testbench four times its own model.
CCACHE = shutil.which("ccache")
POINT = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile(r"\x01([a-z]+)\x02([^\x01]*)")


def read_skips(path):
    """Tests left out of the coverage run, each with its reason"""
    skips = {}
    with open(path) as handle:
        for line_number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            name, _, reason = text.partition(" ")
            if not reason.strip():
                raise SystemExit("%s:%d: %s has no reason" % (path, line_number, name))
            skips[name] = reason.strip()
    return skips


def read_exclusions(path):
    """RTL lines whose points are not counted, each with its reason"""
    exclusions = {}
    with open(path) as handle:
        for line_number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            where, _, reason = text.partition(" ")
            source, _, lines = where.rpartition(":")
            first, _, last = lines.partition("-")
            last = last or first
            if not source or not first.isdigit() or not last.isdigit() or not reason.strip():
                raise SystemExit("%s:%d: expected 'file:line[-line] reason'"
                                 % (path, line_number))
            exclusions[(source, int(first), int(last))] = reason.strip()
    return exclusions


def excluded(exclusions, source, line):
    for key in exclusions:
        if key[0] == source and key[1] <= line <= key[2]:
            return key
    return None


def verilator_command(test, folder, width):
    command = [VERILATOR, "--binary", "--timing", "--assert", "--coverage-line",
               "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique", "-j", str(width),
               "-MAKEFLAGS", "OPT_FAST=" + OPT_FAST,
               "--top-module", test.top, "--Mdir", folder, "-o", "sim"]
    if CCACHE:
        command += ["-MAKEFLAGS", "OBJCACHE=" + CCACHE]
    for source in test.sources:
        command += ["-f", source] if source.endswith(".f") else [source]
    for define in test.defines:
        command.append("+define+" + define)
    for param in test.params:
        command.append("-G" + param)
    return command


def build(tests, folder, width):
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "build.log")

    # Take one shared slot, and as many more up to the width as are free now. The
    # compile keeps its width, so that the model is split into that many files.
    slots = [run_tests.Slot()]
    slots[0].take()
    while len(slots) < width:
        slot = run_tests.Slot()
        if not slot.take(wait=False):
            break
        slots.append(slot)

    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            status, cpu_seconds = run_tests.run_command(
                verilator_command(tests[0], folder, width), cwd=REPO, stdout=handle,
                stderr=subprocess.STDOUT)
    finally:
        for slot in slots:
            slot.give_back()
    return status == 0, log, time.monotonic() - start, cpu_seconds


def source_size(test):
    """Bytes of the sources of a build, which rank the builds by their compile time"""
    size = 0
    for source in test.sources:
        if source.endswith(".f"):
            sources, _, _ = filelist.expand(source, REPO)
        else:
            sources = [source]
        for path in sources:
            path = os.path.join(REPO, path)
            if os.path.isfile(path):
                size += os.path.getsize(path)
    return size


class Scheduler:
    """Runs tasks on a fixed number of job slots, the waiting task of highest rank first"""

    def __init__(self, slots):
        self.slots = slots
        self.free = slots
        self.waiting = []
        self.running = {}
        self.pool = concurrent.futures.ThreadPoolExecutor(slots)

    def add(self, rank, width, kind, function, *arguments):
        self.waiting.append((rank, min(width, self.slots), kind, function, arguments))
        self.waiting.sort(key=lambda task: task[0], reverse=True)

    def finished(self):
        """Start what fits, then wait for one task and return (kind, result)"""
        while self.waiting and self.waiting[0][1] <= self.free:
            rank, width, kind, function, arguments = self.waiting.pop(0)
            self.free -= width
            self.running[self.pool.submit(function, *arguments)] = (width, kind)
        if not self.running:
            return None
        done, _ = concurrent.futures.wait(self.running,
                                          return_when=concurrent.futures.FIRST_COMPLETED)
        future = done.pop()
        width, kind = self.running.pop(future)
        self.free += width
        return kind, future.result()


def run(test, binary):
    with run_tests.Slot():
        return run_in_slot(test, binary)


def run_in_slot(test, binary):
    os.makedirs(test.folder, exist_ok=True)
    log = os.path.join(test.folder, "sim.log")
    data = os.path.join(test.folder, "coverage.dat")
    for stale in (log, data):
        if os.path.exists(stale):
            os.remove(stale)
    command = [binary, "+verilator+seed+%d" % test.seed, "+verilator+rand+reset+2",
               "+verilator+coverage+file+" + data]
    command += test.plusargs + ["+outdir=" + test.folder]
    # Limit the run by its own CPU time, three times the simulator's limit because the
    # coverage build runs slower. A loaded machine stretches the wall clock but not the
    # CPU time, so only a run that truly spins too long ends here. The wall-clock
    # backstop catches a run that sleeps without using the CPU.
    cpu_limit = int(test.timeout * COVERAGE_SLOWDOWN)
    start = time.monotonic()
    expired = threading.Event()

    def stop():
        expired.set()
        process.kill()

    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=REPO, stdout=handle,
                                   stderr=subprocess.STDOUT,
                                   preexec_fn=lambda: limit_cpu(cpu_limit))
        timer = threading.Timer(cpu_limit * WALL_BACKSTOP, stop)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
    process.returncode = status = os.waitstatus_to_exitcode(status)
    test.seconds = time.monotonic() - start
    test.cpu_seconds = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        test.outcome = "TIMEOUT"
        test.detail = "wall-clock backstop of %d s" % (cpu_limit * WALL_BACKSTOP)
        return test
    if status in (-signal.SIGXCPU, -signal.SIGKILL) and test.cpu_seconds >= cpu_limit:
        test.outcome, test.detail = "TIMEOUT", "CPU-time limit of %d s" % cpu_limit
        return test
    reason = run_tests.judge_log(log)
    if status != 0:
        reason = "exit %d" % status + ("; " + reason if reason else "")
    if not reason and test.post:
        reason = run_tests.run_post(test, REPO, log)
    if not reason and not os.path.isfile(data):
        reason = "no coverage file"
    test.outcome = "FAIL" if reason else "PASS"
    test.detail = reason
    return test


def read_points(path):
    """Coverage points of one data file as {key: (fields, count)}"""
    points = {}
    with open(path, errors="replace") as handle:
        for raw in handle:
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                continue
            key, count = match.group(1), int(match.group(2))
            points[key] = (dict(FIELD.findall(key)), count)
    return points


def by_location(points):
    """Fold the points of every instance of a module into one point per place"""
    folded = {}
    for fields, count in points.values():
        key = (fields.get("f", ""), fields.get("l", ""), fields.get("n", ""),
               fields.get("page", "").split("/")[0], fields.get("o", ""))
        previous = folded.get(key)
        folded[key] = (fields, count + (previous[1] if previous else 0))
    return folded


def summarize(merged, exclusions, report):
    files = {}
    user_missed = []
    used_exclusions = set()
    for fields, count in by_location(merged).values():
        source = fields.get("f", "")
        kind = fields.get("page", "").split("/")[0]
        if kind == "v_user":
            if count == 0:
                user_missed.append("%s:%s %s" % (source, fields.get("l", "?"),
                                                 fields.get("o", "")))
            continue
        if not source.startswith("rtl/") or kind not in ("v_line", "v_branch"):
            continue
        line = int(fields.get("l", "0"))
        rule = excluded(exclusions, source, line)
        if rule:
            used_exclusions.add(rule)
            continue
        entry = files.setdefault(source, {"v_line": [0, 0], "v_branch": [0, 0],
                                          "missed": []})
        entry[kind][1] += 1
        if count:
            entry[kind][0] += 1
        else:
            entry["missed"].append("%d %s" % (line, kind[2:]))

    totals = {"v_line": [0, 0], "v_branch": [0, 0]}
    with open(report, "w") as handle:
        handle.write("%-40s %16s %16s\n" % ("file", "lines", "branches"))
        for source in sorted(files):
            entry = files[source]
            cells = []
            for kind in ("v_line", "v_branch"):
                hit, total = entry[kind]
                totals[kind][0] += hit
                totals[kind][1] += total
                cells.append("%5d/%-5d %5.1f%%" % (hit, total, 100.0 * hit / total)
                             if total else "%16s" % "-")
            handle.write("%-40s %s %s\n" % (source, cells[0], cells[1]))
        for source in sorted(files):
            for missed in sorted(files[source]["missed"], key=lambda text: int(text.split()[0])):
                handle.write("missed %s:%s\n" % (source, missed))
        for item in user_missed:
            handle.write("cover point not hit: %s\n" % item)
        for source, first, last in sorted(set(exclusions) - used_exclusions):
            handle.write("exclusion matches no point: %s:%d-%d\n" % (source, first, last))
    return totals, user_missed, sorted(set(exclusions) - used_exclusions)


def main():
    parser = argparse.ArgumentParser(description="Measure line and branch coverage.")
    parser.add_argument("--out", default=os.path.join(REPO, "build", "coverage"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--only", action="append", default=[])
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--history", default=os.path.join(REPO, "build", "test", "results.json"),
                        help="results file of an earlier test run, whose times order the runs")
    parser.add_argument("--first", action="append", default=[],
                        help="start this test's run ahead of the others (repeatable, in order)")
    args = parser.parse_args()

    out = os.path.abspath(args.out)
    history = run_tests.read_history(args.history)
    if CCACHE:
        os.environ.setdefault("CCACHE_DIR", os.path.join(REPO, "build", "ccache"))
        print("coverage: compiling through %s, cache in %s" % (
            CCACHE, os.path.relpath(os.environ["CCACHE_DIR"], os.getcwd())), flush=True)
    skips = read_skips(os.path.join(HERE, "skip.txt"))
    exclusions = read_exclusions(os.path.join(HERE, "exclusions.txt"))
    tests = [test for test in run_tests.read_list(os.path.join(REPO, "dv", "tests.list"))
             if test.status == "pass"]
    unknown = sorted(set(skips) - {test.name for test in tests})
    if unknown:
        print("coverage: skip.txt names tests that are not passing tests: %s"
              % ", ".join(unknown))
        return 1
    stray = sorted(set(args.first) - {test.name for test in tests})
    if stray:
        print("coverage: no passing test to start first is named %s" % ", ".join(stray))
    if args.only:
        tests = [test for test in tests if test.name in args.only]
    for name, reason in sorted(skips.items()):
        print("coverage: left out %s (%s)" % (name, reason))
    tests = [test for test in tests if test.name not in skips]
    if os.path.isdir(out):
        shutil.rmtree(out)
    for test in tests:
        test.folder = os.path.join(out, "run", test.name)

    # Build every distinct testbench once, largest sources first. The largest takes
    # every slot because its compile is the longest step of the run, and the next
    # takes two. The rest compile into one file each and take one slot. Builds go
    # ahead of tests, and the tests of a build start as soon as it is ready.
    builds = {}
    for test in tests:
        builds.setdefault(test.build_key(), []).append(test)
    sizes = {key: source_size(members[0]) for key, members in builds.items()}
    order = sorted(builds, key=lambda key: (sizes[key], len(builds[key])), reverse=True)
    print("coverage: %d tests in %d builds, %d jobs" % (len(tests), len(builds), args.jobs),
          flush=True)
    start = time.monotonic()
    folders = {key: os.path.join(out, "build", "%02d_%s" % (index, builds[key][0].top))
               for index, key in enumerate(order)}
    scheduler = Scheduler(max(1, args.jobs))
    # Under CI the shared slots limit the jobs, so every build counts as one here
    for index, key in enumerate(order):
        width = args.jobs if index == 0 else 2 if index == 1 else 1
        scheduler.add((1, sizes[key]), 1 if run_tests.SLOTS else width, "build",
                      lambda key, width: (key, build(builds[key], folders[key], width)),
                      key, width)
    failed = []
    runnable = []
    build_cpu = run_cpu = 0.0
    while True:
        result = scheduler.finished()
        if result is None:
            break
        kind, value = result
        if kind == "build":
            key, (ok, log, seconds, cpu_seconds) = value
            build_cpu += cpu_seconds
            members = builds[key]
            names = ", ".join(test.name for test in members[:3])
            if len(members) > 3:
                names += " and %d more" % (len(members) - 3)
            print("coverage: build %s of %s: %s (%.0f s, %.0f s CPU)" % (
                os.path.basename(folders[key]), names, "ok" if ok else "FAILED, " + log,
                seconds, cpu_seconds), flush=True)
            if not ok:
                failed += members
                continue
            binary = os.path.join(folders[key], "sim")
            for test in members:
                runnable.append(test)
                if test.name in args.first:
                    cost = (3, len(args.first) - args.first.index(test.name))
                else:
                    cost = run_tests.expected_cost(test, REPO, history)
                scheduler.add((0, cost), 1, "run", run, test, binary)
            continue
        test = value
        run_cpu += test.cpu_seconds
        print("coverage: %-5s %s (%.1f s, %.1f s CPU)%s" % (
            test.outcome, test.name, test.seconds, test.cpu_seconds,
            ": " + test.detail if test.detail else ""), flush=True)
        if test.outcome != "PASS":
            failed.append(test)

    print("coverage: builds took %.0f s CPU and runs %.0f s CPU, %.0f s so far" % (
        build_cpu, run_cpu, time.monotonic() - start), flush=True)

    # Merge and count
    data = [os.path.join(test.folder, "coverage.dat") for test in runnable
            if test.outcome == "PASS"]
    merged_path = os.path.join(out, "merged.dat")
    if not data:
        print("coverage: no coverage data")
        return 1
    status = subprocess.call([VERILATOR_COVERAGE, "--write", merged_path] + data,
                             stdout=subprocess.DEVNULL)
    if status != 0 or not os.path.isfile(merged_path):
        print("coverage: merging the data failed")
        return 1
    report = os.path.join(out, "report.txt")
    totals, user_missed, stale = summarize(read_points(merged_path), exclusions, report)
    line_hit, line_total = totals["v_line"]
    branch_hit, branch_total = totals["v_branch"]
    if not line_total or not branch_total:
        print("coverage: no RTL line or branch point found")
        return 1
    line_pct = 100.0 * line_hit / line_total
    branch_pct = 100.0 * branch_hit / branch_total
    print("coverage: lines %d/%d (%.1f%%), branches %d/%d (%.1f%%), %d cover points missed, "
          "%.0f s, report %s" % (line_hit, line_total, line_pct, branch_hit, branch_total,
                                 branch_pct, len(user_missed), time.monotonic() - start,
                                 os.path.relpath(report, os.getcwd())))
    problems = []
    if failed:
        problems.append("%d tests failed or did not build" % len(failed))
    if line_pct < args.target:
        problems.append("lines below %.0f%%" % args.target)
    if branch_pct < args.target:
        problems.append("branches below %.0f%%" % args.target)
    if user_missed:
        problems.append("%d cover points not hit" % len(user_missed))
    if stale:
        problems.append("%d exclusions match no point" % len(stale))
    print("coverage: %s" % ("FAIL, " + "; ".join(problems) if problems else "PASS"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
