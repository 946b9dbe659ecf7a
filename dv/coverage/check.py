#!/usr/bin/env python3

import argparse
import glob
import os
import re
import sys

LIMIT = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


# INPUTS

def rtl_files(filelist):
    files = []
    with open(filelist) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line.endswith(".sv"):
                files.append(os.path.normpath(line))
    if not files:
        fail(f"no source file in {filelist}")
    return files


def expected_runs(test_list):
    """Labels of the Verilator runs of the list, with the known-failure reason if any."""
    runs = {}
    with open(test_list) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if len(fields) < 3 or fields[0] not in ("unit", "top"):
                continue
            known = line.split("# known:")[1].strip() if "# known:" in line else ""
            runs[f"{fields[0]}_{fields[1]}_s{fields[2]}"] = known
    if not runs:
        fail(f"no unit or top line in {test_list}")
    return runs


def read_points(path):
    """Every counter of a coverage file as a dict of its key fields and its count."""
    points = []
    with open(path, encoding="latin-1") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path} is not a coverage file")
        for number, line in enumerate(handle, 2):
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                fail(f"{path}:{number}: line not understood")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            if not {"f", "l", "t"} <= fields.keys():
                fail(f"{path}:{number}: counter without file, line or type")
            fields["f"] = os.path.normpath(fields["f"])
            points.append((fields, int(match.group(2))))
    if not points:
        fail(f"{path} holds no counter")
    return points


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, files):
    """Excluded line ranges per file. Each entry gives the text of its first line,
    so that an entry whose lines have moved fails instead of hiding others."""
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 3 or not all(parts):
                fail(f"{path}:{number}: expected FILE:FIRST[-LAST] | TEXT | REASON")
            where, text, reason = parts
            match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", where)
            if not match:
                fail(f"{path}:{number}: bad place {where}")
            name = os.path.normpath(match.group(1))
            first = int(match.group(2))
            last = int(match.group(3) or first)
            if name not in files:
                fail(f"{path}:{number}: {name} is not a file of the RTL")
            with open(name) as source:
                source_lines = source.read().split("\n")
            if first > last or last > len(source_lines) or text not in source_lines[first - 1]:
                fail(f"{path}:{number}: line {first} of {name} no longer holds '{text}'")
            exclusions.append({"file": name, "lines": range(first, last + 1), "text": text,
                               "reason": reason, "used": 0, "entry": number})
    return exclusions


# FIGURES

def figures(points, files, exclusions):
    """Hit and total lines and branches per file, after the exclusions."""
    line_count = {name: {} for name in files}
    branch_count = {name: {} for name in files}
    for fields, count in points:
        name = fields["f"]
        if name not in line_count or fields["t"] not in ("line", "branch"):
            continue
        line = int(fields["l"])
        spread = line_set(fields.get("S", ""))
        is_branch = fields.get("o") in BRANCH_KINDS
        for entry in exclusions:
            if entry["file"] != name:
                continue
            if spread & set(entry["lines"]) or (is_branch and line in entry["lines"]):
                entry["used"] += 1
            spread -= set(entry["lines"])
            if line in entry["lines"]:
                is_branch = False
        for covered in spread:
            line_count[name][covered] = line_count[name].get(covered, 0) + count
        if is_branch:
            key = (line, fields.get("n", ""), fields["o"])
            branch_count[name][key] = branch_count[name].get(key, 0) + count
    return line_count, branch_count


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    if not total:
        return f"{'-':>17}"
    return f"{hit:5}/{total:5} {percent(hit, total):5.1f}"


def ranges(numbers):
    text = []
    numbers = sorted(numbers)
    start = None
    for index, number in enumerate(numbers):
        if start is None:
            start = number
        if index + 1 == len(numbers) or numbers[index + 1] != number + 1:
            text.append(str(start) if start == number else f"{start}-{number}")
            start = None
    return ",".join(text)


# COVER POINTS
# The points are the names of the table in the section Cover points of the
# verification plan. A name with a dot is a cover property of a bound checker
# (instance and label), any other a line "cover NAME COUNT" of the top-level
# testbench summary.

