#!/usr/bin/env python3
"""Run the top-level test list in parallel and print one summary line."""
import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time

import known_issues


def read_list(path):
    entries = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append(line.split())
    return entries


def run_one(binary, name, seed, log_dir, timeout):
    log = log_dir / f"{name}.{seed}.log"
    cmd = [binary, f"+TEST={name}", f"+SEED={seed}", "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}"]
    begin = time.monotonic()
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout, text=True)
        out = proc.stdout
        code = proc.returncode
    except subprocess.TimeoutExpired as exc:
        out = (exc.stdout or b"").decode() if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        out += "\nwall-clock time-out\n"
        code = -1
    log.write_text(out)
    elapsed = time.monotonic() - begin
    passed = (code == 0 and f"PASS {name}" in out.splitlines() and f"FAIL {name}" not in out
              and not known_issues.first_failure(out))
    failure = "" if passed else known_issues.failure_of(out, code)
    lines = [l for l in out.splitlines() if l.startswith(("PASS", "FAIL", "TARGET", "RESULT"))]
    return name, seed, passed, failure, lines, log, elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("binary")
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()

    tests = [(name, int(seed)) for name, seed in read_list(args.list)]
    try:
        known = known_issues.read(args.known)
    except (known_issues.ListError, OSError) as exc:
        print(f"known issues: {exc}")
        with open(args.results, "a") as results:
            results.write("fail known-issues-list\n")
        return 1
    log_dir = pathlib.Path(args.logs)
    log_dir.mkdir(parents=True, exist_ok=True)

    # A listed seed of a test in this run must be run too
    counts = {"pass": 0, "fail": 0, "known": 0, "listed-pass": 0}
    results = open(args.results, "a")
    names = {name for name, _ in tests}
    for name, seed in sorted(set(known) - set(tests)):
        if name in names:
            counts["fail"] += 1
            print(f"FAIL  {name} seed {seed} (listed in known issues at "
                  f"{known[(name, seed)].where}, but {args.list} does not run that seed)")
            results.write(f"fail {name}.{seed}\n")

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, args.binary, name, seed, log_dir, args.timeout)
                for name, seed in tests]
        for job in jobs:
            name, seed, ok, failure, lines, log, elapsed = job.result()
            for line in lines:
                print(f"  {line}")
            status, note = known_issues.verdict(known, name, seed, ok, failure)
            counts[status] += 1
            if status == "pass":
                print(f"pass  {name} seed {seed} ({elapsed:.0f} s)")
            elif status == "known":
                print(f"known {name} seed {seed} ({elapsed:.0f} s, fails as listed, log {log})")
            elif status == "listed-pass":
                print(f"LISTED-PASS {name} seed {seed} ({elapsed:.0f} s, {note}, "
                      f"so its entry must come off the list)")
            else:
                print(f"FAIL  {name} seed {seed} ({elapsed:.0f} s, log {log})")
                print(f"  first failure: {note}")
            results.write(f"{status} {name}.{seed}\n")

    print(f"top-level: {counts['pass']} passed, {counts['fail']} failed, "
          f"{counts['known']} failed as listed, {counts['listed-pass']} listed but passed")
    return 1 if counts["fail"] or counts["listed-pass"] else 0


if __name__ == "__main__":
    sys.exit(main())
