#!/usr/bin/env python3
"""Fail unless a cocotb results file exists and every test in it passed.

Tests named in dv/known_failures.txt are reported but do not fail the run.
"""
import os
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

KNOWN = Path(__file__).resolve().parent / "known_failures.txt"


def known_failures():
    if not KNOWN.exists():
        return set()
    names = set()
    for line in KNOWN.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.add(line)
    return names


def tally(results, passed, failed, known_failed):
    """Append this module's counts to the run's summary file, when one is named."""
    summary = os.environ.get("EP_TEST_SUMMARY")
    if summary:
        with open(summary, "a") as handle:
            handle.write(f"{results.parent} {passed} {failed} {known_failed}\n")


def main():
    results = Path(sys.argv[1])
    log = Path(sys.argv[2]) if len(sys.argv) > 2 else None
    sim_status = int(sys.argv[3]) if len(sys.argv) > 3 else 0
    if not results.exists():
        print(f"FAIL: no results file {results}")
        tally(results, 0, 1, 0)
        if log and log.exists():
            print("".join(log.read_text(errors="replace").splitlines(True)[-40:]))
        return 1
    root = ET.parse(results).getroot()
    known = known_failures()
    passed = failed = known_failed = 0
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = case.find("failure") is not None or case.find("error") is not None
        if case.find("skipped") is not None:
            print(f"FAIL (skipped): {name}")
            failed += 1
        elif not bad:
            passed += 1
        elif name in known or case.get("name") in known:
            print(f"known failure: {name}")
            known_failed += 1
        else:
            print(f"FAIL: {name}")
            failed += 1
    total = passed + failed + known_failed
    if total == 0:
        print("FAIL: the results file holds no test")
        tally(results, 0, 1, 0)
        return 1
    if sim_status != 0:
        # an assertion or $error in the design ends the simulator non-zero
        print(f"FAIL: the simulator exited with status {sim_status}")
        if log and log.exists():
            errors = [l for l in log.read_text(errors="replace").splitlines() if l.startswith("ERROR")]
            print("\n".join(errors[:20]))
        failed += 1
    print(f"{passed} passed, {failed} failed")
    tally(results, passed, failed, known_failed)
    if known_failed:
        print(f"{known_failed} known failures, listed in the README")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
