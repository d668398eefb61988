#!/usr/bin/env python3
"""Summarize make synth (whole controller) or make synth-units (one top per unit)."""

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
UNIT_TOP_PATHS = 5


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


def read_stat(path, design):
    text = read_text(path)
    # Yosys prints the area beside the count in plain or exponent form (1.71E+03)
    cells = re.findall(r"^\s*(\d+)\s+[\d.]+(?:[eE][+-]?\d+)?\s+cells\s*$", text, re.M)
    area = re.findall(rf"Chip area for module '\\?{re.escape(design)}': ([\d.]+)", text)
    if not cells or not area:
        raise ReportError(f"{path}: no cell count or chip area for {design}")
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


def read_unit(folder, unit):
    """Figures of one unit synthesized as its own top, every section required."""
    folder = Path(folder) / unit
    timing = folder / "timing"
    cells, area = read_stat(folder / "reports" / "asap7" / unit / "base" / "synth_stat.txt", unit)
    summary = read_summary(timing / "summary.txt")
    endpoints = read_tsv(timing / "endpoints.tsv", 3)
    paths = read_tsv(timing / "paths.tsv", 5)
    setup_check = read_text(timing / "check_setup.rpt").strip()
    if not (timing / "paths_wc.rpt").is_file():
        raise ReportError(f"{timing / 'paths_wc.rpt'} is missing")
    violating = 0
    unconstrained = 0
    for _, pin, slack_text in endpoints:
        slack = to_float(slack_text, pin)
        if abs(slack) >= 1e20:
            unconstrained += 1
        elif slack < 0:
            violating += 1
    worst_paths = []
    seen = set()
    for _, start, end, slack_text, depth_text in paths:
        key = (bus_name(start), bus_name(end))
        if key in seen:
            continue
        seen.add(key)
        depth = to_float(depth_text, end)
        worst_paths.append((to_float(slack_text, end), int(depth), start, end))
    worst_paths.sort(key=lambda path: path[0])
    return {
        "cells": cells,
        "area": area,
        "flops": int(to_float(summary["registers"], "registers")),
        "macros": int(to_float(summary["macros"], "macros")),
        "period": to_float(summary["clock_period_ps"], "clock_period_ps"),
        "corner": summary["corner"],
        "worst": to_float(summary["worst_slack_ps"], "worst_slack_ps"),
        "tns": to_float(summary["tns_ps"], "tns_ps"),
        "violating": violating,
        "unconstrained": unconstrained,
        "setup_check": setup_check,
        "paths": worst_paths,
    }


def report_units(folder, units):
    results = {}
    problems = []
    for unit in units:
        try:
            results[unit] = read_unit(folder, unit)
        except ReportError as err:
            problems.append(f"{unit}: {err}")

    periods = sorted({result["period"] for result in results.values()})
    corners = sorted({result["corner"] for result in results.values()})
    print(f"Oxlip-DMC synthesis by unit, setup at {'/'.join(f'{p:.0f}' for p in periods)} ps, "
          f"corner {'/'.join(corners)}, before placement (ideal clock, no wire load)")
    print()
    print(f"  {'unit':<12} {'cells':>8} {'flops':>7} {'macros':>6} {'area um^2':>10} "
          f"{'worst ps':>9} {'TNS ps':>10} {'violating':>9}")
    for unit in units:
        if unit not in results:
            print(f"  {unit:<12} no report")
            continue
        result = results[unit]
        print(f"  {unit:<12} {result['cells']:>8} {result['flops']:>7} {result['macros']:>6} "
              f"{result['area']:>10.1f} {result['worst']:>9.1f} {result['tns']:>10.1f} "
              f"{result['violating']:>9}")
    print()

    print(f"  Worst paths of each unit (slack ps, cells on the path; endpoints of one bus "
          f"pair are counted once)")
    for unit in units:
        if unit not in results:
            continue
        for slack, depth, start, end in results[unit]["paths"][:UNIT_TOP_PATHS]:
            print(f"  {unit:<12} {slack:9.1f} {depth:4d}  {short_name(start)} -> {short_name(end)}")
    print()

    for unit, result in results.items():
        if result["setup_check"]:
            problems.append(f"{unit}: check_setup reported problems (check_setup.rpt)")
        if result["unconstrained"]:
            problems.append(f"{unit}: {result['unconstrained']} endpoints are unconstrained")
        if result["period"] != periods[0] or result["corner"] != corners[0]:
            problems.append(f"{unit}: timed at another period or corner")
        if result["worst"] < 0:
            problems.append(f"{unit}: setup not met (worst slack {result['worst']:.1f} ps)")
    for problem in problems:
        print(f"FAIL: {problem}")
    if problems:
        return 1
    print("PASS: setup met in every unit before placement")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", default="oxl_top", help="top module of make synth")
    parser.add_argument("--stat", help="Yosys synth_stat.txt")
    parser.add_argument("--timing", help="folder written by syn/sta.tcl")
    parser.add_argument("--units", nargs="+", metavar=("FOLDER", "UNIT"),
                        help="folder of make synth-units, then the unit names")
    args = parser.parse_args()
    if args.units:
        if len(args.units) < 2:
            parser.error("--units needs the folder and at least one unit")
        return report_units(args.units[0], args.units[1:])
    if not args.stat or not args.timing:
        parser.error("--stat and --timing are needed without --units")
    timing = Path(args.timing)

    try:
        cells, area = read_stat(args.stat, args.design)
        summary = read_summary(timing / "summary.txt")
        endpoints = read_tsv(timing / "endpoints.tsv", 3)
        paths = read_tsv(timing / "paths.tsv", 5)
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
        for unit, start, end, slack_text, _ in paths:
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
