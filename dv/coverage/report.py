#!/usr/bin/env python3
"""Merge the coverage of every test module, measure line and branch coverage
of rtl/ after the listed exclusions, and check the test plan's cover points."""
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COVER_SOURCE = "dv/coverage/ep_bc_cover.sv"
CODE_TYPES = ("line", "branch")
PLAN_TOKEN = re.compile(r"``(c_\w+|\w+_cg(?:\.[\w\[\]\.]+)?)``")
WAIVER_HEADING = "Cover points not yet reached"
# model counts logged by the tests (outcome.OK), where a placeholder part of a plan name stands for any value
LOG_PLAN_TOKEN = re.compile(r"``([a-z]+\.[\w.]+)``")
LOG_COVER_LINE = re.compile(r"\scover: (.*)$")
LOG_PLACEHOLDERS = {"NAME", "CODE", "DIR", "FORM", "PHASE"}
# the lockstep tests log one 'cover NAME COUNT' line a point; its plan has more
# placeholders, and a logged name without a dot is planned wherever the plan quotes it
LS_COVER_LINE = re.compile(r"\scover (\S+) (\d+)$")
LS_PLACEHOLDERS = {"N", "GROUP", "CAUSE", "KIND"}
UNDOTTED_TOKEN = re.compile(r"``([a-z]\w*)``")


def relative(path):
    resolved = Path(path).resolve()
    try:
        return str(resolved.relative_to(ROOT))
    except ValueError:
        return str(path)


def read_points(path):
    points = []
    for line in Path(path).read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        fields["count"] = int(count)
        fields["f"] = relative(fields.get("f", ""))
        points.append(fields)
    return points