def plan_points(plan):
    with open(plan) as handle:
        text = handle.read()
    match = re.search(r"\nCover points\n-+\n(.*?)\n[^\n]+\n-+\n", text, re.S)
    if not match:
        fail(f"no section Cover points in {plan}")
    names = []
    in_first_cell = False
    for line in match.group(1).split("\n"):
        if re.match(r"\s*\* - ", line):
            in_first_cell = True
        elif re.match(r"\s*- ", line):
            in_first_cell = False
        if in_first_cell:
            names += re.findall(r"``([A-Za-z0-9_.]+)``", line)
    if not names:
        fail(f"no point in the section Cover points of {plan}")
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True, help="merged coverage file")
    parser.add_argument("--runs", required=True, help="coverage files of the runs")
    parser.add_argument("--logs", required=True, help="logs of the runs")
    parser.add_argument("--list", default="dv/tests/ci.txt")
    parser.add_argument("--filelist", default="rtl/hps.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan", default="doc/verification.rst")
    parser.add_argument("--holes", required=True, help="file for the uncovered lines and branches")
    args = parser.parse_args()
    status = 0

    # Every Verilator run of the list must have written its counters
    runs = expected_runs(args.list)
    present = {os.path.basename(path)[:-4] for path in glob.glob(os.path.join(args.runs, "*.dat"))}
    used_runs = []
    for label, known in runs.items():
        if label in present:
            used_runs.append(label)
        elif known:
            print(f"coverage: no counters from {label}, a known failure ({known})")
        else:
            print(f"coverage: no counters from {label}")
            status = 1
    print(f"coverage: {len(used_runs)} of {len(runs)} Verilator runs of {args.list}")

    files = rtl_files(args.filelist)
    exclusions = read_exclusions(args.exclusions, files)
    points = read_points(args.merged)
    line_count, branch_count = figures(points, files, exclusions)
    for entry in exclusions:
        if not entry["used"]:
            print(f"coverage: exclusion at line {entry['entry']} of {args.exclusions} matches no counter")
            status = 1

    # Per file and in total
    print(f"{'file':34} {'lines':>17} {'branches':>17}")
    totals = [0, 0, 0, 0]
    with open(args.holes, "w") as holes:
        for name in files:
            lines = line_count[name]
            branches = branch_count[name]
            if not lines and not branches:
                continue
            row = [sum(1 for count in lines.values() if count), len(lines),
                   sum(1 for count in branches.values() if count), len(branches)]
            totals = [total + value for total, value in zip(totals, row)]
            low = " *" if percent(*row[:2]) < LIMIT or percent(*row[2:]) < LIMIT else ""
            print(f"{name:34} {cell(*row[:2])} {cell(*row[2:])}{low}")
            missed_lines = [line for line, count in lines.items() if not count]
            missed_branches = sorted(key for key, count in branches.items() if not count)
            if missed_lines or missed_branches:
                holes.write(f"{name}\n  lines: {ranges(missed_lines)}\n  branches: "
                            + ", ".join(f"{line} {kind}" for line, _, kind in missed_branches) + "\n")
    if totals[1] == 0 or totals[3] == 0:
        fail("no line or branch counter of the RTL")
    line_figure = percent(*totals[:2])
    branch_figure = percent(*totals[2:])
    print(f"{'total':34} {cell(*totals[:2])} {cell(*totals[2:])}")
    print(f"coverage: {len(exclusions)} exclusions; files marked * are below {LIMIT:.0f} percent; "
          f"uncovered lines in {args.holes}")

    # Cover points of the plan, counted over the same runs
    logged = {}
    for label in used_runs:
        if not label.startswith("top_"):
            continue
        log = os.path.join(args.logs, f"{label}.log")
        if not os.path.exists(log):
            fail(f"no log {log}")
        with open(log, errors="replace") as handle:
            for line in handle:
                match = re.match(r"\s*cover (\S+) (\d+)\s*$", line)
                if match:
                    logged[match.group(1)] = logged.get(match.group(1), 0) + int(match.group(2))
    user = {}
    for fields, count in points:
        if fields["t"] == "user":
            hierarchy = fields.get("h", "")
            user[hierarchy] = user.get(hierarchy, 0) + count
    unreached = 0
    names = plan_points(args.plan)
    extra = sorted(set(logged) - set(names))
    if extra:
        print("coverage: printed but not in the plan: " + ", ".join(extra))
    for name in names:
        if "." in name:
            counts = [count for hierarchy, count in user.items() if hierarchy.endswith("." + name)]
            count = sum(counts) if counts else None
        else:
            count = logged.get(name)
        if count is None:
            print(f"cover {name:28} not found")
        else:
            print(f"cover {name:28} {count}")
        if not count:
            unreached += 1

    print(f"lines {line_figure:.1f} percent, branches {branch_figure:.1f} percent, "
          f"{unreached} cover points unreached")
    if line_figure < LIMIT or branch_figure < LIMIT or unreached:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
