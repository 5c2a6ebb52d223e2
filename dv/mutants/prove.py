#!/usr/bin/env python3
"""Prove surviving faults of mutants.tsv equivalent to the product RTL with eqy."""
import argparse
import os
import shutil
import sys
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run import HERE, PROVED, ROOT, apply, read_rows, run_group  # noqa: E402

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from jobserver import Slots, cores  # noqa: E402
from memory import Reservation  # noqa: E402

WORK = "build/eqy"
# Wall time of one proof. Under CI its partitions wait for free cores, and on
# two cores the M24 proof once passed 600 s while the other targets ran.
LIMIT = 1200
# Two eqy runs at once, each with a partition job per core. The long runs
# then share the machine, and the last one left still uses all of it. Under a
# make job server each run holds a token, and its partitions take further
# tokens from the same server instead of a count of their own.
RUNS = 2
JOBS = cores()


SLOTS = Slots(RUNS)  # replaced in main() by one of --jobs slots


def read_jobs(path):
    """Id and eqy jobs of proved.txt; an id on several lines needs all of its jobs to pass."""
    jobs = {}
    if not os.path.exists(path):
        return jobs
    for line in open(path):
        words = line.split()
        if len(words) >= 2 and not words[0].startswith("#"):
            jobs.setdefault(words[0], []).append(words[1])
    return jobs


def copy_mutant(row):
    """The mutated file under build/eqy/<id>, or None when its line is gone."""
    base = os.path.join(ROOT, WORK, row["id"])
    if os.path.exists(base):
        shutil.rmtree(base)
    target = os.path.join(base, os.path.dirname(row["file"]))
    os.makedirs(target)
    shutil.copy(os.path.join(ROOT, row["file"]), target)
    return base if apply(row, base) else None


def prove(row, job, jobs=JOBS):
    """passed, different, undecided or error, after one eqy run on the mutated copy."""
    base = os.path.join(ROOT, WORK, row["id"])
    stem = os.path.splitext(os.path.basename(job))[0]
    work = os.path.join(WORK, row["id"], "work-" + stem)

    # eqy reads the product files and the copy by their repository paths
    log_path = os.path.join(base, stem + ".log")
    command = ["eqy", "-f"] + ([] if SLOTS.shared else ["-j", str(jobs)]) + ["-d", work, job]
    code = run_group(command, ROOT, log_path, LIMIT)
    if code is None:
        return "undecided"
    # eqy leaves its verdict as an empty file named after it
    verdict = [name for name in ("PASS", "FAIL", "UNKNOWN", "TIMEOUT")
               if os.path.exists(os.path.join(ROOT, work, name))]
    if code == 0 and verdict == ["PASS"]:
        return "passed"
    if "FAIL" in verdict:
        return "different"
    return "undecided" if verdict else "error"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", default="", help="comma-separated row ids (default proved.txt)")
    parser.add_argument("--jobs", type=int, default=RUNS, help="eqy runs at once")
    parser.add_argument("--eqy-jobs", type=int, default=JOBS, help="partition jobs of each eqy run")
    args = parser.parse_args()
    global SLOTS
    SLOTS = Slots(max(1, args.jobs))

    rows = {r["id"]: r for r in read_rows(os.path.join(ROOT, HERE, "mutants.tsv"))}
    jobs = read_jobs(os.path.join(ROOT, HERE, "proved.txt"))
    wanted = args.ids.split(",") if args.ids else list(jobs)
    os.makedirs(os.path.join(ROOT, PROVED), exist_ok=True)

    # copies of the mutated files, then every job of every id in one pool
    failing = 0
    ready = []
    for ident in wanted:
        own = jobs.get(ident, [f"{HERE}/eqy/{ident}.eqy"])
        if ident not in rows or not all(os.path.exists(os.path.join(ROOT, job)) for job in own):
            print(f"prove: {ident} has no row or no eqy job")
            failing += 1
            continue
        marker = os.path.join(ROOT, PROVED, ident + ".ok")
        if os.path.exists(marker):
            os.remove(marker)

        if copy_mutant(rows[ident]) is None:
            print(f"{ident:4s} {rows[ident]['file']:28s} line gone")
            failing += 1
            continue
        ready.append((ident, own))

    def timed(task):
        ident, job = task
        tokens = SLOTS.acquire()
        try:
            # one equivalence run, 1.6 GB at most
            with Reservation(1.6, ident):
                start = time.time()
                return prove(rows[ident], job, args.eqy_jobs), time.time() - start
        finally:
            SLOTS.give(tokens)

    tasks = [(ident, job) for ident, own in ready for job in own]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = dict(zip(tasks, pool.map(timed, tasks)))

    for ident, own in ready:
        passed = 0
        for job in own:
            state, seconds = outcomes[(ident, job)]
            passed += state == "passed"
            print(f"{ident:4s} {job:28s} {state:10s} {seconds:6.1f} s")
        if passed == len(own):
            marker = os.path.join(ROOT, PROVED, ident + ".ok")
            open(marker, "w").write("\n".join(own) + "\n")
        else:
            failing += 1
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
