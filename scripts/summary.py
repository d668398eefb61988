#!/usr/bin/env python3
"""Print the closing line of make test from the collected results file."""
import sys

counts = {"pass": 0, "fail": 0, "known": 0}
known = []
failed = []
for line in open(sys.argv[1]):
    parts = line.split()
    if len(parts) != 2 or parts[0] not in counts:
        print(f"unparsed result line: {line.rstrip()}")
        counts["fail"] += 1
        continue
    counts[parts[0]] += 1
    if parts[0] == "known":
        known.append(parts[1])
    if parts[0] == "fail":
        failed.append(parts[1])

if not any(counts.values()):
    print("no test results were collected")
    sys.exit(1)
for name in failed:
    print(f"failed: {name}")
for name in known:
    print(f"known issue, failing as listed: {name}")
print(f"{len(known)} listed known-issue tests failed and are not counted below")
print(f"test: {counts['pass']} passed, {counts['fail']} failed")
sys.exit(1 if counts["fail"] else 0)
