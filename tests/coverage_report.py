#!/usr/bin/env python3
"""Coverage report of make coverage-<block>: merges the passing runs' coverage
files with verilator_coverage, applies the block's exclusions, prints line and
branch figures per RTL file and overall and every cover point, and fails below
target, on a failed run, on a cover point at 0 and on anything it cannot read
(doc/spec.rst, Test plan and coverage)."""

import argparse
import os
import re
import subprocess
import sys

TARGET = 90.0
# Verilator 5.052's (type, comment) pairs: decision arms, and statement blocks
# that are no arm. Any other pair on an RTL file is not understood.
BRANCH = {("branch", c) for c in ("if", "else", "cond_then", "cond_else")} | \
    {("line", c) for c in ("if", "else", "elsif", "case")}
LINE = {("line", "block")}
NO_POINTS = "no-points"  # exclusion kind of an RTL file without any point
failures = []


def fail(text):
    failures.append(text)
    print("FAIL " + text)


def read_points(path):
    """(fields, count) of each point of a coverage file; any other line fails."""
    for number, line in enumerate(open(path, encoding="utf-8", errors="replace"), 1):
        match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
        items = match.group(1).split("\x01")[1:] if match else []
        fields = dict(item.partition("\x02")[::2] for item in items)
        missing = [key for key in ("f", "l", "t", "page", "o") if key not in fields]
        if not line.strip() or line.startswith("#"):
            continue
        if not match or missing or any("\x02" not in item for item in items):
            fail("%s:%d: unparsed line or point without field %s" % (path, number, missing))
            continue
        yield fields, int(match.group(2))


def read_exclusions(path, rtl_files):
    """Exclusions 'file | kind | source line | reason' as dicts."""
    rules = []
    for number, raw in enumerate(open(path, encoding="utf-8"), 1):
        parts = [part.strip() for part in raw.split("|")]
        where = "%s:%d" % (path, number)
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        if len(parts) != 4 or not all(parts):
            fail(where + ": an exclusion is 'file | kind | source line | reason', each given")
        elif parts[0] not in rtl_files:
            fail(where + ": %s is not an RTL file of the block" % parts[0])
        elif parts[1] != NO_POINTS and parts[1] not in {kind for _, kind in BRANCH | LINE}:
            fail(where + ": unknown point kind %r" % parts[1])
        else:
            found = [0] if parts[1] == NO_POINTS else \
                [i for i, src in enumerate(open(parts[0], encoding="utf-8"), 1)
                 if src.split() == parts[2].split()]
            if len(found) != 1:
                fail(where + ": source line %r found %d times in %s, not once"
                     % (parts[2], len(found), parts[0]))
                continue
            rules.append(dict(file=parts[0], kind=parts[1], line=found[0], reason=parts[3],
                              where=where, points=0))
    return rules


