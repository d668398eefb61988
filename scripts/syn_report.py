#!/usr/bin/env python3
"""Summarize make synth: cell count, worst setup slack and worst paths by unit."""

import argparse
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

SUMMARY_KEYS = ("corner", "clock_period_ps", "instances", "macros", "registers",
                "endpoints", "worst_slack_ps", "tns_ps")
WORST_PATHS = 10
PATHS_PER_UNIT = 3


class ReportError(Exception):
    pass


def read_text(path):
    try:
        return Path(path).read_text()
    except OSError as err:
        raise ReportError(f"cannot read {path}: {err.strerror}") from err


def to_float(text, where):
    try:
        return float(text)
    except ValueError as err:
        raise ReportError(f"{where}: '{text}' is not a number") from err


def read_stat(path):
    text = read_text(path)
    cells = re.findall(r"^\s*(\d+)\s+[\d.]+\s+cells\s*$", text, re.M)
    area = re.findall(r"Chip area for module '\\?oxl_top': ([\d.]+)", text)
    if not cells or not area:
        raise ReportError(f"{path}: no cell count or chip area for oxl_top")
    return int(cells[-1]), float(area[-1])


def read_summary(path):
    values = {}
    complete = False
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if words == ["end"]:
            complete = True
        elif len(words) == 2 and words[0] in SUMMARY_KEYS:
            values[words[0]] = words[1]
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if not complete or missing:
        raise ReportError(f"{path}: incomplete, missing {' '.join(missing) or 'end'}")
    return values


def read_tsv(path, fields):
    rows = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        cols = line.split("\t")
        if len(cols) != fields:
            raise ReportError(f"{path}:{number}: expected {fields} columns")
        rows.append(cols)
    if not rows:
        raise ReportError(f"{path}: empty")
    return rows


def bus_name(pin):
    """Register or port name with bit indices and the Yosys cell suffix removed."""
    name = re.sub(r"\$_[A-Z0-9_]+_(/\w+)?$", "", pin)
    name = re.sub(r"/[\w\[\]]+$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def short_name(pin):
    """Pin name without the Yosys cell suffix and the flop pin."""
    name = re.sub(r"\$_[A-Z0-9_]+_(?=/)", "", pin)
    return re.sub(r"/(D|Q|QN)$", "", name)


def unit_of(pin):
    return pin.split(".", 1)[0] if "." in pin else "ports"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stat", required=True, help="Yosys synth_stat.txt")
    parser.add_argument("--timing", required=True, help="folder written by syn/sta.tcl")
    args = parser.parse_args()
    timing = Path(args.timing)

    try:
        cells, area = read_stat(args.stat)
        summary = read_summary(timing / "summary.txt")
        endpoints = read_tsv(timing / "endpoints.tsv", 3)
        paths = read_tsv(timing / "paths.tsv", 4)
        setup_check = read_text(timing / "check_setup.rpt").strip()
        if not (timing / "paths_wc.rpt").is_file():
            raise ReportError(f"{timing / 'paths_wc.rpt'} is missing")
        worst = to_float(summary["worst_slack_ps"], "worst_slack_ps")
        tns = to_float(summary["tns_ps"], "tns_ps")
        period = to_float(summary["clock_period_ps"], "clock_period_ps")

        # Endpoint slack by unit
        units = defaultdict(lambda: {"endpoints": 0, "violating": 0, "worst": math.inf,
                                     "tns": 0.0, "unconstrained": 0})
        for unit, pin, slack_text in endpoints:
            entry = units[unit]
            entry["endpoints"] += 1
            slack = to_float(slack_text, pin)
            if abs(slack) >= 1e20:
                entry["unconstrained"] += 1
                continue
            entry["worst"] = min(entry["worst"], slack)
            if slack < 0:
                entry["violating"] += 1
                entry["tns"] += slack

        # Paths, one line per pair of buses
        groups = {}
        for unit, start, end, slack_text in paths:
            slack = to_float(slack_text, end)
            key = (bus_name(start), bus_name(end))
            group = groups.setdefault(key, {"slack": slack, "start": start, "end": end,
                                            "unit": unit, "count": 0})
            group["count"] += 1
            if slack < group["slack"]:
                group.update(slack=slack, start=start, end=end)
    except ReportError as err:
        print(f"syn_report: {err}", file=sys.stderr)
        return 1

    print(f"Oxlip-DMC synthesis, setup at {period:.0f} ps, corner {summary['corner']}, "
          "before placement (ideal clock, no wire load)")
    print()
    print(f"  cells (Yosys)        {cells}")
    print(f"  instances (OpenSTA)  {summary['instances']}")
    print(f"  register-file macros {summary['macros']}")
    print(f"  registers            {summary['registers']}")
    print(f"  area                 {area:.1f} um^2")
    print(f"  worst setup slack    {worst:.1f} ps")
    print(f"  total negative slack {tns:.1f} ps")
    print()

    print(f"  {'unit':<12} {'endpoints':>9} {'violating':>9} {'worst ps':>9} {'TNS ps':>11}")
    for name in sorted(units, key=lambda unit: units[unit]["worst"]):
        entry = units[name]
        worst_text = "-" if entry["worst"] == math.inf else f"{entry['worst']:.1f}"
        print(f"  {name:<12} {entry['endpoints']:>9} {entry['violating']:>9} "
              f"{worst_text:>9} {entry['tns']:>11.1f}")
    print()

    ranked = sorted(groups.values(), key=lambda group: group["slack"])
    print("  Ten worst paths (endpoints of one bus pair are counted once)")
    for group in ranked[:WORST_PATHS]:
        print(f"  {group['slack']:9.1f}  {unit_of(group['start'])} -> {group['unit']}  "
              f"({group['count']} endpoints)")
        print(f"             from {short_name(group['start'])}")
        print(f"             to   {short_name(group['end'])}")
    print()

    print("  Worst paths of each unit")
    for name in sorted(units):
        unit_groups = [group for group in ranked if group["unit"] == name]
        for group in unit_groups[:PATHS_PER_UNIT]:
            print(f"  {name:<12} {group['slack']:9.1f}  {short_name(group['start'])} -> "
                  f"{short_name(group['end'])}")
    print()

    unconstrained = sum(entry["unconstrained"] for entry in units.values())
    problems = []
    if setup_check:
        problems.append("check_setup reported problems (check_setup.rpt)")
    if unconstrained:
        problems.append(f"{unconstrained} endpoints are unconstrained")
    if worst < 0:
        problems.append(f"setup not met at {period:.0f} ps (worst slack {worst:.1f} ps)")
    for problem in problems:
        print(f"FAIL: {problem}")
    if problems:
        return 1
    print(f"PASS: setup met at {period:.0f} ps before placement")
    return 0


if __name__ == "__main__":
    sys.exit(main())
