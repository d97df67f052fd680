#!/usr/bin/env python3
"""Coverage report of make coverage: merges the passing runs' coverage files
with verilator_coverage, applies the exclusions, prints line and branch
figures per RTL file and overall and every cover point, and fails below
target, on a failed run, on a cover point at 0 and on anything it cannot
read (doc/spec.rst, Test plan and coverage)."""

import argparse
import os
import re
import subprocess
import sys

TARGET_PERCENT = 90.0
# Decision arms, by Verilator 5.052's point type and comment. Every other
# line-type point is a statement block; any other pair is not understood.
BRANCH_KINDS = {
    ("branch", "if"), ("branch", "else"), ("branch", "cond_then"), ("branch", "cond_else"),
    ("line", "if"), ("line", "else"), ("line", "elsif"), ("line", "case"),
}
LINE_KINDS = {("line", "block")}
# Exclusion kind of an RTL file that has no points at all.
NO_POINTS = "no-points"
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(cover\b.*)?$")

failures = []


def fail(text):
    failures.append(text)
    print("FAIL " + text)


def normalized(text):
    return " ".join(text.split())


def read_points(path):
    """Points of a coverage file as (fields, count); any other line fails."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                fail("%s:%d: unparsed line" % (path, number))
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    fail("%s:%d: unparsed field %r" % (path, number, item))
                fields[key] = value
            for key in ("f", "l", "t", "page", "o"):
                if key not in fields:
                    fail("%s:%d: point without field %s" % (path, number, key))
            points.append((fields, int(match.group(2))))
    return points


def span_lines(fields):
    """Source lines the point's statements stand on (S), else its own line."""
    lines = set()
    for part in fields.get("S", "").split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {int(fields["l"])}


