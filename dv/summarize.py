#!/usr/bin/env python3
"""Sum the per-module counts of one test run and fail on any failure or missing module.

With --times FILE, print the elapsed and processor time of make ci's steps instead.
"""
import sys
from pathlib import Path

STEP_ORDER = ["lint", "elab", "test", "formal", "mutants", "coverage", "ci"]


def clock(seconds):
    return f"{int(seconds) // 60}:{int(seconds) % 60:02d}"


def times(path):
    """Steps overlap in time, so their elapsed times do not add up to the run's.
    A step that ran in parts (the coverage builds ahead of the runs) is summed."""
    rows = [line.split() for line in path.read_text().splitlines() if line.strip()] if path.exists() else []
    if not rows:
        print(f"no step times in {path}")
        return 1
    steps = {}
    for step, block, wall, user, system, status in rows:
        total = steps.setdefault((step, block), [0.0, 0.0, "0"])
        total[0] += float(wall)
        total[1] += float(user) + float(system)
        if status != "0":
            total[2] = status
    print(f"{'step':<10}{'block':<7}{'elapsed':>9}{'processor':>11}")
    for (step, block), (wall, processor, status) in sorted(
            steps.items(), key=lambda item: (STEP_ORDER.index(item[0][0]) if item[0][0] in STEP_ORDER
                                             else len(STEP_ORDER), item[0][1])):
        note = "" if status == "0" else f"  exit {status}"
        print(f"{step:<10}{block:<7}{clock(wall):>9}{clock(processor):>11}{note}")
    return 0


def main():
    if sys.argv[1] == "--times":
        return times(Path(sys.argv[2]))
    summary = Path(sys.argv[1])
    expected = int(sys.argv[2])
    lines = summary.read_text().split("\n") if summary.exists() else []
    rows = [line.split() for line in lines if line.strip()]
    passed = sum(int(row[1]) for row in rows)
    failed = sum(int(row[2]) for row in rows)
    known = sum(int(row[3]) for row in rows)
    missing = expected - len(rows)
    for row in rows:
        if int(row[2]):
            print(f"failed in {row[0]}")
    if missing > 0:
        print(f"{missing} test modules gave no result")
        failed += missing
    if known:
        print(f"{known} known failures, listed in the README")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
