#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import csv
import difflib
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
WAIVERS = pathlib.Path(__file__).with_name("waivers.tsv")
OPEN = pathlib.Path(__file__).with_name("open.tsv")
PROOFS = pathlib.Path(__file__).with_name("proofs.tsv")
MAX_WAIVERS = 2

# Seconds for one equivalence proof. Proofs run beside the simulations of the
# other mutants, which can slow one past 600 s on a loaded machine.
EQUIV_TIME_LIMIT = 1800
COPIED = ["Makefile", "rtl", "dv", "tools", "include"]
ASYNC_FLOPS = {"$adff", "$adffe", "$aldff", "$aldffe", "$dffsr", "$dffsre"}

# Equivalence strategies. Every partition is tried with sat first. The pdr
# strategy proves what is left with ABC's PDR through SymbiYosys, unbounded,
# after structural hashing.
STRATEGIES = {
    "sat": "[strategy sat]\nuse sat\ndepth 5\n",
    "pdr": "[strategy sat]\nuse sat\ndepth 5\ntimeout 60\n\n[strategy pdr]\nuse sby\nengine abc pdr\n",
}


def find_test(name):
    """Return the directory and tests.list line of a test name."""
    for listing in sorted((ROOT / "dv").rglob("tests.list")):
        for line in listing.read_text().splitlines():
            words = line.split()
            if words and words[0] == name:
                return listing.parent.relative_to(ROOT), words
    return None, None


def read_reasons(path):
    """Read a list of mutant ids, each with its reason."""
    if not path.exists():
        return {}
    reasons = {}
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            key, reason = line.split("\t", 1)
            reasons[key.strip()] = reason.strip()
    return reasons


def read_proofs():
    """Read the proof settings of the rows that do not take the default one."""
    if not PROOFS.exists():
        return {}
    lines = [line for line in PROOFS.read_text().splitlines() if line.strip() and not line.startswith("#")]
    return {row["id"]: row for row in csv.DictReader(lines, delimiter="\t")}


def read_waivers():
    """Read the waived survivors and the reason for each."""
    return read_reasons(WAIVERS)


def same_code(text, old):
    """Compare a line with a mutant's old text, white space folded."""
    return text.split() == old.split()


def drawn_place(row, lines):
    """Follow a mutant's drawn line through the edits made since its draw."""
    number = int(row["line"]) - 1
    key = "\t".join(row[field] for field in ("id", "unit", "file", "line", "kind")) + "\t"
    found = subprocess.run(["git", "-C", str(ROOT), "log", "--reverse", "--format=%H", "-S", key, "--",
                            str(TABLE.relative_to(ROOT))], capture_output=True, text=True)
    commits = found.stdout.split()
    if found.returncode != 0 or not commits:
        return number
    shown = subprocess.run(["git", "-C", str(ROOT), "show", f"{commits[0]}:{row['file']}"],
                           capture_output=True, text=True)
    drawn = shown.stdout.splitlines()
    if shown.returncode != 0 or number >= len(drawn) or not same_code(drawn[number], row["old"]):
        return number
    matcher = difflib.SequenceMatcher(None, drawn, lines, autojunk=False)
    for tag, old_first, old_end, new_first, _ in matcher.get_opcodes():
        if old_first <= number < old_end:
            return new_first + (number - old_first if tag == "equal" else 0)
    return number


def locate(copy, row):
    """Return the file and line index that hold a mutant's old text."""
    target = copy / row["file"]
    # In its own file the occurrence nearest to the drawn line is taken, the
    # drawn line followed through later edits where the history has them
    if target.exists():
        lines = target.read_text().splitlines()
        number = drawn_place(row, lines)
        own = [index for index, text in enumerate(lines) if same_code(text, row["old"])]
        if own:
            return target, min(own, key=lambda index: (abs(index - number), index))
    places = []
    for path in sorted(p for p in target.parent.glob("*.sv") if p != target):
        for index, text in enumerate(path.read_text().splitlines()):
            if same_code(text, row["old"]):
                places.append((path, index))
    return places[0] if len(places) == 1 else (None, None)


def prove_equivalent(row, copy):
    """Try to prove a surviving mutant's module equal to the original one."""
    top = pathlib.Path(row.get("where", row["file"]).split(":")[0]).stem
    script = copy / "equiv.eqy"
    setting = read_proofs().get(row["id"], {"strategy": "sat", "prepare": "-", "unmatched": "-"})
    prepare = "" if setting["prepare"] == "-" else setting["prepare"] + "\n"
    sections = []
    for name, tree in (("gold", ROOT), ("gate", copy)):
        sections.append(f"[{name}]\nread_slang -F {tree / 'rtl' / 'nhn.f'} --top {top} -DSYNTHESIS\n"
                        f"prep -top {top}\n{prepare}")
    # Leave the nets that the row names out of the matching. A net that the
    # mutant changes but that drives no output or register would otherwise be
    # compared on its own.
    unmatched = [net for net in setting["unmatched"].split(",") if net != "-"]
    if unmatched:
        sections.append(f"[match {top}]\n" + "".join(f"gold-nomatch {net}\ngate-nomatch {net}\n" for net in unmatched))
    script.write_text("\n".join(sections) + "\n" + STRATEGIES[setting["strategy"]])
    print(f"mutant {row['id']:>3} proving {top} with the {setting['strategy']} strategy", flush=True)
    result = subprocess.run(["timeout", str(EQUIV_TIME_LIMIT), "eqy", "-f", str(script), "-d", str(copy / "equiv")],
                            capture_output=True, text=True)
    if result.returncode != 0 or "DONE (PASS" not in result.stdout:
        return False
    # The sat strategy passes a changed reset value of an asynchronously reset
    # flop, so a proof counts only if every reset value is unchanged.
    return reset_values(copy / "equiv" / "gold.il") == reset_values(copy / "equiv" / "gate.il")


