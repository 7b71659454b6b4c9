#!/usr/bin/env python3
"""Run each mutant of the table against its test on a copy of the repository.

These are deliberate test bugs. Each is applied to a copy under
build/mutants, never to the product. A row names a make target, and may name
one test case of it as target:case, which alone is run. A mutant is killed
when that test fails with results (a failed check, an assertion or the
testbench's cycle watchdog). A build error, a wall-clock time-out or a named
case that did not run is not a kill.

A mutant listed in equivalent.tsv is instead proved equal to the original
unit at the unit's outputs from reset, by a miter that holds both copies. It
passes only when the proof completes; a failed, undecided or timed-out proof
fails.
"""
import argparse
import csv
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from check_results import known_failures  # noqa: E402
from jobs import Pool, Slots, run_timed  # noqa: E402
HERE = Path(__file__).resolve().parent
# each block's tables (same columns), file list, top and copy folder prefix
BLOCKS = {
    "bc": {"tables": "", "filelist": "ep_bc.f", "top": "top/ep_bc.sv", "copy": "m"},
    "rt": {"tables": "rt_", "filelist": "ep_rt.f", "top": "rt/ep_rt.sv", "copy": "rt-m"},
    "ls": {"tables": "ls_", "filelist": "ep_lockstep.f", "top": "lockstep/ep_lockstep.sv", "copy": "ls-m"},
}


def select(block):
    global TABLE, WAIVED, EQUIVALENT, FILELIST, TOP, COPY
    chosen = BLOCKS[block]
    TABLE = HERE / f"{chosen['tables']}mutants.tsv"
    WAIVED = HERE / f"{chosen['tables']}waived.tsv"
    EQUIVALENT = HERE / f"{chosen['tables']}equivalent.tsv"
    FILELIST = ROOT / "rtl" / chosen["filelist"]
    TOP = ROOT / "rtl" / chosen["top"]
    COPY = chosen["copy"]


select("bc")
USAGE = {}
USAGE_LOCK = threading.Lock()
FORMAL_POWER = ROOT / "dv" / "formal" / "ep_formal_power.sv"
COPY_DIRS = ["rtl", "dv", "sw", "tools", "syn", "Makefile"]


