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
PROVER = os.path.join(HERE, "prove.py")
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

# Statuses that a survivor may carry
ACCEPTED = ("equivalent", "waived", "known")
MAX_WAIVED = 2


def status_kind(row):
    return row["status"].split(":")[0].strip()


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


def run_proof(row, table, out, timeout):
    """Run the equivalence proof of a row in a job slot; return whether it passed and why"""
    folder = os.path.join(out, row["id"])
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "prove.log")
    command = [sys.executable, PROVER, row["id"], "--table", table,
               "--out", os.path.join(out, "proofs"), "--timeout", str(timeout)]
    start = time.monotonic()
    with run_tests.Slot():
        status = mutants.run_limited(command, log_path, timeout + 900)
    seconds = time.monotonic() - start
    if status is None:
        return False, "no answer within %d s, see %s" % (timeout + 900, os.path.relpath(log_path))
    with open(log_path) as handle:
        verdicts = [line.strip() for line in handle if line.startswith("prove: ")]
    verdict = verdicts[-1] if verdicts else ""
    passed = "prove: PASS %s " % row["id"]
    if status == 0 and verdict.startswith(passed):
        return True, verdict[len(passed):]
    failed = "prove: FAIL %s: " % row["id"]
    reason = (verdict[len(failed):] if verdict.startswith(failed)
              else "no verdict after %.0f s" % seconds)
    return False, "%s (exit %d), see %s" % (reason, status, os.path.relpath(log_path))


