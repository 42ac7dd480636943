#!/usr/bin/env python3
"""Print the RTL files that a unit's synthesis reads: its own module and every module or package it names.

With --digest, print one hash of those files with comments and whitespace runs removed, so a netlist
can be matched to the logic it was synthesized from."""

import argparse
import hashlib
import pathlib
import re
import sys

DEFINITION = re.compile(r"^\s*(?:module|package|interface)\s+(?:automatic\s+)?(\w+)", re.MULTILINE)
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)
WORD = re.compile(r"\b[A-Za-z_]\w*\b")


def read_list(path, root):
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f"):
            files += read_list(root / line[2:].strip(), root)
        else:
            files.append(root / line)
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".", type=pathlib.Path)
    parser.add_argument("filelist", type=pathlib.Path)
    parser.add_argument("top")
    parser.add_argument("--digest", action="store_true")
    args = parser.parse_args()

    texts = {}
    defined_in = {}
    for path in read_list(args.root / args.filelist, args.root):
        texts[path] = COMMENT.sub("", path.read_text())
        for name in DEFINITION.findall(texts[path]):
            defined_in[name] = path
    if args.top not in defined_in:
        print(f"{args.top} is not defined in {args.filelist}", file=sys.stderr)
        return 1

    # A name that appears anywhere in a file, a comment aside, counts as a use, so the list can
    # only be too long, never too short.
    needed = {defined_in[args.top]}
    pending = [defined_in[args.top]]
    while pending:
        for word in set(WORD.findall(texts[pending.pop()])):
            path = defined_in.get(word)
            if path is not None and path not in needed:
                needed.add(path)
                pending.append(path)
    if args.digest:
        digest = hashlib.sha256()
        for path in sorted(needed):
            digest.update(f"{path.name}\n{' '.join(texts[path].split())}\n".encode())
        print(digest.hexdigest())
        return 0
    for path in sorted(needed):
        print(path)
    return 0


if __name__ == "__main__":
    sys.exit(main())
