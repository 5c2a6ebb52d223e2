#!/usr/bin/env python3
"""Run a list of simulation tests, print their figures and a summary."""
import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor


def load_known(path):
    known = {}
    if path and os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True, help="test list: name<TAB>command per line")
    parser.add_argument("--known", help="known failures: name reason per line")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--only", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    known = load_known(args.known)
    os.makedirs(args.logs, exist_ok=True)
    tests = []
    for line in open(args.list):
        if not line.strip() or line.startswith("#"):
            continue
        name, command = line.rstrip("\n").split("\t", 1)
        if args.only and not re.search(args.only, name):
            continue
        tests.append((name, command))

    def run(test):
        name, command = test
        log_path = os.path.join(args.logs, name + ".log")
        start = time.time()
        with open(log_path, "w") as log:
            code = subprocess.call(command, shell=True, stdout=log, stderr=subprocess.STDOUT)
        seconds = time.time() - start
        text = open(log_path, errors="replace").read()
        # a test passes only with exit 0, a PASS line and no FAIL line
        passed = (code == 0 and re.search(r"\bPASS\b", text) is not None
                  and re.search(r"\bFAIL\b", text) is None)
        # measured figures: lines a bench marks as figures, and its latencies
        figures = []
        for line in text.splitlines():
            line = line.strip()
            if (re.match(r"(FIGURE|figures:)", line) or re.search(r"\blatency\b|cycles after input", line)) \
                    and not re.match(r"(ERROR|FATAL|Time:)", line) and line not in figures:
                figures.append(line)
        return name, passed, seconds, figures

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(run, tests))

    for name, passed, seconds, figures in results:
        state = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
        print(f"{state:5s} {name:32s} {seconds:7.1f} s")
        for figure in figures:
            print(f"      {figure}")

    failed = [n for n, p, _, _ in results if not p and n not in known]
    known_failed = [n for n, p, _, _ in results if not p and n in known]
    fixed = [n for n, p, _, _ in results if p and n in known]
    print(f"\n{len(results)} tests, {len(results) - len(failed) - len(known_failed)} passed, "
          f"{len(known_failed)} known failures, {len(failed)} failed")
    for name in known_failed:
        print(f"  known: {name}: {known[name]}")
    for name in fixed:
        print(f"  now passing, remove from the known list: {name}")
    for name in failed:
        print(f"  FAILED: {name} (log {os.path.join(args.logs, name + '.log')})")
    if not results:
        print("no tests ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
