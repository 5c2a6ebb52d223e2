#!/usr/bin/env python3
"""Draw the RTL lines of the mutation check and write their faults to mutants.tsv.

A draw with --lines is limited to the named files or line ranges, packages
included, and takes --add rows from each of them. Ranges joined with + form
one pool. A line that continues a statement is drawn like the line that
starts it.
"""
import argparse
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = "dv/mutants/mutants.tsv"
SEED = "butterbur-mutants-1"
PER_UNIT = 5

COLUMNS = ["id", "unit", "control", "file", "line", "old", "new", "test"]

# units in draw order, each with its files and the test of every file
UNITS = [
    ("front", [(r"bb_ingest\w*|bb_desc_queue|bb_chan_mem|bb_rotation\w*", "unit_front"),
               (r"bb_axis_slice", "unit_slice")]),
    ("qr", [(r"bb_qr\w*|bb_cordic\w*", "unit_qr")]),
    ("kbest", [(r"bb_kbest_\w+", "unit_kbest")]),
    ("lane", [(r"bb_survivor_mem|bb_llr_unit|bb_lane", "unit_lane")]),
    ("output", [(r"bb_output", "unit_output"), (r"bb_regs|bb_timebase", "unit_regs")]),
    ("top", [(r"bb_mimo_top\w*|bb_ram_\w+|bb_reset_sync", "top_all_modulations")]),
]

# A line is control logic when a name part of the signal it assigns, or of a
# signal in its if condition, is one of these words.
CONTROL_WORDS = {
    "valid", "ready", "state", "en", "enable", "ce", "we", "count", "counter", "cnt",
    "ptr", "pointer", "head", "tail", "sel", "select", "idx", "index", "addr", "push",
    "pop", "take", "taken", "full", "empty", "done", "busy", "start", "stall", "load",
    "claim", "release", "lead", "trail", "phase", "parity", "hit", "skip", "drop", "open",
    "fire", "accept", "leave", "credit", "last", "first", "bank", "tag", "wr", "rd",
    "end", "flight", "active", "packet", "read", "write", "access", "wen", "ren", "rst",
    "reset", "irq",
}

DECL_KEYWORDS = ("logic", "bit", "int", "integer", "localparam", "parameter", "typedef",
                 "wire", "reg", "genvar", "input", "output", "inout", "import", "function",
                 "module", "for", "case", "unique", "priority", "endcase", "struct")

LHS = r"(?:\{[^}]*\}|[A-Za-z_]\w*(?:\s*\[[^\]]*\]|\.\w+)*)"
CASE_LABEL = r"(?:(?:[A-Z_][A-Z0-9_]*|default)(?:\s*,\s*[A-Z_][A-Z0-9_]*)*\s*:\s*)?"
ASSIGN_RE = re.compile(r"^(\s*(?:assign\s+)?" + CASE_LABEL + r")(" + LHS + r")(\s*(?:<=|=)\s*)(.*)$")
IF_RE = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(")
RETURN_RE = re.compile(r"^(\s*return\s+)(.*)$")
OPERAND_END = re.compile(r"[\w)\]'}]\s*$")


def git_files():
    out = subprocess.run(["git", "ls-files", "rtl"], cwd=ROOT, capture_output=True, text=True,
                         check=True).stdout.split()
    names = [p for p in out if p.endswith(".sv") and not p.startswith("rtl/macros/")
             and not p.endswith("_pkg.sv")]
    return sorted(names)


def unit_of(path):
    name = os.path.basename(path)[:-3]
    for unit, groups in UNITS:
        for pattern, test in groups:
            if re.fullmatch(pattern, name):
                return unit, test
    sys.exit(f"draw: {path} belongs to no unit")


def code_lines(text):
    """Yield (number, line, code) for lines outside comments and SYNTHESIS-off blocks."""
    in_block = False
    skip_depth = 0
    depth = 0
    in_header = False
    for number, line in enumerate(text.splitlines(), 1):
        code = line
        if in_block:
            end = code.find("*/")
            if end < 0:
                continue
            code = " " * (end + 2) + code[end + 2:]
            in_block = False
        code = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group(0)), code)
        start = code.find("/*")
        if start >= 0:
            code = code[:start]
            in_block = True
        code = code.split("//", 1)[0]
        stripped = code.strip()

        # preprocessor nesting
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            depth += 1
            if skip_depth == 0 and re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
                skip_depth = depth
            continue
        if re.match(r"`endif\b", stripped):
            if skip_depth == depth:
                skip_depth = 0
            depth -= 1
            continue
        if stripped.startswith("`") or skip_depth:
            continue

        # module header up to the closing of its port list
        if re.match(r"module\b", stripped):
            in_header = True
        if in_header:
            if re.match(r"\)\s*;", stripped):
                in_header = False
            continue
        if stripped:
            yield number, line, code


