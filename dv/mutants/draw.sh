#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

seed=20261220
per_class=15
per_unit=3
output=${1:-dv/mutants/table.tsv}
work=${BUILD:-build}/mutants/draw

# The committed table is the record of the draw and holds the results, so a
# later draw goes to another file and its new rows are added by hand. The
# simulator build check needs SIM2_BUILD, which make exports.
if [ -e "$output" ]; then
  echo "draw.sh: $output exists, name another output file" >&2
  exit 1
fi

if [ -z "${SIM2_BUILD:-}" ]; then
  echo "draw.sh: SIM2_BUILD is not set, run it through make mutants-draw" >&2
  exit 1
fi

rm -rf "$work"
mkdir -p "$work"
cp -r rtl "$work/rtl"
ln -s "$PWD/dv" "$work/dv"

cat >"$work/sites.py" <<'EOF'
import os
import re
import subprocess
import sys

UNITS = [  # file prefix, unit, test
    ("hps_chan", "hps_chan", "chan"),
    ("hps_cons", "hps_cons", "cons"),
    ("hps_dci", "hps_dci", "gen_front"),
    ("hps_enc", "hps_enc", "gen_front"),
    ("hps_rm", "hps_rm", "gen_front"),
    ("hps_llrbuf", "hps_llrbuf", "llrbuf"),
    ("hps_rr", "hps_rr", "rr"),
    ("hps_scl", "hps_scl", "scl"),
    ("hps_sort", "hps_sort", "sort"),
    ("hps_srch", "hps_srch", "srch"),
    ("hps_regs", "hps_regs", "regs"),
    ("hps_slot", "hps_slot", "slot"),
]
GENERATED = {"rtl/gen/hps_chan_rom_pkg.sv"}

# A site is control logic when its file is in rtl/ctl, when the line names one
# of these words, or when it is a case item of a case on such a signal. Every
# other site is datapath.
CONTROL = re.compile(r"valid|ready|state|phase|count|kill|status|flush|ptr|busy|done|start|req"
                     r"|grant|tag|addr|full|empty|rst", re.I)
KEYWORDS = {"assign", "if", "else", "return", "case", "casez", "unique", "priority", "end",
            "begin", "default", "for", "always_ff", "always_comb", "always", "endcase"}

# FAULT OPERATORS, IN ORDER
#   eq      swap == and !=
#   rel     swap < and <=, or > and >=
#   and     replace && with ||
#   not     invert the condition of an if with !, or drop a !
#   add     replace a binary + with -, or - with +
#   const   change a constant c to c+1 (a sized value wraps at its width, the
#           fill values '0 and '1 swap, and range-select bounds are left alone)
#   mux     swap the arms of ?:
#   or      drop the term after || or |
#   stuck   tie the right-hand side of an assignment to '0
# An operator looks only at the right-hand side of an assignment, the condition
# of an if or case, and the whole of a continuation line, and it changes the
# first match there.
OPERATORS = ["eq", "rel", "and", "not", "add", "const", "mux", "or", "stuck"]


def unit_of(path):
    name = path.rsplit("/", 1)[-1]
    for prefix, unit, test in UNITS:
        if name == prefix + ".sv" or name.startswith(prefix + "_"):
            return unit, test
    raise SystemExit(f"draw.sh: no unit for {path}")


def strip_comment(line, in_block):
    code = ""
    i = 0
    while i < len(line):
        if in_block:
            end = line.find("*/", i)
            if end < 0:
                return code, True
            i = end + 2
            in_block = False
        elif line.startswith("/*", i):
            in_block = True
            i += 2
        elif line.startswith("//", i):
            break
        else:
            code += line[i]
            i += 1
    return code.rstrip(), in_block


