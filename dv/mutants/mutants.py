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

FIELDS = ["id", "unit", "kind", "origin", "file", "line", "text", "after", "old", "new", "bench",
          "test", "seed", "expect", "note"]
EXPECTS = ("killed", "waived")
BENCHES = ("top", "ecc", "refresh")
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


# Units of the draw. Interfaces, the common package and the RAM wrapper are
# shared between units and are drawn with the top level. The field tables of
# oxl_gf_pkg.sv are generated and take no part.
UNITS = ("oxl_host", "oxl_map", "oxl_sched", "oxl_timing", "oxl_refresh", "oxl_ecc", "oxl_scrub",
         "oxl_regs", "oxl_top")
GENERATED = ("rtl/oxl_gf_pkg.sv",)


def unit_of(path):
    name = pathlib.PurePath(path).stem
    if path in GENERATED or not path.startswith("rtl/") or "/chk/" in path:
        return None
    if name.endswith("_if") or name in ("oxl_pkg", "oxl_ram_1r1w"):
        return "oxl_top"
    for unit in UNITS:
        if name == unit or name.startswith(unit + "_"):
            return unit
    return None


def code_lines(text):
    # Lines that hold code: not blank and not a comment alone
    count = 0
    for line in text.split("\n"):
        bare = line.strip()
        if not bare or bare.startswith("//") or (bare.startswith("/*") and bare.endswith("*/")):
            continue
        count += 1
    return count


