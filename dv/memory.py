#!/usr/bin/env python3
"""Memory reservations of the heavy jobs, beside the job server's CPU tokens."""
import fcntl
import os
import subprocess
import sys
import tempfile
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from jobserver import cores  # noqa: E402

GB = 1 << 30


def budget():
    """Bytes that the reservations may hold together.

    BB_MEMORY_GB sets it. Otherwise it is the machine's memory, or the
    cgroup's limit when that is lower, less a margin for the jobs that
    reserve nothing: 1 GB for the drivers and 0.5 GB for each core."""
    given = os.environ.get("BB_MEMORY_GB")
    if given:
        return float(given) * GB
    total = 0
    for line in open("/proc/meminfo"):
        if line.startswith("MemTotal:"):
            total = int(line.split()[1]) * 1024
    for path in ("/sys/fs/cgroup/memory.max", "/sys/fs/cgroup/memory/memory.limit_in_bytes"):
        try:
            limit = open(path).read().strip()
        except OSError:
            continue
        if limit.isdigit():
            total = min(total, int(limit))
    return total - GB - cores() * GB // 2


def ledger():
    """The folder of reservations that every job of this user on this machine shares."""
    folder = os.environ.get("BB_MEMORY_DIR") or os.path.join(tempfile.gettempdir(), f"bb_memory_{os.getuid()}")
    os.makedirs(folder, exist_ok=True)
    return folder


class Reservation:
    """Holds size bytes from the budget while the job runs.

    Each reservation is a file of the ledger, named by the time it was asked
    for and locked by its owner. The kernel drops the lock when the owner
    dies, even by SIGKILL, and the next job that looks removes the file, so
    a dead job holds nothing. A job starts when its size fits beside the
    running ones and the older waiting ones, so a large job is not passed
    over for ever by small ones. A job larger than the budget runs alone."""

    def __init__(self, gigabytes, name):
        self.size = int(float(gigabytes) * GB)
        self.name = name
        self.folder = ledger()
        self.fd = None

    def _locked(self):
        lock = os.open(os.path.join(self.folder, "lock"), os.O_RDWR | os.O_CREAT, 0o644)
        fcntl.flock(lock, fcntl.LOCK_EX)
        return lock

    def _write(self, state):
        os.ftruncate(self.fd, 0)
        os.pwrite(self.fd, f"{self.size} {state} {self.name}\n".encode(), 0)

    def _held(self):
        """Bytes of the running reservations and of the older waiting ones."""
        running = waiting = 0
        for entry in sorted(os.listdir(self.folder)):
            path = os.path.join(self.folder, entry)
            if entry == "lock" or entry == self.entry:
                continue
            try:
                fd = os.open(path, os.O_RDONLY)
            except FileNotFoundError:
                continue
            try:
                fcntl.flock(fd, fcntl.LOCK_SH | fcntl.LOCK_NB)
                os.unlink(path)
                continue
            except BlockingIOError:
                words = os.pread(fd, 200, 0).split()
            finally:
                os.close(fd)
            if len(words) < 2:
                continue
            if words[1] == b"running":
                running += int(words[0])
            elif entry < self.entry:
                waiting += int(words[0])
        return running, waiting

    def __enter__(self):
        limit = budget()
        lock = self._locked()
        try:
            self.entry = f"{time.time_ns():020d}.{os.getpid()}"
            self.fd = os.open(os.path.join(self.folder, self.entry), os.O_RDWR | os.O_CREAT | os.O_EXCL, 0o644)
            fcntl.flock(self.fd, fcntl.LOCK_EX)
            self._write("waiting")
        finally:
            os.close(lock)
        start = time.monotonic()
        told = False
        while True:
            lock = self._locked()
            try:
                running, waiting = self._held()
                if running + waiting + self.size <= limit or running + waiting == 0:
                    self._write("running")
                    break
            finally:
                os.close(lock)
            if not told:
                print(f"memory: {self.name} waits for {self.size / GB:.1f} GB, {running / GB:.1f} GB running "
                      f"and {waiting / GB:.1f} GB waiting of {limit / GB:.1f} GB", file=sys.stderr, flush=True)
                told = True
            time.sleep(1)
        if told:
            print(f"memory: {self.name} starts after {time.monotonic() - start:.0f} s", file=sys.stderr, flush=True)
        return self

    def __exit__(self, *_):
        os.unlink(os.path.join(self.folder, self.entry))
        os.close(self.fd)


def main():
    """memory.py GB command...: run the command once GB of the budget is free for it."""
    if sys.argv[1:] == ["--budget"]:
        print(f"{budget() / GB:.1f}")
        return 0
    if len(sys.argv) < 3:
        sys.exit("usage: memory.py GB command [argument...] or memory.py --budget")
    command = sys.argv[2:]
    name = os.path.basename(command[0]) + (f" ... {os.path.basename(command[-1])}" if len(command) > 1 else "")
    with Reservation(sys.argv[1], name):
        code = subprocess.call(command)
    return 128 - code if code < 0 else code


if __name__ == "__main__":
    sys.exit(main())
