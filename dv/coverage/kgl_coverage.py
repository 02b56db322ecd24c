#!/usr/bin/env python3
"""Line, branch and cover point figures of rtl/ from merged Verilator data."""
import argparse
import collections
import hashlib
import os
import re
import sys

parser = argparse.ArgumentParser()
parser.add_argument("--floor", type=float, required=True)
parser.add_argument("--exclusions", required=True)
parser.add_argument("--known-miss", default="")
parser.add_argument("--merged", required=True)
parser.add_argument("--data", nargs="*", default=[])
parser.add_argument("--covers", nargs="*", default=[])
parser.add_argument("--misses", action="store_true", help="list the lines and branches never hit")
args = parser.parse_args()
known = set(args.known_miss.split())
failed = False


def fail(message):
    global failed
    print("FAIL " + message)
    failed = True


def expand(ranges):
    for part in ranges.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def ranges(numbers):
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{first}-{last}" if last > first else str(first) for first, last in spans)


# Every test must have left its data
for data in args.data:
    if not os.path.isfile(data):
        fail("coverage data missing: " + data)



def line_key(path, numbers):
    """First 8 hex digits of the SHA-1 of the lines, each stripped of blanks."""
    with open(path) as source:
        text = source.read().split("\n")
    if max(numbers) > len(text):
        return "gone"
    lines = "\n".join(text[number - 1].strip() for number in numbers)
    return hashlib.sha1(lines.encode()).hexdigest()[:8]


# Exclusions, one range, the key of its lines and a reason per line. A key
# that no longer matches means the lines moved or changed, and the range must
# be checked again before its key is updated.
excluded = collections.defaultdict(set)
with open(args.exclusions) as exclusions:
    for number, text in enumerate(exclusions, 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split(None, 3)
        if (len(fields) < 4 or not re.fullmatch(r"\d+(-\d+)?", fields[1])
                or not re.fullmatch(r"[0-9a-f]{8}", fields[2])):
            fail(f"{args.exclusions}:{number}: needs a file, a line range, a key and a reason")
            continue
        if not os.path.isfile(fields[0]):
            fail(f"{args.exclusions}:{number}: no file {fields[0]}")
            continue
        numbers = list(expand(fields[1]))
        key = line_key(fields[0], numbers)
        if key != fields[2]:
            fail(f"{args.exclusions}:{number}: {fields[0]} {fields[1]} changed "
                 f"(key {fields[2]}, the lines now give {key})")
            continue
        excluded[fields[0]].update(numbers)

# Merged points, each source line and branch summed over instances
lines = collections.defaultdict(int)
branches = collections.defaultdict(int)
covers = collections.defaultdict(int)
if not os.path.isfile(args.merged):
    fail("merged coverage data missing: " + args.merged)
else:
    with open(args.merged) as merged:
        for text in merged:
            if not text.startswith("C '"):
                continue
            # Key fields are a name and a value after \x01 and \x02
            key, count = text[3:].rsplit("' ", 1)
            point = dict(field.split("\x02", 1) for field in key.split("\x01") if field)
            path = point["f"]
            if point["t"] == "user":
                module = point["page"].split("/", 1)[1].split("__", 1)[0]
                covers[module + "." + point["o"]] += int(count)
                continue
            if not path.startswith("rtl/"):
                continue
            if int(point["l"]) in excluded[path]:
                continue
            for line in expand(point.get("S", point["l"])):
                if line not in excluded[path]:
                    lines[path, line] += int(count)
            if point["t"] == "branch":
                branches[path, point["l"], point["n"], point["o"]] += int(count)

# Figures per directory and for the whole of rtl/
totals = collections.defaultdict(lambda: [0, 0, 0, 0])
for (path, line), count in lines.items():
    for group in (os.path.dirname(path), "rtl/"):
        totals[group][0] += count > 0
        totals[group][1] += 1
for (path, *_), count in branches.items():
    for group in (os.path.dirname(path), "rtl/"):
        totals[group][2] += count > 0
        totals[group][3] += 1


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


for group in sorted(totals, key=lambda name: (name == "rtl/", name)):
    line_hit, line_total, branch_hit, branch_total = totals[group]
    print(f"coverage {group:<12} lines {line_hit:6d} / {line_total:6d} "
          f"{percent(line_hit, line_total):5.1f}%   branches {branch_hit:6d} / "
          f"{branch_total:6d} {percent(branch_hit, branch_total):5.1f}%")
if args.misses:
    for path in sorted({path for path, _ in lines}):
        line_missed = sorted(line for (name, line), count in lines.items()
                             if name == path and not count)
        branch_missed = sorted({int(line) for (name, line, *_), count in branches.items()
                                if name == path and not count})
        if line_missed or branch_missed:
            print(f"missed {path} lines {ranges(line_missed) or '-'} "
                  f"branches {ranges(branch_missed) or '-'}")

line_hit, line_total, branch_hit, branch_total = totals["rtl/"]
for name, hit, total in (("lines", line_hit, line_total),
                         ("branches", branch_hit, branch_total)):
    if percent(hit, total) < args.floor:
        if name in known:
            print(f"KNOWN-MISS rtl/ {name} below {args.floor:g}%")
        else:
            fail(f"rtl/ {name} below {args.floor:g}%")

# Cover points named in the sources must be in the data and hit
declared = []
for source in args.covers:
    module = None
    with open(source) as text:
        for match in re.finditer(r"\bmodule\s+(\w+)|(\w+)\s*:\s*cover\s+property\b", text.read()):
            if match.group(1):
                module = match.group(1)
            elif module:
                declared.append(module + "." + match.group(2))
missed = [name for name in declared if covers.get(name, 0) == 0]
print(f"coverage cover points {len(declared) - len(missed)} hit, {len(missed)} missed")
for name in missed:
    state = "never reached" if name in covers else "not in the data"
    if name in known:
        print(f"KNOWN-MISS cover {name} ({state})")
    else:
        fail(f"cover {name} ({state})")

sys.exit(1 if failed else 0)
