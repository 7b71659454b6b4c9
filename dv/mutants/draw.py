#!/usr/bin/env python3
"""Draw one-line RTL faults and add them to the mutant table.

Candidate lines are statements of the units' RTL that one of the fixed
operators below can change. Lines are drawn with shuf from a fixed random
source, half from control logic and half from data paths, and each drawn
line takes the first operator that applies to it. Rows already in the table
are kept; a new draw only adds rows, and a line already in the table is not
drawn again. With --unit the draw takes lines of that unit alone, so that
one unit's share can be topped up after its RTL changes (for example
--unit dec --count 6 --test test-dec). With --block rt the draw takes the
remote terminal's units and writes the remote terminal's own table, and
with --block ls the lockstep comparator's.
"""
import argparse
import csv
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# each block's units: the folder and the file-name pattern of each unit, and its table
BLOCKS = {
    "bc": {
        "table": "mutants.tsv",
        "units": {
            "enc": ("rtl/common/enc", "*.sv"),
            "dec": ("rtl/common/dec", "*.sv"),
            **{unit: (f"rtl/{unit}", "*.sv") for unit in ["seq", "retry", "health", "sched", "host"]},
        },
    },
    "rt": {
        "table": "rt_mutants.tsv",
        "units": {unit: ("rtl/rt", f"ep_rt_{unit}*.sv") for unit in ["cmd", "msg", "buf", "host"]},
    },
    "ls": {
        "table": "ls_mutants.tsv",
        "units": {
            **{unit: ("rtl/lockstep", f"ep_lockstep_{unit}.sv")
               for unit in ["replay", "compare", "fetch", "data", "store", "slots", "secded"]},
            "ckpt": ("rtl/lockstep", "ep_lockstep_ckpt*.sv"),
            "host": ("rtl/lockstep", "ep_lockstep_host*.sv"),
        },
    },
}
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# operator name, pattern, replacement; the first match on a line is changed
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"<=(?=\s*[^=])", "<"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus-to-plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|req|gnt|busy|start|done|enable|hold|abort)\w*")
SKIP = re.compile(r"^\s*(//|`|assert|assume|cover|input|output|logic|localparam|parameter|typedef|import|module|endmodule|\))")


NONBLOCKING = re.compile(r"^\s*[\w.\[\]:+\- ]+?\s*<=")


def mutate(text):
    # a non-blocking assignment is no comparison, so only the text after it is mutated
    head = ""
    match = NONBLOCKING.match(text)
    if match:
        head, text = text[: match.end()], text[match.end():]
    for name, pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, text, count=1)
        if count and new != text:
            return name, head + new
    return None, None


def candidates(units):
    rows = []
    for unit, (folder, pattern) in units.items():
        for path in sorted((ROOT / folder).glob(pattern)):
            in_assert = False
            in_simulation = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                stripped = text.strip()
                # checks kept out of synthesis are no part of the product
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_simulation = True
                elif in_simulation and stripped.startswith("`endif"):
                    in_simulation = False
                if in_simulation:
                    continue
                if "EP_ASSERT" in stripped or "EP_COVER" in stripped:
                    in_assert = stripped.endswith(",") or not stripped.endswith(")")
                    continue
                if in_assert:
                    in_assert = not stripped.endswith(")")
                    continue
                if not stripped or SKIP.match(text) or "rst_ni" in text:
                    continue
                operator, _ = mutate(text)
                if operator is None:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((unit, kind, str(path.relative_to(ROOT)), number, text))
    return rows


def shuf(lines, count, seed):
    if not lines or count <= 0:
        return []
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 131 + i * 7) % 256 for i in range(1 << 16)))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1553)
    parser.add_argument("--block", choices=sorted(BLOCKS), default="bc")
    parser.add_argument("--unit", help="draw from this unit of the block only")
    parser.add_argument("--test", default="", help="make target written into the new rows")
    parser.add_argument("--kind", choices=("control", "data"),
                        help="draw every row from this kind, to replace a row of that kind")
    args = parser.parse_args()
    block = BLOCKS[args.block]
    table = Path(__file__).resolve().parent / block["table"]
    if args.unit and args.unit not in block["units"]:
        parser.error(f"--unit must be one of {', '.join(block['units'])}")

    existing = []
    if table.exists():
        with table.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    # a line already drawn stays taken after it moves
    taken = {(row["file"], row["line"]) for row in existing}
    taken_text = {(row["file"], row["old"]) for row in existing}
    units = {args.unit: block["units"][args.unit]} if args.unit else block["units"]
    pool = [row for row in candidates(units)
            if (row[2], str(row[3])) not in taken and (row[2], row[4].strip()) not in taken_text]
    keyed = {f"{row[2]}:{row[3]}": row for row in pool}

    drawn = []
    shares = (("control", (args.count + 1) // 2), ("data", args.count // 2))
    if args.kind:
        shares = ((args.kind, args.count),)
    for kind, count in shares:
        keys = [key for key, row in keyed.items() if row[1] == kind]
        drawn += shuf(keys, count, args.seed + len(kind))

    next_id = 1 + max((int(row["id"]) for row in existing), default=0)
    with table.open("a" if existing else "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        if not existing:
            writer.writeheader()
        for key in drawn:
            unit, kind, path, number, text = keyed[key]
            _, new = mutate(text)
            writer.writerow({"id": next_id, "unit": unit, "kind": kind, "file": path,
                             "line": number, "old": text.strip(), "new": new.strip(), "test": args.test})
            next_id += 1
    print(f"drew {len(drawn)} mutants into {table.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