def figure(hit, total, what):
    value = 100.0 * hit / total if total else 100.0
    if value < TARGET:
        fail("%s %.1f%% below the %.0f%% target" % (what, value, TARGET))
    return "%5d/%-5d %6.1f%% %s" % (hit, total, value, "  " if value >= TARGET else "<<")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="folder of <run>.status and <run>.dat")
    parser.add_argument("--out", required=True, help="folder for the merged file and annotation")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-file", help="the test plan's cover points, if the block has any")
    parser.add_argument("--rtl", nargs="+", required=True, help="the block's RTL files")
    parser.add_argument("run_names", nargs="+")
    args = parser.parse_args()
    rtl_files = [os.path.normpath(name) for name in args.rtl]

    dat_files = []
    for run in args.run_names:
        base = os.path.join(args.runs, run)
        status = open(base + ".status").read().strip() if os.path.exists(base + ".status") else "MISSING"
        if status != "PASS":
            fail("run %s: %s (log: %s.log)" % (run, status, base))
        elif not os.path.exists(base + ".dat"):
            fail("run %s passed but wrote no coverage file %s.dat" % (run, base))
        else:
            dat_files.append(base + ".dat")
    print("coverage: %d runs, %d passed with a coverage file" % (len(args.run_names), len(dat_files)))
    if not dat_files:
        fail("no coverage data")
        return 1
    merged = os.path.join(args.out, "merged.dat")
    for command in (["verilator_coverage", "--write", merged] + dat_files,
                    ["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                     "--annotate-all", "--annotate-points", merged]):
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    universal_newlines=True, check=False)
        except OSError as error:
            result = subprocess.CompletedProcess(command, 1, str(error))
        if result.returncode:
            print(result.stdout)
            fail("%s exited with %d" % (" ".join(command[:2]), result.returncode))
            return 1

    # A point of a module counts once, over every instance, parameter set and
    # run: its key leaves the hierarchy out. S names its statements' lines.
    points, user = {}, {}
    for fields, count in read_points(merged):
        kind = (fields["t"], fields["o"])
        path = os.path.normpath(fields["f"])
        if fields["t"] == "user":
            # A parameter set's copy of a cover module is the same module.
            page = re.sub(r"__\w*$", "", fields["page"])
            user.setdefault(fields["o"], {}).setdefault(page, 0)
            user[fields["o"]][page] += count
        elif path in rtl_files and kind not in BRANCH | LINE:
            fail("%s:%s: point of unknown kind type=%s comment=%s" % (path, fields["l"], *kind))
        elif path in rtl_files:
            lines = set()
            for low, _, high in (part.partition("-") for part in fields.get("S", "").split(",") if part):
                lines.update(range(int(low), int(high or low) + 1))
            entry = points.setdefault((path, int(fields["l"]), fields.get("n", ""), kind),
                                      {"count": 0, "lines": lines or {int(fields["l"])}})
            entry["count"] += count

    rules = read_exclusions(args.exclusions, rtl_files)
    excluded = set()
    for rule in rules:
        matched = [key for key in points if key[0] == rule["file"] and
                   (rule["kind"] == NO_POINTS or (key[1], key[3][1]) == (rule["line"], rule["kind"]))]
        rule["points"] = len(matched)
        if rule["kind"] == NO_POINTS and matched:
            fail("%s: %s is declared without points but has some" % (rule["where"], rule["file"]))
        elif not matched and rule["kind"] != NO_POINTS:
            fail("%s: exclusion matches no point (%s line %d, %s)"
                 % (rule["where"], rule["file"], rule["line"], rule["kind"]))
        for key in matched if rule["kind"] != NO_POINTS else []:
            excluded.add(key)
            if points[key]["count"]:
                fail("%s: excluded point is hit %d times, so its reason does not hold"
                     % (rule["where"], points[key]["count"]))

    print("\n%-28s %22s %22s %9s" % ("RTL file", "lines", "branches", "excluded"))
    totals = [0, 0, 0, 0]
    uncovered = []
    for path in rtl_files:
        keys = [key for key in points if key[0] == path]
        if not keys:
            if any(r["file"] == path and r["kind"] == NO_POINTS for r in rules):
                print("%-28s %22s %22s %9s" % (path, "no points", "no points", "-"))
            else:
                fail("%s: no coverage points in any run" % path)
            continue
        counted = [key for key in keys if key not in excluded]
        line_hit = {}  # a source line is covered when a point standing on it is hit
        for key in counted:
            for number in points[key]["lines"]:
                line_hit[number] = line_hit.get(number, False) or points[key]["count"] > 0
        arms = [key for key in counted if key[3] in BRANCH]
        missed_arms = [key for key in arms if not points[key]["count"]]
        figures = [sum(line_hit.values()), len(line_hit), len(arms) - len(missed_arms), len(arms)]
        totals = [a + b for a, b in zip(totals, figures)]
        print("%-28s %22s %22s %9d" % (path, figure(figures[0], figures[1], path + ": lines"),
              figure(figures[2], figures[3], path + ": branches") if arms else
              "%5d/%-5d %7s   " % (0, 0, "-"), len(keys) - len(counted)))
        text = open(path, encoding="utf-8").read().splitlines()
        uncovered += ["%s:%d line: %s" % (path, n, text[n - 1].strip())
                      for n in sorted(n for n, hit in line_hit.items() if not hit)]
        uncovered += ["%s:%d %s arm: %s" % (path, key[1], key[3][1], text[key[1] - 1].strip())
                      for key in sorted(missed_arms)]
    print("%-28s %22s %22s %9d" % ("overall", figure(totals[0], totals[1], "overall lines"),
                                    figure(totals[2], totals[3], "overall branches"), len(excluded)))
    for name, (hit, total) in (("lines", totals[0:2]), ("branches", totals[2:4])):
        value = 100.0 * hit / total if total else 100.0
        print("FIGURE coverage_%s value=%.1f%% target=>=%.0f%% %s"
              % (name, value, TARGET, "met" if value >= TARGET else "MISSED"))
    for line in uncovered:
        print("UNCOVERED " + line)
    for rule in rules:
        where = rule["file"] if rule["kind"] == NO_POINTS else "%s:%d" % (rule["file"], rule["line"])
        print("EXCLUDED %s %s (%d points): %s" % (where, rule["kind"], rule["points"], rule["reason"]))

    # Cover points: every c_* label of the cover file once in the data and
    # hit; any other cover in the data must be hit too.
    declared = []
    if args.cover_file:
        declared = [m.group(1) for m in map(re.compile(r"^\s*(c_\w+)\s*:\s*(cover\b.*)?$").match,
                                            open(args.cover_file, encoding="utf-8")) if m]
        if not declared:
            fail("%s: no cover points found" % args.cover_file)
    print("\ncover points (%d declared in %s)" % (len(declared), args.cover_file or "no cover file"))
    for label in declared + sorted(set(user) - set(declared)):
        pages = user.get(label, {})
        if not pages:
            fail("cover point %s: not in the coverage data (never compiled or bound)" % label)
        elif label in declared and len(pages) > 1:
            fail("cover point %s: label used in more than one cover module" % label)
        for page, count in sorted(pages.items()):
            print("COVER %-40s %10d  %s%s" % (label, count, page.replace("v_user/", ""),
                                             "" if label in declared else " (not declared)"))
            if not count:
                fail("cover point %s: never hit" % label)

    if failures:
        print("\nFAIL coverage: %d check(s) failed" % len(failures))
        return 1
    print("\nPASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
