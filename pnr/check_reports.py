#!/usr/bin/env python3
"""Check the layout reports of every unit, and the equivalence results with --equivalence."""
import argparse
import re
import sys
from pathlib import Path

SLACKS = [("WC", "max"), ("BC", "min"), ("WC", "min"), ("BC", "max")]


def unit_tops(units_file):
    tops = {}
    for line in units_file.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            fields = line.split()
            tops[fields[0]] = fields[1]
    return tops


def read_signoff(path):
    figures = {}
    ended = False
    for line in path.read_text().splitlines():
        words = line.split()
        if words == ["end"]:
            ended = True
        elif len(words) == 2 and words[0] in ("nets", "unrouted", "cells"):
            figures[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "area":
            figures["area"] = float(words[1])
        elif len(words) == 5 and words[:2] == ["limits", "slew"] and words[3] == "capacitance":
            figures["slew"] = int(words[2])
            figures["capacitance"] = int(words[4])
        elif words == ["reset", "none"]:
            figures["reset"] = {}
        elif len(words) == 13 and words[0] == "reset" and words[3::2] == ["loads", "async", "data", "output", "wns"]:
            counts = {name: int(value) for name, value in zip(words[3:11:2], words[4:12:2])}
            counts["wns"] = None if words[12] == "none" else float(words[12])
            figures.setdefault("reset", {})[(words[1], words[2])] = counts
        elif len(words) == 4 and words[0] == "lowered_ports" and (words[1], words[2]) in (("WC", "max"), ("BC", "min")):
            figures.setdefault("lowered_ports", {})[(words[1], words[2])] = int(words[3])
        elif len(words) == 5 and words[0] == "lowered" and (words[1], words[2]) in (("WC", "max"), ("BC", "min")):
            figures.setdefault("lowered", {})[(words[1], words[2], words[3])] = None if words[4] == "none" else float(words[4])
        elif len(words) == 5 and words[0] in ("drive", "load") and words[1] in ("inputs", "outputs") and words[3] == "without":
            figures[words[0]] = (int(words[2]), int(words[4]))
        elif len(words) == 7 and words[0] == "slack" and words[3] == "wns" and words[5] == "tns":
            figures[("wns", words[1], words[2])] = float(words[4])
            figures[("tns", words[1], words[2])] = float(words[6])
        else:
            raise ValueError(f"{path}: line not understood: {line!r}")
    if not ended:
        raise ValueError(f"{path}: cut short, no end line")
    needed = ["nets", "unrouted", "cells", "area", "slew", "capacitance", "drive", "load"] + [("wns",) + s for s in SLACKS] + [("tns",) + s for s in SLACKS]
    missing = [str(n) for n in needed if n not in figures]
    corners = {("WC", "max"), ("BC", "min")}
    reset = figures.get("reset")
    if reset is None or (reset and set(reset) != corners):
        missing.append("reset at both corners")
    ports = figures.get("lowered_ports", {})
    if set(ports) != corners:
        missing.append("lowered_ports at both corners")
    for corner in set(ports) & corners:
        found = sum(1 for key in figures.get("lowered", {}) if key[:2] == corner)
        if found != ports[corner]:
            missing.append(f"{ports[corner] - found} lowered lines at {corner[0]}")
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return figures


# The router's DRC report lists each violation as a "violation type" line
# followed by indented lines of its sources and box. An empty report is clean.
def count_drc(path):
    count = 0
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        if line.startswith("violation type:"):
            count += 1
        elif line[0].isspace() or re.match(r"(srcs|bbox|comment)\b", line):
            continue
        else:
            raise ValueError(f"{path}: line not understood: {line!r}")
    return count


# timed ends of rst_n at WC as recovery/data/output, or none without the port
def reset_ends(figures):
    counts = figures["reset"].get(("WC", "max"))
    return "/".join(str(counts[k]) for k in ("async", "data", "output")) if counts else "none"


def equivalence_status(path):
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    text = path.read_text().strip()
    if not text.isdigit():
        raise ValueError(f"{path}: exit status not understood: {text!r}")
    return int(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--units", type=Path, default=Path(__file__).parent / "units.txt")
    parser.add_argument("--equivalence", action="store_true")
    parser.add_argument("unit", nargs="+")
    args = parser.parse_args()

    tops = unit_tops(args.units)
    failures = []
    rows = []
    for unit in args.unit:
        folder = args.build / unit
        # the DRC count is told even when the timing is missing
        drc = "-"
        try:
            top = tops[unit]
            drc = count_drc(folder / "reports" / "asap7" / top / "base" / "5_route_drc.rpt")
            figures = read_signoff(folder / "signoff.rpt")
        except (KeyError, OSError, ValueError) as error:
            failures.append(f"{unit}: {error}")
            if drc not in ("-", 0):
                failures.append(f"{unit}: {drc} DRC violations")
            rows.append([unit] + ["-"] * 5 + [drc] + ["-"] * 3)
            continue

        problems = []
        if figures["unrouted"] or figures["nets"] == 0:
            problems.append(f"{figures['unrouted']} of {figures['nets']} nets unrouted")
        if drc:
            problems.append(f"{drc} DRC violations")
        for limit in ("slew", "capacitance"):
            if figures[limit]:
                problems.append(f"{figures[limit]} pins over their {limit} limit")
        # A reset port that drives pins must reach recovery or removal checks
        # at both corners, and each output that reset lowers at once must be
        # timed from it (its slack counts with the rest of the setup and hold).
        for (corner, delay), counts in figures["reset"].items():
            if counts["loads"] and not counts["async"]:
                problems.append(f"rst_n reaches no timed recovery or removal check at {corner}")
        for (corner, delay, name), slack in figures.get("lowered", {}).items():
            if slack is None:
                problems.append(f"no timed path from rst_n to {name} at {corner}")
        for kind, ports in (("drive", "inputs"), ("load", "outputs")):
            if figures[kind][1]:
                problems.append(f"{figures[kind][1]} of {figures[kind][0]} {ports} without a {kind}")
        for corner, delay in SLACKS:
            if figures[("wns", corner, delay)] < 0:
                kind = "setup" if delay == "max" else "hold"
                problems.append(f"{kind} slack {figures[('wns', corner, delay)]} ps at {corner}")

        result = "-"
        if args.equivalence:
            try:
                status = equivalence_status(folder / "equivalence" / "exit_status")
                result = "pass" if status == 0 else f"exit {status}"
                if status:
                    problems.append(f"equivalence check exit {status}")
            except ValueError as error:
                result = "missing"
                problems.append(str(error))

        failures += [f"{unit}: {p}" for p in problems]
        rows.append([unit, figures["cells"], f"{figures['area']:.0f}",
                     f"{figures[('wns', 'WC', 'max')]:.1f}", f"{figures[('tns', 'WC', 'max')]:.1f}",
                     f"{figures[('wns', 'BC', 'min')]:.1f}", drc,
                     f"{figures['nets'] - figures['unrouted']}/{figures['nets']}", reset_ends(figures), result])

    header = ["unit", "cells", "area um2", "WNS WC", "TNS WC", "hold BC", "DRC", "routed", "rst_n WC", "equivalence"]
    widths = [max(len(str(r[i])) for r in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(v).rjust(w) if i else str(v).ljust(w) for i, (v, w) in enumerate(zip(row, widths))))
    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        return 1
    print("all units routed, clean and timed at WC and BC" + (", and equivalent" if args.equivalence else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
