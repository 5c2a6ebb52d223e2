"""Job slots of the make job server that a script runs under, or its own count without one."""
import os
import shlex
import subprocess
import sys
import threading
import time

# A script that hands a token back waits this long before it takes one again,
# so that the other scripts, which look for tokens five times a second, get
# their turn instead of the one that just finished a job.
PAUSE = 0.5


def cores():
    """Cores this process may run on, as taskset and the container leave them."""
    try:
        return len(os.sched_getaffinity(0))
    except (AttributeError, OSError):
        return os.cpu_count() or 1


def server_fd():
    """A non-blocking descriptor of the job server named in MAKEFLAGS, or None.

    A pipe is opened anew through /proc, so that making it non-blocking does
    not touch the descriptor that make and the other clients read."""
    for flag in shlex.split(os.environ.get("MAKEFLAGS", "")):
        if not flag.startswith(("--jobserver-auth=", "--jobserver-fds=")):
            continue
        value = flag.split("=", 1)[1]
        if value.startswith("fifo:"):
            path = value[5:]
        else:
            path = f"/proc/self/fd/{value.split(',')[0]}"
        try:
            return os.open(path, os.O_RDWR | os.O_NONBLOCK)
        except (OSError, ValueError):
            return None
    return None


class Slots:
    """Slots for jobs: a token of the job server for each, or a fixed count.

    Every job takes a token of its own, also the first, because the CI run
    starts its steps without handing them one. take() never blocks, so a
    scheduler can keep its own order; acquire() waits."""

    def __init__(self, count):
        self.fd = server_fd()
        self.free = count
        self.lock = threading.Lock()
        self.given = 0.0

    @property
    def shared(self):
        return self.fd is not None

    def take(self, count=1):
        """A list of count tokens, or None when they are not to be had now."""
        with self.lock:
            if self.fd is None:
                if self.free < count:
                    return None
                self.free -= count
                return [b"+"] * count
            if time.monotonic() - self.given < PAUSE:
                return None
            tokens = []
            while len(tokens) < count:
                try:
                    token = os.read(self.fd, 1)
                except BlockingIOError:
                    token = b""
                if not token:
                    break
                tokens.append(token)
            if len(tokens) < count:
                if tokens:
                    os.write(self.fd, b"".join(tokens))
                return None
            return tokens

    def give(self, tokens):
        with self.lock:
            if self.fd is None:
                self.free += len(tokens)
            elif tokens:
                os.write(self.fd, b"".join(tokens))
                self.given = time.monotonic()

    def acquire(self, count=1):
        while True:
            tokens = self.take(count)
            if tokens is not None:
                return tokens
            time.sleep(0.2)


def main():
    """Run a command while holding one token, which a make it starts uses as its own."""
    slots = Slots(1)
    tokens = slots.acquire() if slots.shared else []
    try:
        return subprocess.call(sys.argv[1:])
    finally:
        slots.give(tokens)


if __name__ == "__main__":
    sys.exit(main())