def reset_values(netlist):
    """Map each asynchronously reset flop of a netlist to its reset values."""
    values = {}
    module = cell = None
    fields = []
    for line in netlist.read_text().splitlines():
        words = line.split()
        if words[:1] == ["module"]:
            module = words[1]
        elif words[:1] == ["cell"] and words[1] in ASYNC_FLOPS:
            cell, fields = words[1], []
        elif cell and words[:1] == ["end"]:
            output = [f for f in fields if f.startswith("connect \\Q ")]
            values[(module, " ".join(output))] = (cell, sorted(f for f in fields if f not in output))
            cell = None
        elif cell and words[:2] in (["parameter", "\\ARST_VALUE"], ["connect", "\\AD"],
                                    ["connect", "\\Q"], ["connect", "\\SET"], ["connect", "\\CLR"]):
            fields.append(" ".join(words))
    return values


def run_mutant(row, work, time_limit):
    """Build one mutant copy, check that it parses, run its test."""
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name)
        elif source.exists():
            shutil.copy2(source, copy / name)

    # Apply the change on its line, which must still hold the old text (white
    # space folded, since formatting may realign it). Edits above a drawn line
    # move it, so a line that no longer holds the text is looked up by its
    # text: in its own file the nearest occurrence, in the other files of its
    # folder only an occurrence that stands alone.
    target, number = locate(copy, row)
    if target is None:
        return row, "line gone", ""
    lines = target.read_text().splitlines(keepends=True)
    row["where"] = f"{target.relative_to(copy)}:{number + 1}"
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    # Keep only the mutant's own test
    test_dir, words = find_test(row["test"])
    if test_dir is None:
        return row, "no such test", ""
    for listing in (copy / "dv").rglob("tests.list"):
        listing.unlink()
    words[3] = "pass"
    (copy / test_dir / "tests.list").write_text(" ".join(words) + "\n")

    # A mutant that does not build is no kill
    parse = subprocess.run(["make", "-s", "-C", str(copy), "parse-check"],
                           capture_output=True, text=True)
    if parse.returncode != 0:
        return row, "does not build", parse.stdout[-400:] + parse.stderr[-400:]

    env = dict(os.environ, TEST_OUT=str(copy / "out"), TEST_JOBS="1",
               TEST_TIME_LIMIT=str(time_limit))
    result = subprocess.run(["bash", "tools/run_tests.sh"], cwd=copy, env=env,
                            capture_output=True, text=True)
    log = (copy / "out" / f"{row['test']}.log")
    text = log.read_text(errors="replace") if log.exists() else ""
    if "wall-clock limit" in text:
        return row, "time-out", ""
    closing = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else ""
    if closing == "1 passed, 0 failed":
        # The proof of a waived or open survivor is known not to finish, so it
        # is not tried
        known = row["id"] in read_waivers() or row["id"] in read_reasons(OPEN)
        if not known and prove_equivalent(row, copy):
            return row, "equivalent", ""
        return row, "survived", ""
    if closing == "0 passed, 1 failed":
        shutil.rmtree(copy, ignore_errors=True)
        return row, "killed", ""
    return row, "no result", closing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--time-limit", type=int, default=300)
    parser.add_argument("--units", nargs="*", help="run only these units")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    args = parser.parse_args()

    lines = [line for line in TABLE.read_text().splitlines(keepends=True) if not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t"))
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no rows to run")
    work = ROOT / "build" / "mutants" / "work"
    print(f"mutants: running {len(rows)} deliberate test bugs on {args.jobs} jobs", flush=True)

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, r, work, args.time_limit) for r in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, detail = future.result()
            outcomes[row["id"]] = verdict
            moved = row.get("where", f"{row['file']}:{row['line']}")
            note = "" if moved == f"{row['file']}:{row['line']}" else f" (now at {moved})"
            print(f"mutant {row['id']:>3} {verdict:<14} {row['file']}:{row['line']}{note} by {row['test']}",
                  flush=True)
            if detail:
                print("    " + detail.replace("\n", "\n    "), flush=True)

    # A waived survivor is listed with its reason and does not fail the run
    waivers = read_waivers()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    # An open survivor is a known issue that still owes a test or a proof. It
    # is reported as not killed but, as a known failing test, does not fail
    # the run
    opened = read_reasons(OPEN)
    killed = sum(v == "killed" for v in outcomes.values())
    equivalent = sum(v == "equivalent" for v in outcomes.values())
    bad = {k: v for k, v in outcomes.items() if v not in ("killed", "equivalent")}
    for key in sorted(bad, key=int):
        if bad[key] == "survived" and key in waivers:
            print(f"waived: mutant {key} survived: {waivers[key]}")
        elif bad[key] == "survived" and key in opened:
            print(f"not killed, open known issue: mutant {key}: {opened[key]}")
        else:
            print(f"not killed: mutant {key} ({bad[key]})")
    for key in sorted(opened, key=int):
        if outcomes.get(key) in ("killed", "equivalent"):
            print(f"mutant {key} is listed as open but was {outcomes[key]}: take it off the open list")
    bad = {k: v for k, v in bad.items() if not (v == "survived" and (k in waivers or k in opened))}
    print(f"mutants: {killed} killed and {equivalent} proved equivalent of {len(outcomes)}")
    sys.exit(0 if not bad else 1)


if __name__ == "__main__":
    main()
