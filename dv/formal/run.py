#!/usr/bin/env python3
"""Formal proof runner"""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

FORMAL = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(FORMAL))
DEFAULT_LIMIT = 600
sys.path.insert(0, os.path.join(REPO, "dv"))
import run_tests  # noqa: E402


class Proof:
    def __init__(self, path):
        self.path = path
        self.name = os.path.splitext(os.path.basename(path))[0]
        self.mode = ""
        self.depth = 0
        self.result = ""
        self.passed = False
        self.seconds = 0.0
        self.folder = ""
        self.known = ""


def read_options(proof):
    # Read the [options] section, which sby writes as plain "key value" lines
    section = ""
    with open(proof.path) as handle:
        for line in handle:
            text = line.strip()
            if text.startswith("# known:"):
                proof.known = text[len("# known:"):].strip()
            elif text.startswith("["):
                section = text.strip("[]").split()[0]
            elif section == "options" and text and not text.startswith("#"):
                key, _, value = text.partition(" ")
                if key == "mode":
                    proof.mode = value.strip()
                elif key == "depth":
                    proof.depth = int(value.strip())
    if proof.mode not in ("bmc", "prove", "cover"):
        raise ValueError("%s: mode must be bmc, prove or cover" % proof.path)


def find_proofs(names):
    proofs = []
    for unit in sorted(os.listdir(FORMAL)):
        folder = os.path.join(FORMAL, unit)
        if not os.path.isdir(folder):
            continue
        for entry in sorted(os.listdir(folder)):
            if entry.endswith(".sby"):
                proof = Proof(os.path.join(folder, entry))
                if not names or proof.name in names:
                    proofs.append(proof)
    return proofs


def read_history(path):
    """Seconds that each proof took in an earlier run, from its summary"""
    history = {}
    try:
        with open(path) as handle:
            for line in handle:
                match = re.match(r"^(\S+)\s.*\((\d+) s\)$", line.strip())
                if match:
                    history[match.group(1)] = int(match.group(2))
    except OSError:
        pass
    return history


def describe_failure(log_text, folder):
    # Name the first failed assertion and its step, and point at the trace
    match = re.search(r"failed assertion \S+ at (\S+) step (\d+)", log_text)
    trace = os.path.join(folder, "engine_0", "trace.vcd")
    if match:
        return "FAILED: assertion %s at step %s, trace %s" % (
            match.group(1), match.group(2), os.path.relpath(trace, REPO))
    return "FAILED: see %s" % os.path.relpath(os.path.join(folder, "logfile.txt"), REPO)


def run_proof(proof, out, limit):
    with run_tests.Slot():
        return run_proof_in_slot(proof, out, limit)


def run_proof_in_slot(proof, out, limit):
    proof.folder = os.path.join(out, proof.name)
    command = ["sby", "-f", "-d", proof.folder, os.path.basename(proof.path)]
    print("formal: start %s" % proof.name, flush=True)
    start = time.time()
    # Stop the solvers with sby at the limit, because they would run on beside the
    # next proofs
    process = subprocess.Popen(command, cwd=os.path.dirname(proof.path),
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace", start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        proof.seconds = time.time() - start
        proof.result = "UNDECIDED: over the %d s limit" % limit
        write_log(proof, output)
        return proof
    proof.seconds = time.time() - start
    write_log(proof, output)

    status = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    status = status[-1] if status else "ERROR"
    if status == "PASS" and process.returncode == 0:
        proof.passed = True
        if proof.mode == "prove":
            proof.result = "proved (unbounded, induction depth %d)" % proof.depth
        elif proof.mode == "cover":
            proof.result = "every cover reached within depth %d" % proof.depth
        else:
            proof.result = "passed (bounded, depth %d)" % proof.depth
    elif status == "FAIL" and proof.mode == "cover":
        missed = re.findall(r"[Uu]nreached cover statement at \S+ (\S+)", output)
        proof.result = "FAILED: cover %s not reached within depth %d" % (
            ", ".join(missed) or "?", proof.depth)
    elif status == "FAIL":
        proof.result = describe_failure(output, proof.folder)
    elif status in ("UNKNOWN", "TIMEOUT"):
        proof.result = "UNDECIDED: the engines ended without an answer (%s)" % status
    else:
        proof.result = "ERROR: sby ended with %s, see %s" % (
            status, os.path.relpath(proof.folder + ".log", REPO))
    return proof


def write_log(proof, output):
    with open(proof.folder + ".log", "w") as handle:
        handle.write(output)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(REPO, "build", "formal"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--limit", type=int, default=DEFAULT_LIMIT,
                        help="wall-clock seconds for one proof")
    parser.add_argument("--only", action="append", default=[],
                        help="run this proof (the .sby name without extension)")
    parser.add_argument("--first", action="append", default=[],
                        help="start this proof ahead of the others (repeatable, in order)")
    arguments = parser.parse_args()

    out = os.path.abspath(arguments.out)
    os.makedirs(out, exist_ok=True)
    proofs = find_proofs(arguments.only)
    if not proofs:
        print("formal: no proof found")
        return 1
    for proof in proofs:
        read_options(proof)

    # Start the longest proofs first: those named by --first, then the rest by their
    # time in the last summary, so that no long proof is left to run alone at the end
    history = read_history(os.path.join(out, "summary.txt"))
    stray = sorted(set(arguments.first) - {proof.name for proof in find_proofs([])})
    if stray:
        print("formal: no proof to start first is named %s" % ", ".join(stray))
    order = sorted(proofs, key=lambda proof: history.get(proof.name, 0), reverse=True)
    order.sort(key=lambda proof: arguments.first.index(proof.name)
               if proof.name in arguments.first else len(arguments.first))

    # Run the proofs side by side and report each as it ends
    print("formal: %d proofs, %d jobs" % (len(proofs), arguments.jobs), flush=True)
    jobs = max(1, arguments.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = []
        for proof in order:
            futures.append(pool.submit(run_proof, proof, out, arguments.limit))
        for future in concurrent.futures.as_completed(futures):
            proof = future.result()
            print("formal: %-16s %s in %.0f s" % (proof.name, proof.result, proof.seconds),
                  flush=True)

    # Write the summary in a fixed order
    lines = ["%-16s %s (%.0f s)" % (proof.name, proof.result, proof.seconds) for proof in proofs]
    with open(os.path.join(out, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    # A proof marked known in its .sby reports its outcome but does not fail the run,
    # as a known test does; the README's known-issues list carries each one
    known = [proof for proof in proofs if not proof.passed and proof.known]
    failed = [proof for proof in proofs if not proof.passed and not proof.known]
    for proof in known:
        print("formal: known %s: %s" % (proof.name, proof.known))
    print("formal: %d passed, %d failed, %d known" % (
        len(proofs) - len(failed) - len(known), len(failed), len(known)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
