#!/usr/bin/env python3
import importlib
import pathlib
import re
import sys

import numpy as np
import py3gpp.helper

ROOT = pathlib.Path(__file__).resolve().parents[2]
SV_PATH = ROOT / "rtl" / "pkg" / "hps_rom_pkg.sv"
C_PATH = ROOT / "dv" / "model" / "hps_rom.h"

passed = 0
failed = 0


def check(condition, message):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print("FAIL:", message)


# REFERENCE VALUES

def reference_tables():
    rate_match = importlib.import_module("py3gpp.nrRateMatchPolar")
    return {
        "REL_SEQ": (10, [int(v) for v in py3gpp.helper.frozen_pos_table]),
        "CRC_IL_PATTERN": (8, [int(v) for v in py3gpp.helper.polar_precode_interleave(164)]),
        "SUBBLOCK_PATTERN": (5, [int(v) for v in rate_match.subblock_interleaving(np.arange(32))]),
    }


# SYSTEMVERILOG PARSER

def strip_sv_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def parse_sv(text):
    body = strip_sv_comments(text)
    if not re.search(r"\bpackage\s+hps_rom_pkg\s*;", body) or "endpackage" not in body:
        print("FAIL: no package hps_rom_pkg in", SV_PATH)
        return {}

    integers = {
        name: int(value)
        for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", body)
    }
    declaration = re.compile(
        r"localparam\s+logic\s*\[\s*(\w+)\s*-\s*1\s*:\s*0\s*\]\s*(\w+)\s*\[\s*(\w+)\s*\]\s*=\s*'\{(.*?)\}\s*;",
        re.S,
    )
    tables = {}
    for width_name, name, count_name, items in declaration.findall(body):
        width = integers.get(width_name, int(width_name) if width_name.isdigit() else None)
        count = integers.get(count_name, int(count_name) if count_name.isdigit() else None)
        entries = []
        for item in items.split(","):
            item = item.strip()
            match = re.fullmatch(r"(\d+)'d(\d+)", item)
            if match is None:
                entries.append((None, item))
            else:
                entries.append((int(match.group(1)), int(match.group(2))))
        tables[name] = (width, count, entries)
    return tables


def check_sv(references):
    if not SV_PATH.exists():
        check(False, f"{SV_PATH} is missing")
        return
    text = SV_PATH.read_text()
    first_line = text.splitlines()[0] if text else ""
    check("generated" in first_line.lower() and "gen_rom_pkg.py" in first_line and "py3gpp" in first_line
          and "not edit" in first_line.lower(), "first line of the package does not name its generator")

    tables = parse_sv(text)
    for name, (width, values) in references.items():
        if name not in tables:
            check(False, f"package has no array {name}")
            continue
        declared_width, declared_count, entries = tables[name]
        check(declared_width == width, f"{name}: declared width {declared_width}, expected {width}")
        check(declared_count == len(values), f"{name}: declared count {declared_count}, expected {len(values)}")
        check(len(entries) == len(values), f"{name}: {len(entries)} entries in the package, expected {len(values)}")
        for index, expected in enumerate(values):
            if index >= len(entries):
                check(False, f"{name}[{index}] missing")
                continue
            literal_width, value = entries[index]
            if literal_width is None:
                check(False, f"{name}[{index}] not parsed: {value!r}")
            else:
                check(literal_width == width and value == expected,
                      f"{name}[{index}] is {literal_width}'d{value}, py3gpp gives {expected}")


# C HEADER PARSER

def check_c(references):
    if not C_PATH.exists():
        check(False, f"{C_PATH} is missing")
        return
    body = re.sub(r"/\*.*?\*/", " ", C_PATH.read_text(), flags=re.S)
    for name, (_, values) in references.items():
        match = re.search(r"hps_rom_" + name.lower() + r"\s*\[[^\]]*\]\s*=\s*\{(.*?)\}\s*;", body, re.S)
        if match is None:
            check(False, f"C header has no table hps_rom_{name.lower()}")
            continue
        items = [item.strip() for item in match.group(1).split(",")]
        check(len(items) == len(values), f"hps_rom_{name.lower()}: {len(items)} entries, expected {len(values)}")
        for index, expected in enumerate(values):
            if index >= len(items) or not items[index].isdigit():
                check(False, f"hps_rom_{name.lower()}[{index}] missing or not parsed")
            else:
                check(int(items[index]) == expected,
                      f"hps_rom_{name.lower()}[{index}] is {items[index]}, py3gpp gives {expected}")


def main():
    references = reference_tables()
    check_sv(references)
    check_c(references)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
