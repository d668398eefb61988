#!/usr/bin/env python3
"""Reset a synthesized netlist from unknown state in Icarus and check that its outputs become known."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

RESET_CYCLES = 8
CHECK_CYCLES = 32
SEED = 1


def read_ports(netlist, top):
    """Ports of the top module in netlist order, as (direction, width, name)."""
    text = Path(netlist).read_text()
    start = re.search(rf"^module\s+\\?{re.escape(top)}\s*\(", text, re.M)
    if not start:
        sys.exit(f"gate_reset: no module {top} in {netlist}")
    end = text.find("endmodule", start.end())
    body = text[start.end():end]
    ports = []
    declaration = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;",
                             re.M)
    for match in declaration.finditer(body):
        direction, high, low, name = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        if high is not None and int(low) != 0:
            sys.exit(f"gate_reset: {name} does not start at bit 0")
        ports.append((direction, width, name))
    if not ports:
        sys.exit(f"gate_reset: no ports found for {top}")
    return ports


# Tracing of unknown outputs
#
# A trace lists, for each unknown control output, the unknown flops and macros
# that reach it through logic alone, by the RTL line in their src attribute,
# and then the unknown state that reaches those in turn.


def expand(expression, widths):
    """Bits of a netlist expression, most significant first."""
    token = re.compile(r"\s*(?:([{},])|(\d+)'[bhdo][0-9a-fA-FxXzZ_]+|(\\\S+|[A-Za-z_][\w$]*)\s*"
                       r"(?:\[(\d+)(?::(\d+))?\])?)")
    bits = []
    position = 0
    expression = expression.strip()
    while position < len(expression):
        match = token.match(expression, position)
        if not match or match.end() == position:
            sys.exit(f"gate_reset: cannot read netlist expression '{expression[position:][:60]}'")
        position = match.end()
        punctuation, size, name, high, low = match.groups()
        if punctuation:
            continue
        if size:
            bits += ["constant"] * int(size)
            continue
        name = name.lstrip("\\")
        if high is None and name not in widths:
            bits.append(name)
            continue
        first, last = (int(high), int(low if low is not None else high)) if high is not None \
            else widths[name]
        step = -1 if first >= last else 1
        bits += [f"{name}[{index}]" for index in range(first, last + step, step)]
    return bits


def read_models(models):
    """Output pins of every cell and macro model, and the models that hold state."""
    outputs = {}
    state = set()
    for model in models:
        text = Path(model).read_text(errors="replace")
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.S)
        for match in re.finditer(r"^\s*module\s+(\w+)(.*?)^\s*endmodule", text, re.M | re.S):
            name, body = match.groups()
            pins = set()
            for names in re.findall(r"\boutput\s+(?:reg\s+)?(?:\[[^\]]*\]\s*)?"
                                    r"(\w+(?:\s*,\s*(?!input\b|output\b|inout\b)\w+)*)", body):
                pins.update(re.split(r"\s*,\s*", names))
            outputs[name] = pins
            if re.search(r"\b(?:always|reg)\b", body):
                state.add(name)
    return outputs, state


def read_netlist(netlist, top, models):
    """Driver of every bit of the top module as (instance, cell, source, input bits)."""
    text = Path(netlist).read_text()
    start = re.search(rf"^module\s+\\?{re.escape(top)}\s*\(", text, re.M)
    body = text[start.end():text.find("\nendmodule", start.end())]
    widths = {name.lstrip("\\"): (int(high), int(low)) for high, low, name in re.findall(
        r"^\s*(?:wire|input|output)\s+\[(\d+):(\d+)\]\s+(\\\S+|\w+)\s*;", body, re.M)}
    outputs, state = read_models(models)
    drivers = {}
    instances = {}
    cell = re.compile(r"(?:\(\*\s*src\s*=\s*\"([^\"]*)\"\s*\*\)\s*)?^\s*(\w+)\s+(\\\S+|\w+)\s*"
                      r"\((.*?)\n\s*\);", re.M | re.S)
    for match in cell.finditer(body):
        source, kind, instance, pins = match.groups()
        instance = instance.lstrip("\\")
        if kind not in outputs:
            continue
        connections = dict(re.findall(r"\.(\w+)\s*\(([^()]*)\)", pins))
        inputs = [bit for pin, expression in connections.items() if pin not in outputs[kind]
                  for bit in expand(expression, widths)]
        driven = [pin for pin in outputs[kind] if pin in connections]
        entry = (instance, kind, source or "no source", inputs)
        for pin in driven:
            for bit in expand(connections[pin], widths):
                drivers[bit] = entry
        if kind in state:
            instances[instance] = (source or "no source", driven, inputs)
    for left, right in re.findall(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;", body, re.M):
        for bit, source in zip(expand(left, widths), expand(right, widths)):
            drivers[bit] = ("assign", "assign", "", [source])
    return drivers, instances, widths


def state_cone(bits, drivers, instances):
    """Flops and macros that reach the bits through logic alone."""
    found = set()
    seen = set()
    stack = list(bits)
    while stack:
        bit = stack.pop()
        if bit in seen or bit not in drivers:
            continue
        seen.add(bit)
        instance, _, _, inputs = drivers[bit]
        if instance in instances:
            found.add(instance)
        else:
            stack += inputs
    return found


def by_source(names, instances):
    counts = {}
    for name in names:
        source = instances[name][0]
        counts[source] = counts.get(source, 0) + 1
    return ", ".join(f"{source} ({count} bits)" for source, count in
                     sorted(counts.items(), key=lambda item: -item[1]))


def trace(first_bits, unknown_state, drivers, instances):
    """Unknown state behind the first unknown bit of each output, in the cycle of that bit."""
    lines = []
    for _, (cycle, bit) in sorted(first_bits.items()):
        if bit not in drivers:
            lines.append(f"  {bit} is driven by no cell")
            continue
        unknown = unknown_state.get(cycle, set())
        reaching = sorted(state_cone([bit], drivers, instances) & unknown)
        lines.append(f"  {bit} at cycle {cycle} is reached by {len(reaching)} unknown flops or "
                     f"macros: {by_source(reaching, instances) or 'none'}")
        feeding = set()
        for name in reaching:
            feeding |= state_cone(instances[name][2], drivers, instances) & unknown
        feeding -= set(reaching)
        if feeding:
            lines.append(f"    which are fed by {len(feeding)} further unknown ones: "
                         f"{by_source(feeding, instances)}")
    return lines


def testbench(top, ports, data, qualified, instances=None):
    inputs = [port for port in ports if port[0] == "input" and port[2] not in ("clk", "rst_n")]
    outputs = [port for port in ports if port[0] == "output"]
    names = {port[2] for port in ports}
    if "clk" not in names:
        sys.exit(f"gate_reset: {top} has no clk port")
    output_names = {port[2].lstrip("\\") for port in outputs}
    for name in list(data) + list(qualified) + list(qualified.values()):
        if name not in output_names:
            sys.exit(f"gate_reset: {name} is not an output of {top}")
    index_of = {name.lstrip("\\"): index for index, (_, _, name) in enumerate(outputs)}
    for valid in qualified.values():
        if outputs[index_of[valid]][1] != 1:
            sys.exit(f"gate_reset: {valid} is not a single bit")
    lines = ["`timescale 1ns / 10ps", "module gate_reset_tb;", "  reg clk = 1'b0;",
             "  reg rst_n = 1'b0;", "  integer seed = %d;" % SEED, "  integer cycle;",
             "  integer unknown_bits;", "  integer data_bits;", "  integer dumped = 0;"]
    for index, (_, width, _) in enumerate(inputs):
        lines.append(f"  reg [{width - 1}:0] in_{index};")
    for index, (_, width, _) in enumerate(outputs):
        lines.append(f"  wire [{width - 1}:0] out_{index};")
    lines.append(f"  {top} dut (")
    # oxl_map holds no state and has no reset
    connections = ["    .clk(clk)"] + (["    .rst_n(rst_n)"] if "rst_n" in names else [])
    connections += [f"    .{name} (in_{index})" for index, (_, _, name) in enumerate(inputs)]
    connections += [f"    .{name} (out_{index})" for index, (_, _, name) in enumerate(outputs)]
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("  always #1 clk = ~clk;")

    # Random known inputs, changed away from the rising edge
    lines.append("  task drive;")
    lines.append("    begin")
    for index, (_, width, _) in enumerate(inputs):
        words = ", ".join(["$random(seed)"] * ((width + 31) // 32))
        lines.append(f"      in_{index} = {{{words}}};")
    lines.append("    end")
    lines.append("  endtask")

    # Unknown output bits, sampled just before the rising edge
    lines.append("  task check;")
    lines.append("    integer bit_index;")
    lines.append("    begin")
    for index, (_, width, name) in enumerate(outputs):
        clean = name.lstrip("\\")
        kind, counter = ("data", "data_bits") if clean in data else ("unknown", "unknown_bits")
        guard = ""
        if clean in qualified:
            guard = f"if (out_{index_of[qualified[clean]]} === 1'b1) "
        lines.append(f"      {guard}for (bit_index = 0; bit_index < {width}; bit_index = bit_index + 1)")
        lines.append(f"        if (out_{index}[bit_index] !== 1'b0 && out_{index}[bit_index] !== 1'b1) begin")
        lines.append(f"          $display(\"{kind} %0d {clean}[%0d]\", cycle, bit_index);")
        lines.append(f"          {counter} = {counter} + 1;")
        lines.append("        end")
    lines.append("    end")
    lines.append("  endtask")

    # Unknown flops and macros, listed in every cycle with an unknown output
    lines.append("  task dump_state;")
    lines.append("    begin")
    for instance, (_, pins, _) in sorted((instances or {}).items()):
        for pin in pins:
            lines.append(f"      if (^dut.\\{instance} .{pin} === 1'bx) "
                         f"$display(\"xstate %0d {instance}\", cycle);")
    lines.append("    end")
    lines.append("  endtask")

    lines.append("  initial begin")
    lines.append("    unknown_bits = 0;")
    lines.append("    data_bits = 0;")
    lines.append(f"    for (cycle = 0; cycle < {RESET_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      drive;")
    lines.append("      @(posedge clk);")
    lines.append("      #0.5;")
    lines.append("    end")
    lines.append("    rst_n = 1'b1;")
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      drive;")
    lines.append("      #1 check;")
    if instances:
        lines.append("      if (unknown_bits != dumped) dump_state;")
        lines.append("      dumped = unknown_bits;")
    lines.append("      @(posedge clk);")
    lines.append("      #0.5;")
    lines.append("    end")
    lines.append(f"    $display(\"checked %0d outputs of {top} for {CHECK_CYCLES} cycles, "
                 "%0d unknown bit samples, %0d in data outputs\", "
                 f"{len(outputs) - len(data)}, unknown_bits, data_bits);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--models", nargs="+", required=True, help="cell and macro models")
    parser.add_argument("--out", required=True, help="work folder")
    parser.add_argument("--data", nargs="+", default=[],
                        help="outputs that carry data, reported but not counted")
    parser.add_argument("--qualify", nargs="+", default=[], metavar="PAYLOAD=VALID",
                        help="payload outputs checked only in cycles where their valid is 1")
    parser.add_argument("--trace", action="store_true",
                        help="trace unknown outputs back to the flops and macros that reach them")
    parser.add_argument("--no-specify", action="store_true",
                        help="ignore specify blocks, for flop models that need no timing-check nets")
    args = parser.parse_args()

    qualified = {}
    for pair in args.qualify:
        payload, _, valid = pair.partition("=")
        if not payload or not valid:
            sys.exit(f"gate_reset: --qualify takes PAYLOAD=VALID, not {pair}")
        qualified[payload] = valid
    if not Path(args.netlist).is_file():
        print(f"FAIL: {args.top}: netlist {args.netlist} is missing")
        return 1

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    bench = out / "gate_reset_tb.v"
    ports = read_ports(args.netlist, args.top)
    # The netlist is read again for the trace, so that its driver table is not
    # held while Icarus runs
    instances = {}
    if args.trace:
        _, instances, _ = read_netlist(args.netlist, args.top, args.models)
    bench.write_text(testbench(args.top, ports, set(args.data), qualified, instances))

    # Icarus needs -gspecify to turn the delayed timing-check nets of the
    # PDK flop models into copies of their inputs, or every flop stays unknown.
    compiled = out / "gate_reset.vvp"
    compiled.unlink(missing_ok=True)
    specify = [] if args.no_specify else ["-gspecify"]
    build = subprocess.run(["iverilog", *specify, "-o", str(compiled), "-s", "gate_reset_tb",
                            str(bench), args.netlist, *args.models],
                           capture_output=True, text=True)
    (out / "iverilog.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0 or not compiled.is_file():
        print(build.stderr[-3000:])
        print(f"FAIL: {args.top}: the netlist did not compile in Icarus")
        return 1

    run = subprocess.run(["vvp", "-n", str(compiled)], capture_output=True, text=True)
    (out / "vvp.log").write_text(run.stdout + run.stderr)
    summary = re.search(r"^checked (\d+) outputs of \S+ for (\d+) cycles, (\d+) unknown bit "
                        r"samples, (\d+) in data outputs$", run.stdout, re.M)
    if run.returncode != 0 or not summary:
        print(run.stdout[-3000:] + run.stderr[-3000:])
        print(f"FAIL: {args.top}: the simulation did not finish")
        return 1
    first = {}
    first_data = {}
    samples = {"unknown": 0, "data": 0}
    for line in run.stdout.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] in samples:
            samples[fields[0]] += 1
            table = first if fields[0] == "unknown" else first_data
            table.setdefault(re.sub(r"\[\d+\]$", "", fields[2]), int(fields[1]))
    if (samples["unknown"], samples["data"]) != (int(summary.group(3)), int(summary.group(4))):
        print(f"FAIL: {args.top}: the unknown bits listed do not add up to the counts")
        return 1
    print(f"{args.top}: {summary.group(1)} checked outputs, {summary.group(2)} cycles after "
          f"reset, {summary.group(3)} unknown bit samples")
    for name, valid in sorted(qualified.items()):
        print(f"  {name} checked only while {valid} is 1")
    for name, cycle in sorted(first_data.items()):
        print(f"  {name} unknown, first at cycle {cycle} (data output, not counted)")
    for name, cycle in sorted(first.items()):
        print(f"  {name} unknown, first at cycle {cycle}")
    if first and args.trace:
        drivers, instances, _ = read_netlist(args.netlist, args.top, args.models)
        width = {port[2].lstrip("\\"): port[1] for port in ports}
        first_bits = {}
        unknown_state = {}
        for line in run.stdout.splitlines():
            fields = line.split()
            if len(fields) == 3 and fields[0] == "unknown":
                name = re.sub(r"\[\d+\]$", "", fields[2])
                first_bits.setdefault(name, (int(fields[1]),
                                             name if width[name] == 1 else fields[2]))
            elif len(fields) == 3 and fields[0] == "xstate":
                unknown_state.setdefault(int(fields[1]), set()).add(fields[2])
        for line in trace(first_bits, unknown_state, drivers, instances):
            print(line)
    if first or int(summary.group(3)) != 0:
        print(f"FAIL: {args.top}: checked outputs are unknown after reset")
        return 1
    print(f"PASS: {args.top}: every checked output is known after reset")
    return 0


if __name__ == "__main__":
    sys.exit(main())
