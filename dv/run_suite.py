#!/usr/bin/env python3
"""Run a list of simulation tests, print their figures and a summary."""
import argparse
import os
import re
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from jobserver import Slots, cores  # noqa: E402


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


def read_rows(path, fields):
    """Rows of a tab-separated list, the last field taking the rest of the line."""
    rows = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        row = line.rstrip("\n").split("\t", fields - 1)
        if len(row) != fields:
            raise SystemExit(f"{path}:{number}: expected {fields} tab-separated fields")
        rows.append(row)
    return rows


class Job:
    def __init__(self, name, command, log, slots, needs=None):
        self.name = name
        self.command = command
        self.log = log
        self.slots = slots
        self.needs = needs
        self.state = "waiting"
        self.code = None
        self.passed = False
        self.seconds = 0.0
        self.cpu = 0.0
        self.figures = []


def execute(job):
    """Run one job to its log; CPU time is that of its child processes."""
    start = time.time()
    with open(job.log, "w") as log:
        process = subprocess.Popen(job.command, shell=True, stdout=log, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    job.seconds = time.time() - start
    job.cpu = usage.ru_utime + usage.ru_stime
    return process.returncode


def check_test(job, code):
    text = open(job.log, errors="replace").read()
    # a test passes only with exit 0, a PASS line and no FAIL line
    job.passed = (code == 0 and re.search(r"\bPASS\b", text) is not None
                  and re.search(r"\bFAIL\b", text) is None)
    # measured figures: lines a bench marks as figures, and its latencies
    for line in text.splitlines():
        line = line.strip()
        if (re.match(r"(FIGURE|figures:)", line) or re.search(r"\blatency\b|cycles after input", line)) \
                and not re.match(r"(ERROR|FATAL|Time:)", line) and line not in job.figures:
            job.figures.append(line)


def schedule(jobs, slots):
    """Start jobs in list order as their build is done and slots are free.

    A job needing more slots than are free waits, and so do the jobs behind
    it, unless nothing runs at all, so that the long tests at the head of the
    list are not pushed back by a stream of short ones. Under a make job
    server every job also takes one of its tokens, a build too, because the
    compiler's make draws further tokens for its own jobs."""
    lock = threading.Condition()
    free = [slots]
    server = Slots(slots)

    def worker(job, tokens):
        try:
            code = execute(job)
        except OSError as error:
            print(f"run_suite: {job.name} did not start: {error}", file=sys.stderr)
            code = 127
        finally:
            server.give(tokens)
        with lock:
            job.code = code
            job.state = "done"
            free[0] += job.slots
            lock.notify_all()

    with lock:
        while True:
            pending = [j for j in jobs if j.state == "waiting"]
            if not pending:
                if all(j.state == "done" for j in jobs):
                    break
                lock.wait()
                continue
            started = False
            short_of_tokens = False
            running = any(j.state == "running" for j in jobs)
            for job in pending:
                if job.needs is not None:
                    if job.needs.state != "done":
                        continue
                    if job.needs.code != 0:
                        job.state = "done"
                        job.code = None
                        with open(job.log, "w") as log:
                            log.write(f"not run: build {job.needs.name} failed, see {job.needs.log}\n")
                        started = True
                        break
                need = 1 if server.shared else min(job.slots, slots)
                if need > free[0] and running:
                    break
                tokens = server.take(1) if server.shared else []
                if tokens is None:
                    short_of_tokens = True
                    break
                job.slots = need
                free[0] -= need
                job.state = "running"
                threading.Thread(target=worker, args=(job, tokens), daemon=True).start()
                started = True
                break
            if not started:
                lock.wait(0.2 if short_of_tokens else None)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True,
                        help="test list: name<TAB>command per line, or name<TAB>bench<TAB>command with --builds")
    parser.add_argument("--builds", help="build list: bench<TAB>build slots<TAB>test slots<TAB>command per line")
    parser.add_argument("--known", help="known failures: name reason per line")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--only", default="")
    parser.add_argument("--jobs", type=int, default=cores(),
                        help="slots: tests run at once, or cores with --builds")
    args = parser.parse_args()

    known = load_known(args.known)
    os.makedirs(args.logs, exist_ok=True)
    start = time.time()

    builds = {}
    if args.builds:
        for bench, build_slots, test_slots, command in read_rows(args.builds, 4):
            job = Job(bench, command, os.path.join(args.logs, "build_" + bench + ".log"), int(build_slots))
            job.test_slots = int(test_slots)
            builds[bench] = job

    tests = []
    for row in read_rows(args.list, 3 if builds else 2):
        name, command = row[0], row[-1]
        if args.only and not re.search(args.only, name):
            continue
        needs = None
        slots = 1
        if builds:
            if row[1] not in builds:
                raise SystemExit(f"{args.list}: test {name} names no build of {args.builds}")
            needs = builds[row[1]]
            slots = needs.test_slots
        tests.append(Job(name, command, os.path.join(args.logs, name + ".log"), slots, needs))

    # a build goes ahead of every test, in the order of its first test
    order = []
    for test in tests:
        if test.needs is not None and test.needs not in order:
            order.append(test.needs)
    ranked = []
    for test in tests:
        if test.needs is not None and test.needs not in ranked:
            ranked.append(test.needs)
        ranked.append(test)
    schedule(ranked if builds else tests, max(1, args.jobs))
    for test in tests:
        if test.code is not None:
            check_test(test, test.code)

    for build in order:
        state = "BUILT" if build.code == 0 else "FAIL"
        print(f"{state:5s} build {build.name:26s} {build.seconds:7.1f} s wall {build.cpu:8.1f} s CPU")
    for test in tests:
        state = "PASS" if test.passed else ("KNOWN" if test.name in known else "FAIL")
        print(f"{state:5s} {test.name:32s} {test.seconds:7.1f} s wall {test.cpu:8.1f} s CPU")
        for figure in test.figures:
            print(f"      {figure}")

    failed = [t.name for t in tests if not t.passed and t.name not in known]
    known_failed = [t.name for t in tests if not t.passed and t.name in known]
    fixed = [t.name for t in tests if t.passed and t.name in known]
    broken = [b.name for b in order if b.code != 0]
    print(f"\n{len(tests)} tests, {len(tests) - len(failed) - len(known_failed)} passed, "
          f"{len(known_failed)} known failures, {len(failed)} failed, "
          f"{time.time() - start:.0f} s wall")
    for name in known_failed:
        print(f"  known: {name}: {known[name]}")
    for name in fixed:
        print(f"  now passing, remove from the known list: {name}")
    for name in broken:
        print(f"  FAILED build: {name} (log {builds[name].log})")
    for name in failed:
        print(f"  FAILED: {name} (log {os.path.join(args.logs, name + '.log')})")
    if not tests:
        print("no tests ran")
        return 1
    return 1 if failed or broken else 0


if __name__ == "__main__":
    sys.exit(main())