def read_exclusions(path, rtl_files):
    """Exclusions as dicts: file, kind, source line number, text, reason."""
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            where = "%s:%d" % (path, number)
            if len(parts) != 4 or not all(parts):
                fail(where + ": an exclusion is 'file | kind | source line | reason', each given")
                continue
            rtl_file, kind, text, reason = parts
            if rtl_file not in rtl_files:
                fail(where + ": %s is not an RTL file of the block" % rtl_file)
                continue
            if kind == NO_POINTS:
                # A file without a statement that Verilator counts.
                exclusions.append({"file": rtl_file, "kind": kind, "line": 0, "text": text,
                                   "reason": reason, "where": where, "points": 0})
                continue
            if kind not in {comment for _, comment in BRANCH_KINDS | LINE_KINDS}:
                fail(where + ": unknown point kind %r" % kind)
                continue
            with open(rtl_file, encoding="utf-8") as source:
                found = [idx for idx, src in enumerate(source, 1)
                         if normalized(src) == normalized(text)]
            if len(found) != 1:
                fail(where + ": source line %r found %d times in %s, not once"
                     % (text, len(found), rtl_file))
                continue
            exclusions.append({"file": rtl_file, "kind": kind, "line": found[0],
                               "text": text, "reason": reason, "where": where, "points": 0})
    return exclusions


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="folder of <run>.status and <run>.dat")
    parser.add_argument("--out", required=True, help="folder for the merged file and annotation")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-file", required=True, help="file of the test plan's cover points")
    parser.add_argument("--rtl", nargs="+", required=True, help="the block's RTL files")
    parser.add_argument("run_names", nargs="+")
    args = parser.parse_args()

    rtl_files = [os.path.normpath(name) for name in args.rtl]

    # ------------------------------------------------------------ runs
    dat_files = []
    for run in args.run_names:
        status_path = os.path.join(args.runs, run + ".status")
        dat_path = os.path.join(args.runs, run + ".dat")
        status = open(status_path).read().strip() if os.path.exists(status_path) else "MISSING"
        if status != "PASS":
            fail("run %s: %s (log: %s)" % (run, status, os.path.join(args.runs, run + ".log")))
        elif not os.path.exists(dat_path):
            fail("run %s passed but wrote no coverage file %s" % (run, dat_path))
        else:
            dat_files.append(dat_path)
    print("coverage: %d runs, %d passed with a coverage file" % (len(args.run_names), len(dat_files)))
    if not dat_files:
        fail("no coverage data")
        return 1

    merged = os.path.join(args.out, "merged.dat")
    annotated = os.path.join(args.out, "annotated")
    for command in (["verilator_coverage", "--write", merged] + dat_files,
                    ["verilator_coverage", "--annotate", annotated, "--annotate-all",
                     "--annotate-points", merged]):
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    universal_newlines=True, check=False)
        except OSError as error:
            fail("%s: %s" % (command[0], error))
            return 1
        if result.returncode != 0:
            print(result.stdout)
            fail("%s exited with %d" % (" ".join(command[:2]), result.returncode))
            return 1
    print("coverage: merged into %s, annotated sources in %s" % (merged, annotated))

    # ------------------------------------------------------------ points
    # A point of a module counts once, over every instance, parameter set and
    # run: its key leaves the hierarchy out.
    rtl_points = {}
    user_points = {}
    for fields, count in read_points(merged):
        path = os.path.normpath(fields.get("f", ""))
        kind = (fields.get("t"), fields.get("o"))
        if fields.get("t") == "user":
            key = (fields.get("page", ""), fields.get("o", ""))
            user_points[key] = user_points.get(key, 0) + count
            continue
        if path not in rtl_files:
            continue
        if kind not in BRANCH_KINDS and kind not in LINE_KINDS:
            fail("%s:%s: point of unknown kind type=%s comment=%s" % (path, fields["l"], kind[0], kind[1]))
            continue
        key = (path, int(fields["l"]), fields.get("n", ""), kind)
        entry = rtl_points.setdefault(key, {"count": 0, "lines": span_lines(fields)})
        entry["count"] += count

    exclusions = read_exclusions(args.exclusions, rtl_files)
    excluded = set()
    for key, entry in rtl_points.items():
        for rule in exclusions:
            if key[0] == rule["file"] and key[1] == rule["line"] and key[3][1] == rule["kind"]:
                rule["points"] += 1
                excluded.add(key)
                if entry["count"]:
                    fail("%s: excluded point is hit %d times, so its reason does not hold"
                         % (rule["where"], entry["count"]))
    no_points_files = set()
    for rule in exclusions:
        if rule["kind"] == NO_POINTS:
            has_points = any(key[0] == rule["file"] for key in rtl_points)
            if has_points:
                fail("%s: %s is declared without points but has some" % (rule["where"], rule["file"]))
            no_points_files.add(rule["file"])
            continue
        if not rule["points"]:
            fail("%s: exclusion matches no point (%s line %d, %s)"
                 % (rule["where"], rule["file"], rule["line"], rule["kind"]))

    # ------------------------------------------------------------ figures
    print()
    print("%-28s %22s %22s %9s" % ("RTL file", "lines", "branches", "excluded"))
    totals = {"lines": [0, 0], "branches": [0, 0]}
    uncovered = []
    for path in rtl_files:
        keys = [key for key in rtl_points if key[0] == path]
        if not keys and path in no_points_files:
            print("%-28s %22s %22s %9s" % (path, "no points", "no points", "-"))
            continue
        if not keys:
            fail("%s: no coverage points in any run" % path)
            continue
        # A source line is covered when a counted point standing on it is hit.
        line_hit = {}
        for key in keys:
            if key in excluded:
                continue
            for number in rtl_points[key]["lines"]:
                line_hit[number] = line_hit.get(number, False) or rtl_points[key]["count"] > 0
        arms = [key for key in keys if key[3] in BRANCH_KINDS and key not in excluded]
        arm_hit = [key for key in arms if rtl_points[key]["count"] > 0]
        figures = {"lines": (sum(line_hit.values()), len(line_hit)),
                   "branches": (len(arm_hit), len(arms))}
        cells = []
        for name in ("lines", "branches"):
            hit, total = figures[name]
            totals[name][0] += hit
            totals[name][1] += total
            met = percent(hit, total) >= TARGET_PERCENT
            if not total:
                cells.append("%5d/%-5d %7s   " % (hit, total, "-"))
                continue
            cells.append("%5d/%-5d %6.1f%% %s" % (hit, total, percent(hit, total), "  " if met else "<<"))
            if not met:
                fail("%s: %s %.1f%% below the %.0f%% target" % (path, name, percent(hit, total), TARGET_PERCENT))
        print("%-28s %22s %22s %9d" % (path, cells[0], cells[1], len([k for k in keys if k in excluded])))
        with open(path, encoding="utf-8") as source:
            text = source.read().splitlines()
        for number in sorted(n for n, hit in line_hit.items() if not hit):
            uncovered.append("%s:%d line: %s" % (path, number, text[number - 1].strip()))
        for key in sorted(set(arms) - set(arm_hit)):
            uncovered.append("%s:%d %s arm: %s" % (path, key[1], key[3][1], text[key[1] - 1].strip()))
    overall = []
    for name in ("lines", "branches"):
        hit, total = totals[name]
        met = percent(hit, total) >= TARGET_PERCENT
        overall.append("%5d/%-5d %6.1f%% %s" % (hit, total, percent(hit, total), "  " if met else "<<"))
        if not met:
            fail("overall %s %.1f%% below the %.0f%% target" % (name, percent(hit, total), TARGET_PERCENT))
    print("%-28s %22s %22s %9d" % ("overall", overall[0], overall[1], len(excluded)))
    for name in ("lines", "branches"):
        hit, total = totals[name]
        value = percent(hit, total)
        print("FIGURE coverage_%s value=%.1f%% target=>=%.0f%% %s"
              % (name, value, TARGET_PERCENT, "met" if value >= TARGET_PERCENT else "MISSED"))
    for line in uncovered:
        print("UNCOVERED " + line)
    for rule in exclusions:
        if rule["kind"] == NO_POINTS:
            print("EXCLUDED %s %s: %s" % (rule["file"], rule["kind"], rule["reason"]))
            continue
        print("EXCLUDED %s:%d %s (%d point%s): %s" % (rule["file"], rule["line"], rule["kind"],
              rule["points"], "" if rule["points"] == 1 else "s", rule["reason"]))

    # ------------------------------------------------------------ cover points
    declared = []
    with open(args.cover_file, encoding="utf-8") as handle:
        for raw in handle:
            match = COVER_LABEL.match(raw)
            if match:
                declared.append(match.group(1))
    if not declared:
        fail("%s: no cover points found" % args.cover_file)
    counts_by_label = {}
    for (page, label), count in user_points.items():
        counts_by_label.setdefault(label, []).append((page, count))
    print()
    print("cover points (%d declared in %s)" % (len(declared), args.cover_file))
    for label in declared:
        entries = counts_by_label.get(label)
        if not entries:
            fail("cover point %s: not in the coverage data (never compiled or bound)" % label)
            continue
        if len(entries) > 1:
            fail("cover point %s: label used in more than one cover module" % label)
        page, count = entries[0]
        print("COVER %-40s %10d  %s" % (label, count, page.replace("v_user/", "")))
        if count == 0:
            fail("cover point %s: never hit" % label)
    for label in sorted(set(counts_by_label) - set(declared)):
        for page, count in counts_by_label[label]:
            print("COVER %-40s %10d  %s (not in %s)" % (label, count, page.replace("v_user/", ""),
                                                     args.cover_file))
            if count == 0:
                fail("cover point %s: never hit" % label)

    print()
    if failures:
        print("FAIL coverage: %d check(s) failed" % len(failures))
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