def depth_scan(text, start, stop_chars):
    """Index of the first stop character at depth zero from start, or len."""
    depth = 0
    for i in range(start, len(text)):
        c = text[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            if depth == 0 and c in stop_chars:
                return i
            depth -= 1
        elif depth == 0 and c in stop_chars:
            return i
    return len(text)


def assignment_op(text, start=0):
    """Position and length of the first assignment operator at depth zero."""
    depth = 0
    i = start
    while i < len(text):
        c = text[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0:
            two = text[i:i + 2]
            if two == "<=" and text[i - 1:i] not in "<":
                return i, 2
            if two in ("|=", "&=", "^=", "+=", "-="):
                return i, 2
            if c == "=" and text[i + 1:i + 2] != "=" and text[i - 1:i] not in "=!<>":
                return i, 1
        i += 1
    return None


def statement_spans(code, offset):
    """Spans of a statement starting at offset: an if, an assignment or a return."""
    rest = code[offset:]
    lead = len(rest) - len(rest.lstrip())
    offset += lead
    rest = code[offset:]
    match = re.match(r"(end\s+)?else\s+", rest)
    if match:
        offset += match.end()
        rest = code[offset:]
    if re.match(r"if\s*\(", rest):
        open_at = offset + rest.index("(")
        close_at = depth_scan(code, open_at + 1, ")")
        spans = [(open_at + 1, close_at)]
        kind = "if" if close_at < len(code) else "if-open"
        if close_at < len(code):
            body = code[close_at + 1:]
            if body.strip() and not body.strip().startswith("begin"):
                inner, _, inner_kind = statement_spans(code, close_at + 1)
                spans += inner
                if inner_kind == "assign":
                    return spans, (open_at, close_at), "if-assign"
        return spans, (open_at, close_at), kind
    if re.match(r"return\b", rest):
        return [(offset + 6, len(code))], None, "return"
    if re.match(r"(unique\s+|priority\s+)?case[zx]?\s*\(", rest):
        open_at = offset + rest.index("(")
        return [(open_at + 1, depth_scan(code, open_at + 1, ")"))], None, "case"
    if rest.startswith("assign "):
        offset += 7
    op = assignment_op(code, offset)
    if op:
        return [(op[0] + op[1], len(code))], None, "assign"
    return [], None, "none"


# Sites are assignments, conditions and case items, with their continuation
# lines. Comments, blank lines, declarations, port connections, loop headers,
# enum and struct bodies, assertion-only code and the generated tables are not.
def sites(paths):
    for path in paths:
        if path in GENERATED:
            continue
        unit, test = unit_of(path)
        in_block = False
        in_header = False
        skip_depth = 0  # typedef bodies
        skip_ifdef = 0  # assertion-only code
        open_statement = False
        case_stack = []
        with open(path) as handle:
            lines = handle.read().split("\n")
        for number, line in enumerate(lines, 1):
            code, in_block = strip_comment(line, in_block)
            stripped = code.strip()
            if not stripped:
                continue
            if re.match(r"`if(n)?def\s+(SYNTHESIS|ASSERT|FORMAL)", stripped) or skip_ifdef:
                if stripped.startswith("`if"):
                    skip_ifdef += 1
                elif stripped.startswith("`endif"):
                    skip_ifdef -= 1
                continue
            if re.match(r"(module|package|interface)\b", stripped):
                in_header = stripped.startswith("module")
            if in_header:
                if stripped.endswith(");"):
                    in_header = False
                continue
            if stripped.startswith("typedef") or skip_depth:
                skip_depth += code.count("{") - code.count("}")
                if skip_depth <= 0 and stripped.endswith(";"):
                    skip_depth = 0
                elif skip_depth <= 0:
                    skip_depth = 1
                continue
            if re.search(r"\b(assert|assume|cover)\s+property\b|\bassert\s*\(", stripped):
                continue

            kind = None
            spans = []
            condition = None
            control_case = False
            if open_statement:
                kind = "cont"
                spans = [(0, len(code))]
                open_statement = not (stripped.endswith(";") or stripped.endswith("begin"))
            else:
                first = re.match(r"[\w.:]+", stripped)
                word = first.group(0) if first else ""
                if word in ("endcase",):
                    if case_stack:
                        case_stack.pop()
                    continue
                if stripped.startswith(".") or stripped.startswith(")") or stripped.startswith("#"):
                    continue
                if word in ("for", "always_ff", "always_comb", "always", "begin", "end", "else",
                            "function", "endfunction", "task", "endtask", "generate",
                            "endgenerate", "initial", "final", "genvar", "localparam",
                            "parameter", "logic", "wire", "reg", "bit", "byte", "int",
                            "integer", "import", "export", "input", "output", "inout",
                            "endmodule", "endpackage", "typedef", "automatic", "const") \
                        and not re.match(r"(end\s+)?else\s+if\b", stripped) \
                        and not re.match(r"else\s+\w+.*(<=|=)", stripped):
                    continue
                if word and word not in KEYWORDS \
                        and re.match(r"[\w.:]+(\s*#\s*\(.*)?\s+[A-Za-z_]\w*\s*(\[|;|=|\(|,|$)", stripped):
                    continue  # declaration or instance
                item = None
                if case_stack:
                    item = re.match(r"((?:[\w']+|[\w']+::\w+)(?:\s*,\s*(?:[\w']+))*)\s*:(?!:)\s*", code.lstrip())
                if item and not re.match(r"(if|else|assign|return)\b", item.group(1)):
                    control_case = case_stack[-1]
                    offset = len(code) - len(code.lstrip()) + item.end()
                    if offset < len(code) and not code[offset:].strip().startswith("begin"):
                        spans, condition, inner = statement_spans(code, offset)
                        kind = "item-" + inner
                    else:
                        kind = "item"
                else:
                    spans, condition, kind = statement_spans(code, 0)
                    if kind == "none":
                        continue
                if kind.endswith("case"):
                    inside = code[spans[0][0]:spans[0][1]]
                    case_stack.append(bool(CONTROL.search(inside)))
                if kind in ("assign", "return", "item-assign", "if-assign", "item-if-assign"):
                    open_statement = not stripped.endswith(";")
                elif kind in ("if-open", "item-if-open"):
                    open_statement = True
            if path.startswith("rtl/ctl/") or CONTROL.search(stripped) or control_case:
                site_class = "control"
            else:
                site_class = "datapath"
            yield {"unit": unit, "test": test, "class": site_class, "file": path,
                   "line": number, "code": code, "spans": spans, "kind": kind,
                   "condition": condition}


# OPERATORS
# Each returns the mutated code line or None when it does not apply.

def first_in_spans(site, pattern):
    for start, end in site["spans"]:
        match = re.compile(pattern).search(site["code"], start, end)
        if match:
            return match
    return None


def replace_at(code, start, end, text):
    return code[:start] + text + code[end:]


def op_eq(site):
    match = first_in_spans(site, r"(?<![=!])(==|!=)(?!=)")
    if not match:
        return None
    return replace_at(site["code"], *match.span(), "!=" if match.group(1) == "==" else "==")


def op_rel(site):
    match = first_in_spans(site, r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])")
    if not match:
        return None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_at(site["code"], *match.span(), swap[match.group(1)])


def op_and(site):
    match = first_in_spans(site, r"&&")
    return replace_at(site["code"], *match.span(), "||") if match else None


def op_not(site):
    code = site["code"]
    if site["condition"] and site["condition"][1] < len(code):
        start, end = site["condition"]
        return code[:start + 1] + "!(" + code[start + 1:end] + ")" + code[end:]
    match = first_in_spans(site, r"!(?!=)")
    return replace_at(code, *match.span(), "") if match else None


def op_add(site):
    match = first_in_spans(site, r"(?<=\S) ([+-]) (?=\S)")
    if not match:
        return None
    return replace_at(site["code"], match.start(1), match.end(1),
                      "-" if match.group(1) == "+" else "+")


LITERAL = r"(?<![\w'$])(\d+)?'([sS]?)([bBdDhH])([0-9a-fA-F_]+)|(?<![\w'$.])'([01])(?!\w)|(?<![\w'$.])(\d+)(?![\w'.])"


def in_range_select(code, position):
    depth = 0
    for i in range(position - 1, -1, -1):
        if code[i] == "]":
            depth += 1
        elif code[i] == "[":
            if depth == 0:
                close = depth_scan(code, i + 1, "]")
                return ":" in code[i + 1:close]
            depth -= 1
    return False


def op_const(site):
    match = None
    for start, end in site["spans"]:
        for candidate in re.compile(LITERAL).finditer(site["code"], start, end):
            if not in_range_select(site["code"], candidate.start()):
                match = candidate
                break
        if match:
            break
    if not match:
        return None
    width, signed, base, digits, fill, plain = match.groups()
    if plain is not None:
        new = str(int(plain) + 1)
    elif fill is not None:
        new = "'" + ("0" if fill == "1" else "1")
    else:
        radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
        if re.search(r"[xXzZ]", digits):
            return None
        value = int(digits.replace("_", ""), radix) + 1
        if width:
            value %= 1 << int(width)
        size = len(digits) if radix != 10 else 0
        text = {2: format(value, f"0{size}b"), 10: str(value), 16: format(value, f"0{size}x")}[radix]
        new = (width or "") + "'" + signed + base + text
    return replace_at(site["code"], *match.span(), new)


def op_mux(site):
    code = site["code"]
    for start, end in site["spans"]:
        question = code.find("?", start, end)
        if question < 0:
            continue
        colon = depth_scan(code, question + 1, ":;,)")
        if colon >= end or code[colon] != ":":
            return None
        tail = depth_scan(code, colon + 1, ";,)")
        if tail >= len(code) or tail > end:
            return None
        true_arm = code[question + 1:colon].strip()
        false_arm = code[colon + 1:tail].strip()
        if not true_arm or not false_arm or true_arm == false_arm:
            return None
        return code[:question + 1] + " " + false_arm + " : " + true_arm + code[tail:]
    return None


def op_or(site):
    code = site["code"]
    match = first_in_spans(site, r" (\|\||\|) ")
    if not match:
        return None
    operand = re.compile(r"\s*[!~]?(\((?:[^()]|\([^()]*\))*\)|[\w.']+(\[[^\]]*\])*(\.\w+)*)")
    term = operand.match(code, match.end())
    if not term:
        return None
    after = code[term.end():].lstrip()
    if after and not re.match(r"(\)|;|,|\|\||\| |\?|:)", after):
        return None
    return code[:match.start()] + code[term.end():]


def op_stuck(site):
    if not site["kind"].endswith("assign") or not site["code"].rstrip().endswith(";"):
        return None
    start, end = site["spans"][-1]
    rhs = site["code"][start:end].strip().rstrip(";").strip()
    if rhs in ("'0", "0", "1'b0") or not rhs:
        return None
    return site["code"][:start] + " '0;"


APPLY = {"eq": op_eq, "rel": op_rel, "and": op_and, "not": op_not, "add": op_add,
         "const": op_const, "mux": op_mux, "or": op_or, "stuck": op_stuck}


# Row n (from 0) tries the operators from position n mod 9 on, wrapping round,
# and takes the first that applies.
def mutate(site, row):
    for step in range(len(OPERATORS)):
        name = OPERATORS[(row + step) % len(OPERATORS)]
        new = APPLY[name](site)
        if new is not None and new != site["code"]:
            return name, new
    return None, None


def site_key(site):
    return f"{site['file']}:{site['line']}"


# LIST: every site with at least one fault, as file:line unit class
def list_sites(paths):
    for site in sites(paths):
        if mutate(site, 0)[0]:
            print(f"{site_key(site)}\t{site['unit']}\t{site['class']}")


# PICK: walk the shuffled lists and keep the faults that build
# The lists are taken in turns, one control site and one datapath site, twice.
# The first pass takes the first site of every unit that has none yet, the
# second any site, until each class is full, with a cap on the sites of a unit.
# A fault that does not build in Verilator or in the simulator is left out and
# the next drawn site takes its row, because a build error is no kill.
def pick(paths, control_file, datapath_file, tests_file, work, per_class, per_unit, output):
    by_key = {site_key(site): site for site in sites(paths)}
    shuffled = {}
    for name, list_file in (("control", control_file), ("datapath", datapath_file)):
        with open(list_file) as handle:
            shuffled[name] = [line.split("\t")[0] for line in handle.read().split("\n") if line]
    tests = {}
    with open(tests_file) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if fields and fields[0] == "unit":
                tests[fields[1]] = fields
    order = []
    for index in range(max(len(shuffled["control"]), len(shuffled["datapath"]))):
        for name in ("control", "datapath"):
            if index < len(shuffled[name]):
                order.append(by_key[shuffled[name][index]])

    units = sorted({unit for _, unit, _ in UNITS})
    taken = []
    seen = set()
    count = {"control": 0, "datapath": 0}
    per = {unit: 0 for unit in units}

    def builds(site, new):
        lines_path = f"{work}/{site['file']}"
        with open(lines_path) as handle:
            original = handle.read()
        lines = original.split("\n")
        indent = lines[site["line"] - 1][:len(lines[site["line"] - 1]) - len(lines[site["line"] - 1].lstrip())]
        lines[site["line"] - 1] = indent + new.strip()
        with open(lines_path, "w") as handle:
            handle.write("\n".join(lines))
        fields = tests[site["test"]]
        top, filelist = fields[3], fields[5]
        sources = " ".join(f for f in fields[6:] if not f.startswith("+"))
        try:
            verilator = subprocess.run(
                ["verilator", "--lint-only", "--timing", "-Wno-fatal", "--top-module", top,
                 "-f", filelist], cwd=work, capture_output=True, text=True)
            simulator = subprocess.run(
                ["bash", "-c", 'eval "$SIM2_BUILD"'], cwd=work, capture_output=True, text=True,
                env={**os.environ, "FILES": f"-f {filelist} {sources}", "TOP": top})
        finally:
            with open(lines_path, "w") as handle:
                handle.write(original)
        if verilator.returncode:
            return "Verilator: " + (verilator.stderr.strip().split("\n") or [""])[0]
        if simulator.returncode:
            return "simulator: " + ((simulator.stdout + simulator.stderr).strip().split("\n") or [""])[0]
        return None

    def consider(site, first_pass):
        key = site_key(site)
        if key in seen or count[site["class"]] >= per_class or per[site["unit"]] >= per_unit:
            return
        if first_pass and per[site["unit"]]:
            return
        seen.add(key)
        operator, new = mutate(site, len(taken))
        failure = builds(site, new)
        if failure:
            print(f"draw.sh: left out {key} ({operator}), it does not build: {failure}",
                  file=sys.stderr)
            return
        taken.append((site, operator, new))
        count[site["class"]] += 1
        per[site["unit"]] += 1

    for site in order:
        if all(per[unit] for unit in units):
            break
        consider(site, True)
    for site in order:
        consider(site, False)
    missing = [unit for unit in units if not per[unit]]
    if missing or count["control"] < per_class or count["datapath"] < per_class:
        raise SystemExit(f"draw.sh: short draw, {count}, units without a site: {missing}")

    with open(output, "w") as handle:
        handle.write("# Every row is a deliberate test bug. It is applied to a copy of the RTL "
                     "under build/mutants and never to the product.\n")
        handle.write("id\tunit\tclass\tfile\tline\told\tnew\ttest\n")
        for row, (site, operator, new) in enumerate(taken, 1):
            handle.write("\t".join([f"m{row:02d}", site["unit"], site["class"], site["file"],
                                    str(site["line"]), site["code"].strip(), new.strip(),
                                    site["test"]]) + "\n")
            print(f"m{row:02d} {site['unit']:<10} {site['class']:<8} {operator:<5} "
                  f"{site['file']}:{site['line']}")


if __name__ == "__main__":
    paths = sys.stdin.read().split()
    if sys.argv[1] == "list":
        list_sites(paths)
    else:
        pick(paths, *sys.argv[2:6], int(sys.argv[6]), int(sys.argv[7]), sys.argv[8])
EOF

# CANDIDATE SITES
# Each class is shuffled with a fixed seed, so the draw repeats on the same RTL
files=$(ls rtl/gen/*.sv rtl/rx/*.sv rtl/ctl/*.sv | sort)
python3 "$work/sites.py" list <<<"$files" >"$work/sites.tsv"
for class in control datapath; do
  awk -F '\t' -v class=$class '$3 == class' "$work/sites.tsv" |
    shuf --random-source=<(yes $seed) >"$work/$class.tsv"
  echo "draw.sh: $(wc -l <"$work/$class.tsv") $class sites"
done

# DRAW AND BUILD CHECK
python3 "$work/sites.py" pick "$work/control.tsv" "$work/datapath.tsv" dv/tests/ci.txt \
  "$work" $per_class $per_unit "$output" <<<"$files"
echo "draw.sh: wrote $output"