def load(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def make_copy(row):
    work = ROOT / "build" / "mutants" / f"{COPY}{int(row['id']):02d}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for name in COPY_DIRS:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, work / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, work / name)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # the line may have moved; it is the same line when its text stands once in the file
        places = [k + 1 for k, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return work, "line gone"
        number = places[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return work, None


def results_of(work):
    found = list((work / "build").rglob("results.xml"))
    failures = 0
    names = set()
    # a listed known failure fails without the mutant too, so it kills nothing
    known = known_failures()
    for path in found:
        root = ET.parse(path).getroot()
        for case in root.iter("testcase"):
            names.add(case.get("name"))
            listed = case.get("name") in known or f"{case.get('classname')}.{case.get('name')}" in known
            if listed:
                continue
            if case.find("failure") is not None or case.find("error") is not None:
                failures += 1
    return found, failures, names


def split_test(text):
    """The make target and the one test case to run, or None for all of them."""
    target, _, case = text.partition(":")
    return target, case or None


def renamed(path, module, suffix, target):
    text, count = re.subn(rf"\bmodule\s+{module}\b", f"module {module}_{suffix}", path.read_text())
    if count != 1:
        return False
    target.write_text(text)
    return True


PORT = re.compile(r"^\s*(input|output)\s+(.+?)\s+(\w+)\s*,?\s*$")
IMPORT = re.compile(r"^\s*import\s+[\w:*,\s]+;")


def miter_text(path, module):
    """A miter holding the original (gold) and mutated (gate) unit, both fed
    the same inputs, that asserts every output equal in every cycle once
    reset has been held in the first clock."""
    text = path.read_text()
    head = re.search(rf"\bmodule\s+{module}\b(.*?)\);", text, re.S)
    if head is None or "#(" in head.group(1):
        return None
    imports = []
    ports = []
    for line in head.group(1).splitlines():
        if IMPORT.match(line):
            imports.append(line.strip())
        elif PORT.match(line):
            direction, kind, name = PORT.match(line).groups()
            ports.append((direction, kind, name))
        elif line.strip() not in ("", "("):
            return None
    inputs = [port for port in ports if port[0] == "input"]
    outputs = [port for port in ports if port[0] == "output"]
    if not outputs or {"clk_i", "rst_ni"} - {name for _, _, name in inputs}:
        return None

    lines = [f"module {module}_miter", *[f"  {line}" for line in imports], "("]
    lines += [f"    input {kind} {name}," for _, kind, name in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    for side in ("gold", "gate"):
        lines += [f"  {kind} {side}_{name};" for _, kind, name in outputs]
    lines += ["  logic powered;", "",
              "  ep_formal_power u_power (.clk_i(clk_i), .rst_ni(rst_ni), .powered_o(powered));", ""]
    for side in ("gold", "gate"):
        connections = [f".{name}({name})" for _, _, name in inputs]
        connections += [f".{name}({side}_{name})" for _, _, name in outputs]
        lines += [f"  {module}_{side} u_{side} ("]
        lines += [f"      {item}," for item in connections]
        lines[-1] = lines[-1].rstrip(",")
        lines += ["  );", ""]
    gold = ", ".join(f"gold_{name}" for _, _, name in outputs)
    gate = ", ".join(f"gate_{name}" for _, _, name in outputs)
    lines += ["  always_comb begin", "    if (powered) begin", f"      assert ({{{gold}}} == {{{gate}}});",
              "    end", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def prove(row, work, timeout):
    """Original and mutated unit side by side in a miter built from the
    unit's port list, proved by property-directed reachability from reset."""
    proof = work / "proof"
    shutil.rmtree(proof, ignore_errors=True)
    proof.mkdir()
    module = Path(row["file"]).stem
    gold, gate = proof / f"{module}_gold.sv", proof / f"{module}_gate.sv"
    if not (renamed(ROOT / row["file"], module, "gold", gold)
            and renamed(work / row["file"], module, "gate", gate)):
        return f"proof not built: module {module} not found once in {row['file']}"
    # a row's own harness, with the neighbours' rules as assumptions, takes
    # the place of the generated miter
    harness = HERE / TABLE.stem.replace("mutants", "proofs") / f"m{int(row['id']):02d}.sv"
    if harness.exists():
        text = harness.read_text()
        top = re.search(r"^module\s+(\w+)", text, re.M).group(1)
    else:
        text = miter_text(ROOT / row["file"], module)
        top = f"{module}_miter"
    if text is None:
        return f"proof not built: the ports of {module} were not all read"
    miter = proof / f"{top}.sv"
    miter.write_text(text)

    # the rest of the RTL, unchanged, for the unit's submodules; the top is left out
    listed = [ROOT / "rtl" / name for name in FILELIST.read_text().split()]
    others = [path for path in listed if path not in (ROOT / row["file"], TOP)]
    sources = " ".join(str(path) for path in others + [gold, gate, FORMAL_POWER, miter])
    (proof / "miter.sby").write_text(
        "[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n"
        f"read_slang -DSYNTHESIS -DFORMAL -I{ROOT / 'rtl' / 'common' / 'pkg'} {sources} --top {top}\n"
        f"prep -top {top}\n")
    status, text = logged(["sby", "-f", "miter.sby"], work, timeout, cwd=proof)
    if status == "timeout":
        return "proof time-out (not a pass)"
    if status == 0 and "DONE (PASS" in text:
        return "proved equivalent"
    if "DONE (FAIL" in text:
        return "proof failed: the outputs can differ"
    return f"proof undecided or not run (sby exit {status})"


def logged(command, work, timeout, **options):
    """Run a command into the copy's mutant.log; its status and output, and
    its usage kept for the row."""
    log = work / "mutant.log"
    with log.open("w") as out:
        status, *seconds = run_timed(command, timeout, stdout=out, stderr=subprocess.STDOUT, **options)
    with USAGE_LOCK:
        USAGE[work.name] = seconds
    return status, log.read_text(errors="replace")


def run(row, timeout, proved=False):
    work, problem = make_copy(row)
    if problem:
        return problem
    if proved:
        return prove(row, work, timeout)
    target, case = split_test(row["test"])
    env = dict(os.environ)
    env.pop("COCOTB_TESTCASE", None)
    if case:
        env["COCOTB_TEST_FILTER"] = rf"\.{re.escape(case)}$"
    else:
        env.pop("COCOTB_TEST_FILTER", None)
    status, text = logged(["make", "-C", str(work), target], work, timeout, env=env)
    if status == "timeout":
        return "time-out (not a kill)"
    found, failures, names = results_of(work)
    if case and found and case not in names:
        return f"{case} did not run (not a kill)"
    if status == 0:
        return "survived"
    if failures or "the simulator exited with status" in text:
        return "killed"
    if not found:
        return "build error (not a kill)"
    return "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="bc")
    parser.add_argument("--units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--ids", nargs="*", type=int)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    select(args.block)

    rows = load(TABLE)
    if not rows:
        print("FAIL: the mutant table is empty or missing")
        return 1
    waived = {row["id"]: row["reason"] for row in load(WAIVED)}
    if len(waived) > 2:
        print("FAIL: more than two mutants are waived")
        return 1
    equivalent = {row["id"] for row in load(EQUIVALENT)}
    if equivalent & set(waived):
        print("FAIL: a mutant is both waived and listed for an equivalence proof")
        return 1
    selected = [row for row in rows
                if (not args.units or row["unit"] in args.units)
                and (not args.ids or int(row["id"]) in args.ids)]

    # longest rows first, from the durations of the last run, or else the
    # rows that run a whole test module
    durations_file = ROOT / "build" / "mutants" / f"{TABLE.stem.replace('mutants', 'durations')}.json"
    durations = json.loads(durations_file.read_text()) if durations_file.exists() else {}
    order = sorted(selected, key=lambda row: (-durations.get(row["id"], 1e9), ":" in row["test"]))

    verdicts = {}

    def timed(row):
        if row["test"] or row["id"] in equivalent:
            verdicts[row["id"]] = run(row, args.timeout, row["id"] in equivalent)
        else:
            verdicts[row["id"]] = "no test named"

    pool = Pool(Slots(args.jobs))
    for rank, row in enumerate(order):
        pool.submit(rank, timed, row)
    pool.join()
    bad = 0
    passed = 0
    for row in selected:
        verdict = verdicts[row["id"]]
        wall, user, system = USAGE.get(f"{COPY}{int(row['id']):02d}", (0.0, 0.0, 0.0))
        durations[row["id"]] = round(wall, 1)
        if verdict in ("killed", "proved equivalent"):
            passed += 1
        elif row["id"] in waived:
            verdict += f" (waived: {waived[row['id']]})"
        else:
            bad += 1
        print(f"mutant {row['id']:>2} {row['unit']:<7} {row['file']}:{row['line']} {row['test']} {verdict}"
              f" in {wall:.0f} s, {user + system:.0f} s of processor time")
    durations_file.parent.mkdir(parents=True, exist_ok=True)
    durations_file.write_text(json.dumps(durations, indent=1, sort_keys=True) + "\n")
    print(f"{passed} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
