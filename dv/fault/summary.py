#!/usr/bin/env python3
"""Add up the shards of the fault campaign."""

import argparse
import re
import sys
from pathlib import Path

TARGET = 99.5
CLASSES = ["dram_flip", "replay", "sram_flip", "memory_error", "snoop_drop"]

SHARD_RE = re.compile(
    r"^FAULT SHARD (\d+) seed (\d+) injected (\d+) caught (\d+) rate ([0-9.]+)$")
CLASS_RE = re.compile(r"^FAULT CLASS shard (\d+) (\S+) injected (\d+) caught (\d+)$")
KIND_RE = re.compile(r"^FAULT KIND shard (\d+) (\S+) (\S+) injected (\d+) caught (\d+)$")
MISS_RE = re.compile(r"^FAULT MISS ")


def shard_names(list_file):
    names = []
    for line in Path(list_file).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        names.append((words[0], words[3] if len(words) > 3 else "?"))
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, help="test list of the shards")
    parser.add_argument("--logs", required=True, help="folder of the shard logs")
    parser.add_argument("--min-faults", type=int, default=0,
                        help="fewest faults the run must hold")
    args = parser.parse_args()

    problems = []
    classes = {c: [0, 0] for c in CLASSES}
    kinds = {}
    misses = []
    total = [0, 0]
    names = shard_names(args.list)
    if not names:
        problems.append(f"{args.list} names no shard")

    # Read each shard's counts
    for name, expect in names:
        log = Path(args.logs) / f"{name}.log"
        if not log.is_file():
            problems.append(f"{name}: no log")
            continue
        shard_line = None
        shard_classes = {}
        for line in log.read_text(errors="replace").splitlines():
            if MISS_RE.match(line):
                misses.append(f"{name}: {line}")
            elif m := SHARD_RE.match(line):
                shard_line = m
            elif m := CLASS_RE.match(line):
                shard_classes[m.group(2)] = (int(m.group(3)), int(m.group(4)))
            elif m := KIND_RE.match(line):
                key = (m.group(2), m.group(3))
                counts = kinds.setdefault(key, [0, 0])
                counts[0] += int(m.group(4))
                counts[1] += int(m.group(5))
        if shard_line is None:
            problems.append(f"{name}: no parsable FAULT SHARD line")
            continue
        if set(shard_classes) != set(CLASSES):
            problems.append(f"{name}: class lines missing or unknown")
            continue
        injected = int(shard_line.group(3))
        caught = int(shard_line.group(4))
        if sum(v[0] for v in shard_classes.values()) != injected or \
                sum(v[1] for v in shard_classes.values()) != caught:
            problems.append(f"{name}: class lines do not add up to the shard line")
            continue
        for c, (n, k) in shard_classes.items():
            classes[c][0] += n
            classes[c][1] += k
        total[0] += injected
        total[1] += caught
        print(f"{name} ({expect}): {caught} of {injected} faults caught")

    # Report
    print()
    print(f"{'class':<14} {'injected':>9} {'share':>7} {'caught':>7} {'rate':>8}")
    for c in CLASSES:
        n, k = classes[c]
        share = 100.0 * n / total[0] if total[0] else 0.0
        rate = 100.0 * k / n if n else 0.0
        print(f"{c:<14} {n:>9} {share:>6.1f}% {k:>7} {rate:>7.2f}%")
    print()
    for (c, kind), (n, k) in sorted(kinds.items(), key=lambda item: CLASSES.index(item[0][0])):
        print(f"  {c:<14} {kind:<34} {k:>5} of {n:<5}")
    print()
    for miss in misses:
        print(miss)
    rate = 100.0 * total[1] / total[0] if total[0] else 0.0
    print(f"faults: {total[1]} of {total[0]} caught, {rate:.2f}% (target {TARGET}%), "
          f"{len(misses)} misses")
    if total[0] < args.min_faults:
        problems.append(f"{total[0]} faults, fewer than {args.min_faults}")
    if rate < TARGET:
        problems.append(f"{rate:.2f}% caught, below {TARGET}%")
    for problem in problems:
        print(f"FAILED: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
