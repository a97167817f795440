#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merged coverage per unit and cover points
# =============================================================================

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
PLAN_SECTION = "Cover Points"


class Failure(Exception):
    pass


# =============================================================================
# Coverage data
# =============================================================================

def merge(files, merged, annotate=None):
    command = ["verilator_coverage", "--write", merged] + files
    if annotate:
        command[1:1] = ["--annotate", annotate, "--annotate-min", "1"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        raise Failure("verilator_coverage could not merge %d files: %s"
                      % (len(files), (result.stderr or result.stdout).strip()[:400]))


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)\s*$", text)
            if not match:
                raise Failure("%s:%d cannot be parsed" % (path, number))
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# =============================================================================
# Shipped RTL
# =============================================================================

def shipped(path):
    path = os.path.normpath(path)
    name = os.path.basename(path)
    return (path.startswith("rtl" + os.sep) and path.endswith(".sv")
            and not name.endswith(("_chk.sv", "_cover.sv")))


def unit_of(path):
    parts = os.path.normpath(path).split(os.sep)
    if parts[1] in ("lib", "pkg", "if"):
        return parts[1]
    return "_".join(os.path.splitext(parts[-1])[0].split("_")[:2])


def load_exclusions(path, root):
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.rstrip("\n").split("|")]
            if len(fields) != 3 or not all(fields):
                raise Failure("%s:%d needs a file, a line text and a reason" % (path, number))
            source, pattern, reason = fields
            if not os.path.isfile(os.path.join(root, source)):
                raise Failure("%s:%d names %s, which does not exist" % (path, number, source))
            rules.append({"file": source, "text": pattern, "reason": reason, "where": number, "lines": set()})
    return rules


def apply_exclusions(rules, root):
    excluded = defaultdict(set)
    for rule in rules:
        with open(os.path.join(root, rule["file"]), encoding="utf-8") as source:
            for number, text in enumerate(source, 1):
                if rule["text"] in text:
                    rule["lines"].add(number)
        if not rule["lines"]:
            raise Failure("exclusion %d (%s) matches no line of %s" % (rule["where"], rule["text"], rule["file"]))
        excluded[rule["file"]] |= rule["lines"]
    return excluded


# =============================================================================
# Lines and branches
# =============================================================================

def measure(points, excluded):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    for point in points:
        path = os.path.normpath(point.get("f", ""))
        kind = point.get("t")
        if kind not in ("line", "branch") or not shipped(path):
            continue
        hit = point["count"] > 0
        if kind == "line":
            for number in line_set(point.get("S", point.get("l", ""))):
                if number not in excluded[path]:
                    lines[path][number] = lines[path].get(number, False) or hit
        # Every arm of an if, case or conditional counts as a branch
        if kind == "branch" or point.get("o") not in ("block", None):
            number = int(point.get("l", "0"))
            if number in excluded[path]:
                continue
            key = (number, point.get("n"), point.get("o"))
            branches[path][key] = branches[path].get(key, False) or hit
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_table(lines, branches):
    units = defaultdict(lambda: [0, 0, 0, 0])
    for path, table in lines.items():
        figures = units[unit_of(path)]
        figures[0] += sum(table.values())
        figures[1] += len(table)
    for path, table in branches.items():
        figures = units[unit_of(path)]
        figures[2] += sum(table.values())
        figures[3] += len(table)
    return units


def write_misses(path, lines, branches):
    with open(path, "w", encoding="utf-8") as report:
        for source in sorted(set(lines) | set(branches)):
            missed = sorted(number for number, hit in lines.get(source, {}).items() if not hit)
            arms = sorted((key for key, hit in branches.get(source, {}).items() if not hit),
                          key=lambda key: (key[0], str(key[1])))
            for number in missed:
                report.write("%s:%d line\n" % (source, number))
            for number, column, arm in arms:
                report.write("%s:%d branch %s (column %s)\n" % (source, number, arm, column))


# =============================================================================
# Cover points of the test plan
# =============================================================================

def plan_points(path):
    with open(path, encoding="utf-8") as plan:
        text = plan.read()
    match = re.search(r"\n=+\n\d+ " + PLAN_SECTION + r"\n=+\n(.*?)(?:\n=+\n\d+ )", text, re.S)
    if not match:
        raise Failure("%s has no section %s" % (path, PLAN_SECTION))
    rows = []
    for text in match.group(1).splitlines():
        found = re.match(r"^(cp?_\w+)\s+(any|both)\s", text)
        if found:
            rows.append((found.group(1), found.group(2)))
    if not rows:
        raise Failure("the table of section %s lists no cover point" % PLAN_SECTION)
    return rows


def cover_point(point):
    # A cover property in a generate loop is one point for every index, while a
    # covergroup bin is named by its group, coverpoint and bin alone
    if point.get("t") == "user":
        return point.get("o", ""), point.get("o", "")
    if point.get("t") == "covergroup":
        parts = point.get("h", "").split(".")
        if len(parts) >= 3:
            return parts[1], ".".join(parts[1:])
    return None, None


