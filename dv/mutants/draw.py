#!/usr/bin/env python3
"""Draws one-line RTL faults for mutation testing and appends them to mutants.tsv.

Lines are drawn with shuf from a seeded byte stream, so a draw is repeatable.
Existing rows are never changed; a later draw only adds rows for new units.
"""
import argparse
import csv
import os
import random
import re
import subprocess
import tempfile

TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|unique|priority)\b|valid|ready|state|count|full|empty|start|done|last|first|"
    r"grant|busy|stop|abort|idle|pending|credit|outstanding"
)


def candidate_lines(path):
    lines = open(path).read().split("\n")
    out = []
    in_assert = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        if re.match(r"^(localparam|parameter|typedef|import|module|package|input|output|logic|int\b|genvar)", stripped):
            continue
        if "$" in stripped:
            continue
        code = stripped.split("//")[0]
        for old, new in OPERATORS:
            if old == "!" and ("!=" in code or "!" not in code):
                continue
            if old in code:
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                out.append((number, text, old, new, kind))
                break
    return out


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source_name = source.name
    with tempfile.NamedTemporaryFile("w", delete=False) as listing:
        listing.write("\n".join(str(i) for i in range(len(items))) + "\n")
        listing_name = listing.name
    result = subprocess.run(
        ["shuf", "--random-source=" + source_name, listing_name], capture_output=True, text=True, check=True
    )
    os.unlink(source_name)
    os.unlink(listing_name)
    return [items[int(i)] for i in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True, help="make target that must catch the faults")
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--add", action="store_true", help="add rows to a unit whose rows left the table")
    parser.add_argument("files", nargs="+", help="a file, or FILE:FIRST-LAST for a range of its lines")
    args = parser.parse_args()

    rows, notes = [], []
    if os.path.exists(TABLE):
        with open(TABLE) as f:
            text = f.read().split("\n")
        notes = [line for line in text if line.startswith("#")]
        rows = list(csv.DictReader((line for line in text if line and not line.startswith("#")), delimiter="\t"))
    drawn = [r for r in rows if r["unit"] == args.unit]
    if drawn and not args.add:
        raise SystemExit("unit %s already drawn; rows are never redrawn" % args.unit)
    taken = {(r["file"], r["old"]) for r in drawn}

    pool = []
    for argument in args.files:
        path, _, span = argument.partition(":")
        first, last = (int(n) for n in span.split("-")) if span else (1, float("inf"))
        for number, text, old, new, kind in candidate_lines(path):
            if first <= number <= last:
                pool.append((path, number, text, old, new, kind))
    picked = {"control": [], "data": []}
    want = {"control": args.control, "data": args.data}
    for item in shuffled(pool, args.seed + sum(map(ord, args.unit)) + len(drawn)):
        kind = item[5]
        if (item[0], item[2].strip()) in taken:
            continue
        if len(picked[kind]) < want[kind]:
            picked[kind].append(item)
    if any(len(picked[k]) < want[k] for k in want):
        raise SystemExit("not enough candidate lines in %s" % args.unit)

    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    for item in picked["control"] + picked["data"]:
        path, number, text, old, new, kind = item
        rows.append(
            {
                "id": str(next_id),
                "unit": args.unit,
                "kind": kind,
                "file": path,
                "line": str(number),
                "old": text.strip(),
                "new": text.strip().replace(old, new, 1),
                "test": args.test,
                "waiver": "",
            }
        )
        next_id += 1
    with open(TABLE, "w", newline="") as f:
        f.writelines(note + "\n" for note in notes)
        writer = csv.DictWriter(f, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
