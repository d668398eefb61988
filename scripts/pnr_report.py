#!/usr/bin/env python3
"""Summarize make pnr: routing, router DRC and two-corner slack of each unit."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

SUMMARY_KEYS = ("clock_period_ps", "instances", "macros", "core_area_um2", "signal_nets",
                "unrouted_nets", "setup_wc_ps", "setup_tns_wc_ps", "hold_wc_ps",
                "hold_tns_wc_ps", "setup_bc_ps", "setup_tns_bc_ps", "hold_bc_ps",
                "hold_tns_bc_ps")
SLACKS = ("setup_wc_ps", "hold_wc_ps", "setup_bc_ps", "hold_bc_ps")
DRC_METRIC = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def read_text(path):
    try:
        return Path(path).read_text()
    except OSError as err:
        raise ReportError(f"cannot read {path}: {err.strerror}") from err
    except UnicodeDecodeError as err:
        raise ReportError(f"{path} is not text") from err


def to_float(text, where):
    try:
        value = float(text)
    except ValueError as err:
        raise ReportError(f"{where}: '{text}' is not a number") from err
    if math.isnan(value):
        raise ReportError(f"{where}: '{text}' is not a number")
    if abs(value) >= 1e20:
        raise ReportError(f"{where}: no constrained path (slack {text})")
    return value


def clock_period(sdc):
    match = re.search(r"^set clk_period (\d+(?:\.\d+)?)\s*$", read_text(sdc), re.M)
    if not match:
        raise ReportError(f"{sdc}: no clk_period")
    return float(match.group(1))


def read_summary(path):
    values = {}
    complete = False
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if complete:
            raise ReportError(f"{path}:{number}: '{line}' after end")
        if words == ["end"]:
            complete = True
        elif len(words) == 2 and words[0] in SUMMARY_KEYS and words[0] not in values:
            values[words[0]] = to_float(words[1], f"{path}:{number}")
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if not complete or missing:
        raise ReportError(f"{path}: incomplete, missing {' '.join(missing) or 'end'}")
    return values


def read_cells(path, unit):
    text = read_text(path)
    cells = re.findall(r"^\s*(\d+)\s+[\d.]+(?:[eE][+-]?\d+)?\s+cells\s*$", text, re.M)
    if not cells:
        raise ReportError(f"{path}: no cell count for {unit}")
    return int(cells[-1])


def read_drc(base, unit):
    """Router violations from the detailed-route metrics, cross-checked with its report."""
    metrics_path = base / "logs" / "asap7" / unit / "base" / "5_2_route.json"
    try:
        metrics = json.loads(read_text(metrics_path))
    except json.JSONDecodeError as err:
        raise ReportError(f"{metrics_path}: {err}") from err
    if not isinstance(metrics, dict) or DRC_METRIC not in metrics:
        raise ReportError(f"{metrics_path}: no {DRC_METRIC}")
    count = metrics[DRC_METRIC]
    if not isinstance(count, int) or count < 0:
        raise ReportError(f"{metrics_path}: {DRC_METRIC} is '{count}'")
    report = base / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt"
    if report.is_file():
        listed = len(re.findall(r"^\s*violation type:", read_text(report), re.M))
        if listed != count:
            raise ReportError(f"{report}: {listed} violations listed, metrics say {count}")
    elif count:
        raise ReportError(f"{report} is missing with {count} violations")
    return count


PATH_HEADERS = ("Startpoint", "Endpoint", "Path Group", "Path Type", "Corner")
COLUMNS = "Fanout Cap Slew Delay Time Description".split()
NUMBER = r"-?\d+(?:\.\d+)?"
ROW = re.compile(rf"^\s*(?:{NUMBER}\s+)*{NUMBER}(?:\s+[\^v])?(?:\s+\S.*)?$")
SLACK = re.compile(rf"^\s*({NUMBER})\s+slack \((MET|VIOLATED)\)\s*$")


def read_paths(path, path_type, corner):
    """Slacks of a report_checks report, each path of the given type and corner.

    Every line must be a path header, the column header, a rule, a table row
    or a slack line, and every path must carry all its headers and one slack.
    """
    slacks = []
    headers = {}
    last = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        where = f"{path}:{number}"
        stripped = line.strip()
        key, colon, value = stripped.partition(":")
        slack = SLACK.match(line)
        previous, last = last, None
        if not stripped or set(stripped) == {"-"} or stripped.split() == COLUMNS:
            continue
        if previous in ("Startpoint", "Endpoint") and re.fullmatch(r"\(.*\)", stripped):
            # The kind of start or end point, wrapped after a long name
            continue
        if colon and key in PATH_HEADERS:
            last = key
            if key == "Startpoint":
                if headers:
                    raise ReportError(f"{where}: path without a slack line")
            elif not headers:
                raise ReportError(f"{where}: '{key}' before a Startpoint")
            if key in headers:
                raise ReportError(f"{where}: '{key}' twice in one path")
            headers[key] = value.strip()
        elif slack:
            missing = [name for name in PATH_HEADERS if name not in headers]
            if missing:
                raise ReportError(f"{where}: slack of a path without {', '.join(missing)}")
            if headers["Path Type"] != path_type or headers["Corner"] != corner:
                raise ReportError(f"{where}: path type {headers['Path Type']} at corner "
                                  f"{headers['Corner']}, expected {path_type} at {corner}")
            value = to_float(slack.group(1), where)
            if value and (value < 0) != (slack.group(2) == "VIOLATED"):
                raise ReportError(f"{where}: slack {value} reported as {slack.group(2)}")
            slacks.append(value)
            headers = {}
        elif headers and ROW.match(line):
            continue
        else:
            raise ReportError(f"{where}: cannot parse '{stripped}'")
    if headers:
        raise ReportError(f"{path}: last path has no slack line")
    if not slacks:
        raise ReportError(f"{path}: no timed path")
    return slacks


def read_unit(folder, unit):
    base = Path(folder) / unit
    signoff = base / "signoff"
    result = read_summary(signoff / "summary.txt")
    result["cells"] = read_cells(base / "reports" / "asap7" / unit / "base" / "synth_stat.txt",
                                 unit)
    result["drc"] = read_drc(base, unit)
    result["size"] = read_text(base / "size.txt").strip()
    result["setup_check"] = read_text(signoff / "check_setup.rpt").strip()
    gate = read_text(base / "gate_reset.txt").strip().splitlines()
    failed = any(line.startswith("FAIL") for line in gate)
    result["gate"] = gate[-1] if gate and not failed else ""

    # The worst path of each report must be the summary's worst slack, to the
    # report's one decimal
    for corner in ("wc", "bc"):
        for check, path_type in (("setup", "max"), ("hold", "min")):
            report = signoff / f"{check}_{corner}.rpt"
            worst = min(read_paths(report, path_type, corner.upper()))
            summary = result[f"{check}_{corner}_ps"]
            if abs(worst - summary) > 0.051:
                raise ReportError(f"{report}: worst slack {worst} ps, summary says "
                                  f"{summary:.2f} ps")
    for key in ("instances", "signal_nets"):
        if result[key] < 1:
            raise ReportError(f"{signoff / 'summary.txt'}: {key} is {result[key]:.0f}")
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sdc", required=True, help="constraint file with clk_period")
    parser.add_argument("folder", help="folder of make pnr")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    repeated = sorted({unit for unit in args.units if args.units.count(unit) > 1})
    if repeated:
        print(f"pnr_report: units named twice: {' '.join(repeated)}", file=sys.stderr)
        return 1

    problems = []
    try:
        period = clock_period(args.sdc)
    except ReportError as err:
        print(f"pnr_report: {err}", file=sys.stderr)
        return 1
    results = {}
    for unit in args.units:
        try:
            results[unit] = read_unit(args.folder, unit)
        except ReportError as err:
            problems.append(f"{unit}: {err}")

    print(f"Oxlip-DMC layout by unit on ASAP7, clock {period:.0f} ps, "
          "routed and extracted, slack in ps at the slow (WC) and fast (BC) corners")
    print()
    print(f"  {'unit':<12} {'size':<28} {'cells':>7} {'inst':>7} {'macros':>6} "
          f"{'core um^2':>9} {'unrouted':>8} {'DRC':>5} {'setup WC':>8} {'hold WC':>8} "
          f"{'setup BC':>8} {'hold BC':>8} {'reset':>5}")
    for unit in args.units:
        if unit not in results:
            print(f"  {unit:<12} no report")
            continue
        result = results[unit]
        print(f"  {unit:<12} {result['size']:<28} {result['cells']:>7} "
              f"{result['instances']:>7.0f} {result['macros']:>6.0f} "
              f"{result['core_area_um2']:>9.1f} {result['unrouted_nets']:>8.0f} "
              f"{result['drc']:>5} " + " ".join(f"{result[key]:>8.1f}" for key in SLACKS)
              + f" {result['gate'].split(':')[0]:>5}")
    print()

    for unit, result in results.items():
        if result["clock_period_ps"] != period:
            problems.append(f"{unit}: timed at {result['clock_period_ps']:.0f} ps")
        if result["setup_check"]:
            problems.append(f"{unit}: check_setup reported problems (check_setup.rpt)")
        if result["unrouted_nets"]:
            problems.append(f"{unit}: {result['unrouted_nets']:.0f} nets unrouted")
        if result["drc"]:
            problems.append(f"{unit}: {result['drc']} router DRC violations")
        if not result["gate"].startswith(f"PASS: {unit}:"):
            problems.append(f"{unit}: gate-level reset run did not pass (gate_reset.txt)")
        for key in SLACKS:
            if result[key] < 0:
                check, corner = key.split("_")[:2]
                problems.append(f"{unit}: {check} not met at {corner.upper()} "
                                f"({result[key]:.1f} ps)")
    for problem in problems:
        print(f"FAIL: {problem}")
    if problems:
        return 1
    print("PASS: every unit routed without DRC violations and with setup and hold met at WC and BC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
