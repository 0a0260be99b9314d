#!/usr/bin/env python3
# Performance table of a test run

import argparse
import os
import re
import sys

# Tests of each pattern of the specification's Performance section
PATTERNS = [
    ("10 Gb/s, 128 to 9,216 bytes", ["top_rate_128", "top_rate_129", "top_rate_129_seed2",
                                     "top_rate_256", "top_rate_1500", "top_rate_9216",
                                     "top_rate_mix"]),
    ("9.8 Mpps, one queue", ["top_mpps_queue_drr", "top_mpps_queue_strict"]),
    ("16 Mpps, DRR classes", ["top_mpps_drr_classes", "top_mpps_drr_classes_seed2"]),
    ("16 Mpps, random queues", ["top_mpps_random_queues", "top_mpps_random_queues_seed2",
                                "top_mpps_random_queues_b", "top_mpps_random_queues_c"]),
    ("16 Mpps, 32-beam group", ["top_mpps_group", "top_mpps_group_seed2"]),
    ("16 Mpps, beam rate commits", ["top_mpps_commit", "top_mpps_commit_seed2",
                                    "top_mpps_commit_rounds", "top_mpps_commit_rounds_seed2"]),
    ("16 Mpps, beam rate commits, one class", [
        "top_mpps_commit_class0", "top_mpps_commit_class0_seed2", "top_mpps_commit_class2",
        "top_mpps_commit_class2_seed2", "top_mpps_commit_class3", "top_mpps_commit_class4",
        "top_mpps_commit_class5", "top_mpps_commit_class6", "top_mpps_commit_class7"]),
    ("16 Mpps, beams, no commit", ["top_mpps_beams", "top_mpps_beams_seed2"]),
]

NUMBER = r"[0-9]+(?:\.[0-9]+)?"
FIGURE = re.compile(r"^check: (?P<check>rate|pktrate)(?P<where>(?: beam [0-9]+| queue [0-9]+)*): "
                    r"(?P<figure>%s) (?P<unit>Mpps|Gbps) over (?P<packets>[0-9]+) packets "
                    r"\(cycles (?P<first>[0-9]+) to (?P<last>[0-9]+)\), target (?P<target>%s) "
                    r"(?P=unit)(?:, resolution %s%%)?$" % (NUMBER, NUMBER, NUMBER))
DIFFERENCE = "check: difference: "
VERDICTS = ("TEST PASSED", "TEST FAILED")


class ParseError(Exception):
    pass


def read_figures(folder, test):
    """Rows of one test's check log: (measure, figure, unit, target, passed)"""
    path = os.path.join(folder, test, "post.log")
    if not os.path.isfile(path):
        raise ParseError("%s: no check log %s" % (test, path))

    # Refuse a check log left from an earlier run, since a failed simulation runs no check
    simulation = os.path.join(folder, test, "sim.log")
    if not os.path.isfile(simulation) or os.path.getmtime(simulation) > os.path.getmtime(path):
        raise ParseError("%s: no simulation log, or the check log is older than it" % test)
    with open(path, errors="replace") as handle:
        lines = [line.rstrip("\n") for line in handle]

    # Require the check to have run to its verdict
    if not lines or lines[-1] not in VERDICTS:
        raise ParseError("%s: the check log does not end with a verdict" % test)

    # Take each figure once, failed when the check listed it as a difference
    failed = set(line[len(DIFFERENCE):] for line in lines if line.startswith(DIFFERENCE))
    rows = []
    seen = set()
    for line in lines:
        if line.startswith(DIFFERENCE) or not re.match(r"^check: (rate|pktrate)\b", line):
            continue
        match = FIGURE.match(line)
        if not match:
            raise ParseError("%s: cannot read the line '%s'" % (test, line))
        text = line[len("check: "):]
        if text in seen:
            continue
        seen.add(text)
        measure = match.group("check") + match.group("where")
        measure += ", cycles %s-%s" % (match.group("first"), match.group("last"))
        rows.append((measure, float(match.group("figure")), match.group("unit"),
                     float(match.group("target")), text not in failed))
    if not rows:
        raise ParseError("%s: no rate figure in %s" % (test, path))
    return rows


def main():
    parser = argparse.ArgumentParser(
        description="Print the measured rates of a run of the Performance tests against "
                    "their targets. Exits 1 when a log is missing or cannot be read, "
                    "whatever the figures, after printing the rest.")
    parser.add_argument("run", help="output folder of dv/run_tests.py (one folder a test)")
    parser.add_argument("tests", nargs="*", help="tests to show (default: every Performance test)")
    options = parser.parse_args()

    if options.tests:
        groups = [("", options.tests)]
    else:
        groups = PATTERNS
    count = sum(len(tests) for _, tests in groups)
    print("perf_table: %d tests in %s" % (count, options.run))

    # Read every log, keeping a row for each one that cannot be read
    rows = []
    passed = figures = 0
    errors = []
    for pattern, tests in groups:
        for test in tests:
            try:
                found = read_figures(options.run, test)
            except ParseError as error:
                errors.append(str(error))
                rows.append((pattern, test, "no figure", "-", "-", "ERROR"))
                continue
            for measure, figure, unit, target, met in found:
                rows.append((pattern, test, measure, "%.4f %s" % (figure, unit),
                             "%g %s" % (target, unit), "pass" if met else "FAIL"))
                figures += 1
                passed += met

    # Print one row per figure
    header = ("Pattern", "Test", "Check, first beats", "Figure", "Target", "Result")
    widths = [max(len(str(row[column])) for row in [header] + rows)
              for column in range(len(header))]
    rule = "  ".join("-" * width for width in widths)
    print(rule)
    for row in [header] + rows:
        print("  ".join(str(word).ljust(width) for word, width in zip(row, widths)).rstrip())
        if row is header:
            print(rule)
    print(rule)
    print("perf_table: %d of %d figures meet their targets" % (passed, figures))
    for error in errors:
        print("perf_table: error: %s" % error)
    if errors:
        print("perf_table: %d of %d logs could not be read" % (len(errors), count))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