def shares(sizes, total):
    # Largest remainder, ties to the larger unit
    whole = sum(sizes.values())
    exact = {unit: total * size / whole for unit, size in sizes.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    order = sorted(sizes, key=lambda unit: (-(exact[unit] - share[unit]), -sizes[unit]))
    for unit in order[:total - sum(share.values())]:
        share[unit] += 1
    return exact, share


def split(sizes, share):
    # Even shares split in half. Odd shares, taken by size, give their extra
    # fault to control and data in turn, so the totals stay equal.
    kinds = {}
    extra_control = True
    for unit in sorted(sizes, key=lambda unit: -sizes[unit]):
        control = share[unit] // 2
        if share[unit] % 2:
            control += extra_control
            extra_control = not extra_control
        kinds[unit] = (control, share[unit] - control)
    return kinds


def git_text(commit, path):
    return subprocess.run(["git", "show", f"{commit}:{path}"], check=True, stdout=subprocess.PIPE,
                          text=True).stdout


def draw(commit, seed, out):
    listed = subprocess.run(["git", "ls-tree", "--name-only", commit, "rtl/"], check=True,
                            stdout=subprocess.PIPE, text=True).stdout.split()
    files = {}
    for path in sorted(name for name in listed if name.endswith(".sv")):
        unit = unit_of(path)
        if unit:
            files.setdefault(unit, []).append(path)
    texts = {path: git_text(commit, path) for paths in files.values() for path in paths}
    sizes = {unit: sum(code_lines(texts[path]) for path in files[unit]) for unit in UNITS}
    exact, share = shares(sizes, MUTANTS)
    kinds = split(sizes, share)

    out.mkdir(parents=True, exist_ok=True)
    print(f"commit {commit}, seed {seed}, {sum(sizes.values())} code lines")
    print("unit          lines  exact  share  control  data")
    for unit in UNITS:
        print(f"{unit:12} {sizes[unit]:6} {exact[unit]:6.3f} {share[unit]:6} {kinds[unit][0]:8} "
              f"{kinds[unit][1]:5}")

    # One shuffle of every line of the unit's files, in grep -n form
    for unit in UNITS:
        listing = "".join(f"{path}:{number}:{line}\n" for path in files[unit]
                          for number, line in enumerate(texts[path].split("\n")[:-1], 1))
        source = ("openssl enc -aes-256-ctr -pass pass:" + str(seed) +
                  " -nosalt -md sha256 </dev/zero 2>/dev/null")
        shuffled = subprocess.run(["bash", "-c", f"shuf --random-source=<({source})"],
                                  input=listing, check=True, stdout=subprocess.PIPE,
                                  text=True).stdout
        (out / f"{unit}.txt").write_text(shuffled)
    print(f"shuffles in {out}/<unit>.txt")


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
        if row["bench"] not in BENCHES:
            sys.exit(f"{path}:{number}: unknown bench {row['bench']}")
        if row["unit"] not in UNITS or unit_of(row["file"]) != row["unit"]:
            sys.exit(f"{path}:{number}: {row['file']} is not part of unit {row['unit']}")
        if row["origin"] not in ("drawn", "reported") \
                and not re.fullmatch(r"carried m\d+", row["origin"]):
            sys.exit(f"{path}:{number}: origin must be drawn, reported or carried mNN")
        if row["expect"] != "killed" and not row["note"].strip():
            sys.exit(f"{path}:{number}: {row['expect']} without a reason")
        rows.append(row)

    # Table rules: 30 drawn faults, half of them in control logic
    drawn = [row for row in rows if row["origin"] == "drawn"]
    if len(drawn) != MUTANTS or len({row["number"] for row in rows}) != len(rows):
        sys.exit(f"{path}: {len(drawn)} drawn rows or repeated ids, {MUTANTS} distinct expected")
    if sum(row["kind"] == "control" for row in drawn) != CONTROL:
        sys.exit(f"{path}: {CONTROL} drawn control mutants expected")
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


def command(binaries, bench, test, seed, mutant):
    # The same plusargs as the bench's own make target
    cmd = [binaries[bench], f"+TEST={test}", f"+SEED={seed}"]
    if bench == "top":
        cmd += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if bench == "ecc":
        cmd += ["+VECTORS=dv/tests/cases/ecc_vectors.hex"]
    return cmd + [f"+MUTANT={mutant}"]


def run_one(cmd, test, log, timeout):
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

    # A failed check, an assertion or the cycle watchdog is a kill. A signal,
    # or an exit without a verdict, is not. The refresh bench ends a failed
    # test with $finish, so a FAIL line with exit status 0 counts as well.
    failures = [line for line in out.splitlines()
                if line.startswith(f"FAIL {test}") or "%Error" in line or "%Fatal" in line]
    if code == 0 and any(line.startswith(f"PASS {test}") for line in out.splitlines()) \
            and not failures:
        return "pass", "", elapsed
    if code >= 0 and failures:
        return "fail", failures[0].strip(), elapsed
    return "error", f"exit {code} with no verdict", elapsed


def judge(row, outcome):
    # Returns the count it joins and whether it fails the target
    if outcome == "error":
        return "error", True
    if outcome == "fail":
        return "killed", row["expect"] != "killed"
    if row["expect"] == "waived":
        return row["expect"], False
    return "survived", True


def run_all(rows, binaries, logs, jobs, timeout, only):
    resolve(rows, pathlib.Path("."))
    logs.mkdir(parents=True, exist_ok=True)
    missing = sorted({row["bench"] for row in rows} - set(binaries))
    if missing:
        print(f"mutants: no binary for bench {', '.join(missing)}; FAIL")
        return 1
    selected = [row for row in rows if not only or row["id"] in only]
    tests = sorted({(row["bench"], row["test"], row["seed"]) for row in selected})
    status = 0

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        # Unmutated copy first, so that a broken test cannot pass for a kill
        base = {key: pool.submit(run_one, command(binaries, *key, 0), key[1],
                                 logs / f"base.{key[0]}.{key[1]}.{key[2]}.log", timeout)
                for key in tests}
        for (bench, test, seed), job in base.items():
            outcome, reason, elapsed = job.result()
            if outcome != "pass":
                status = 1
                print(f"base  {bench} {test} seed {seed}: {outcome} {reason} ({elapsed:.0f} s)",
                      flush=True)
        if status:
            print("mutants: the unmutated copy fails a listed test, no mutant is judged; FAIL")
            return status
        print(f"base  unmutated copy passes all {len(tests)} listed tests", flush=True)

        jobs_by_row = [(row, pool.submit(run_one, command(binaries, row["bench"], row["test"],
                                                          row["seed"], row["number"]),
                                         row["test"],
                                         logs / f"{row['id']}.{row['test']}.{row['seed']}.log",
                                         timeout)) for row in selected]
        names = ("drawn", "carried", "reported", "killed", "equivalent", "waived", "survived", "error")
        counts = {}
        for row, job in jobs_by_row:
            outcome, reason, elapsed = job.result()
            verdict, bad = judge(row, outcome)
            status |= bad
            group = counts.setdefault(row["unit"], dict.fromkeys(names, 0))
            group[row["origin"].split()[0]] += 1
            group[verdict] += 1
            where = f"{row['file']}:{row['at']}"
            if verdict == "survived" or (verdict == "killed" and bad):
                detail = f"table: {row['expect']}"
            else:
                detail = reason
            print(f"{row['id']} {row['kind']:7} {where:28} {row['bench']} {row['test']} "
                  f"{row['seed']} {verdict}{' UNEXPECTED' if bad else ''} ({elapsed:.0f} s) "
                  f"{detail}", flush=True)

    # Counts per unit, carried and reported faults included
    print(f"{'unit':12} " + " ".join(f"{name:>10}" for name in names))
    total = dict.fromkeys(names, 0)
    for unit in UNITS:
        group = counts.get(unit, dict.fromkeys(names, 0))
        for name in names:
            total[name] += group[name]
        print(f"{unit:12} " + " ".join(f"{group[name]:10}" for name in names))
    print(f"{'total':12} " + " ".join(f"{total[name]:10}" for name in names))
    print(f"mutants: {total['drawn']} drawn, {total['carried']} carried and "
          f"{total['reported']} reported, "
          f"{total['killed']} killed, {total['equivalent']} equivalent, "
          f"{total['waived']} waived, {total['survived']} survived, "
          f"{total['error']} without a verdict; {'FAIL' if status else 'pass'}")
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
    shuffle = sub.add_parser("draw")
    shuffle.add_argument("--commit", required=True)
    shuffle.add_argument("--seed", type=int, required=True)
    shuffle.add_argument("--out", required=True)
    run = sub.add_parser("run")
    run.add_argument("--table", required=True)
    run.add_argument("--bin", action="append", default=[], metavar="BENCH=PATH")
    run.add_argument("--logs", required=True)
    run.add_argument("--jobs", type=int, default=3)
    run.add_argument("--timeout", type=int, default=1200)
    run.add_argument("--only", nargs="*", default=[])
    args = parser.parse_args()

    if args.command == "draw":
        draw(args.commit, args.seed, pathlib.Path(args.out))
        return 0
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
    binaries = dict(item.split("=", 1) for item in args.bin)
    return run_all(rows, binaries, pathlib.Path(args.logs), args.jobs, args.timeout, args.only)


if __name__ == "__main__":
    sys.exit(main())
