#!/usr/bin/env python3
"""Run the top-level test list in parallel and print one summary line."""
import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time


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
    passed = code == 0 and f"PASS {name}" in out and f"FAIL {name}" not in out
    lines = [l for l in out.splitlines() if l.startswith(("PASS", "FAIL", "TARGET", "RESULT"))]
    return name, seed, passed, lines, log, elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("binary")
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--results", required=True)
    args = parser.parse_args()

    tests = read_list(args.list)
    known = {entry[0] for entry in read_list(args.known)}
    log_dir = pathlib.Path(args.logs)
    log_dir.mkdir(parents=True, exist_ok=True)

    passed = failed = known_failed = 0
    results = open(args.results, "a")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, args.binary, name, seed, log_dir, args.timeout)
                for name, seed in tests]
        for job in jobs:
            name, seed, ok, lines, log, elapsed = job.result()
            for line in lines:
                print(f"  {line}")
            if ok:
                passed += 1
                status = "pass"
                print(f"pass  {name} seed {seed} ({elapsed:.0f} s)")
            elif name in known:
                known_failed += 1
                status = "known"
                print(f"known {name} seed {seed} ({elapsed:.0f} s, listed in known issues, log {log})")
            else:
                failed += 1
                status = "fail"
                print(f"FAIL  {name} seed {seed} ({elapsed:.0f} s, log {log})")
            results.write(f"{status} {name}.{seed}\n")

    print(f"top-level: {passed} passed, {failed} failed, {known_failed} known failing")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
