#!/usr/bin/env python3
"""Print the closing line of make test from the collected results file."""
import sys

counts = {"pass": 0, "fail": 0, "known": 0, "listed-pass": 0}
names = {status: [] for status in counts}
for line in open(sys.argv[1]):
    parts = line.split()
    if len(parts) != 2 or parts[0] not in counts:
        print(f"unparsed result line: {line.rstrip()}")
        counts["fail"] += 1
        continue
    counts[parts[0]] += 1
    names[parts[0]].append(parts[1])

if not any(counts.values()):
    print("no test results were collected")
    sys.exit(1)
for name in names["fail"]:
    print(f"failed: {name}")
for name in names["listed-pass"]:
    print(f"listed but passed: {name} (take its entry off the known-issues list)")
for name in names["known"]:
    print(f"known issue, failing as listed: {name}")
print(f"{counts['known']} listed known-issue tests failed as listed and are not counted below")
print(f"test: {counts['pass']} passed, {counts['fail']} failed, "
      f"{counts['listed-pass']} listed but passed")
sys.exit(1 if counts["fail"] or counts["listed-pass"] else 0)
