#!/usr/bin/env python3
"""Planted faults for make mutants: build a selectable copy of rtl/, then run each fault."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

FIELDS = ["id", "kind", "file", "line", "text", "after", "old", "new", "test", "seed", "expect",
          "note"]
EXPECTS = ("killed", "equivalent", "waived", "survives")
MUTANTS = 30
CONTROL = 15
WAIVERS = 2
SELECTOR = "oxl_mutant_pkg::active"

PACKAGE = """\
// Fault selector of the mutation copy, written by dv/mutants/mutants.py. Every
// fault it selects is a deliberate test bug, and +MUTANT=0 selects none.
package oxl_mutant_pkg;
  function automatic int unsigned select_mutant();
    int unsigned value;
    if (!$value$plusargs("MUTANT=%d", value)) value = 0;
    return value;
  endfunction

  int unsigned active = select_mutant();
endpackage
"""


def read_table(path):
    rows = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        cells = text.split("\t")
        if cells[0] == "id":
            continue
        if len(cells) != len(FIELDS):
            sys.exit(f"{path}:{number}: {len(cells)} fields, {len(FIELDS)} expected")
        row = dict(zip(FIELDS, cells))
        row["line"] = int(row["line"])
        row["number"] = int(row["id"].lstrip("m"))
        if row["kind"] not in ("control", "data") or row["expect"] not in EXPECTS:
            sys.exit(f"{path}:{number}: unknown kind or expected outcome")
        if row["expect"] != "killed" and not row["note"].strip():
            sys.exit(f"{path}:{number}: {row['expect']} without a reason")
        rows.append(row)

    # Table rules
    if len(rows) != MUTANTS or len({row["number"] for row in rows}) != MUTANTS:
        sys.exit(f"{path}: {len(rows)} rows or repeated ids, {MUTANTS} distinct mutants expected")
    if sum(row["kind"] == "control" for row in rows) != CONTROL:
        sys.exit(f"{path}: {CONTROL} control mutants expected")
    if sum(row["expect"] == "waived" for row in rows) > WAIVERS:
        sys.exit(f"{path}: more than {WAIVERS} waivers")
    return rows


def normal(text):
    return " ".join(text.split())


def locate(text, old):
    # The old text must appear once on its line as whole tokens
    pattern = re.escape(old)
    if re.match(r"\w", old):
        pattern = r"(?<![\w.])" + pattern
    if re.search(r"\w$", old):
        pattern += r"(?!\w)"
    return [match.start() for match in re.finditer(pattern, text)]


def find_line(row, lines):
    # The drawn line is found by its text, and by the line after it where the
    # text alone was not unique at the draw. The table's number wins while it
    # still fits, so a second copy of the text elsewhere does not matter.
    flat = [normal(line) for line in lines]

    def fits(index):
        if flat[index] != row["text"]:
            return False
        return not row["after"] or (index + 1 < len(flat) and flat[index + 1] == row["after"])

    stated = row["line"] - 1
    if 0 <= stated < len(lines) and fits(stated):
        return stated
    found = [index for index in range(len(lines)) if fits(index)]
    if len(found) == 1:
        return found[0]
    drawn = f"'{row['text']}'" + (f" before '{row['after']}'" if row["after"] else "")
    state = "is gone" if not found else f"appears {len(found)} times"
    sys.exit(f"{row['id']}: drawn line {drawn} of {row['file']} {state}, so the line was "
             f"changed and {row['id']} must be redrawn")


def resolve(rows, source):
    # Present line of every mutant, one mutant a line
    taken = {}
    for row in rows:
        lines = (source / row["file"]).read_text().split("\n")
        index = find_line(row, lines)
        if (row["file"], index) in taken:
            sys.exit(f"{row['id']}: {row['file']}:{index + 1} already holds {taken[row['file'], index]}")
        taken[row["file"], index] = row["id"]
        found = locate(lines[index], row["old"])
        if len(found) != 1:
            sys.exit(f"{row['id']}: {row['file']}:{index + 1} holds '{row['old']}' {len(found)} times")
        row["at"] = index + 1
        row["start"] = found[0]


def edit(text, row, new):
    return text[:row["start"]] + new + text[row["start"] + len(row["old"]):]


def make_copy(rows, source, out):
    dest = out / "rtl"
    shutil.rmtree(out, ignore_errors=True)
    shutil.copytree(source / "rtl", dest)
    resolve(rows, source)

    # Mutants behind the selector
    for name in sorted({row["file"] for row in rows}):
        path = out / name
        lines = path.read_text().split("\n")
        for row in rows:
            if row["file"] == name:
                index = row["at"] - 1
                wrapped = f"(({SELECTOR} == {row['number']}) ? ({row['new']}) : ({row['old']}))"
                lines[index] = edit(lines[index], row, wrapped)
        path.write_text("\n".join(lines))

    # File lists that point at the copy
    (dest / "oxl_mutant_pkg.sv").write_text(PACKAGE)
    for list_name in ("oxl.f", "oxl_chk.f"):
        entries = [line.strip() for line in (source / "rtl" / list_name).read_text().splitlines()
                   if line.strip()]
        if list_name == "oxl.f":
            entries.insert(0, "rtl/oxl_mutant_pkg.sv")
        paths = [str(out / entry) if entry.startswith("rtl/") else entry for entry in entries]
        (out / list_name).write_text("\n".join(paths) + "\n")


def make_single(rows, source, mutant, module, out, unchanged):
    # One mutated file with its module renamed, for equivalence checks. The
    # unchanged form is the same file renamed, to check the miter itself.
    chosen = [row for row in rows if row["id"] == mutant]
    if not chosen:
        sys.exit(f"{mutant}: not in the table")
    row = chosen[0]
    resolve(chosen, source)
    lines = (source / row["file"]).read_text().split("\n")
    if not unchanged:
        lines[row["at"] - 1] = edit(lines[row["at"] - 1], row, row["new"])
    text = "\n".join(lines)
    name = pathlib.Path(row["file"]).stem
    text, count = re.subn(rf"^module\s+{name}\b", f"module {module}", text, flags=re.M)
    if count != 1:
        sys.exit(f"{mutant}: no single module {name} in {row['file']}")
    pathlib.Path(out).write_text(text)


def run_one(binary, test, seed, mutant, log, timeout):
    cmd = [binary, f"+TEST={test}", f"+SEED={seed}", "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}", f"+MUTANT={mutant}"]
    begin = time.monotonic()
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout, text=True, errors="replace")
        out, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired:
        log.write_text("wall-clock time-out\n")
        return "error", "wall-clock time-out", time.monotonic() - begin
    log.write_text(out)
    elapsed = time.monotonic() - begin

    # A failed check, an assertion or the cycle watchdog is a kill; anything else is not
    failures = [line for line in out.splitlines()
                if line.startswith(f"FAIL {test}") or "%Error" in line or "%Fatal" in line]
    if code == 0 and f"PASS {test}" in out and not failures:
        return "pass", "", elapsed
    if code > 0 and failures:
        return "fail", failures[0].strip(), elapsed
    return "error", f"exit {code} with no verdict", elapsed


def run_all(rows, binary, logs, jobs, timeout, only):
    resolve(rows, pathlib.Path("."))
    logs.mkdir(parents=True, exist_ok=True)
    tests = sorted({(row["test"], row["seed"]) for row in rows})
    selected = [row for row in rows if not only or row["id"] in only]
    status = 0

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        # Unmutated copy first, so that a broken test cannot pass for a kill
        base = {key: pool.submit(run_one, binary, key[0], key[1], 0,
                                 logs / f"base.{key[0]}.{key[1]}.log", timeout) for key in tests}
        for (test, seed), job in base.items():
            outcome, reason, elapsed = job.result()
            if outcome != "pass":
                status = 1
                print(f"base  {test} seed {seed}: {outcome} {reason} ({elapsed:.0f} s)", flush=True)
        if status:
            print("mutants: the unmutated copy fails a listed test, no mutant is judged")
            return status
        print(f"base  unmutated copy passes all {len(tests)} listed tests", flush=True)

        jobs_by_row = [(row, pool.submit(run_one, binary, row["test"], row["seed"], row["number"],
                                         logs / f"{row['id']}.{row['test']}.{row['seed']}.log",
                                         timeout)) for row in selected]
        counts = {}
        for row, job in jobs_by_row:
            outcome, reason, elapsed = job.result()
            verdict = {"fail": "killed", "pass": "survived"}.get(outcome, "error")
            counts[verdict] = counts.get(verdict, 0) + 1
            bad = verdict == "error" or (row["expect"] == "killed" and verdict != "killed")
            status |= bad
            where = f"{row['file']}:{row['at']}"
            detail = reason if verdict != "survived" else f"table: {row['expect']}"
            print(f"{row['id']} {row['kind']:7} {where:28} {row['test']} {row['seed']} "
                  f"{verdict}{' UNEXPECTED' if bad else ''} ({elapsed:.0f} s) {detail}", flush=True)
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"mutants: {summary}; {'FAIL' if status else 'pass'}")
    return status


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    copy = sub.add_parser("copy")
    copy.add_argument("--table", required=True)
    copy.add_argument("--out", required=True)
    single = sub.add_parser("single")
    single.add_argument("--table", required=True)
    single.add_argument("--mutant", required=True)
    single.add_argument("--module", required=True)
    single.add_argument("--out", required=True)
    single.add_argument("--unchanged", action="store_true")
    check = sub.add_parser("check")
    check.add_argument("--table", required=True)
    run = sub.add_parser("run")
    run.add_argument("--table", required=True)
    run.add_argument("--bin", required=True)
    run.add_argument("--logs", required=True)
    run.add_argument("--jobs", type=int, default=3)
    run.add_argument("--timeout", type=int, default=1200)
    run.add_argument("--only", nargs="*", default=[])
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.command == "copy":
        make_copy(rows, pathlib.Path("."), pathlib.Path(args.out))
        return 0
    if args.command == "single":
        make_single(rows, pathlib.Path("."), args.mutant, args.module, args.out, args.unchanged)
        return 0
    if args.command == "check":
        resolve(rows, pathlib.Path("."))
        for row in rows:
            moved = "" if row["at"] == row["line"] else f" (drawn at {row['line']})"
            print(f"{row['id']} {row['file']}:{row['at']}{moved}")
        return 0
    return run_all(rows, args.bin, pathlib.Path(args.logs), args.jobs, args.timeout, args.only)


if __name__ == "__main__":
    sys.exit(main())
