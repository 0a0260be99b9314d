#!/usr/bin/env python3
"""Mutant draw"""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys

import mutants

HERE = os.path.dirname(os.path.abspath(__file__))
REPO = os.path.dirname(os.path.dirname(HERE))

# Lines that are never mutated
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule\b|input\b|output\b|inout\b|wire\b|reg\b|"
    r"integer\b|genvar\b|localparam\b|parameter\b|function\b|endfunction\b|"
    r"generate\b|endgenerate\b|begin\b|end\b(?!\s+else\s+if)|else\s*$|else\s+begin\s*$|"
    r"default\s*:\s*$|endcase\b|for\b|\)|\(|\.|initial\b|\$)")
CONTROL_TARGET = re.compile(
    r"state|valid|ready|grant|busy|done|full|empty|enable|active|pending|start|fire|ack|"
    r"_en\b|_we\b|_req\b")

# Fault operators, in a fixed order: name, pattern, replacement
OPERATORS = (
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("le-to-lt", r"(?<![<=!>])<=(?!=)", "<"),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("ge-to-gt", r"(?<![>=])>=", ">"),
    ("add-to-sub", r"(?<![+])\+(?![+:])", "-"),
    ("sub-to-add", r"(?<![-])-(?![-:>])", "+"),
    ("and-to-or", r"(?<![&])&(?![&])", "|"),
    ("or-to-and", r"(?<![|])\|(?![|])", "&"),
    ("land-to-lor", r"&&", "||"),
    ("lor-to-land", r"\|\|", "&&"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("drop-term", None, None),
    ("invert-condition", None, None),
    ("off-by-one", None, None),
)


def unit_of(path):
    name = os.path.basename(path)
    if path.startswith("rtl/common/"):
        return "common"
    return re.sub(r"^mtm_", "", os.path.splitext(name)[0]).split("_")[0]


def mutable_span(line):
    """Return (start, end) of the part of a line that may change"""
    code = line.split("//", 1)[0]
    assignment = re.match(r"^\s*[\w.\[\]:{}, *+`-]+?\s*(<=|=)(?!=)\s*", code)
    if assignment and not re.match(r"^\s*(if|else|case|for|while|assign)\b", code):
        return assignment.end(), len(code.rstrip())
    assign = re.match(r"^\s*assign\s+[\w.\[\]:{}, *+`-]+?\s*=(?!=)\s*", code)
    if assign:
        return assign.end(), len(code.rstrip())
    return 0, len(code.rstrip())


def outside_brackets(text, position):
    depth = 0
    for character in text[:position]:
        if character == "[":
            depth += 1
        elif character == "]":
            depth -= 1
    return depth == 0


def candidates(line):
    """Return every (operator, new line) that applies to a line"""
    start, end = mutable_span(line)
    results = []
    for name, pattern, replacement in OPERATORS:
        if pattern:
            for match in re.finditer(pattern, line[start:end]):
                position = start + match.start()
                if not outside_brackets(line, position):
                    continue
                results.append((name, line[:position] + replacement +
                                line[position + len(match.group(0)):]))
        elif name == "drop-term":
            match = re.search(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(begin)?\s*)$", line[:end])
            if match:
                terms = re.split(r"\s*(&&|\|\|)\s*", match.group(2))
                if len(terms) >= 3 and match.group(2).count("(") == match.group(2).count(")"):
                    kept = " ".join(terms[:-2])
                    results.append((name, match.group(1) + kept + match.group(3)))
        elif name == "invert-condition":
            match = re.search(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(begin)?\s*)$", line[:end])
            if match:
                results.append((name, match.group(1) + "!(" + match.group(2) + ")" +
                                match.group(3)))
        elif name == "off-by-one":
            for match in re.finditer(r"(?<![\w'.])(\d+)(?![\w'.])|('d)(\d+)", line[start:end]):
                position = start + match.start()
                if not outside_brackets(line, position):
                    continue
                if match.group(1):
                    new = str(int(match.group(1)) + 1)
                else:
                    new = match.group(2) + str(int(match.group(3)) + 1)
                results.append((name, line[:position] + new + line[start + match.end():]))
    return [(name, new) for name, new in results if mutants.normalize(new) != mutants.normalize(line)]


def scan_file(path):
    """Return the candidate lines of a file as (line number, text, kind)"""
    with open(os.path.join(REPO, path)) as handle:
        lines = handle.read().split("\n")
    found = []
    conditional = []
    in_comment = False
    in_function = False
    in_always = False
    depth = 0
    opened = False
    for number, line in enumerate(lines, 1):
        stripped = line.strip()

        # Skip block comments and constant functions
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*") and "*/" not in stripped:
            in_comment = True
            continue
        if re.match(r"^function\b", stripped):
            in_function = True
        if in_function:
            in_function = not re.match(r"^endfunction\b", stripped)
            continue

        # Leave out text that only synthesis or only simulation reads
        directive = re.match(r"`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", stripped)
        if directive:
            keyword, name = directive.groups()
            if keyword in ("ifdef", "ifndef"):
                conditional.append(name == "SYNTHESIS")
            elif keyword == "endif" and conditional:
                conditional.pop()
            continue
        if any(conditional):
            continue

        # Track always blocks by their begin and end words
        if re.match(r"^always\b", stripped):
            in_always, depth, opened = True, 0, False
        inside = in_always
        if in_always:
            begins = len(re.findall(r"\bbegin\b", stripped))
            depth += begins - len(re.findall(r"\bend\b", stripped))
            opened = opened or begins > 0
            if (opened and depth <= 0) or (not opened and stripped.endswith(";")):
                in_always = False

        # Named blocks in this code base are generate blocks
        if not stripped or SKIP_LINE.match(line) or re.search(r"\bbegin\s*:", line) or \
                not candidates(line):
            continue
        target = re.match(r"^\s*(?:assign\s+)?([\w.]+)", line)
        control = (inside and re.search(r"\b(if|case)\b|state", line)) or \
            (target and CONTROL_TARGET.search(target.group(1)))
        found.append((number, line, "control" if control else "data"))
    return found


class SeededBytes:
    """A byte stream fixed by the seed, for shuf --random-source"""

    def __init__(self, seed):
        self.seed = seed

    def write(self, path, size=1 << 20):
        with open(path, "wb") as handle:
            counter = 0
            while counter * 32 < size:
                handle.write(hashlib.sha256(("%s:%d" % (self.seed, counter)).encode()).digest())
                counter += 1


def shuffle(entries, count, source):
    """Draw count entries with shuf, reading its randomness from source"""
    if not entries or count <= 0:
        return []
    text = "\n".join(entries) + "\n"
    output = subprocess.run(["shuf", "--random-source=" + source, "-n", str(count)],
                            input=text, capture_output=True, text=True, check=True).stdout
    return [line for line in output.split("\n") if line]


def changed_lines(path, revision):
    """Return the line numbers of a file that differ from its text at revision"""
    output = subprocess.run(["git", "-C", REPO, "diff", "--unified=0", revision, "--", path],
                            capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", output, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def pick(options, seed, key):
    digest = hashlib.sha256(("%s:%s" % (seed, key)).encode()).hexdigest()
    return options[int(digest, 16) % len(options)]


def main():
    parser = argparse.ArgumentParser(description="Draw new mutants and append them to the table.")
    parser.add_argument("count", type=int, help="number of new mutants, half of them control")
    parser.add_argument("--seed", required=True, help="seed of the draw")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--unit", action="append", default=[],
                        help="draw only from this unit (repeatable)")
    parser.add_argument("--test", action="append", default=[],
                        help="UNIT=TEST, the test named for a unit's mutants")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only from lines added or changed since this revision")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()

    try:
        rows = mutants.read_table(args.table)
    except mutants.TableError as error:
        print("draw: %s" % error)
        return 1
    tests = dict(item.split("=", 1) for item in args.test)
    taken = {(row["file"], mutants.normalize(row["old"])) for row in rows}

    # Collect candidate lines of every unit's RTL
    files = sorted(glob.glob(os.path.join(REPO, "rtl", "mtm_*.v")) +
                   glob.glob(os.path.join(REPO, "rtl", "common", "mtm_*.v")))
    files = [os.path.relpath(path, REPO) for path in files]
    files = [path for path in files if not path.endswith(("mtm_top.v", "_bb.v"))]
    if args.unit:
        files = [path for path in files if unit_of(path) in args.unit]
    pools = {"control": [], "data": []}
    lines_by_key = {}
    for path in files:
        changed = changed_lines(path, args.changed_since) if args.changed_since else None
        for number, line, kind in scan_file(path):
            if (path, mutants.normalize(line)) in taken:
                continue
            if changed is not None and number not in changed:
                continue
            key = "%s:%d" % (path, number)
            pools[kind].append(key)
            lines_by_key[key] = line
    print("draw: %d files, %d control and %d data lines"
          % (len(files), len(pools["control"]), len(pools["data"])))

    # Draw half of the lines from control logic and half from the rest
    source = os.path.join(REPO, "build", "mutants", "random_source.bin")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    SeededBytes(args.seed).write(source)
    control_count = args.count // 2
    drawn = [(key, "control") for key in shuffle(pools["control"], control_count, source)]
    drawn += [(key, "data") for key in shuffle(pools["data"], args.count - len(drawn), source)]
    if len(drawn) < args.count:
        print("draw: only %d candidate lines for %d mutants" % (len(drawn), args.count))
        return 1

    # Give each line one fault and append the rows
    numbers = [int(row["id"][1:]) for row in rows if re.match(r"^M\d+$", row["id"])]
    next_number = max(numbers, default=0) + 1
    new_rows = []
    for key, kind in drawn:
        path, number = key.rsplit(":", 1)
        line = lines_by_key[key]
        operator, new_line = pick(candidates(line), args.seed, key)
        unit = unit_of(path)
        new_rows.append({
            "id": "M%03d" % next_number, "file": path, "line": number,
            "old": mutants.normalize(line), "new": mutants.normalize(new_line),
            "test": tests.get(unit, "unassigned"), "unit": unit, "kind": kind,
            "status": "open"})
        print("draw: M%03d %s %s %s: %s" % (next_number, kind, operator, key,
                                            mutants.normalize(new_line)))
        next_number += 1
    if args.dry_run:
        return 0
    with open(args.table, "a") as handle:
        for row in new_rows:
            handle.write(mutants.format_row(row) + "\n")
    print("draw: appended %d rows to %s" % (len(new_rows), os.path.relpath(args.table)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
