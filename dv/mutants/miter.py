#!/usr/bin/env python3
# =============================================================================
# miter.py : equivalence harness of an original and a mutated unit
# =============================================================================

import argparse
import json
import re
import sys

RESET_FLOPS = {"$adff"}
PLAIN_FLOPS = {"$dff"}


def fail(message):
    sys.exit("miter.py: " + message)


def load(path, top):
    with open(path, encoding="utf-8") as handle:
        design = json.load(handle)
    if top not in design["modules"]:
        fail(f"module {top} missing from {path}")
    return design, design["modules"][top]


def register_names(module):
    """Name of every flop by the net its output drives, "_q" names first."""
    by_bits = {}
    ports = set(module["ports"])
    for name, net in sorted(module["netnames"].items(),
                            key=lambda item: (item[1]["hide_name"], not item[0].endswith("_q"),
                                              item[0] in ports, item[0])):
        by_bits.setdefault(tuple(net["bits"]), name)
    registers = {}
    for cell_name, cell in module["cells"].items():
        if cell["type"] not in RESET_FLOPS | PLAIN_FLOPS:
            if re.search(r"dff|latch|mem", cell["type"]):
                fail(f"flop {cell_name} of type {cell['type']} is not supported")
            continue
        name = by_bits.get(tuple(cell["connections"]["Q"]))
        if name is None:
            fail(f"flop {cell_name} drives no named net")
        registers[name] = cell_name
    return registers


def buffer(module, name, bits, first_bit):
    """Copy of bits on new nets, so that a port never aliases another."""
    width = len(bits)
    copy = list(range(first_bit, first_bit + width))
    module["cells"]["$buffer:" + name] = {
        "hide_name": 1, "type": "$pos",
        "parameters": {"A_SIGNED": f"{0:032b}", "A_WIDTH": f"{width:032b}",
                       "Y_WIDTH": f"{width:032b}"},
        "attributes": {},
        "port_directions": {"A": "input", "Y": "output"},
        "connections": {"A": bits, "Y": copy}}
    module["netnames"]["$copy:" + name] = {"hide_name": 1, "bits": copy, "attributes": {}}
    return copy


def last_bit(module):
    return max(bit for net in module["netnames"].values() for bit in net["bits"]
               if isinstance(bit, int))


def signal(prefix, name):
    return prefix + "_" + re.sub(r"[^A-Za-z0-9_]", "_", name)


