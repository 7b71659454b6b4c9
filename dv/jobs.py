#!/usr/bin/env python3
"""Job slots shared with make, and child processes timed by their own usage.

Run as a script, it times one command for make ci's step table:
jobs.py time FILE STEP BLOCK -- COMMAND...
"""
import heapq
import os
import re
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
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = None
        self.local = None
        auth = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if auth and auth.group(1).startswith("fifo:"):
            fd = os.open(auth.group(1)[len("fifo:"):], os.O_RDWR)
            self.read_fd = self.write_fd = fd
        elif auth and re.fullmatch(r"\d+,\d+", auth.group(1)):
            read_fd, write_fd = (int(number) for number in auth.group(1).split(","))
            try:
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
            except OSError:
                pass
        if self.read_fd is None:
            self.local = threading.Semaphore(max(jobs, 1) - 1)

    def take(self):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        if self.local is not None:
            self.local.acquire()
            return b""
        while True:
            try:
                return os.read(self.read_fd, 1)
            except InterruptedError:
                continue

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        elif self.local is not None:
            self.local.release()
        else:
            os.write(self.write_fd, token)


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
    # the command keeps make's job slots, so a nested make or runner shares them
    status, wall, user, system = run_timed(sys.argv[6:], session=False, pass_fds=inherited_fds())
    with open(times, "a") as handle:
        handle.write(f"{step} {block} {wall:.1f} {user:.1f} {system:.1f} {status}\n")
    return status if isinstance(status, int) and 0 <= status < 256 else 1


def inherited_fds():
    auth = re.search(r"--jobserver-auth=(\d+),(\d+)", os.environ.get("MAKEFLAGS", ""))
    return tuple(int(fd) for fd in auth.groups()) if auth else ()


if __name__ == "__main__":
    sys.exit(main())
