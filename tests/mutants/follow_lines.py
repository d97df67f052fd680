#!/usr/bin/env python3
"""Moves the rows of a mutant table to their lines' new numbers when the RTL
changed since COMMIT (the commit the line numbers refer to): a line that git
would show unchanged keeps its row at its new number; a row whose line was
changed or removed, or whose old text is not on it, is printed as GONE.
Usage: follow_lines.py TABLE COMMIT > NEW_TABLE"""

import difflib
import subprocess
import sys

table, commit = sys.argv[1], sys.argv[2]
moved = {}


def new_number(path, line):
    if path not in moved:
        before = subprocess.run(["git", "show", "%s:%s" % (commit, path)], stdout=subprocess.PIPE,
                                universal_newlines=True, check=False).stdout.splitlines()
        try:
            after = open(path, encoding="utf-8").read().splitlines()
        except OSError:
            after = []
        matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
        moved[path] = {a + k + 1: b + k + 1 for a, b, size in matcher.get_matching_blocks()
                       for k in range(size)}
    return moved[path].get(line)


for row in open(table, encoding="utf-8").read().splitlines():
    cols = row.split("\t")
    if row.startswith("#") or cols[0] == "id" or len(cols) < 9:
        print(row)
        continue
    number = new_number(cols[1], int(cols[2]))
    text = open(cols[1], encoding="utf-8").read().splitlines()[number - 1] if number else ""
    if number and text.count(cols[4]) == 1:
        cols[2] = str(number)
        print("\t".join(cols))
    else:
        print("GONE\t" + row)