def span_end(text, start):
    """Index after the bracket group opening at start, or -1."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for index in range(start, len(text)):
        char = text[index]
        if char in pairs:
            stack.append(pairs[char])
        elif stack and char == stack[-1]:
            stack.pop()
            if not stack:
                return index + 1
    return -1


def protected(region):
    """Positions inside range selects and part selects, which no operator touches."""
    mask = [False] * len(region)
    for match in re.finditer(r"\[", region):
        end = span_end(region, match.start())
        if end < 0:
            end = len(region)
        if ":" in region[match.start():end]:
            for index in range(match.start(), end):
                mask[index] = True
    return mask


def statement(code):
    """(kind, mutable start, mutable end, names) of a statement line, or None."""
    stripped = code.strip()
    if not stripped or stripped.split()[0].rstrip(";") in DECL_KEYWORDS:
        return None
    if stripped.startswith(".") or stripped.startswith("#"):
        return None

    match = IF_RE.match(code)
    if match:
        if re.search(r"begin\s*:\s*\w+", code) or re.search(r"\(\s*!\s*rst_n\w*\s*\)", code):
            return None  # generate branch or the reset branch of a flop
        start = match.end() - 1
        end = span_end(code, start)
        if end < 0:
            return "if-open", start + 1, len(code.rstrip()), signal_names(code[start:])
        return "if", start + 1, end - 1, signal_names(code[start:end])

    match = RETURN_RE.match(code)
    if match:
        return "return", match.end(1), len(code.rstrip()), []

    match = ASSIGN_RE.match(code)
    if match:
        lhs = match.group(2)
        if re.fullmatch(r"[A-Z_][A-Z0-9_]*", lhs):
            return None
        start = match.end(3)
        return "assign", start, len(code.rstrip()), [re.sub(r"\[[^\]]*\]", "", lhs)]
    return None


def signal_names(text):
    names = re.findall(r"(?<!['\w])[A-Za-z_]\w*", text)
    return [n for n in names if not re.fullmatch(r"[A-Z_][A-Z0-9_]*", n)]


def is_control(names):
    for name in names:
        for word in re.split(r"[^A-Za-z0-9]+|_", name):
            if word.lower() in CONTROL_WORDS:
                return True
    return False


# fault operators, in the order they are tried


def op_equality(region, mask):
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", region):
        if not mask[match.start()]:
            new = "!=" if match.group(1) == "==" else "=="
            return match.start(), match.end(), new
    return None


def op_relational(region, mask):
    for match in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", region):
        if mask[match.start()]:
            continue
        token = match.group(1)
        new = {"<=": "<", "<": "<=", ">=": ">", ">": ">="}[token]
        return match.start(), match.end(), new
    return None


def op_logical(region, mask):
    for match in re.finditer(r"&&|\|\|", region):
        if not mask[match.start()]:
            return match.start(), match.end(), "||" if match.group(0) == "&&" else "&&"
    return None


def op_bitwise(region, mask):
    for match in re.finditer(r"(?<![&|])([&|])(?![&|=])", region):
        if mask[match.start()] or not OPERAND_END.search(region[:match.start()]):
            continue
        return match.start(), match.end(), "|" if match.group(1) == "&" else "&"
    return None


def op_arithmetic(region, mask):
    for match in re.finditer(r"(?<![+\-])([+\-])(?![+\-:=>])", region):
        if mask[match.start()] or not OPERAND_END.search(region[:match.start()]):
            continue
        if re.search(r"\d[eE]$", region[:match.start()]):
            continue
        return match.start(), match.end(), "-" if match.group(1) == "+" else "+"
    return None


def op_ternary(region, mask):
    body = region.rstrip()
    if not body.endswith(";"):
        return None
    body = body[:-1]
    depth = 0
    question = colon = -1
    for index, char in enumerate(body):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "?" and question < 0:
            question = index
        elif depth == 0 and char == ":" and question >= 0 and colon < 0:
            colon = index
        elif depth == 0 and char == "?" and colon >= 0:
            return None  # nested choice
    if question < 0 or colon < 0:
        return None
    first = body[question + 1:colon].strip()
    second = body[colon + 1:].strip()
    if not first or not second or first == second:
        return None
    return question, len(body), f"? {second} : {first}"


def op_constant(region, mask):
    for match in re.finditer(r"\b1'b([01])\b|(?<![\w'])'([01])(?![\w])", region):
        if mask[match.start()]:
            continue
        if match.group(1) is not None:
            return match.start(), match.end(), "1'b" + ("0" if match.group(1) == "1" else "1")
        return match.start(), match.end(), "'" + ("0" if match.group(2) == "1" else "1")
    return None


def op_index(region, mask):
    for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", region):
        if mask[match.start()]:
            continue
        value = int(match.group(1))
        new = value - 1 if value > 0 else value + 1
        return match.start(), match.end(), f"[{new}]"
    return None


OPERATORS = [
    ("equality", op_equality),
    ("relational", op_relational),
    ("logical", op_logical),
    ("bitwise", op_bitwise),
    ("arithmetic", op_arithmetic),
    ("invert", None),
    ("ternary", op_ternary),
    ("constant", op_constant),
    ("index", op_index),
]


def mutate(line, code):
    """(new line, operator, control names) for an eligible line, or None."""
    found = statement(code)
    if not found:
        return None
    kind, start, end, names = found
    region = code[start:end]
    mask = protected(region)
    for name, operator in OPERATORS:
        if name == "invert":
            if kind != "if":
                continue
            new_line = line[:start] + "!(" + line[start:end] + ")" + line[end:]
            return new_line, name, names
        hit = operator(region, mask)
        if hit:
            first, last, text = hit
            new_line = line[:start + first] + text + line[start + last:]
            return new_line, name, names
    return None


def continuation(code, depth):
    """(mutable start, mutable end, depth after the line) of a line that continues a statement.

    depth is the open bracket count of a multi-line if condition, or None for
    an assignment or return that runs on to its semicolon."""
    start = len(code) - len(code.lstrip())
    if depth is None:
        end = len(code.rstrip())
        return start, end, None if not code.rstrip().endswith(";") else -1
    for index in range(start, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth == 0:
                return start, index, -1
    return start, len(code.rstrip()), depth


def mutate_region(line, code, start, end, after_operand):
    """(new line, operator) for one fault in code[start:end], ternary and invert left out.

    When the line above ends in an operand, an operator that opens this line
    is binary, so a stand-in operand is put ahead of the region."""
    pad = "x " if after_operand else ""
    region = pad + code[start:end]
    mask = protected(region)
    for name, operator in OPERATORS:
        if operator is None or name == "ternary":
            continue
        hit = operator(region, mask)
        if hit:
            first, last, text = hit
            first, last = first - len(pad), last - len(pad)
            return line[:start + first] + text + line[start + last:], name
    return None


def file_rows(path):
    """Eligible rows of one file. A line that continues a statement of the lines
    above is eligible as well, with the names of that statement."""
    unit, test = unit_of(path)
    text = open(os.path.join(ROOT, path)).read()
    rows = []
    carry = None  # (depth, names) of a statement that runs on
    previous = 0
    above = ""
    for number, line, code in code_lines(text):
        if carry is not None and number == previous + 1:
            depth, names = carry
            start, end, depth = continuation(code, depth)
            carry = (depth, names + signal_names(code)) if depth != -1 else None
            result = mutate_region(line, code, start, end, OPERAND_END.search(above) is not None)
            if result:
                result = result + (names,)
        else:
            carry = None
            found = statement(code)
            result = mutate(line, code)
            if found and found[0] == "if-open":
                opened = code[found[1] - 1:]
                depth = sum(opened.count(c) for c in "([{") - sum(opened.count(c) for c in ")]}")
                carry = (depth, found[3])
            elif found and found[0] in ("assign", "return") and not code.rstrip().endswith(";"):
                carry = (None, found[3])
        previous = number
        above = code
        if not result:
            continue
        new_line, operator, names = result
        control = "yes" if is_control(names) else "no"
        if "\t" in line:
            sys.exit(f"draw: tab in {path}:{number}")
        rows.append({
            "unit": unit, "control": control, "file": path, "line": str(number),
            "old": line.strip(), "new": new_line.strip(), "test": test,
            "operator": operator,
        })
    return rows


def candidates():
    pools = {}
    for path in git_files():
        for row in file_rows(path):
            pools.setdefault((row["unit"], row["control"]), []).append(row)
    return pools


def parse_ranges(text):
    """Pools of a --lines list, each a list of (file, first, last, test).

    Pools are separated by commas, and the entries of one pool by +. An entry
    is FILE, FILE:LINE or FILE:FIRST-LAST, and =TEST after it names the test
    of its rows in place of the one of the file's unit."""
    tracked = set(subprocess.run(["git", "ls-files", "rtl"], cwd=ROOT, capture_output=True,
                                 text=True, check=True).stdout.split())
    pools = []
    for group in text.split(","):
        entries = []
        for entry in group.split("+"):
            match = re.fullmatch(r"([^:=]+\.sv)(?::(\d+)(?:-(\d+))?)?(?:=(\w+))?", entry.strip())
            if not match or match.group(1) not in tracked:
                sys.exit(f"draw: {entry}: expected a tracked rtl/ file, :FIRST-LAST and =TEST "
                         "optional")
            first = int(match.group(2) or 1)
            last = int(match.group(3) or match.group(2) or 10 ** 9)
            entries.append((match.group(1), first, last, match.group(4)))
        pools.append(entries)
    return pools


