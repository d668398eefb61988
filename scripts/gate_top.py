#!/usr/bin/env python3
"""Put synthesized unit netlists in place of their RTL under the top level, and check reset."""

import argparse
import re
import sys
from pathlib import Path

RESET_CYCLES = 16
CHECK_CYCLES = 2000

# Top outputs that carry data and no control; the write-data pipeline has no reset
DATA_OUTPUTS = {"s_axi_rdata", "prdata", "phy_wr_data"}

# AXI payload that the protocol reads only with its valid, so it is compared
# only in cycles where that valid is set
QUALIFIED = {"s_axi_bid": "s_axi_bvalid", "s_axi_bresp": "s_axi_bvalid",
             "s_axi_rid": "s_axi_rvalid", "s_axi_rresp": "s_axi_rvalid",
             "s_axi_rlast": "s_axi_rvalid"}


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


def top_ports(top_file):
    """Flat ports of oxl_top as (direction, range, name), range as written in the RTL."""
    text = Path(top_file).read_text()
    ports = re.findall(r"^\s*(input|output)\s+logic\s*(\[[^\]]+\])?\s*(\w+)\s*,?\s*$", text, re.M)
    if not ports:
        sys.exit(f"gate_top: no ports found in {top_file}")
    return ports


def reset_bench(ports):
    """Reset oxl_top and print every control output in each cycle after reset.

    Inputs come from a fixed xorshift sequence and not from $urandom, so runs
    with other random initial values see exactly the same stimulus.
    """
    names = {name for _, _, name in ports}
    for needed in ("clk", "rst_n", "phy_init_done"):
        if needed not in names:
            sys.exit(f"gate_top: oxl_top has no {needed} port")
    lines = ["// Reset check of oxl_top, written by scripts/gate_top.py", "module gate_reset_top;",
             "  import oxl_pkg::*;", ""]
    for _, width, name in ports:
        lines.append(f"  logic {width} {name};" if width else f"  logic {name};")
    lines += ["", "  oxl_top dut (.*);", "", "  logic [63:0] state = 64'h9E37_79B9_7F4A_7C15;", "",
              "  function automatic logic [63:0] step(input logic [63:0] value);",
              "    logic [63:0] next;", "    next = value ^ (value << 13);",
              "    next = next ^ (next >> 7);", "    return next ^ (next << 17);", "  endfunction",
              "", "  task automatic drive(input bit in_reset);"]
    for direction, width, name in ports:
        if direction != "input" or name in ("clk", "rst_n"):
            continue
        lines.append("    state = step(state);")
        lines.append(f"    {name} = {{$bits({name}) / 64 + 1 {{state}}}};")
    # After reset the buses stay idle and the PHY is initialized, so the
    # controller runs its recovery
    lines += ["    if (!in_reset) begin"]
    for name in ("s_axi_awvalid", "s_axi_wvalid", "s_axi_arvalid", "psel", "penable",
                 "phy_rd_valid"):
        if name in names:
            lines.append(f"      {name} = 1'b0;")
    lines += ["      phy_init_done = 1'b1;", "    end", "  endtask", ""]
    control = [name for direction, _, name in ports
               if direction == "output" and name not in DATA_OUTPUTS]
    fields = " ".join(f"{name}=%h" for name in control)
    lines += ["  initial begin", "    clk = 1'b0;", "    rst_n = 1'b0;",
              f"    for (int cycle = 0; cycle < {RESET_CYCLES}; cycle++) begin",
              "      drive(1'b1);", "      #1 clk = 1'b1;", "      #1 clk = 1'b0;", "    end",
              "    rst_n = 1'b1;",
              f"    for (int cycle = 0; cycle < {CHECK_CYCLES}; cycle++) begin",
              "      drive(1'b0);", "      #1 clk = 1'b1;", "      #1 clk = 1'b0;",
              f"      $display(\"cycle %0d {fields}\", cycle, {', '.join(control)});", "    end",
              f"    $display(\"reset check done, {len(control)} control outputs, "
              f"{CHECK_CYCLES} cycles\");", "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines)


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
    (out / "gate_top.f").write_text("\n".join(rtl + checkers + files) + "\n")
    (out / "gate_reset_top.sv").write_text(reset_bench(top_ports("rtl/oxl_top.sv")))
    (out / "gate_reset.f").write_text("\n".join(rtl + files + [str(out / "gate_reset_top.sv")])
                                      + "\n")
    left_out = sorted(set(Path(args.checker_list).read_text().split()) - set(checkers))
    print(f"gate_top: {' '.join(args.units)} from their netlists, checkers left out: "
          f"{' '.join(left_out)}")
    return 0


def read_run(log):
    cycles = {}
    done = False
    for line in Path(log).read_text().splitlines():
        if line.startswith("cycle "):
            fields = line.split()
            cycles[int(fields[1])] = dict(field.split("=", 1) for field in fields[2:])
        elif line.startswith("reset check done"):
            done = True
    if not done or len(cycles) != CHECK_CYCLES:
        return None
    return cycles


def compare(args):
    """An output that differs between runs from other initial values is not set by reset."""
    runs = {}
    for log in args.logs:
        cycles = read_run(log)
        if cycles is None:
            print(f"FAIL: reset check: {log} did not finish")
            return 1
        runs[log] = cycles
    first_log, first = next(iter(runs.items()))
    unknown = {}
    held = {}
    for log, cycles in runs.items():
        for cycle in range(CHECK_CYCLES):
            for name, value in first[cycle].items():
                if cycles[cycle].get(name) == value:
                    continue
                valid = QUALIFIED.get(name)
                if valid and first[cycle][valid] == "0" and cycles[cycle][valid] == "0":
                    held.setdefault(name, (cycle, log))
                else:
                    unknown.setdefault(name, (cycle, log))
    outputs = len(first[0])
    print(f"reset check: {outputs} control outputs of oxl_top, {CHECK_CYCLES} cycles after "
          f"reset, {len(runs)} runs from other random initial values")
    for name, (cycle, log) in sorted(held.items()):
        print(f"  {name} differs from {first_log} in {log} while {QUALIFIED[name]} is low, "
              f"first at cycle {cycle} (not counted)")
    for name, (cycle, log) in sorted(unknown.items()):
        print(f"  {name} differs from {first_log} in {log}, first at cycle {cycle}")
    if unknown:
        print("FAIL: reset check: control outputs of oxl_top depend on the state before reset")
        return 1
    print("PASS: reset check: every control output of oxl_top is set by reset")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="mode", required=True)
    build = sub.add_parser("prepare", help="write the netlist wrappers, file lists and reset bench")
    build.add_argument("--rtl-list", required=True, help="RTL file list")
    build.add_argument("--checker-list", required=True, help="bound checker file list")
    build.add_argument("--netlists", required=True, help="folder of make synth-unit-<unit>")
    build.add_argument("--out", required=True)
    build.add_argument("units", nargs="+")
    check = sub.add_parser("compare", help="compare reset runs from other initial values")
    check.add_argument("logs", nargs="+")
    args = parser.parse_args()
    if args.mode == "compare" and len(args.logs) < 2:
        sys.exit("gate_top: compare needs at least two runs")
    return prepare(args) if args.mode == "prepare" else compare(args)


if __name__ == "__main__":
    sys.exit(main())
