#!/usr/bin/env python3
"""File list reader"""

import argparse
import os
import re
import shlex
import sys


def expand(path, root, seen=None):
    """Return (sources, include folders, missing) of a file list, nested lists included"""
    seen = seen if seen is not None else set()
    sources, includes, missing = [], [], []
    if path in seen:
        return sources, includes, missing
    seen.add(path)
    if not os.path.isfile(os.path.join(root, path)):
        return sources, includes, [path]

    with open(os.path.join(root, path)) as handle:
        text = re.sub(r"//[^\n]*|#[^\n]*", "", handle.read())
    words = iter(shlex.split(text))
    for word in words:
        if word in ("-f", "-F"):
            nested = next(words, "")
            if word == "-F":
                nested = os.path.join(os.path.dirname(path), nested)
            more = expand(nested, root, seen)
            sources += more[0]
            includes += more[1]
            missing += more[2]
        elif word.startswith("+incdir+"):
            for folder in word[len("+incdir+"):].split("+"):
                if folder:
                    includes.append(folder)
                    if not os.path.isdir(os.path.join(root, folder)):
                        missing.append(folder)
        elif word.startswith(("+", "-")):
            continue
        else:
            sources.append(word)
            if not os.path.isfile(os.path.join(root, word)):
                missing.append(word)
    return sources, includes, missing


def main():
    parser = argparse.ArgumentParser(description="Check or list the files of a file list.")
    parser.add_argument("action", choices=("check", "sources", "modules"))
    parser.add_argument("filelist", nargs="+")
    parser.add_argument("--root", default=".")
    parser.add_argument("--exclude", action="append", default=[],
                        help="source to leave out of the listing")
    args = parser.parse_args()

    status = 0
    for filelist in args.filelist:
        sources, _, missing = expand(filelist, args.root)
        if args.action == "check":
            for path in missing:
                print("%s: missing %s" % (filelist, path), file=sys.stderr)
                status = 1
            continue
        for source in sources:
            if source in args.exclude:
                continue
            if args.action == "sources":
                print(source)
            else:
                print(os.path.splitext(os.path.basename(source))[0])
    return status


if __name__ == "__main__":
    sys.exit(main())
