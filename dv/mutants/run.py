#!/usr/bin/env python3
"""Mutation run"""

import argparse
import concurrent.futures
import json
import os
import shutil
import subprocess
import sys
import time

import mutants

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))
RUNNER = os.path.join(REPO, "dv", "run_tests.py")
TEST_LIST = os.path.join(REPO, "dv", "tests.list")
sys.path.insert(0, os.path.join(REPO, "dv"))
import run_tests  # noqa: E402

# Outcomes of the test against a mutant
KILLED = "killed"
SURVIVED = "survived"
NO_BUILD = "no build"
TIMEOUT = "timeout"
LINE_GONE = "line gone"
NO_TEST = "no test"


def run_test(root, test, out):
    """Run one test of the list in a tree and return its runner outcome"""
    results = os.path.join(out, "results.json")
    if os.path.exists(results):
        os.remove(results)
    command = [sys.executable, RUNNER, "--root", root, "--list", TEST_LIST, "--only", test,
               "--out", out, "--jobs", "1", "--results", results]
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "runner.log"), "w") as handle:
        subprocess.call(command, stdout=handle, stderr=subprocess.STDOUT)
    try:
        with open(results) as handle:
            return json.load(handle)[0]["outcome"]
    except (OSError, ValueError, IndexError, KeyError):
        return "MISSING"


def make_tree(row, folder):
    """Copy the RTL into folder, apply the mutant, and link the rest of the repository"""
    tree = os.path.join(folder, "tree")
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    shutil.copytree(os.path.join(REPO, "rtl"), os.path.join(tree, "rtl"))
    for entry in os.listdir(REPO):
        if entry not in ("rtl", "build", ".git"):
            os.symlink(os.path.join(REPO, entry), os.path.join(tree, entry))

    path = os.path.join(tree, row["file"])
    if not row["file"].startswith("rtl/") or not os.path.isfile(path):
        return tree, -1
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = mutants.locate(lines, row)
    if index < 0:
        return tree, -1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return tree, index + 1