def random_source(seed, label, folder):
    """A byte file for shuf, expanded from the seed string and the pool label."""
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, f"{label}.bin")
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
    return path


def shuffle(rows, count, seed, label, folder):
    if count <= 0 or not rows:
        return []
    keys = [f"{r['file']}:{r['line']}" for r in rows]
    source = random_source(seed, label, folder)
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True).stdout.split()
    by_key = dict(zip(keys, rows))
    return [by_key[key] for key in picked]


def quotas(pools, units, total_per_unit, control_share):
    """Control and data counts per unit, half of all rows in control logic."""
    wanted = {}
    for index, unit in enumerate(units):
        control = total_per_unit // 2 + (total_per_unit % 2 if index % 2 == 0 else 0)
        wanted[unit] = [control, total_per_unit - control]
    target = control_share

    # cap by what each unit holds, then move the shortfall to other units
    for unit in wanted:
        have_c = len(pools.get((unit, "yes"), []))
        have_d = len(pools.get((unit, "no"), []))
        control, data = wanted[unit]
        if control > have_c:
            data, control = data + control - have_c, have_c
        if data > have_d:
            control, data = control + data - have_d, have_d
        wanted[unit] = [min(control, have_c), min(data, have_d)]
    short = target - sum(c for c, _ in wanted.values())
    for unit in wanted:
        have_c = len(pools.get((unit, "yes"), []))
        have_d = len(pools.get((unit, "no"), []))
        while short > 0 and wanted[unit][0] < have_c and wanted[unit][1] > 0:
            wanted[unit][0] += 1
            wanted[unit][1] -= 1
            short -= 1
        while short < 0 and wanted[unit][1] < have_d and wanted[unit][0] > 0:
            wanted[unit][0] -= 1
            wanted[unit][1] += 1
            short += 1
    return wanted