def cover_counts(runs):
    counts = defaultdict(lambda: defaultdict(lambda: defaultdict(int)))
    for run, points in runs.items():
        for point in points:
            name, key = cover_point(point)
            if name:
                counts[name][key][run] += point["count"]
    return counts


def matching(counts, name):
    instances = {}
    for point, keys in counts.items():
        if point == name or point.startswith(name + "_"):
            instances.update(keys)
    return instances


# =============================================================================
# Report
# =============================================================================

def known_issues(path):
    known = {}
    if path and os.path.isfile(path):
        with open(path, encoding="utf-8") as table:
            for text in table:
                name, _, reason = text.strip().partition("\t")
                if name.startswith("coverage-"):
                    known[name] = reason
    return known


def verdict(name, ok, text, known, results):
    if ok:
        print("PASS  %-28s %s" % (name, text))
    elif name in known:
        print("KNOWN %-28s %s (known issue)" % (name, text))
    else:
        print("FAIL  %-28s %s" % (name, text))
        results["failed"] += 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--known")
    parser.add_argument("--data", action="append", required=True, help="BUILD=FOLDER")
    options = parser.parse_args()
    root = os.getcwd()
    os.makedirs(options.out, exist_ok=True)
    results = {"failed": 0}

    try:
        rules = load_exclusions(options.exclusions, root)
        excluded = apply_exclusions(rules, root)
        plan = plan_points(options.plan)

        # Unit testbenches run in the full build only
        runs = {}
        all_files = []
        for item in options.data:
            build, _, folder = item.partition("=")
            tests_file = os.path.join(folder, "tests.done")
            if not os.path.isfile(tests_file):
                raise Failure("%s holds no finished instrumented test run" % folder)
            for part in ("unit", "top"):
                files = sorted(glob.glob(os.path.join(folder, part, "*.dat")))
                if not files:
                    continue
                merged = os.path.join(options.out, "%s-%s.dat" % (build, part))
                merge(files, merged)
                runs["unit" if part == "unit" else build] = read_points(merged)
                all_files.append(merged)
            if build not in runs:
                raise Failure("the %s build left no top-level coverage data" % build)
        total = os.path.join(options.out, "total.dat")
        merge(all_files, total, annotate=os.path.join(options.out, "annotated"))
        points = read_points(total)
    except (Failure, OSError, ValueError) as error:
        print("FAIL  coverage                     %s" % error)
        return 1

    known = known_issues(options.known)

    # Lines and branches per unit
    lines, branches = measure(points, excluded)
    write_misses(os.path.join(options.out, "misses.txt"), lines, branches)
    units = unit_table(lines, branches)
    print("Unit            Lines              Branches")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        totals = [a + b for a, b in zip(totals, figures)]
        print("%-15s %5d/%-5d %5.1f%%  %5d/%-5d %5.1f%%" % (
            unit, figures[0], figures[1], percent(figures[0], figures[1]),
            figures[2], figures[3], percent(figures[2], figures[3])))
    print("%-15s %5d/%-5d %5.1f%%  %5d/%-5d %5.1f%%" % (
        "total", totals[0], totals[1], percent(totals[0], totals[1]),
        totals[2], totals[3], percent(totals[2], totals[3])))
    print("Excluded: %d lines by %d rules of %s" % (
        sum(len(rule["lines"]) for rule in rules), len(rules), options.exclusions))

    for unit in sorted(units) + ["total"]:
        figures = totals if unit == "total" else units[unit]
        line_figure = percent(figures[0], figures[1])
        branch_figure = percent(figures[2], figures[3])
        verdict("coverage-" + unit, line_figure >= LINE_TARGET and branch_figure >= BRANCH_TARGET,
                "lines %.1f%%, branches %.1f%%" % (line_figure, branch_figure), known, results)

    # Cover points by run
    counts = cover_counts(runs)
    columns = [run for run in ("unit", "smt2", "lite") if run in runs]
    print("Cover point                                    " + "".join("%10s" % run for run in columns))
    for name, rule in plan:
        instances = matching(counts, name)
        if not instances:
            verdict("cover-" + name, False, "no such cover point in any run", known, results)
            continue
        missing = []
        for key in sorted(instances, key=lambda key: [int(part) if part.isdigit() else part
                                                         for part in re.split(r"(\d+)", key)]):
            by_run = instances[key]
            print("  %-45s" % key + "".join("%10d" % by_run.get(run, 0) for run in columns))
            if rule == "both":
                short = [build for build in ("smt2", "lite") if by_run.get(build, 0) == 0]
            else:
                short = [] if sum(by_run.values()) else ["all runs"]
            if short:
                missing.append("%s (%s)" % (key, " and ".join(short)))
        verdict("cover-" + name, not missing,
                "%d points%s" % (len(instances), ", at zero: " + ", ".join(missing) if missing else ""),
                known, results)

    print("Report in %s (annotated sources, misses.txt)" % options.out)
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