def run_mutant(row, out, known_tests):
    folder = os.path.join(out, row["id"])
    os.makedirs(folder, exist_ok=True)
    start = time.monotonic()
    result = dict(row)
    if row["test"] not in known_tests:
        result.update(outcome=NO_TEST, detail="test %r is not in the list" % row["test"])
        return result
    tree, line = make_tree(row, folder)
    if line < 0:
        result.update(outcome=LINE_GONE, detail="%s:%s no longer reads %r"
                      % (row["file"], row["line"], row["old"]))
        return result
    outcome = run_test(tree, row["test"], os.path.join(folder, "test"))
    result["outcome"] = {"PASS": SURVIVED, "NOBUILD": NO_BUILD, "TIMEOUT": TIMEOUT,
                         "FAIL": KILLED, "CRASH": KILLED}.get(outcome, outcome)
    result["detail"] = "applied at line %d, %.0f s" % (line, time.monotonic() - start)
    if result["outcome"] == KILLED:
        shutil.rmtree(tree, ignore_errors=True)
    return result


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the enabled units.")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--units", default=os.path.join(HERE, "enabled_units.txt"),
                        help="file naming the units whose mutants run")
    parser.add_argument("--all", action="store_true", help="run every unit's mutants")
    parser.add_argument("--id", action="append", default=[], help="run only this mutant")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--out", default=os.path.join(REPO, "build", "mutants"))
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    os.makedirs(out, exist_ok=True)

    try:
        rows = mutants.read_table(args.table)
    except mutants.TableError as error:
        print("mutants: %s" % error)
        return 1
    units = mutants.read_units(args.units)
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    elif not args.all:
        rows = [row for row in rows if row["unit"] in units]
    print("mutants: %d rows in the table, enabled units: %s"
          % (len(mutants.read_table(args.table)), " ".join(units) or "none"), flush=True)
    if not rows:
        print("mutants: no mutant selected, nothing to run")
        return 0

    # Every named test must pass on the unmutated tree first
    try:
        known_tests = {test.name for test in run_tests.read_list(TEST_LIST)}
    except (OSError, run_tests.ListError) as error:
        print("mutants: %s" % error)
        return 1
    listed = {test.name: test for test in run_tests.read_list(TEST_LIST)}
    history = run_tests.read_history(os.path.join(REPO, "build", "test", "results.json"))

    def cost(name):
        return run_tests.expected_cost(listed[name], REPO, history) if name in listed else ()

    # Start the longest tests first, as the regression does
    tests = sorted({row["test"] for row in rows if row["test"] in known_tests},
                   key=cost, reverse=True)
    print("mutants: baseline of %d tests" % len(tests), flush=True)
    baseline_failed = []
    baseline_seconds = {}

    def baseline(test):
        start = time.monotonic()
        outcome = run_test(REPO, test, os.path.join(out, "baseline", test))
        return test, outcome, time.monotonic() - start

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test, outcome, seconds in pool.map(baseline, tests):
            print("mutants: baseline %s %s, %.0f s" % (test, outcome, seconds), flush=True)
            baseline_seconds[test] = seconds
            if outcome != "PASS":
                baseline_failed.append(test)

    # Start the rows of the slowest tests first, so that no long run is left for the end
    rows_to_run = [row for row in rows if row["test"] not in baseline_failed]
    rows_to_run.sort(key=lambda row: -baseline_seconds.get(row["test"], 0.0))

    # Run the mutants
    results = []
    print("mutants: running %d mutants, %d jobs" % (len(rows_to_run), args.jobs), flush=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_mutant, row, out, known_tests) for row in rows_to_run]
        for count, future in enumerate(concurrent.futures.as_completed(futures), 1):
            result = future.result()
            results.append(result)
            print("[%d/%d] %-9s %s %s:%s (%s, %s) %s" % (
                count, len(rows_to_run), result["outcome"], result["id"], result["file"],
                result["line"], result["unit"], result["kind"], result["detail"]), flush=True)
    results.sort(key=lambda result: result["id"])

    # Write the reports
    with open(os.path.join(out, "report.tsv"), "w") as handle:
        handle.write(mutants.HEADER + "\toutcome\tdetail\n")
        for result in results:
            handle.write(mutants.format_row(result) + "\t%s\t%s\n"
                         % (result["outcome"], result["detail"]))
    survivors = [result for result in results if result["outcome"] == SURVIVED]
    with open(os.path.join(out, "survivors.txt"), "w") as handle:
        for result in survivors:
            handle.write("%s %s:%s (%s) test %s, status %s\n    old: %s\n    new: %s\n" % (
                result["id"], result["file"], result["line"], result["unit"],
                result["test"], result["status"], result["old"], result["new"]))

    # Judge: a survivor fails unless its row is waived, proved equivalent, or a known
    # issue that the README lists; at most two rows of the table may be waived
    accepted = ("waived", "equivalent", "known")
    waived = [result["id"] for result in results
              if result["status"].split(":")[0].strip() == "waived"]
    if len(waived) > 2:
        print("mutants: FAIL %d rows waived (%s), at most 2 allowed"
              % (len(waived), " ".join(waived)))
    blocking = [result for result in results
                if result["outcome"] != KILLED
                and not (result["outcome"] == SURVIVED
                         and result["status"].split(":")[0].strip() in accepted)]
    counts = {}
    for result in results:
        counts[result["outcome"]] = counts.get(result["outcome"], 0) + 1
    print("mutants: %s" % ", ".join("%d %s" % (number, outcome)
                                    for outcome, number in sorted(counts.items())))
    for test in baseline_failed:
        print("mutants: FAIL baseline test %s does not pass without a mutant" % test)
    for result in survivors:
        print("survivor: %s %s:%s (%s, status %s) %s -> %s" % (
            result["id"], result["file"], result["line"], result["test"], result["status"],
            result["old"], result["new"]))
    for result in blocking:
        if result["outcome"] != SURVIVED:
            print("mutants: %s %s: %s" % (result["id"], result["outcome"], result["detail"]))
    print("mutants: reports in %s" % os.path.relpath(out))
    return 1 if blocking or baseline_failed or len(waived) > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
