#!/usr/bin/env python3
"""Merge the Verilator coverage of every test and check it against the targets."""
import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
COVER_LINE = re.compile(r"^COVER (\S+)((?: \S+=\d+)+)$")


class Failure(Exception):
    pass


def read_tests(path):
    """Names of a suite list, one name<TAB>command a line."""
    names = []
    for line in open(path):
        if not line.strip() or line.startswith("#"):
            continue
        names.append(line.split("\t", 1)[0])
    if not names:
        raise Failure(f"no tests in {path}")
    return names


def parse_key(text):
    """The fields of one record key: \\x01name\\x02value pairs."""
    fields = {}
    for item in text.split("\x01")[1:]:
        name, sep, value = item.partition("\x02")
        if not sep:
            raise Failure(f"bad field {item!r}")
        fields[name] = value
    return fields


def read_data(path):
    records = []
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().split("\n")
    if not lines or lines[0] != HEADER:
        raise Failure(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], 2):
        if not line:
            continue
        match = RECORD.match(line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line: {line[:120]!r}")
        try:
            fields = parse_key(match.group(1))
        except Failure as error:
            raise Failure(f"{path}:{number}: {error}")
        records.append((fields, int(match.group(2))))
    return records


def expand_lines(spec, fallback):
    """Line numbers of an S field such as 12,14-16."""
    if not spec:
        return [fallback]
    result = []
    for part in spec.split(","):
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise Failure(f"bad line list {spec!r}")
        result.extend(range(int(low), int(high or low) + 1))
    return result


class Exclusion:
    def __init__(self, where, pattern, line, text, reason):
        self.where = where
        self.pattern = pattern
        self.line = line
        self.text = text
        self.reason = reason
        self.used = 0

    def covers(self, path, number, source):
        if not fnmatch.fnmatch(path, self.pattern):
            return False
        if self.line is not None and number != self.line:
            return False
        return self.text in source.get(path, {}).get(number, "")


def read_exclusions(path):
    """Rows of 'file:line | text on the line | reason'; a line of * takes every line with the text."""
    rules = []
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        where = f"{path}:{number}"
        if len(parts) != 3 or not all(parts):
            raise Failure(f"{where}: expected 'file:line | text | reason'")
        place, text, reason = parts
        pattern, sep, line_text = place.rpartition(":")
        if not sep or not (line_text == "*" or line_text.isdigit()):
            raise Failure(f"{where}: bad place {place!r}")
        rules.append(Exclusion(where, pattern, None if line_text == "*" else int(line_text),
                               text, reason))
    return rules


def load_source(paths):
    source = {}
    for path in paths:
        if not os.path.exists(path):
            raise Failure(f"source file {path} named by the coverage data is missing")
        with open(path, errors="replace") as handle:
            source[path] = {n: text for n, text in enumerate(handle.read().split("\n"), 1)}
    return source


def ranges(numbers):
    numbers = sorted(set(numbers))
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_figures(records, prefix, rules, source):
    """Per file: lines and branch arms, hit and missed, after the exclusions."""
    line_hits = defaultdict(lambda: defaultdict(int))
    arm_hits = defaultdict(lambda: defaultdict(int))
    arm_name = {}
    for fields, count in records:
        path = fields.get("f", "")
        kind = fields.get("t")
        if not path.startswith(prefix) or kind not in ("line", "branch"):
            continue
        if "l" not in fields or not fields["l"].isdigit():
            raise Failure(f"coverage point without a line: {fields}")
        line = int(fields["l"])
        if kind == "line":
            # one point per statement block; instances of a module add up
            for number in expand_lines(fields.get("S"), line):
                line_hits[path][number] += count
        else:
            arm = (line, fields.get("n", ""), fields.get("o", ""))
            arm_hits[path][arm] += count
            arm_name[(path, arm)] = f"{path}:{line} {fields.get('o', '?')}"

    files = {}
    for path in sorted(set(line_hits) | set(arm_hits)):
        entry = {"lines": {}, "arms": {}, "excluded_lines": 0, "excluded_arms": 0}
        for number, count in line_hits[path].items():
            rule = next((r for r in rules if r.covers(path, number, source)), None)
            if rule:
                rule.used += 1
                entry["excluded_lines"] += 1
            else:
                entry["lines"][number] = count
        for arm, count in arm_hits[path].items():
            rule = next((r for r in rules if r.covers(path, arm[0], source)), None)
            if rule:
                rule.used += 1
                entry["excluded_arms"] += 1
            else:
                entry["arms"][arm] = count
        files[path] = entry
    return files, arm_name


def group_bins(records):
    """Verilator's covergroup bins: point -> bin -> hits, crosses included."""
    points = defaultdict(lambda: defaultdict(int))
    illegal = []
    for fields, count in records:
        if fields.get("t") != "covergroup":
            continue
        name = fields.get("h", "")
        group_point, _, bin_name = name.rpartition(".")
        if not group_point or not bin_name:
            raise Failure(f"covergroup bin without a name: {fields}")
        kind = fields.get("bin_type", "")
        if kind == "illegal" and count:
            illegal.append(name)
        if kind in ("ignore", "illegal"):
            continue
        points[group_point][bin_name] += count
    if illegal:
        raise Failure(f"illegal bins hit: {' '.join(sorted(set(illegal)))}")
    return points


def passed(text):
    """The suite's rule: a PASS line and no FAIL line."""
    return re.search(r"\bPASS\b", text) is not None and re.search(r"\bFAIL\b", text) is None


def report_bins(logs):
    """The bench's own COVER lines, summed over the logs of the tests that passed."""
    points = defaultdict(lambda: defaultdict(int))
    for log in logs:
        text = open(log, errors="replace").read()
        if not passed(text):
            continue
        for number, line in enumerate(text.split("\n"), 1):
            line = line.rstrip("\n")
            if not line.startswith("COVER"):
                continue
            match = COVER_LINE.match(line)
            if not match:
                raise Failure(f"{log}:{number}: unparsed cover line: {line[:120]!r}")
            for item in match.group(2).split():
                bin_name, _, hits = item.rpartition("=")
                points[match.group(1)][bin_name] += int(hits)
    return points


def check_bins(label, points):
    holes = []
    for point in sorted(points):
        missed = sorted(name for name, hits in points[point].items() if hits == 0)
        total = len(points[point])
        print(f"  {label} {point}: {total - len(missed)}/{total} bins hit"
              + (f", missed: {' '.join(missed)}" if missed else ""))
        holes.extend(f"{point}.{name}" for name in missed)
    return holes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True, help="suite list whose every test must have data")
    parser.add_argument("--data", required=True, help="folder of <test>.dat files")
    parser.add_argument("--logs", required=True, help="folder of <test>.log files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True, help="folder for the merged data and annotation")
    parser.add_argument("--prefix", default="rtl/", help="source files that count")
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    args = parser.parse_args()

    failures = []
    try:
        tests = read_tests(args.tests)
        inputs = []
        for name in tests:
            data = os.path.join(args.data, name + ".dat")
            log = os.path.join(args.logs, name + ".log")
            if not os.path.isfile(data) or os.path.getsize(data) == 0:
                raise Failure(f"no coverage data for {name} ({data})")
            if not os.path.isfile(log):
                raise Failure(f"no log for {name} ({log})")
            inputs.append(data)

        # merge and annotate with the Verilator tools
        os.makedirs(args.out, exist_ok=True)
        merged = os.path.join(args.out, "merged.dat")
        subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                        "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)
        records = read_data(merged)

        rules = read_exclusions(args.exclusions)
        paths = sorted({f["f"] for f, _ in records
                        if f.get("f", "").startswith(args.prefix) and f.get("t") in ("line", "branch")})
        if not paths:
            raise Failure(f"no line or branch coverage of {args.prefix} in the data")
        source = load_source(paths)
        files, arm_name = code_figures(records, args.prefix, rules, source)

        # figures per file, worst first
        rows = []
        for path, entry in files.items():
            line_total = len(entry["lines"])
            line_hit = sum(1 for c in entry["lines"].values() if c)
            arm_total = len(entry["arms"])
            arm_hit = sum(1 for c in entry["arms"].values() if c)
            rows.append((path, line_hit, line_total, arm_hit, arm_total))
        rows.sort(key=lambda r: (min(percent(r[1], r[2]), percent(r[3], r[4])), r[0]))
        print(f"{'file':36s} {'lines':>15s} {'branches':>15s}")
        for path, line_hit, line_total, arm_hit, arm_total in rows:
            print(f"{path:36s} {line_hit:5d}/{line_total:<5d}{percent(line_hit, line_total):5.1f}%"
                  f" {arm_hit:5d}/{arm_total:<5d}{percent(arm_hit, arm_total):5.1f}%")
        lines_hit = sum(r[1] for r in rows)
        lines_total = sum(r[2] for r in rows)
        arms_hit = sum(r[3] for r in rows)
        arms_total = sum(r[4] for r in rows)
        line_figure = percent(lines_hit, lines_total)
        branch_figure = percent(arms_hit, arms_total)
        excluded_lines = sum(e["excluded_lines"] for e in files.values())
        excluded_arms = sum(e["excluded_arms"] for e in files.values())
        print(f"\nFIGURE coverage lines {line_figure:.1f}% ({lines_hit}/{lines_total}), "
              f"target {args.line_min:g}%")
        print(f"FIGURE coverage branches {branch_figure:.1f}% ({arms_hit}/{arms_total}), "
              f"target {args.branch_min:g}%")
        print(f"excluded: {excluded_lines} lines and {excluded_arms} branches "
              f"by {len(rules)} rules of {args.exclusions}")
        worst = rows[0]
        print(f"worst file: {worst[0]} lines {percent(worst[1], worst[2]):.1f}%, "
              f"branches {percent(worst[3], worst[4]):.1f}%")

        # missed regions, for the test writers
        print("\nmissed lines and branches:")
        for path, entry in files.items():
            missed_lines = [n for n, c in entry["lines"].items() if not c]
            missed_arms = sorted(a for a, c in entry["arms"].items() if not c)
            if missed_lines:
                print(f"  {path} lines {ranges(missed_lines)}")
            for arm in missed_arms:
                print(f"  {arm_name[(path, arm)]}")

        if line_figure < args.line_min:
            failures.append(f"line coverage {line_figure:.1f}% is below {args.line_min:g}%")
        if branch_figure < args.branch_min:
            failures.append(f"branch coverage {branch_figure:.1f}% is below {args.branch_min:g}%")
        for rule in rules:
            if not rule.used:
                failures.append(f"{rule.where}: exclusion matches no coverage point")

        # cover points of the test plan, from Verilator and from the bench's report
        print("\ncover points:")
        from_data = group_bins(records)
        from_logs = report_bins(sorted(os.path.join(args.logs, n + ".log") for n in tests))
        if not from_data and not from_logs:
            failures.append("no covergroup bins in the coverage data and no COVER lines in the logs")
        for label, points in (("covergroup", from_data), ("report", from_logs)):
            holes = check_bins(label, points)
            if holes:
                failures.append(f"{len(holes)} {label} bins not hit: {' '.join(holes)}")
    except (Failure, OSError, UnicodeDecodeError, subprocess.CalledProcessError) as error:
        failures.append(str(error))

    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if not failures:
        print("PASS coverage")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
