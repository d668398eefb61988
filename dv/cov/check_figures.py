#!/usr/bin/env python3
"""Per-unit line and branch figures and cover points from verilator_coverage's report."""
import re
import sys

UNITS = ["oxl_host", "oxl_map", "oxl_sched", "oxl_timing", "oxl_refresh", "oxl_ecc",
         "oxl_scrub", "oxl_regs"]
FIGURE = re.compile(r"^\s+(line|toggle|branch|expr|fsm_state|fsm_arc|user)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")


def unit_of(module):
    for unit in UNITS:
        if module == unit or module.startswith(unit + "_"):
            return unit
    return "top, RAM wrapper, interfaces"


def main():
    report, target, plan = sys.argv[1], float(sys.argv[2]), sys.argv[3]
    section = None
    name = None
    total = {}
    units = {}
    points = {}
    nodes = {}
    for text in open(report):
        if text.startswith(("Coverage Summary", "Hierarchy Coverage", "Design Unit Coverage",
                            "Annotation Summary")):
            section = text.split()[0]
            continue
        if section == "Annotation" or text.startswith("Note:"):
            continue
        match = FIGURE.match(text)
        if match:
            kind, hit, count = match.group(1), int(match.group(2)), int(match.group(3))
            if section == "Coverage":
                total[kind] = (hit, count)
            elif section == "Design" and kind != "user":
                figures = units.setdefault(unit_of(name), {})
                old = figures.get(kind, (0, 0))
                figures[kind] = (old[0] + hit, old[1] + count)
            elif section == "Hierarchy" and kind == "user":
                nodes[name] = (hit, count)
        elif re.match(r"^  \S+\s*$", text):
            name = text.strip()
        elif section and text.strip():
            sys.exit(f"FAIL coverage: unparsed report line: {text.rstrip()}")

    # A cover point is a leaf of the hierarchy report
    for node, figure in nodes.items():
        if not any(other.startswith(node + ".") for other in nodes):
            points[node.rsplit(".", 1)[-1]] = figure
    if "line" not in total or "branch" not in total or not units:
        sys.exit("FAIL coverage: the report has no summary or no design unit figures")

    def percent(figure):
        return 100.0 * figure[0] / figure[1] if figure[1] else 0.0

    print(f"{'unit':30} {'line':>22} {'branch':>22}")
    for unit in sorted(units) + ["total"]:
        figures = total if unit == "total" else units[unit]
        row = [f"{percent(figures.get(k, (0, 0))):5.1f}% ({figures.get(k, (0, 0))[0]}/"
               f"{figures.get(k, (0, 0))[1]})" for k in ("line", "branch")]
        print(f"{unit:30} {row[0]:>22} {row[1]:>22}")
    for kind in ("line", "branch"):
        if percent(total[kind]) < target:
            print(f"SHORTFALL coverage: {kind} {percent(total[kind]):.1f}% against the target "
                  f"of {target:.0f}%")

    planned = [line.split()[0] for line in open(plan) if line.strip() and not line.startswith("#")]
    for point in planned:
        if point not in points:
            print(f"SHORTFALL coverage: cover point {point} of the test plan does not exist")
        elif points[point][0] == 0:
            print(f"SHORTFALL coverage: cover point {point} is never hit")
    for point, (hit, _) in sorted(points.items()):
        if hit == 0 and point not in planned:
            print(f"SHORTFALL coverage: cover point {point} is never hit")
    print(f"cover points: {sum(1 for p in planned if points.get(p, (0,))[0])} of "
          f"{len(planned)} in the test plan hit, {len(points)} in the design")


if __name__ == "__main__":
    main()
