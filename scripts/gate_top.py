#!/usr/bin/env python3
"""Put synthesized netlists in place of their RTL under the top-level testbench."""

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path


def port_list_end(text, start):
    """Index just past the ');' that closes the port list of the module at start."""
    position = start
    if re.match(r"\s*#\s*\(", text[position:]):
        position = text.index("(", position)
        position = matching(text, position) + 1
    position = text.index("(", position)
    close = matching(text, position)
    semicolon = text.index(";", close)
    return semicolon + 1


def matching(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    sys.exit("gate_top: unbalanced parentheses in a module header")


def header(rtl_file, unit):
    """The RTL module header of the unit, imports, parameters and ports included."""
    text = Path(rtl_file).read_text()
    match = re.search(rf"^module\s+{unit}\b", text, re.M)
    if not match:
        sys.exit(f"gate_top: no module {unit} in {rtl_file}")
    body_start = match.end()
    while True:
        imports = re.match(r"\s*import\s+[\w:*,\s]+;", text[body_start:])
        if not imports:
            break
        body_start += imports.end()
    return text[match.start():port_list_end(text, body_start)]


def netlist_ports(netlist, unit):
    text = Path(netlist).read_text()
    match = re.search(rf"^module\s+{unit}\s*\(", text, re.M)
    if not match:
        sys.exit(f"gate_top: no module {unit} in {netlist}")
    body = text[match.end():text.find("endmodule", match.end())]
    names = re.findall(r"^\s*(?:input|output)\s+(?:wire\s+)?(?:\[\d+:\d+\]\s+)?(\\\S+|\w+)\s*;",
                       body, re.M)
    if not names:
        sys.exit(f"gate_top: no ports found for {unit} in {netlist}")
    renamed = text[:match.start()] + f"module {unit}_gate(" + text[match.end():]
    return names, renamed


def prepare(args):
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rtl = Path(args.rtl_list).read_text().split()
    files = []
    for unit in args.units:
        rtl_file = f"rtl/{unit}.sv"
        if rtl_file not in rtl:
            sys.exit(f"gate_top: {rtl_file} is not in {args.rtl_list}")
        netlist = Path(args.netlists) / unit / "results" / "asap7" / unit / "base" / "1_2_yosys.v"
        if not netlist.is_file():
            sys.exit(f"gate_top: {netlist} is missing, make synth-unit-{unit} writes it")
        names, renamed = netlist_ports(netlist, unit)
        (out / f"{unit}_gate.v").write_text(renamed)

        # Interface members keep their dotted names as escaped netlist ports
        connections = [f"      .{name} ({name.lstrip(chr(92))})" for name in names]
        wrapper = (header(rtl_file, unit) + "\n\n"
                   + f"  {unit}_gate u_gate (\n" + ",\n".join(connections) + "\n  );\n\n"
                   + "endmodule\n")
        (out / f"{unit}.sv").write_text(wrapper)
        rtl.remove(rtl_file)
        files += [str(out / f"{unit}.sv"), str(out / f"{unit}_gate.v")]

    # Checkers bound to a replaced unit look inside it, so they are left out
    checkers = []
    for checker in Path(args.checker_list).read_text().split():
        text = Path(checker).read_text()
        bound = re.findall(r"^bind\s+(\w+)", text, re.M)
        if not set(bound) & set(args.units):
            checkers.append(checker)
    # Tests other than the given ones are taken out, because some of them read
    # signals inside the replaced units or their checkers by name
    tb_entries = Path(args.tb_list).read_text().split()
    tb_top = testbench_file(tb_entries, args.tb_file, args.tb_list)
    tb, removed = write_reduced_testbench(tb_entries, tb_top, args.tests, out)

    (out / "gate_top.f").write_text("\n".join(rtl + checkers + files + tb) + "\n")
    left_out = sorted(set(Path(args.checker_list).read_text().split()) - set(checkers))
    print(f"gate_top: {' '.join(args.units)} from their netlists, checkers left out: "
          f"{' '.join(left_out)}, tests kept: {' '.join(args.tests)}, {len(removed)} taken out")
    return 0


def testbench_file(tb_entries, tb_file, tb_list):
    tb_top = next((entry for entry in tb_entries
                   if not entry.startswith("+") and Path(entry).name == tb_file), None)
    if tb_top is None:
        sys.exit(f"gate_top: {tb_file} is not in {tb_list}")
    return tb_top


# Whole-controller netlist


def netlist_top_ports(netlist, top):
    """Ports of the flat netlist as {name: (direction, width)}."""
    text = Path(netlist).read_text()
    match = re.search(rf"^module\s+{top}\s*\(", text, re.M)
    if not match:
        sys.exit(f"gate_top: no module {top} in {netlist}")
    body = text[match.end():text.find("endmodule", match.end())]
    ports = {}
    for direction, high, low, name in re.findall(
            r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;",
            body, re.M):
        width = abs(int(high) - int(low)) + 1 if high else 1
        ports[name.lstrip("\\")] = (direction, width)
    if not ports:
        sys.exit(f"gate_top: no ports found for {top} in {netlist}")
    return ports


def slang_json(arguments, out, scope):
    """Elaborate with slang and return the AST of one scope."""
    result = subprocess.run(["slang", "--quiet", *arguments, "--ast-json", str(out),
                             "--ast-json-scope", scope], capture_output=True, text=True)
    if result.returncode != 0 or not out.is_file():
        print(result.stdout[-3000:] + result.stderr[-3000:])
        sys.exit(f"gate_top: slang could not elaborate {scope}")
    return json.loads(out.read_text())


def type_width(type_name, what):
    if type_name == "logic":
        return 1
    match = re.fullmatch(r"logic\[(\d+):(\d+)\]", type_name)
    if not match:
        sys.exit(f"gate_top: {what} has type {type_name}, which the port check does not read")
    return abs(int(match.group(1)) - int(match.group(2))) + 1


def rtl_top_ports(rtl_list, top, out):
    """Ports of the RTL top as slang elaborates them, as {name: (direction, width)}."""
    tree = slang_json(["-f", rtl_list, "--top", top], out / f"{top}_rtl.json", top)
    ports = {}
    for member in tree["body"]["members"]:
        if member.get("kind") == "Port":
            direction = {"In": "input", "Out": "output", "InOut": "inout"}[member["direction"]]
            ports[member["name"]] = (direction,
                                     type_width(member["type"], f"RTL port {member['name']}"))
    if not ports:
        sys.exit(f"gate_top: slang found no ports of {top}")
    return ports


def testbench_instance(tb_file, top, packages, out):
    """Connections of the testbench's instance of the top, as {port: (signal, width)}.

    The widths come from the testbench's own declarations of the signals, which
    slang elaborates in a small module of their own.
    """
    text = Path(tb_file).read_text()
    match = re.search(rf"^\s*{top}\s+(\w+)\s*\(", text, re.M)
    if not match:
        sys.exit(f"gate_top: no instance of {top} in {tb_file}")
    close = matching(text, text.index("(", match.start()))
    body = re.sub(r"//.*", "", text[text.index("(", match.start()) + 1:close])
    connections = {}
    for item in (part.strip() for part in body.split(",")):
        port = re.fullmatch(r"\.(\w+)\s*\(\s*(\w+)\s*\)", item)
        if not port:
            sys.exit(f"gate_top: instance {match.group(1)} in {tb_file} connects '{item}', "
                     "which is not a port connected by name to a signal")
        if port.group(1) in connections:
            sys.exit(f"gate_top: port {port.group(1)} is connected twice in {tb_file}")
        connections[port.group(1)] = port.group(2)

    declarations = []
    for signal in sorted(set(connections.values())):
        declaration = re.search(rf"^\s*(?:logic|wire|bit)\b[^;=]*?\b{signal}\b\s*(?:=[^;]*)?;",
                                text, re.M)
        if not declaration:
            sys.exit(f"gate_top: no declaration of {signal} in {tb_file}")
        declarations.append("  " + re.sub(r"\s*=[^;]*;", ";", declaration.group(0).strip()))
    probe = out / "tb_port_probe.sv"
    probe.write_text("module tb_port_probe;\n  import oxl_pkg::*;\n"
                     + "\n".join(dict.fromkeys(declarations)) + "\nendmodule\n")
    tree = slang_json([*packages, str(probe), "--top", "tb_port_probe"],
                      out / "tb_port_probe.json", "tb_port_probe")
    widths = {member["name"]: member["type"] for member in tree["body"]["members"]
              if member.get("kind") in ("Variable", "Net")}
    instance = {}
    for port, signal in connections.items():
        if signal not in widths:
            sys.exit(f"gate_top: slang did not elaborate the declaration of {signal}")
        instance[port] = (signal, type_width(widths[signal], f"testbench signal {signal}"))
    return instance


def check_ports(netlist_ports, rtl_ports, instance):
    """Every mismatch between the netlist, the RTL and the testbench instance, as text."""
    problems = []
    for name in sorted(set(rtl_ports) | set(netlist_ports) | set(instance)):
        rtl = rtl_ports.get(name)
        gate = netlist_ports.get(name)
        tb = instance.get(name)
        if rtl is None:
            problems.append(f"{name}: not a port of the RTL")
        if gate is None:
            problems.append(f"{name}: not a port of the netlist")
        if tb is None:
            problems.append(f"{name}: not connected by the testbench")
        if rtl and gate and rtl != gate:
            problems.append(f"{name}: {gate[0]} of {gate[1]} bits in the netlist, "
                            f"{rtl[0]} of {rtl[1]} bits in the RTL")
        if gate and tb and gate[1] != tb[1]:
            problems.append(f"{name}: {gate[1]} bits in the netlist, testbench signal "
                            f"{tb[0]} has {tb[1]}")
    return problems


def reduced_testbench(tb_file, include_dirs, tests):
    """The testbench with every test other than the given ones taken out.

    A test keeps its dispatch line and the include file that defines its task.
    Returns the text and the names of the tests taken out.
    """
    lines = Path(tb_file).read_text().splitlines()
    dispatch = re.compile(r'^\s*"(\w+)":\s*(\w+)\s*\(.*\);\s*$')
    include = re.compile(r'^\s*`include\s+"([\w.]+\.svh)"')
    tasks = {match.group(1): match.group(2) for match in map(dispatch.match, lines) if match}

    # Include files and the tasks they define
    defined = {}
    for match in filter(None, map(include.match, lines)):
        paths = [Path(folder) / match.group(1) for folder in include_dirs]
        path = next((path for path in paths if path.is_file()), None)
        if path is None:
            sys.exit(f"gate_top: {match.group(1)} of {tb_file} is in no include folder")
        defined[match.group(1)] = (path, set(re.findall(r"^\s*task\s+automatic\s+(\w+)",
                                                        path.read_text(), re.M)))

    keep_files = set()
    for test in tests:
        if test not in tasks:
            sys.exit(f"gate_top: test {test} is not in the dispatch of {tb_file}")
        files = [name for name, (_, names) in defined.items() if tasks[test] in names]
        if not files:
            sys.exit(f"gate_top: no include file of {tb_file} defines {tasks[test]}")
        keep_files.update(files)
    for name in keep_files:
        if "u_dut." in defined[name][0].read_text():
            sys.exit(f"gate_top: {defined[name][0]} reads signals inside the top by name")

    kept = []
    removed = []
    for line in lines:
        match = dispatch.match(line)
        if match and match.group(1) not in tests:
            removed.append(match.group(1))
            continue
        match = include.match(line)
        if match and match.group(1) not in keep_files:
            continue
        kept.append(line)
    text = "\n".join(kept) + "\n"
    if "u_dut." in text:
        sys.exit(f"gate_top: {tb_file} reads signals inside the top by name")
    return text, removed


def write_reduced_testbench(tb_entries, tb_top, tests, out):
    # The file list of the testbench, with its top file replaced by a reduced copy
    include_dirs = [entry[len("+incdir+"):] for entry in tb_entries if entry.startswith("+incdir+")]
    text, removed = reduced_testbench(tb_top, include_dirs, tests)
    reduced = out / Path(tb_top).name
    reduced.write_text(f"// Written by scripts/gate_top.py from {tb_top} with only "
                       f"{' '.join(tests)}\n" + text)
    return [str(reduced) if entry == tb_top else entry for entry in tb_entries], removed


def flat(args):
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    netlist = Path(args.netlist)
    if not netlist.is_file():
        print(f"FAIL: gate-top: netlist {netlist} is missing, make synth writes it")
        return 1

    # Ports
    rtl_files = Path(args.rtl_list).read_text().split()
    packages = [name for name in rtl_files
                if name.endswith(".sv") and re.search(r"^package\s", Path(name).read_text(), re.M)]
    tb_entries = Path(args.tb_list).read_text().split()
    tb_top = testbench_file(tb_entries, args.tb_file, args.tb_list)
    gate = netlist_top_ports(netlist, args.top)
    rtl = rtl_top_ports(args.rtl_list, args.top, out)
    instance = testbench_instance(tb_top, args.top, packages, out)
    problems = check_ports(gate, rtl, instance)
    inputs = sum(width for direction, width in gate.values() if direction == "input")
    outputs = sum(width for direction, width in gate.values() if direction == "output")
    report = [f"{args.top}: {len(gate)} ports in the netlist ({inputs} input bits, "
              f"{outputs} output bits), {len(rtl)} in the RTL, {len(instance)} connected "
              "by the testbench"]
    report += [f"  {problem}" for problem in problems]
    report.append(f"FAIL: {args.top}: the netlist ports do not match" if problems else
                  f"PASS: {args.top}: netlist ports match the RTL and the testbench by name "
                  "and width")
    (out / "ports.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    if problems:
        return 1

    # Testbench with the netlist in place of the RTL
    #
    # Every bound checker looks inside a unit or inside the top, and the flat
    # netlist keeps neither, so all of them are left out. The RTL that stays
    # is the packages and interfaces that the testbench imports.
    module_files = [name for name in rtl_files if name.endswith((".sv", ".v"))
                    and re.search(r"^\s*module\s", Path(name).read_text(), re.M)]
    kept_rtl = [name for name in rtl_files if name not in module_files]
    checkers = Path(args.checker_list).read_text().split()
    tb, removed = write_reduced_testbench(tb_entries, tb_top, args.tests, out)
    (out / "gate_top.f").write_text("\n".join(kept_rtl + [str(netlist)] + tb) + "\n")
    print(f"gate_top: {netlist} in place of {len(module_files)} RTL files, "
          f"{len(checkers)} checkers left out, tests kept: {' '.join(args.tests)}, "
          f"{len(removed)} taken out")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="mode", required=True)
    build = sub.add_parser("prepare", help="write the netlist wrappers and the file list")
    build.add_argument("--rtl-list", required=True, help="RTL file list")
    build.add_argument("--checker-list", required=True, help="bound checker file list")
    build.add_argument("--netlists", required=True, help="folder of make synth-unit-<unit>")
    build.add_argument("--tb-list", required=True, help="testbench file list")
    build.add_argument("--tb-file", default="oxl_tb.sv", help="testbench file with the dispatch")
    build.add_argument("--tests", nargs="+", default=["smoke_rw"])
    build.add_argument("--out", required=True)
    build.add_argument("units", nargs="+")
    whole = sub.add_parser("flat", help="check the ports of a flat netlist of the top and "
                           "write the testbench file list around it")
    whole.add_argument("--netlist", required=True)
    whole.add_argument("--top", default="oxl_top")
    whole.add_argument("--rtl-list", required=True, help="RTL file list")
    whole.add_argument("--checker-list", required=True, help="bound checker file list")
    whole.add_argument("--tb-list", required=True, help="testbench file list")
    whole.add_argument("--tb-file", default="oxl_tb.sv", help="testbench file with the dispatch")
    whole.add_argument("--tests", nargs="+", default=["smoke_rw"])
    whole.add_argument("--out", required=True)
    args = parser.parse_args()
    return {"prepare": prepare, "flat": flat}[args.mode](args)


if __name__ == "__main__":
    sys.exit(main())
