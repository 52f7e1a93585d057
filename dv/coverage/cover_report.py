#!/usr/bin/env python3
"""Report the test plan's cover points from a merged coverage data file.

Usage: cover_report.py MERGED_DAT EXCLUSIONS

Every covergroup bin must be hit or excluded. An exclusion line reads
"bin NAME REASON", where NAME is the bin's hierarchical name as the report
prints it. The exit status is 1 when a bin is missed, when an exclusion
names no bin, or when the data holds no covergroup point.
"""

import collections
import sys


def read_points(path):
    points = collections.OrderedDict()
    with open(path, encoding="latin-1") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rstrip("\n").rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01"):
                if "\x02" in item:
                    name, value = item.split("\x02", 1)
                    fields[name] = value
            if fields.get("t") != "covergroup":
                continue
            name = fields.get("h", "")
            points[name] = points.get(name, 0) + int(count)
    return points


def read_exclusions(path):
    excluded = {}
    with open(path, encoding="utf-8") as text:
        for line in text:
            words = line.split(None, 2)
            if len(words) == 3 and words[0] == "bin":
                excluded[words[1]] = words[2].strip()
    return excluded


def main():
    try:
        points = read_points(sys.argv[1])
        excluded = read_exclusions(sys.argv[2])
    except OSError as error:
        print(f"cover points: FAILED, {error}")
        return 1
    if not points:
        print("cover points: FAILED, the data holds no covergroup bin")
        return 1
    missed = 0
    by_group = collections.OrderedDict()
    for name, count in points.items():
        by_group.setdefault(name.split(".", 1)[0], []).append((name, count))
    for group, bins in by_group.items():
        hit = sum(1 for _, count in bins if count > 0)
        print(f"cover points: {group}: {hit} of {len(bins)} bins hit")
        for name, count in bins:
            if count > 0:
                continue
            if name in excluded:
                print(f"  {name}: excluded, {excluded[name]}")
            else:
                print(f"  {name}: MISSED")
                missed += 1
    unknown = [name for name in excluded if name not in points]
    for name in unknown:
        print(f"cover points: exclusion of {name} names no bin")
    total = len(points)
    hit = sum(1 for count in points.values() if count > 0)
    waived = sum(1 for name, count in points.items() if count == 0 and name in excluded)
    print(f"cover points: {hit} of {total} bins hit, {waived} excluded, {missed} missed")
    return 1 if missed or unknown else 0


if __name__ == "__main__":
    sys.exit(main())
