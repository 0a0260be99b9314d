#!/usr/bin/env python3
"""Gate-level top-level test"""

import argparse
import os
import subprocess
import sys

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SIM = os.path.join(REPO, "tools", "sim")
TB_LIST = "dv/gate/mtm_gate_tb.f"
PASS_LINE = "TEST PASSED"
FAIL_MARK = "TEST FAILED"
KNOWN_LINE = "gate: first cycle after reset, control outputs known"


def parse_args():
    parser = argparse.ArgumentParser(
        description="Run one top-level scenario on the synthesized netlist from unknown state.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", action="append", default=[],
                        help="cell model source, in the order the simulator needs")
    parser.add_argument("--case", required=True, help="scenario folder under dv/tests/cases")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=float, default=3600)
    parser.add_argument("--out", required=True)
    return parser.parse_args()


def main():
    args = parse_args()
    case = os.path.join("dv", "tests", "cases", args.case)
    out = os.path.abspath(args.out)
    netlist = os.path.abspath(args.netlist)
    cells = [os.path.abspath(path) for path in args.cells]

    # Check the inputs
    missing = [path for path in [netlist] + cells if not os.path.isfile(path)]
    missing += [path for path in [os.path.join(REPO, case), os.path.join(REPO, TB_LIST)]
                if not os.path.exists(path)]
    if not cells:
        missing.append("cell models (--cells)")
    if missing:
        print("gatesim: FAIL, missing %s" % " ".join(missing))
        return 1
    os.makedirs(out, exist_ok=True)
    for stale in ("sim.log", "post.log", "out.txt", "counters.txt"):
        if os.path.exists(os.path.join(out, stale)):
            os.remove(os.path.join(out, stale))

    # Run the scenario with every register and RAM word unknown at the start
    log = os.path.join(out, "sim.log")
    command = [SIM, "--root", REPO, "--top", "tb_top", "--seed", str(args.seed),
               "--log", log, "--gate", "--no-random-state", "--timeout", str(args.timeout)]
    for source in cells + [netlist, TB_LIST]:
        command += ["--source", source]
    command += ["--", "+case=" + case, "+seed=%d" % args.seed, "+audit", "+outdir=" + out]
    print("gatesim: %s on %s, log %s" % (args.case, os.path.relpath(netlist),
                                         os.path.relpath(log)), flush=True)
    status = subprocess.call(command, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)

    # Judge the log
    reasons = []
    if status == 124:
        reasons.append("wall-clock limit of %g s reached" % args.timeout)
    elif status != 0:
        reasons.append("simulator exit %d" % status)
    passed = known = False
    summary = []
    if os.path.isfile(log):
        with open(log, errors="replace") as handle:
            for line in handle:
                stripped = line.strip()
                if FAIL_MARK in stripped:
                    reasons.append("testbench reported failure")
                if stripped == PASS_LINE:
                    passed = True
                if stripped.startswith(KNOWN_LINE):
                    known = True
                if stripped.startswith("gate:"):
                    summary.append(stripped)
    else:
        reasons.append("no log")
    if not passed:
        reasons.append("no '%s' line" % PASS_LINE)
    if not known:
        reasons.append("control outputs not shown known after reset")
    for line in summary:
        print(line)

    # Compare with the reference model
    if not reasons:
        post_log = os.path.join(out, "post.log")
        with open(post_log, "w") as handle:
            check = subprocess.call([sys.executable, "dv/model/check.py", case, out],
                                    cwd=REPO, stdout=handle, stderr=subprocess.STDOUT)
        if check != 0:
            reasons.append("reference model check exit %d, see %s" % (
                check, os.path.relpath(post_log)))
        else:
            print("gatesim: reference model check passed")

    if reasons:
        print("gatesim: FAIL, %s" % "; ".join(dict.fromkeys(reasons)))
        return 1
    print("gatesim: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