class Sources:
    def __init__(self):
        self.files = {}

    def line(self, path, number):
        if path not in self.files:
            try:
                self.files[path] = (ROOT / path).read_text(errors="replace").splitlines()
            except OSError:
                self.files[path] = []
        lines = self.files[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""


def read_exclusions(path):
    """'file | text on the line | points | reason' per line, where points is
    'all' or the kinds of point to leave out (if, else, case, cond_then, ...),
    and a text that starts with '=' must be the whole line."""
    entries = []
    problems = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|", 3)]
        if len(parts) != 4 or not all(parts):
            problems.append(f"{path}:{number}: expected 'file | text | points | reason'")
            continue
        kinds = None if parts[2] == "all" else {kind.strip() for kind in parts[2].split(",")}
        entries.append({"file": parts[0], "text": parts[1], "kinds": kinds, "reason": parts[3],
                        "where": f"{path}:{number}", "matched": 0, "hit": 0})
    return entries, problems


def read_cover_log(path, block):
    """Counts of the 'cover: name count, ...' lines of a test module's log."""
    counts = defaultdict(int)
    for line in Path(path).read_text(errors="replace").splitlines():
        found = LS_COVER_LINE.search(line) if block == "ls" else None
        if found:
            counts[found.group(1)] += int(found.group(2))
            continue
        found = LOG_COVER_LINE.search(line)
        if found:
            for item in filter(None, found.group(1).strip().split(", ")):
                name, count = item.rsplit(" ", 1)
                counts[name] += int(count)
    return counts


def read_plan(path):
    """Cover point names the plan uses, and those that the rows of its table
    of points not yet reached mark, each with the reason in its second cell."""
    text = Path(path).read_text()
    lines = text.splitlines()
    named = set(PLAN_TOKEN.findall(text))
    section = []
    inside = False
    for k, line in enumerate(lines):
        if k + 1 < len(lines) and re.fullmatch(r"([=\-~^])\1{3,}", lines[k + 1].strip()):
            inside = line.strip() == WAIVER_HEADING
        elif inside:
            section.append(line)
    rows = []
    for line in section:
        if re.match(r"\s*\* - ", line):
            rows.append([line.split("- ", 1)[1]])
        elif rows and re.match(r"\s+- ", line):
            rows[-1].append(line.split("- ", 1)[1])
        elif rows and line.strip():
            rows[-1][-1] += " " + line.strip()
    waived = {}
    problems = []
    for row in rows:
        tokens = PLAN_TOKEN.findall(row[0])
        reason = row[1].strip() if len(row) > 1 else ""
        for token in tokens:
            if len(reason.split()) < 3:
                problems.append(f"{path}: {token} is marked not yet reached without a reason")
            waived[token] = reason
    return named, waived, problems


def matches(token, name):
    if PLAN_TOKEN is LOG_PLAN_TOKEN:
        parts = [r"[^.]+" if part in LOG_PLACEHOLDERS else re.escape(part) for part in token.split(".")]
        return re.fullmatch(r"\.".join(parts), name) is not None
    return name == token or name.startswith(token + ".")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--modules", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl/", help="folder of the RTL that the goal applies to")
    parser.add_argument("--also", help="further RTL folder, reported apart from the goal")
    parser.add_argument("--cover-log", action="store_true",
                        help="cover points from the 'cover:' lines of the test logs, not the cover source")
    parser.add_argument("--block", choices=["bc", "rt", "ls"], default="bc",
                        help="ls reads the lockstep tests' cover lines and plan names, and implies --cover-log")
    args = parser.parse_args()
    global PLAN_TOKEN
    if args.block == "ls":
        args.cover_log = True
        LOG_PLACEHOLDERS.update(LS_PLACEHOLDERS)
    if args.cover_log:
        PLAN_TOKEN = LOG_PLAN_TOKEN
    prefixes = (args.rtl, args.also) if args.also else (args.rtl,)
    build = Path(args.build).resolve()
    failures = []

    # merge
    modules = [line.split()[0] for line in Path(args.modules).read_text().splitlines() if line.split()]
    inputs = []
    for module in modules:
        data = build / "run" / module / "coverage.dat"
        if data.exists():
            inputs.append(str(data))
        else:
            failures.append(f"{module} left no coverage data")
    if not inputs:
        print("FAIL: no coverage data")
        return 1
    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs, check=True,
                   stdout=subprocess.DEVNULL)
    annotated = build / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)
    points = read_points(merged)
    sources = Sources()

    # rtl line and branch points, summed over instances and testbenches
    code = defaultdict(int)
    for point in points:
        if point.get("t") in CODE_TYPES and point["f"].startswith(prefixes):
            code[(point["f"], int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""))] += point["count"]

    exclusions, problems = read_exclusions(args.exclusions)
    failures += problems
    excluded = {}
    for key, count in code.items():
        text = sources.line(key[0], key[1])
        for entry in exclusions:
            found = text.strip() == entry["text"][1:] if entry["text"].startswith("=") else entry["text"] in text
            if entry["file"] == key[0] and found and (entry["kinds"] is None or key[4] in entry["kinds"]):
                entry["matched"] += 1
                entry["hit"] += count > 0
                excluded[key] = entry
                break
    for entry in exclusions:
        if not entry["matched"]:
            failures.append(f"{entry['where']}: exclusion matches no point ({entry['file']}: {entry['text']})")

    counted = {key: count for key, count in code.items() if key not in excluded}
    also = {key: count for key, count in counted.items() if not key[0].startswith(args.rtl)}
    also_hit = sum(1 for count in also.values() if count > 0)
    counted = {key: count for key, count in counted.items() if key[0].startswith(args.rtl)}
    total = len(counted)
    hit = sum(1 for count in counted.values() if count > 0)
    percent = 100.0 * hit / total if total else 0.0
    if percent < args.goal:
        failures.append(f"line and branch coverage {percent:.1f}% is below {args.goal:.0f}%")

    # cover points of the testbench
    cover = defaultdict(int)
    for module in modules if args.cover_log else []:
        log = build / "run" / module / "sim.log"
        if log.exists():
            for name, count in read_cover_log(log, args.block).items():
                cover[name] += count
    for point in points:
        if args.cover_log or point["f"] != COVER_SOURCE:
            continue
        if point.get("t") == "user":
            cover[point.get("o", "")] += point["count"]
        elif point.get("t") == "covergroup":
            cover[point.get("h", "")] += point["count"]
    design_cover = defaultdict(int)
    for point in points:
        if point.get("t") == "user" and point["f"].startswith(prefixes):
            design_cover[(point["f"], point.get("o", ""))] += point["count"]

    named, waived, problems = read_plan(args.plan)
    failures += problems
    # a plan name that no test logged is a point never reached
    for token in named if args.cover_log else []:
        if not LOG_PLACEHOLDERS.intersection(token.split(".")):
            cover[token] += 0
    for token in sorted(named):
        if not any(matches(token, name) for name in cover):
            failures.append(f"the test plan names {token}, which is no cover point")
    undotted = set(UNDOTTED_TOKEN.findall(Path(args.plan).read_text())) if args.block == "ls" else set()
    unplanned = [name for name in cover if name not in undotted and not any(matches(token, name) for token in named)]
    for name in sorted(unplanned):
        failures.append(f"cover point {name} is not in the test plan")
    missed = [name for name, count in cover.items() if count == 0]
    missed_waived = [name for name in missed if any(matches(token, name) for token in waived)]
    missed_open = [name for name in missed if name not in missed_waived]
    for name in sorted(missed_open):
        failures.append(f"cover point {name} was never reached")
    for token in sorted(waived):
        if not any(matches(token, name) for name in missed):
            failures.append(f"the test plan marks {token} as not yet reached, but it was reached")

    # summary
    lines = [f"line and branch coverage: {percent:.1f}% of {total} points ({hit} hit)",
             f"cover points: {len(cover) - len(missed)} of {len(cover)} hit, "
             f"{len(missed_waived)} marked not yet reached in the test plan",
             f"design cover properties: {sum(1 for c in design_cover.values() if c)} of {len(design_cover)} hit",
             "", "per file (hit / points after exclusions, excluded):"]
    if args.also:
        share = 100.0 * also_hit / len(also) if also else 0.0
        lines.insert(1, f"line and branch coverage of {args.also}: {share:.1f}% of {len(also)} points"
                        f" ({also_hit} hit), not held to the goal")
    if args.cover_log:
        for token in sorted(token for token in named if LOG_PLACEHOLDERS.intersection(token.split("."))):
            reached = sum(1 for name, count in cover.items() if count and matches(token, name))
            lines.insert(3, f"cover points {token}: {reached} distinct names reached")
    per_file = defaultdict(lambda: [0, 0, 0])
    for key, count in code.items():
        if key in excluded:
            per_file[key[0]][2] += 1
        else:
            per_file[key[0]][1] += 1
            per_file[key[0]][0] += count > 0
    for path, (file_hit, file_total, file_excluded) in sorted(per_file.items()):
        share = 100.0 * file_hit / file_total if file_total else 100.0
        lines.append(f"  {path:34s} {file_hit:5d} / {file_total:5d}  {share:5.1f}%  excluded {file_excluded}")
    lines += ["", "points never reached:"]
    for key in sorted(k for k, count in {**counted, **also}.items() if count == 0):
        lines.append(f"  {key[0]}:{key[1]}: {key[3]} {key[4]}: {sources.line(key[0], key[1]).strip()}")
    lines += ["", "exclusions:"]
    for entry in exclusions:
        lines.append(f"  {entry['file']}: '{entry['text']}': {entry['matched']} points, {entry['hit']} of them hit"
                     f" ({entry['reason']})")
    lines += ["", "cover points:"]
    for name, count in sorted(cover.items()):
        state = "not yet reached (test plan)" if name in missed_waived else ("NEVER REACHED" if count == 0 else count)
        lines.append(f"  {name}: {state}")
    lines += ["", "design cover properties never reached:"]
    for (path, name), count in sorted(design_cover.items()):
        if count == 0:
            lines.append(f"  {path}: {name}")
    if failures:
        lines += ["", "failures:"] + [f"  {failure}" for failure in failures]
    (build / "summary.txt").write_text("\n".join(lines) + "\n")

    for line in lines[:lines.index("")]:
        print(line)
    for failure in failures:
        print(f"FAIL: {failure}")
    print(f"summary in {relative(build / 'summary.txt')}, annotated sources in {relative(annotated)}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