def main():
    parser = argparse.ArgumentParser(
        description="Run every mutant of the table and the proofs of its equivalent rows.")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--id", action="append", default=[], help="run only this mutant")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--out", default=os.path.join(REPO, "build", "mutants"))
    parser.add_argument("--proof-timeout", type=int, default=900,
                        help="seconds for the solver or each equivalence check of a proof")
    args = parser.parse_args()
    out = os.path.abspath(args.out)
    table = os.path.abspath(args.table)
    os.makedirs(out, exist_ok=True)

    try:
        table_rows = mutants.read_table(table)
    except mutants.TableError as error:
        print("mutants: %s" % error)
        return 1
    rows = table_rows
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
        missing = sorted(set(args.id) - {row["id"] for row in rows})
        if missing:
            print("mutants: FAIL %s not in the table" % " ".join(missing))
            return 1
    proofs = [row for row in rows if status_kind(row) == "equivalent"]
    print("mutants: %d of the %d rows of %s, %d of them with an equivalence proof"
          % (len(rows), len(table_rows), os.path.relpath(table), len(proofs)), flush=True)
    if not rows:
        print("mutants: FAIL no row to run")
        return 1

    try:
        listed = {test.name: test for test in run_tests.read_list(TEST_LIST)}
    except (OSError, run_tests.ListError) as error:
        print("mutants: %s" % error)
        return 1
    known_tests = set(listed)
    history = run_tests.read_history(os.path.join(REPO, "build", "test", "results.json"))

    def cost(name):
        return run_tests.expected_cost(listed[name], REPO, history) if name in listed else ()

    def baseline(test):
        start = time.monotonic()
        outcome = run_test(REPO, test, os.path.join(out, "baseline", test))
        return test, outcome, time.monotonic() - start

    # Start the proofs, then the baseline runs, longest tests first. Every named test
    # must pass on the unmutated tree before its mutants run.
    tests = sorted({row["test"] for row in rows if row["test"] in known_tests},
                   key=cost, reverse=True)
    print("mutants: %d proofs and a baseline of %d tests, %d jobs"
          % (len(proofs), len(tests), args.jobs), flush=True)
    proved = {}
    baseline_failed = []
    baseline_seconds = {}
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        proof_futures = {pool.submit(run_proof, row, table, out, args.proof_timeout): row["id"]
                         for row in proofs}
        for test, outcome, seconds in pool.map(baseline, tests):
            print("mutants: baseline %s %s, %.0f s" % (test, outcome, seconds), flush=True)
            baseline_seconds[test] = seconds
            if outcome != "PASS":
                baseline_failed.append(test)

        # Run the mutants, the rows of the slowest tests first
        rows_to_run = [row for row in rows if row["test"] not in baseline_failed]
        rows_to_run.sort(key=lambda row: -baseline_seconds.get(row["test"], 0.0))
        print("mutants: running %d mutants" % len(rows_to_run), flush=True)
        futures = {pool.submit(run_mutant, row, out, known_tests): row["id"]
                   for row in rows_to_run}
        count = 0
        for future in concurrent.futures.as_completed(list(futures) + list(proof_futures)):
            if future in proof_futures:
                identifier = proof_futures[future]
                proved[identifier] = future.result()
                print("[proof] %s %s %s" % ("PASS" if proved[identifier][0] else "FAIL",
                                            identifier, proved[identifier][1]), flush=True)
                continue
            result = future.result()
            results.append(result)
            count += 1
            print("[%d/%d] %-9s %s %s:%s (%s, %s) %s" % (
                count, len(rows_to_run), result["outcome"], result["id"], result["file"],
                result["line"], result["unit"], result["kind"], result["detail"]), flush=True)
    results.sort(key=lambda result: result["id"])

    # Write the reports
    with open(os.path.join(out, "report.tsv"), "w") as handle:
        handle.write(mutants.HEADER + "\toutcome\tdetail\tproof\n")
        for result in results:
            proof = proved.get(result["id"])
            handle.write(mutants.format_row(result) + "\t%s\t%s\t%s\n" % (
                result["outcome"], result["detail"],
                "" if proof is None else ("PASS " if proof[0] else "FAIL ") + proof[1]))
    survivors = [result for result in results if result["outcome"] == SURVIVED]
    with open(os.path.join(out, "survivors.txt"), "w") as handle:
        for result in survivors:
            handle.write("%s %s:%s (%s) test %s, status %s\n    old: %s\n    new: %s\n" % (
                result["id"], result["file"], result["line"], result["unit"],
                result["test"], result["status"], result["old"], result["new"]))

    # Judge every row. A survivor passes only with a proof that passed now, a waiver,
    # or a known issue that the README lists.
    failures = []
    for test in baseline_failed:
        skipped = [row["id"] for row in rows if row["test"] == test]
        failures.append("baseline test %s does not pass without a mutant, so %s did not run"
                        % (test, " ".join(skipped)))
    survived = {kind: 0 for kind in ACCEPTED}
    killed = 0
    for result in results:
        kind = status_kind(result)
        proof = proved.get(result["id"])
        if kind == "equivalent" and not proof[0]:
            failures.append("%s proof: %s" % (result["id"], proof[1]))
        if result["outcome"] == KILLED:
            killed += 1
            if kind == "equivalent":
                failures.append("%s is killed by %s, but its status says equivalent"
                                % (result["id"], result["test"]))
        elif result["outcome"] != SURVIVED:
            failures.append("%s %s: %s" % (result["id"], result["outcome"], result["detail"]))
        elif kind not in ACCEPTED:
            failures.append("%s survives %s with status %s" % (
                result["id"], result["test"], result["status"]))
        elif kind != "equivalent" or proof[0]:
            survived[kind] += 1
    waived = [row["id"] for row in table_rows if status_kind(row) == "waived"]
    if len(waived) > MAX_WAIVED:
        failures.append("%d rows waived (%s), at most %d allowed"
                        % (len(waived), " ".join(waived), MAX_WAIVED))

    for result in survivors:
        print("survivor: %s %s:%s (%s, status %s) %s -> %s" % (
            result["id"], result["file"], result["line"], result["test"], result["status"],
            result["old"], result["new"]))
    for failure in failures:
        print("mutants: FAIL %s" % failure)
    print("mutants: reports in %s" % os.path.relpath(out))
    print("mutants: %d rows, %d killed, %d survived (%d equivalent proved, %d waived, %d known), "
          "%d failed" % (len(rows), killed, sum(survived.values()), survived["equivalent"],
                         survived["waived"], survived["known"], len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
