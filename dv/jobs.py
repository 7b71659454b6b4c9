#!/usr/bin/env python3
"""Job slots shared with make, and child processes timed by their own usage.

Run as a script, it times one command for make ci's step table:
jobs.py time FILE STEP BLOCK -- COMMAND...
"""
import heapq
import os
import re
import select
import signal
import subprocess
import sys
import threading
import time


class Slots:
    """Slots for child processes. Under make -jN the slots are make's own
    tokens, so the runners and make's other jobs share one pool; the first
    slot is the one make gave this process. Elsewhere there are `jobs`
    slots."""

    def __init__(self, jobs):
        self.cond = threading.Condition()
        self.own_free = True
        self.spare = max(jobs, 1) - 1
        self.fifo = None
        auth = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if auth:
            self.fifo = os.open(auth.group(1), os.O_RDWR | os.O_NONBLOCK)

    def take(self):
        # the fifo is polled, not read blocking, so that a slot of this
        # process freed meanwhile is seen, and no token is read at exit
        while True:
            with self.cond:
                if self.fifo is None:
                    while not (self.own_free or self.spare):
                        self.cond.wait()
                if self.own_free:
                    self.own_free = False
                    return None
                if self.fifo is None:
                    self.spare -= 1
                    return b""
            readable, _, _ = select.select([self.fifo], [], [], 0.1)
            if readable:
                try:
                    return os.read(self.fifo, 1)
                except BlockingIOError:
                    pass

    def give(self, token):
        with self.cond:
            if token is None:
                self.own_free = True
            elif self.fifo is None:
                self.spare += 1
            else:
                os.write(self.fifo, token)
            self.cond.notify_all()


class Pool:
    """Work taken in order of rank, lowest first, each item in a thread of
    its own once a slot is free. Work may submit more work."""

    def __init__(self, slots):
        self.slots = slots
        self.cond = threading.Condition()
        self.ready = []
        self.busy = 0
        self.count = 0
        threading.Thread(target=self.dispatch, daemon=True).start()

    def submit(self, rank, work, *args):
        with self.cond:
            heapq.heappush(self.ready, (rank, self.count, work, args))
            self.count += 1
            self.busy += 1
            self.cond.notify_all()

    def dispatch(self):
        while True:
            with self.cond:
                while not self.ready:
                    self.cond.wait()
            token = self.slots.take()
            with self.cond:
                _, _, work, args = heapq.heappop(self.ready)
            threading.Thread(target=self.finish, args=(token, work, args), daemon=True).start()

    def finish(self, token, work, args):
        try:
            work(*args)
        finally:
            self.slots.give(token)
            with self.cond:
                self.busy -= 1
                self.cond.notify_all()

    def join(self):
        with self.cond:
            while self.busy:
                self.cond.wait()


def run_timed(command, timeout=None, session=True, **options):
    """Run a command and wait for it; the status is
    "timeout" once its process group (a session of its own) has been killed
    after timeout seconds.
    Returns (status, wall, user, system), the times in seconds."""
    begin = time.monotonic()
    process = subprocess.Popen(command, start_new_session=session, **options)
    expired = threading.Event()

    def kill():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, kill) if timeout else None
    if timer:
        timer.start()
    _, raw, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(raw)
    if timer:
        timer.cancel()
    status = "timeout" if expired.is_set() else process.returncode
    return status, time.monotonic() - begin, usage.ru_utime, usage.ru_stime


def main():
    if len(sys.argv) < 7 or sys.argv[1] != "time" or sys.argv[5] != "--":
        raise SystemExit("usage: jobs.py time FILE STEP BLOCK -- COMMAND...")
    times, step, block = sys.argv[2:5]
    status, wall, user, system = run_timed(sys.argv[6:], session=False)
    with open(times, "a") as handle:
        handle.write(f"{step} {block} {wall:.1f} {user:.1f} {system:.1f} {status}\n")
    return status if isinstance(status, int) and 0 <= status < 256 else 1


if __name__ == "__main__":
    sys.exit(main())
