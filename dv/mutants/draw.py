#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table."""

import argparse
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
NOTE = "# Deliberate test bugs: each row is applied to a copy of the RTL and run against its test\n"


def read_table():
    """Read the table rows, passing over its note line."""
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines(keepends=True) if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + 1", " - 1"),
    (" - 1", " + 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|take|grant|credit|retire|wake|full|empty|last|_d\b)")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|logic\b|\)|\(|end\b|begin\b|assert|cover)")
RESET = re.compile(r"\bif\s*\(\s*!\s*rst_n")
BLOCK = re.compile(r"\b(begin|end)\b")
ASSIGN = re.compile(r"^\s*[\w\[\]\.:'+*-]+\s*<=")


def candidates(path):
    """List lines of one file that an operator applies to."""
    rows = []
    depth = 0
    reset_depth = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]

        # Leave out the body of a reset branch, up to the end that closes it
        if reset_depth > 0 or RESET.search(code):
            if reset_depth == 0:
                reset_depth = 1 if BLOCK.findall(code)[-1:] == ["begin"] else 0
                continue
            for word in BLOCK.findall(code):
                reset_depth += 1 if word == "begin" else -1
                if reset_depth == 0:
                    break
            continue

        # Leave out assertion macros and their continuation lines
        if depth > 0 or "`NHN_ASSERT" in code:
            depth += code.count("(") - code.count(")")
            depth = max(depth, 0)
            continue
        # Reset branches are left out: flipping them only breaks the reset
        if not code.strip() or SKIP.match(code) or "NHN_ASSERT" in code or "rst_n" in code:
            continue
        for old, new in OPERATORS:
            if old == "<=" and ASSIGN.match(code):
                continue
            if old in code:
                kind = "control" if CONTROL.search(code) else "data"
                rows.append((number, text, kind, old, new))
                break
    return rows


def shuffle(lines, seed):
    """Order candidate lines with shuf and a fixed random source."""
    source = ROOT / "build" / "mutants" / f"random.{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 131 + i * 197) % 256 for i in range(1 << 16)))
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit name in the table")
    parser.add_argument("--test", required=True, help="test that must catch the mutants")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = {}
    for name in args.files:
        path = ROOT / name
        for number, text, kind, old, new in candidates(path):
            if (name, str(number)) not in taken:
                pool[f"{name}:{number}"] = (name, number, text, kind, old, new)
    if not pool:
        sys.exit(f"no candidate lines in {args.files}")

    # Take half control and half data lines in shuf order
    order = shuffle(sorted(pool), args.seed)
    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    chosen = []
    for key in order:
        kind = pool[key][3]
        if want[kind] > 0:
            want[kind] -= 1
            chosen.append(pool[key])
    for key in order:
        if len(chosen) >= args.count:
            break
        if pool[key] not in chosen:
            chosen.append(pool[key])

    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for name, number, text, kind, old, new in chosen[:args.count]:
        mutated = text.replace(old, new, 1)
        rows.append({"id": str(next_id), "unit": args.unit, "file": name, "line": str(number),
                     "kind": kind, "old": text.strip(), "new": mutated.strip(), "test": args.test})
        print(f"drew mutant {next_id}: {name}:{number} ({kind})")
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
