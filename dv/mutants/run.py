#!/usr/bin/env python3
"""Apply the faults of mutants.tsv to copies of the repository and run their tests."""
import argparse
import heapq
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from jobserver import Slots, cores  # noqa: E402

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
HERE = "dv/mutants"
COLUMNS = ["id", "unit", "control", "file", "line", "old", "new", "test"]
MAX_WAIVERS = 2
PROVED = "build/mutants/proved"  # prove.py leaves <id>.ok here when eqy passed

# elaboration of the mutated design, to tell a build error from a kill
ELABORATE = ["slang", "--top", "bb_mimo_top", "-f", "rtl/bb_mimo_top.f",
             "-f", "rtl/macros/bb_macros.f", "-q"]


def read_rows(path):
    rows = []
    for line in open(path):
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"run: bad row in {path}: {line.strip()}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_words(path):
    """First word of every line that is not a comment, with the rest as its reason."""
    entries = {}
    if not os.path.exists(path):
        return entries
    for line in open(path):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        word, _, reason = line.partition(" ")
        entries[word] = reason.strip()
    return entries


def project_entries():
    """Top-level files and folders that git tracks, so that scratch files stay behind."""
    listing = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                             check=True).stdout.split("\n")
    return sorted({path.split("/", 1)[0] for path in listing if path and not path.startswith(".")})


def copy_repository(target, entries):
    """A copy of the working tree, untracked sources included, without build outputs."""
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    command = ["rsync", "-a", "--exclude=/build/"] + [os.path.join(ROOT, e) for e in entries]
    # code 24: a scratch file vanished while it was copied
    if subprocess.run(command + [target + "/"]).returncode not in (0, 24):
        sys.exit(f"run: copy to {target} failed")
    os.makedirs(os.path.join(target, "build"), exist_ok=True)


def apply(row, target):
    """Write the new text over the old one; False when the old text is not on its line."""
    path = os.path.join(target, row["file"])
    if not os.path.exists(path):
        return False
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as out:
        out.write("\n".join(lines))
    return True


