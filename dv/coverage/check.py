#!/usr/bin/env python3
import argparse
import os
import re
import sys

LIMIT = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def fail(message):
    sys.exit(f"coverage: FAIL, {message}")


def read_lines(path, encoding="utf-8"):
    try:
        with open(path, encoding=encoding) as handle:
            return handle.read().split("\n")
    except (OSError, UnicodeDecodeError) as error:
        fail(f"cannot read {path} ({error})")


def read_counters(path):
    lines = read_lines(path, "latin-1")
    if not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{path} is not a coverage file")
    counters = []
    for number, line in enumerate(lines[1:], 2):
        if not line:
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            fail(f"{path}:{number}: line not understood")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        if not {"f", "l", "t"} <= fields.keys():
            fail(f"{path}:{number}: counter without file, line or type")
        counters.append((fields, int(match.group(2))))
    return counters


def main():
    parser = argparse.ArgumentParser()
    for name in ("merged", "runs", "logs"):
        parser.add_argument(f"--{name}", required=True)
    parser.add_argument("--list", default="dv/tests/ci.txt")
    parser.add_argument("--filelist", default="rtl/hps.f")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan", default="doc/verification.rst")
    args = parser.parse_args()
    problems = []

    # RUNS
    # Every unit and top line of the list must leave counters, unless it is
    # marked as a known failure
    runs = []
    for line in read_lines(args.list):
        fields = line.split("#")[0].split()
        if len(fields) < 3 or fields[0] not in ("unit", "top"):
            continue
        label = f"{fields[0]}_{fields[1]}_s{fields[2]}"
        path = os.path.join(args.runs, f"{label}.dat")
        if os.path.exists(path) and read_counters(path):
            runs.append(label)
        elif "# known:" in line:
            print(f"coverage: no counters from {label}, a known failure")
        else:
            problems.append(f"{label} left no counters")
    if not runs:
        fail(f"no counters from any run of {args.list}")

    # EXCLUSIONS
    rtl = set()
    for line in read_lines(args.filelist):
        if line.split("//")[0].strip().endswith(".sv"):
            rtl.add(os.path.normpath(line.split("//")[0].strip()))
    exclusions = []
    for number, line in enumerate(read_lines(args.exclusions), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        place = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", parts[0])
        if len(parts) != 3 or not all(parts) or not place:
            fail(f"{args.exclusions}:{number}: expected FILE:FIRST[-LAST] | TEXT | REASON")
        name, first = os.path.normpath(place.group(1)), int(place.group(2))
        last = int(place.group(3) or first)
        if name not in rtl:
            fail(f"{args.exclusions}:{number}: {name} is not a file of the RTL")
        source = read_lines(name)
        if last < first or last > len(source) or parts[1] not in source[first - 1]:
            fail(f"{args.exclusions}:{number}: line {first} of {name} no longer holds '{parts[1]}'")
        exclusions.append((number, name, set(range(first, last + 1))))

    # LINES AND BRANCHES
    # Counters of one source line add up over instances and runs. A line is
    # reached when a block that spans it ran. An excluded line is taken out of
    # every block, and a branch on it is dropped.
    counters = read_counters(args.merged)
    lines, branches, used = {}, {}, set()
    for fields, count in counters:
        name, line = os.path.normpath(fields["f"]), int(fields["l"])
        if name not in rtl or fields["t"] not in ("line", "branch"):
            continue
        spread = set()
        for part in filter(None, fields.get("S", "").split(",")):
            low, _, high = part.partition("-")
            spread.update(range(int(low), int(high or low) + 1))
        is_branch = fields.get("o") in BRANCH_KINDS
        for number, excluded_name, excluded in exclusions:
            if excluded_name == name and (spread & excluded or line in excluded):
                used.add(number)
                spread -= excluded
                is_branch = is_branch and line not in excluded
        for covered in spread:
            lines[name, covered] = lines.get((name, covered), 0) + count
        if is_branch:
            key = (name, line, fields["o"], fields.get("n", ""))
            branches[key] = branches.get(key, 0) + count
    for number, _, _ in exclusions:
        if number not in used:
            problems.append(f"exclusion at line {number} of {args.exclusions} matches no counter")
    if not lines or not branches:
        fail(f"no line or branch counter of the RTL in {args.merged}")
    for kind, counts in (("lines", lines), ("branches", branches)):
        for key in sorted(key for key, count in counts.items() if not count):
            print(f"hole {key[0]}:{key[1]} {key[2] if kind == 'branches' else 'line'}")
        reached = sum(1 for count in counts.values() if count)
        figure = 100.0 * reached / len(counts)
        print(f"coverage: {reached} of {len(counts)} {kind} reached, {figure:.1f} percent")
        if figure < LIMIT:
            problems.append(f"{kind} below {LIMIT:.0f} percent")

    # COVER POINTS
    # The names are those of the first column of the plan's table. A dotted
    # name is a cover property of a bound checker (instance and label), any
    # other a line "cover NAME COUNT" in the summary of a top-level run.
    properties, printed = {}, {}
    for fields, count in counters:
        if fields["t"] == "user":
            properties[fields.get("h", "")] = properties.get(fields.get("h", ""), 0) + count
    for label in runs:
        if label.startswith("top_"):
            for line in read_lines(os.path.join(args.logs, f"{label}.log"), "latin-1"):
                match = re.fullmatch(r"\s*cover (\S+) (\d+)\s*", line)
                if match:
                    printed[match.group(1)] = printed.get(match.group(1), 0) + int(match.group(2))
    section = re.search(r"\nCover points\n-+\n(.*?)\n[^\n]+\n-+\n",
                        "\n".join(read_lines(args.plan)), re.S)
    points, first_column = [], False
    for line in section.group(1).split("\n") if section else []:
        if re.match(r"\s*\* - ", line):
            first_column = True
        elif re.match(r"\s*- ", line):
            first_column = False
        if first_column:
            points += re.findall(r"``([A-Za-z0-9_.]+)``", line)
    if not points:
        fail(f"no cover point in the section Cover points of {args.plan}")
    for point in points:
        if "." in point:
            count = sum(value for name, value in properties.items() if name.endswith("." + point))
        else:
            count = printed.get(point, 0)
        print(f"cover {point} {count}")
        if not count:
            problems.append(f"cover point {point} not reached")

    for problem in problems:
        print(f"coverage: FAIL, {problem}")
    if not problems:
        print("coverage: PASS")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
