#!/usr/bin/env python3
"""Sum the per-module counts of one test run and fail on any failure or missing module."""
import sys
from pathlib import Path


def main():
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