def read_table(path):
    rows = []
    for line in open(path):
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--add", type=int, default=0,
                        help="append this many rows per unit, or per range of --lines, "
                        "to an existing table")
    parser.add_argument("--units", default="", help="comma-separated units of an added draw")
    parser.add_argument("--seed", default=SEED, help="seed string of this draw")
    parser.add_argument("--lines", default="",
                        help="comma-separated FILE[:FIRST-LAST][=TEST], each drawn from alone")
    parser.add_argument("--list", action="store_true", help="print the eligible lines only")
    args = parser.parse_args()

    table = os.path.join(ROOT, TABLE)
    folder = os.path.join(ROOT, "build", "mutants", "random")
    ranges = parse_ranges(args.lines) if args.lines else []
    if ranges and not args.list and (args.units or not args.add):
        sys.exit("draw: --lines takes --add N rows from each range and no --units")
    if ranges:
        # one pool per range, by position so that a range may repeat a file
        pools = {}
        for index, entries in enumerate(ranges):
            pool = []
            for path, first, last, test in entries:
                pool += [dict(row, test=test or row["test"]) for row in file_rows(path)
                         if first <= int(row["line"]) <= last]
            pools[("lines", str(index))] = pool
    else:
        pools = candidates()

    if args.list:
        for key in sorted(pools):
            for row in pools[key]:
                print("\t".join([row["unit"], row["control"], row["file"], row["line"],
                                 row["operator"], row["old"], row["new"]]))
        for key in sorted(pools):
            print(f"# {key[0]} control={key[1]}: {len(pools[key])}", file=sys.stderr)
        return 0

    existing = []
    used_ids = []
    if os.path.exists(table):
        if not args.add:
            sys.exit(f"draw: {TABLE} exists; later draws only add rows (--add N --seed NEW)")
        existing = read_table(table)
        text = open(table).read()
        if args.seed == SEED or f"seed {args.seed}\n" in text:
            sys.exit("draw: a later draw needs a seed string of its own")

        # lines of present and removed rows are never drawn again
        taken = {(r["file"], r["line"]) for r in existing}
        taken |= set(re.findall(r"^# removed M\d+ (\S+):(\d+)", text, re.M))
        used_ids = [int(n) for n in re.findall(r"\bM(\d+)\b", text)]
        for key in pools:
            pools[key] = [r for r in pools[key] if (r["file"], r["line"]) not in taken]
    elif args.add:
        sys.exit(f"draw: no {TABLE} to add to")

    if ranges:
        drawn = []
        for index, entries in enumerate(ranges):
            picked = {(r["file"], r["line"]) for r in drawn}
            pool = [r for r in pools[("lines", str(index))] if (r["file"], r["line"]) not in picked]
            if len(pool) < args.add:
                names = "+".join(f"{path}:{first}-{last}" for path, first, last, _ in entries)
                sys.exit(f"draw: {names} holds {len(pool)} free lines")
            drawn += shuffle(pool, args.add, args.seed, f"lines-{index}", folder)
    else:
        units = [u for u, _ in UNITS]
        if args.units:
            units = [u for u in units if u in args.units.split(",")]
            if len(units) != len(args.units.split(",")):
                sys.exit(f"draw: units are {', '.join(u for u, _ in UNITS)}")
        per_unit = args.add or PER_UNIT
        wanted = quotas(pools, units, per_unit, per_unit * len(units) // 2)
        drawn = []
        for unit in units:
            control, data = wanted[unit]
            drawn += shuffle(pools.get((unit, "yes"), []), control, args.seed,
                             f"{unit}-control", folder)
            drawn += shuffle(pools.get((unit, "no"), []), data, args.seed, f"{unit}-data",
                             folder)

    first = 1 + max(used_ids or [0]) if existing else 1
    mode = "a" if existing else "w"
    with open(table, mode) as out:
        if not existing:
            out.write("# Deliberate test bugs. Every row is a one-line RTL fault that "
                      "dv/mutants/run.py applies to a copy of the repository under "
                      "build/mutants/, never to the product.\n")
            out.write("# Generated by dv/mutants/draw.py. Rows are only added by later "
                      "draws, and a row is removed only if it does not build or its line "
                      "is gone.\n")
            out.write("\t".join(COLUMNS) + "\n")
        out.write(f"# draw seed {args.seed}\n")
        if ranges:
            out.write(f"# draw lines {args.lines}\n")
        for offset, row in enumerate(drawn):
            row["id"] = f"M{first + offset:02d}"
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")

    control = sum(1 for r in drawn if r["control"] == "yes")
    print(f"draw: {len(drawn)} rows, {control} in control logic, written to {TABLE}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