def output(copy, name):
    return signal(copy + "_out", name)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gold", required=True)
    parser.add_argument("--gate", required=True)
    parser.add_argument("--gate-out", required=True)
    parser.add_argument("--harness", required=True)
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--free", default="")
    parser.add_argument("--invariant", default="")
    args = parser.parse_args()

    gold_design, gold = load(args.gold, "mutant_gold")
    gate_design, gate = load(args.gate, "mutant_gate")
    free = set(args.free.split())
    gold_registers = register_names(gold)
    gate_registers = register_names(gate)

    # Only the free registers may differ in reset value or kind
    problems = []
    for name in sorted(set(gold_registers) | set(gate_registers)):
        if name in free:
            continue
        if name not in gold_registers or name not in gate_registers:
            problems.append(f"register {name} is only in one copy")
            continue
        gold_cell = gold["cells"][gold_registers[name]]
        gate_cell = gate["cells"][gate_registers[name]]
        if gold_cell["type"] != gate_cell["type"] or \
                gold_cell["parameters"] != gate_cell["parameters"]:
            problems.append(f"register {name} differs between the copies")
    for name in free:
        if name not in gold_registers or name not in gate_registers:
            problems.append(f"free register {name} is not a register of both copies")
    ports = {name: port for name, port in gold["ports"].items()}
    for name, port in gate["ports"].items():
        if name not in ports or len(ports[name]["bits"]) != len(port["bits"]):
            problems.append(f"port {name} differs between the copies")
    if problems:
        fail("\n".join(problems))
    for name in (args.reset, args.clock):
        if ports.get(name, {}).get("direction") != "input":
            fail(f"no input {name}")

    # The mutated copy reads the original copy's registers, and its own next
    # state comes out, so every register but the free ones is held alike.
    next_bit = last_bit(gate) + 1
    cut = []
    for name, cell_name in sorted(gate_registers.items()):
        cell = gate["cells"][cell_name]
        width = len(cell["connections"]["Q"])
        if name in free:
            bits = buffer(gate, "reg:" + name, cell["connections"]["Q"], next_bit)
            next_bit += width
            gate["ports"]["reg:" + name] = {"direction": "output", "bits": bits}
            continue
        bits = buffer(gate, "next:" + name, cell["connections"]["D"], next_bit)
        next_bit += width
        gate["ports"]["state:" + name] = {"direction": "input", "bits": cell["connections"]["Q"]}
        gate["ports"]["next:" + name] = {"direction": "output", "bits": bits}
        del gate["cells"][cell_name]
        cut.append((name, width, cell["type"] in PLAIN_FLOPS))
    with open(args.gate_out, "w", encoding="utf-8") as handle:
        json.dump(gate_design, handle)

    # Registers are brought out of the original copy by name
    widths = {name: len(gold["cells"][cell]["connections"]["Q"])
              for name, cell in gold_registers.items()}
    next_bit = last_bit(gold) + 1
    for name, cell_name in gold_registers.items():
        bits = buffer(gold, "reg:" + name, gold["cells"][cell_name]["connections"]["Q"], next_bit)
        next_bit += len(bits)
        gold["ports"]["reg:" + name] = {"direction": "output", "bits": bits}
    with open(args.gold, "w", encoding="utf-8") as handle:
        json.dump(gold_design, handle)

    def rename(match):
        copy, name = match.group(1), match.group(2)
        select = ""
        if name not in widths and "[" in name:
            name, select = name[:name.rindex("[")], name[name.rindex("["):]
        if name not in widths:
            fail(f"invariant names {copy}.{name}, which is no register")
        if copy == "gate" and name not in free:
            copy = "gold"
        return signal(copy, name) + select

    invariant = re.sub(r"\b(gold|gate)\.([A-Za-z_][A-Za-z0-9_.$\[\]]*[A-Za-z0-9_$\]])", rename,
                       args.invariant)

    def vector(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    inputs = [name for name, port in ports.items() if port["direction"] == "input"]
    outputs = [name for name, port in ports.items() if port["direction"] == "output"]
    out = ["module mutant_proof ("]
    out.append(",\n".join(f"    input wire {vector(len(ports[name]['bits']))}{name}"
                          for name in inputs))
    out += [");", ""]
    for copy in ("gold", "gate"):
        for name in outputs:
            out.append(f"  wire {vector(len(ports[name]['bits']))}{output(copy, name)};")
    for name, width in widths.items():
        out.append(f"  wire {vector(width)}{signal('gold', name)};")
    for name in free:
        out.append(f"  wire {vector(widths[name])}{signal('gate', name)};")
    for name, width, _ in cut:
        out.append(f"  wire {vector(width)}{signal('next', name)};")
        out.append(f"  reg  {vector(width)}{signal('held', name)};")
    out.append("")

    connections = [f"      .{name}({name})" for name in inputs]
    connections += [f"      .{name}({output('gold', name)})" for name in outputs]
    connections += [f"      .\\reg:{name} ({signal('gold', name)})" for name in widths]
    out += ["  mutant_gold u_gold (", ",\n".join(connections), "  );", ""]
    connections = [f"      .{name}({name})" for name in inputs]
    connections += [f"      .{name}({output('gate', name)})" for name in outputs]
    connections += [f"      .\\reg:{name} ({signal('gate', name)})" for name in free]
    connections += [f"      .\\state:{name} ({signal('gold', name)})" for name, _, _ in cut]
    connections += [f"      .\\next:{name} ({signal('next', name)})" for name, _, _ in cut]
    out += ["  mutant_gate u_gate (", ",\n".join(connections), "  );", ""]

    # A plain flop takes its next value in every cycle, a reset flop only
    # when the reset was released in the cycle before.
    out.append("  reg released = 1'b0;")
    out.append(f"  always @(posedge {args.clock}) begin")
    out.append(f"    released <= {args.reset};")
    for name, _, _ in cut:
        out.append(f"    {signal('held', name)} <= {signal('next', name)};")
    out += ["  end", ""]

    out.append("  reg started = 1'b0;")
    out.append(f"  always @(posedge {args.clock}) started <= 1'b1;")
    out.append("")
    out.append(f"  initial assume (!{args.reset});")
    out.append("")
    out.append("  always @* begin")
    for name in outputs:
        out.append(f"    assert ({output('gold', name)} == {output('gate', name)});")
    for name, _, plain in cut:
        condition = "started" if plain else f"released && {args.reset}"
        out.append(f"    if ({condition}) assert ({signal('gold', name)} == {signal('held', name)});")
    if invariant:
        out.append(f"    assert ({invariant});")
    out += ["  end", "", "endmodule", ""]

    with open(args.harness, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out))


if __name__ == "__main__":
    main()