def run_group(command, cwd, log_path, limit, env=None):
    """Run a command in its own process group; the exit code, or None after the limit."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=env)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def run_test(test, copy, log_path, limit, python):
    """passed, failed or timeout for one test of the Makefile in a copy."""
    command = ["make", "test", f"ONLY=^{test}$", "BUILD=build", f"PYTHON={python}"]
    # The caller holds a job server token for this test, so its make runs without one.
    env = {name: value for name, value in os.environ.items() if name not in ("MAKEFLAGS", "MFLAGS")}
    start = time.time()
    code = run_group(command, copy, log_path, limit, env)
    seconds = time.time() - start
    if code is None:
        return "timeout", seconds
    text = open(log_path, errors="replace").read()
    if code == 0 and re.search(rf"^PASS\s+{re.escape(test)}\s", text, re.M):
        return "passed", seconds
    return "failed", seconds


def test_log(copy, test):
    path = os.path.join(copy, "build", "test", test + ".log")
    return open(path, errors="replace").read() if os.path.exists(path) else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="every row, not only the CI units")
    parser.add_argument("--ids", default="", help="comma-separated row ids")
    parser.add_argument("--check", action="store_true",
                        help="apply every fault to its copy and run no test")
    parser.add_argument("--jobs", type=int, default=cores())
    parser.add_argument("--limit", type=float, default=0,
                        help="wall-clock limit per test in seconds (default from the baseline)")
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()

    rows = read_rows(os.path.join(ROOT, HERE, "mutants.tsv"))
    ci_units = set(read_words(os.path.join(ROOT, HERE, "ci_units.txt")))
    waivers = read_words(os.path.join(ROOT, HERE, "waivers.txt"))
    proved = read_words(os.path.join(ROOT, HERE, "proved.txt"))
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    for name, reason in waivers.items():
        if not reason:
            sys.exit(f"run: waiver {name} gives no reason")

    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in wanted]
    elif not args.all:
        rows = [r for r in rows if r["unit"] in ci_units]
    if not rows:
        print("run: no rows selected")
        return 1

    work = os.path.join(ROOT, args.work)
    os.makedirs(work, exist_ok=True)
    python = sys.executable or "python3"
    entries = project_entries()

    # copies with their fault applied
    def prepare(row):
        copy = os.path.join(work, row["id"])
        copy_repository(copy, entries)
        return row["id"], apply(row, copy)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        applied = dict(pool.map(prepare, rows))

    if args.check:
        for row in rows:
            state = "applied" if applied[row["id"]] else "line gone"
            print(f"{row['id']}  {row['unit']:7s} {row['file']}:{row['line']}  {state}")
        gone = [r["id"] for r in rows if not applied[r["id"]]]
        print(f"\n{len(rows)} rows, {len(rows) - len(gone)} applied, {len(gone)} line gone")
        return 1 if gone else 0

    # Every test must pass on an unmutated copy, which also sets the time
    # limit of its mutants. The mutants of a test start as soon as its own
    # baseline has passed, the longest tests first, so that the last slots of
    # the pool are not held by one long run.
    tests = sorted({r["test"] for r in rows})
    baselines = {}
    results = {}

    def baseline(test):
        base = os.path.join(work, "base", test)
        copy_repository(base, entries)
        baselines[test] = run_test(test, base, os.path.join(base, "build", "base.log"), 1800,
                                   python)

    def mutant(row):
        ident, test = row["id"], row["test"]
        copy = os.path.join(work, ident)
        log_path = os.path.join(copy, "build", "mutant.log")
        if not applied[ident]:
            return "line gone", 0.0
        if baselines[test][0] != "passed":
            return "no baseline", 0.0

        elaborate = subprocess.run(ELABORATE, cwd=copy, capture_output=True, text=True)
        if elaborate.returncode != 0:
            with open(log_path, "w") as log:
                log.write(elaborate.stdout + elaborate.stderr)
            return "build error", 0.0

        limit = args.limit or max(300.0, 10 * baselines[test][1])
        state, seconds = run_test(test, copy, log_path, limit, python)
        if state == "timeout":
            return "timeout", seconds
        if state == "passed":
            return "survived", seconds

        # A diagnostic that names the mutated line comes from compiling it,
        # because the checks that fire at run time sit in other lines.
        text = test_log(copy, test)
        site = f"{os.path.basename(row['file'])}:{row['line']}"
        if not text or re.search(rf"{re.escape(site)}\b", text):
            return "build error", seconds
        return "killed", seconds

    # Baselines come first, those with the most mutants ahead; a mutant is
    # queued behind them once its baseline is done, ranked by that time.
    waiting = {test: [] for test in tests}
    for index, row in enumerate(rows):
        waiting[row["test"]].append((index, row))
    queue = [(0, -len(waiting[test]), waiting[test][0][0], "base", test) for test in tests]
    heapq.heapify(queue)
    lock = threading.Condition()
    running = [0]
    slots = Slots(max(1, args.jobs))

    def worker():
        while True:
            with lock:
                while not queue and running[0]:
                    lock.wait()
                if not queue:
                    lock.notify_all()
                    return
                _, _, _, kind, item = heapq.heappop(queue)
                running[0] += 1
            tokens = slots.acquire()
            try:
                if kind == "base":
                    baseline(item)
                else:
                    results[item["id"]] = mutant(item)
            finally:
                slots.give(tokens)
                with lock:
                    running[0] -= 1
                    if kind == "base":
                        seconds = baselines.get(item, ("failed", 0.0))[1]
                        baselines.setdefault(item, ("failed", 0.0))
                        for index, row in waiting[item]:
                            heapq.heappush(queue, (1, -seconds, index, "mutant", row))
                    lock.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    for test, (state, seconds) in sorted(baselines.items()):
        print(f"baseline {test:24s} {state:8s} {seconds:6.1f} s")

    # survivors whose last eqy run proved them equivalent
    for ident, (state, seconds) in results.items():
        if (state == "survived" and ident in proved
                and os.path.exists(os.path.join(ROOT, PROVED, ident + ".ok"))):
            results[ident] = ("proved", seconds)

    # summary
    print()
    print(f"{'id':4s} {'unit':7s} {'ctl':3s} {'test':20s} {'result':12s} {'time':>7s}  line")
    for row in rows:
        state, seconds = results[row["id"]]
        print(f"{row['id']:4s} {row['unit']:7s} {row['control']:3s} {row['test']:20s} "
              f"{state:12s} {seconds:6.1f}s  {row['file']}:{row['line']}")

    print()
    print(f"{'unit':7s} {'drawn':>5s} {'ctl':>4s} {'killed':>6s} {'survived':>8s} "
          f"{'build':>5s} {'other':>5s}")
    for unit in sorted({r["unit"] for r in rows}):
        mine = [r for r in rows if r["unit"] == unit]
        states = [results[r["id"]][0] for r in mine]
        other = len(states) - sum(states.count(s) for s in ("killed", "survived", "build error"))
        print(f"{unit:7s} {len(mine):5d} {sum(r['control'] == 'yes' for r in mine):4d} "
              f"{states.count('killed'):6d} {states.count('survived'):8d} "
              f"{states.count('build error'):5d} {other:5d}")

    # CI verdict
    failing = []
    for row in rows:
        state = results[row["id"]][0]
        if row["unit"] not in ci_units or state in ("killed", "proved"):
            continue
        if state == "survived" and row["id"] in waivers:
            print(f"  waived: {row['id']}: {waivers[row['id']]}")
            continue
        failing.append(f"{row['id']} {state}")
    for entry in failing:
        print(f"  CI unit mutant not killed: {entry}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
