"""Mutant table access"""

import csv
import os
import signal
import subprocess

COLUMNS = ("id", "file", "line", "old", "new", "test", "unit", "kind", "status")
HEADER = "\t".join(COLUMNS)
KINDS = ("control", "data")


class TableError(Exception):
    pass


def normalize(text):
    return " ".join(text.split())


def read_table(path):
    """Return the rows of the table as dictionaries, in file order"""
    rows = []
    if not os.path.isfile(path):
        raise TableError("%s is missing" % path)
    with open(path, newline="") as handle:
        lines = [line for line in handle if line.strip() and not line.startswith("#")]
    if not lines or lines[0].rstrip("\n") != HEADER:
        raise TableError("%s: the first line must be the header '%s'"
                         % (path, HEADER.replace("\t", " ")))
    seen = set()
    for number, fields in enumerate(csv.reader(lines[1:], delimiter="\t",
                                               quoting=csv.QUOTE_NONE), 2):
        if len(fields) != len(COLUMNS):
            raise TableError("%s: row %d has %d columns, expected %d"
                             % (path, number, len(fields), len(COLUMNS)))
        row = dict(zip(COLUMNS, fields))
        if row["id"] in seen:
            raise TableError("%s: id %s appears twice" % (path, row["id"]))
        if row["kind"] not in KINDS:
            raise TableError("%s: row %s kind %r is not control or data"
                             % (path, row["id"], row["kind"]))
        if not row["line"].isdigit():
            raise TableError("%s: row %s line %r is not a number" % (path, row["id"], row["line"]))
        seen.add(row["id"])
        rows.append(row)
    return rows


def format_row(row):
    return "\t".join(str(row[column]) for column in COLUMNS)


def locate(lines, row):
    """Return the 0-based index of the mutated line, or -1 when it is gone"""
    wanted = normalize(row["old"])
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and normalize(lines[index]) == wanted:
        return index
    matches = [number for number, line in enumerate(lines) if normalize(line) == wanted]
    return matches[0] if len(matches) == 1 else -1


def run_limited(command, log_path, timeout, cwd=None, environment=None):
    """Run a command into a log and return its exit status, or None when it runs past
    timeout seconds, once every process of its session has been ended"""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            end_session(process.pid)
            process.wait()
            return None


def end_session(session):
    """Kill every process of a session, because SymbiYosys starts its engines in groups of
    their own, which a kill of the first process group misses"""
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open("/proc/%s/stat" % entry) as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            if int(fields[3]) == session:
                os.kill(int(entry), signal.SIGKILL)
        except (OSError, ValueError, IndexError):
            pass
