#!/usr/bin/env python3
"""Read the known-issues list and decide whether a test run fails as listed."""
import argparse
import pathlib
import re
import sys

FAILURE_LINE = re.compile(r"^FAIL |%Error|%Fatal|^wall-clock time-out")


class ListError(Exception):
    pass


class Entry:
    def __init__(self, name, seed, failure, reason, where):
        self.name = name
        self.seed = seed
        self.failure = failure
        self.reason = reason
        self.where = where
        if failure.startswith("re:"):
            try:
                self.pattern = re.compile(failure[3:])
            except re.error as exc:
                raise ListError(f"{where}: bad regular expression: {exc}")
        else:
            self.pattern = None

    def matches(self, line):
        if self.pattern is not None:
            return self.pattern.search(line) is not None
        return self.failure in line


def read(path):
    """Entries keyed by (test, seed). Each line is: test seed | failure | reason."""
    entries = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        where = f"{path}:{number}"
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ", 2)]
        if len(fields) != 3 or not all(fields):
            raise ListError(f"{where}: expected 'test seed | failure | reason'")
        key = fields[0].split()
        if len(key) != 2 or not key[1].isdigit():
            raise ListError(f"{where}: expected a test name and one seed before the first ' | '")
        name, seed = key[0], int(key[1])
        if (name, seed) in entries:
            raise ListError(f"{where}: {name} seed {seed} is listed twice")
        entries[(name, seed)] = Entry(name, seed, fields[1], fields[2], where)
    return entries


def first_failure(out):
    """The first failure line of a run's log, or an empty string."""
    for line in out.splitlines():
        if FAILURE_LINE.search(line):
            return line.strip()
    return ""


def failure_of(out, code):
    """The failure that a failed run is matched by, made up from its exit when no line names it."""
    line = first_failure(out)
    if line:
        return line
    if code != 0:
        return f"exit status {code} with no FAIL or error line"
    return "exit status 0 with no PASS line"


def verdict(entries, name, seed, passed, failure):
    """pass, known, fail or listed-pass, and a note for the log."""
    entry = entries.get((name, seed))
    if passed:
        if entry is None:
            return "pass", ""
        return "listed-pass", f"listed in known issues ({entry.where}) but passed"
    if entry is None:
        return "fail", failure

    # A wall-clock limit depends on the machine's load, so only the cycle watchdog can stand for a hang
    if failure == "wall-clock time-out":
        return "fail", f"{failure}, which no entry can excuse"
    if entry.matches(failure):
        return "known", entry.reason
    return "fail", f"{failure} (the listed failure is '{entry.failure}')"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--code", type=int, required=True)
    parser.add_argument("--passed", type=int, choices=(0, 1), required=True)
    args = parser.parse_args()
    try:
        entries = read(args.known)
    except (ListError, OSError) as exc:
        print("fail")
        print(f"known issues: {exc}", file=sys.stderr)
        return 1
    try:
        out = pathlib.Path(args.log).read_text(errors="replace")
    except OSError as exc:
        out = f"FAIL {args.test}: no log ({exc})"
    passed = bool(args.passed)
    failure = "" if passed else failure_of(out, args.code)
    status, note = verdict(entries, args.test, args.seed, passed, failure)
    print(status)
    if note:
        print(f"{args.test} seed {args.seed}: {note}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
