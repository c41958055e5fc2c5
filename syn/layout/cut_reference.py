#!/usr/bin/env python3
"""usage: cut_reference.py PARTS TOP OUT_DIR REFERENCE.v NETLIST.v LADDER LIBERTY..

Cuts the word-level reference of a design and its synthesized netlist at the same registers into
the parts named in PARTS, so that each part can be checked on its own. Registers are named by
their source bits, as the register list of synthesis (LADDER) gives them.
"""

import os
import re
import sys

from cut_netlist import Netlist, bit_name, cone, drivers, escape, read_liberty, tokens


# The latch of a clock gate stays in every part that its clock reaches, so that each part keeps
# a single clock.
SEQUENTIAL = {"$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$aldff"}
OUTPUT_PINS = {"Y", "Q"}


# register list of synthesis: source bit, fate, instance, pin, polarity, detail

def read_ladder(path):
    sources = {}
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 6 or fields[1] not in ("kept", "merged", "removed"):
                continue
            source, fate, instance, pin, polarity, detail = fields
            sources[source] = (fate, instance, pin, polarity, detail)
    return sources


# reference: one flat module of word-level cells and assigns, each kept as written

class Reference:
    def __init__(self, path):
        with open(path) as handle:
            text = handle.read()
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        body = text[text.index("module"):text.index("endmodule")]
        statements = body.split(";")
        self.declarations = {}
        self.inputs = []
        self.outputs = []
        self.ranges = {}
        self.cells = []
        self.assigns = []
        for statement in statements[1:]:
            words = tokens(statement)
            if not words:
                continue
            kind = words[0]
            if kind in ("input", "output", "wire"):
                width = None
                decl = words[1:]
                if decl[0] == "[":
                    width = (int(decl[1]), int(decl[3]))
                    decl = decl[5:]
                name = bit_name(decl[0])
                if width is not None:
                    self.ranges[name] = width
                if kind == "input":
                    self.inputs.append(name)
                elif kind == "output":
                    self.outputs.append(name)
                else:
                    self.declarations[name] = statement.strip()
                continue
            if kind == "assign":
                equal = words.index("=")
                self.assigns.append((self.bits(words[1:equal]), self.bits(words[equal + 1:]),
                                     statement.strip()))
                continue
            self.cells.append(self.cell(words, statement.strip()))
        self.port_bits = {name: self.expand(name) for name in self.inputs + self.outputs}

    expand = Netlist.expand
    bits = Netlist.bits

    def cell(self, words, text):
        cell_type = bit_name(words[0])
        position = 1
        if words[position] == "(":
            depth = 0
            while True:
                if words[position] == "(":
                    depth += 1
                elif words[position] == ")":
                    depth -= 1
                    if depth == 0:
                        break
                position += 1
            position += 1
        pins = {}
        position += 2
        while position < len(words):
            if words[position] == ".":
                pin = words[position + 1]
                close = position + 3
                depth = 1
                while depth:
                    if words[close] == "(":
                        depth += 1
                    elif words[close] == ")":
                        depth -= 1
                    close += 1
                pins[pin] = self.bits(words[position + 3:close - 1])
                position = close
            else:
                position += 1
        return cell_type, pins, text


def part_lookup(parts):
    def part_of(register):
        best, length = "rest", -1
        for name, prefixes in parts:
            for prefix in prefixes:
                if register.startswith(prefix) and len(prefix) > length:
                    best, length = name, len(prefix)
        return best
    return part_of


def read_parts(path):
    parts = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if fields:
                parts.append((fields[0], fields[1:]))
    names = [name for name, _ in parts]
    for needed in ("ports", "rest"):
        if needed not in names:
            parts.append((needed, []))
    return parts


def port_name(kind, source):
    return escape(f"{kind}.{source}")


class Sources:
    """What each source bit of a register is in the netlist: a cell pin or a constant."""

    def __init__(self, ladder):
        self.ladder = ladder
        self.by_instance = {}
        for source, (fate, instance, pin, polarity, _) in ladder.items():
            if fate == "kept":
                self.by_instance[instance] = (source, pin, polarity)

    def kept_of(self, source):
        # the kept source bit that holds this one, and whether it is the complement
        fate, instance, pin, polarity, _ = self.ladder[source]
        if fate != "merged":
            return source, False
        other, _, other_polarity = self.by_instance[instance]
        return other, polarity != other_polarity

    def constant(self, source):
        fate, _, _, _, detail = self.ladder[source]
        if fate != "removed" or detail == "unused":
            return None
        value = detail.split()
        if len(value) != 2 or value[0] != "constant" or value[1] not in ("0", "1"):
            raise SystemExit(f"cut_reference: register bit {source} was removed as {detail}")
        return f"1'b{value[1]}"

    def reference_cut(self, source):
        # what a reader of the reference gets for a register of another part, and its port
        fate = self.ladder[source][0]
        if fate == "removed" and self.constant(source):
            return self.constant(source), None
        if fate != "merged":
            return port_name("cut", source), source
        kept, inverted = self.kept_of(source)
        return ("~" if inverted else "") + port_name("cut", kept), kept


def cut_reference(reference, part_of, sources, part, outputs):
    driver = {}
    for index, (cell_type, pins, _) in enumerate(reference.cells):
        for pin, bits in pins.items():
            if pin in OUTPUT_PINS:
                for bit in bits:
                    driver[bit] = index
    for index, (left, right, _) in enumerate(reference.assigns):
        for target, source in zip(left, right):
            driver.setdefault(target, ("=", index, source))

    start = []
    for name in outputs:
        start += reference.port_bits[name]
    kept = set()
    kept_assigns = set()
    cut_bits = {}
    register_cells = {}
    for index, (cell_type, pins, _) in enumerate(reference.cells):
        if cell_type in SEQUENTIAL:
            register_cells[index] = pins["Q"]
            if part_of(pins["Q"][0]) == part:
                kept.add(index)
                for pin, bits in pins.items():
                    if pin not in OUTPUT_PINS:
                        start += bits
    stack = list(start)
    seen = set()
    while stack:
        bit = stack.pop()
        if bit in seen or bit.startswith("1'b"):
            continue
        seen.add(bit)
        source = driver.get(bit)
        if source is None:
            continue
        if isinstance(source, tuple):
            if source[1] in kept_assigns:
                continue
            kept_assigns.add(source[1])
            stack += reference.assigns[source[1]][1]
            continue
        if source in kept:
            continue
        if source in register_cells:
            cut_bits[bit] = sources.reference_cut(bit)
            continue
        kept.add(source)
        for pin, bits in reference.cells[source][1].items():
            if pin not in OUTPUT_PINS:
                stack += bits
    return kept, kept_assigns, cut_bits


def wire_of(reference, bit):
    if bit in reference.declarations or bit in reference.port_bits:
        return bit
    return re.sub(r"\[\d+\]$", "", bit)


def reference_net(reference, bit):
    match = re.fullmatch(r"(.*)\[(\d+)\]", bit)
    if match and match.group(1) in reference.ranges:
        return f"{escape(match.group(1))}[{match.group(2)}]"
    return escape(bit)


def netlist_net(netlist, bit, port_ranges):
    if bit.startswith("1'b"):
        return bit
    match = re.fullmatch(r"(.*)\[(\d+)\]", bit)
    if match and match.group(1) in port_ranges:
        return f"{escape(match.group(1))}[{match.group(2)}]"
    return escape(bit)


def header(top, inputs, outputs, ranges, cut_ports, observed):
    lines = [f"module {top} ("]
    ports = [escape(name) for name in inputs + outputs]
    ports += [port_name("cut", source) for source in cut_ports]
    ports += [port_name("obs", source) for source in observed]
    lines.append("  " + ",\n  ".join(ports) + ");")
    for kind, names in (("input", inputs), ("output", outputs)):
        for name in names:
            width = ranges.get(name)
            lines.append(f"  {kind} {'[%d:%d] ' % width if width else ''}{escape(name)};")
    lines += [f"  input {port_name('cut', source)};" for source in cut_ports]
    lines += [f"  output {port_name('obs', source)};" for source in observed]
    return lines


def main():
    parts_file, top, out_dir, reference_path, netlist_path, ladder_path = sys.argv[1:7]
    cells = {}
    for path in sys.argv[7:]:
        read_liberty(path, cells)
    for cell in cells.values():
        if cell.get("latch"):
            cell["seq"] = False
    reference = Reference(reference_path)
    netlist = Netlist(netlist_path, top, cells)
    sources = Sources(read_ladder(ladder_path))
    parts = read_parts(parts_file)
    part_of = part_lookup(parts)

    # every register of the netlist must be a kept source bit of the list
    net_registers = {}
    for name, (cell_type, _) in netlist.instances.items():
        if cells[cell_type]["seq"]:
            if name not in sources.by_instance:
                raise SystemExit(f"cut_reference: register {name} is not in the register list")
            net_registers[name] = sources.by_instance[name]

    reference_bits = []
    for cell_type, pins, _ in reference.cells:
        if cell_type in SEQUENTIAL:
            if len({part_of(bit) for bit in pins["Q"]}) > 1:
                raise SystemExit(f"cut_reference: register {pins['Q'][0]} lies in several parts")
            reference_bits += pins["Q"]
    missing = [bit for bit in reference_bits if bit not in sources.ladder]
    for bit in missing[:20]:
        print(f"cut_reference: register bit {bit} of the reference is not in the register list")
    if missing:
        raise SystemExit(1)

    net_driver = drivers(netlist, cells)
    os.makedirs(out_dir, exist_ok=True)
    summary = []
    for name, _ in parts:
        outputs = netlist.outputs if name == "ports" else []
        own_bits = [bit for bit in reference_bits if part_of(bit) == name]
        observed = sorted(bit for bit in own_bits if sources.ladder[bit][4] != "unused")
        if not own_bits and not outputs:
            continue

        # reference side
        kept, kept_assigns, cut_bits = cut_reference(reference, part_of, sources, name, outputs)

        # netlist side: the registers kept for the part's source bits
        members = {instance for instance, (source, _, _) in net_registers.items() if part_of(source) == name}
        start = []
        for instance in members:
            cell_type, pins = netlist.instances[instance]
            for pin, bits in pins.items():
                if cells[cell_type]["pins"].get(pin) == "input":
                    start += bits
        for port in outputs:
            start += netlist.port_bits[port]
        observe = {}
        for bit in observed:
            fate, instance, pin, polarity, _ = sources.ladder[bit]
            if fate == "removed":
                observe[bit] = sources.constant(bit)
                continue
            net = netlist.instances[instance][1][pin][0]
            start.append(net)
            observe[bit] = (net, polarity == "inverted")
        net_cuts = {}
        net_kept, net_assigns = cone(netlist, cells, net_driver, start, net_cuts)
        for instance in members:
            cell_type, pins = netlist.instances[instance]
            for pin, bits in pins.items():
                if cells[cell_type]["pins"].get(pin) == "output":
                    for bit in bits:
                        net_cuts.pop(bit, None)
        net_kept |= members
        net_cut_ports = {}
        for bit, label in net_cuts.items():
            instance, pin = label.split(".", 1)[1].rsplit(".", 1)
            source, kept_pin, polarity = net_registers[instance]
            if pin != kept_pin:
                raise SystemExit(f"cut_reference: pin {pin} of {instance} is read, the list has {kept_pin}")
            net_cut_ports[bit] = (source, polarity == "inverted")

        cut_ports = {source for source, _ in net_cut_ports.values()}
        cut_ports |= {source for _, source in cut_bits.values() if source}
        cut_ports = sorted(cut_ports)

        # reference part
        lines = header(top, reference.inputs, outputs, reference.ranges, cut_ports, observed)
        port_names = set(reference.inputs + outputs)
        used = set()
        body = []
        for index in sorted(kept):
            cell_type, pins, text = reference.cells[index]
            for bits in pins.values():
                used.update(wire_of(reference, bit) for bit in bits)
            body.append("  " + text + " ;")
        for index in sorted(kept_assigns):
            left, right, text = reference.assigns[index]
            for bit in left + right:
                used.add(wire_of(reference, bit))
            body.append("  " + text + " ;")
        for bit, (expression, _) in sorted(cut_bits.items()):
            used.add(wire_of(reference, bit))
            body.append(f"  assign {reference_net(reference, bit)} = {expression};")
        for bit in observed:
            used.add(wire_of(reference, bit))
            body.append(f"  assign {port_name('obs', bit)} = {reference_net(reference, bit)};")
        for wire in sorted(used - port_names):
            if wire in reference.declarations:
                lines.append("  " + reference.declarations[wire] + " ;")
            elif wire in reference.outputs:
                width = reference.ranges.get(wire)
                lines.append(f"  wire {'[%d:%d] ' % width if width else ''}{escape(wire)};")
        lines += body
        lines.append("endmodule")
        with open(os.path.join(out_dir, f"{name}.golden.v"), "w") as handle:
            handle.write("\n".join(lines) + "\n")

        # netlist part
        port_ranges = {port: netlist.ranges[port] for port in netlist.inputs + outputs if port in netlist.ranges}
        lines = header(top, netlist.inputs, outputs, netlist.ranges, cut_ports, observed)
        wires = set()
        body = []
        for instance in sorted(net_kept):
            cell_type, pins = netlist.instances[instance]
            connections = []
            for pin, bits in pins.items():
                if pin not in cells[cell_type]["pins"]:
                    continue
                wires.update(bits)
                text = ", ".join(netlist_net(netlist, bit, port_ranges) for bit in bits)
                connections.append(f".{pin}({{{text}}})" if len(bits) > 1 else f".{pin}({text})")
            body.append(f"  {cell_type} {escape(instance)} ({', '.join(connections)});")
        for bit, source in sorted(net_assigns.items()):
            wires.update((bit, source))
            body.append(f"  assign {netlist_net(netlist, bit, port_ranges)} = {netlist_net(netlist, source, port_ranges)};")
        for bit, (source, inverted) in sorted(net_cut_ports.items()):
            wires.add(bit)
            body.append(f"  assign {netlist_net(netlist, bit, port_ranges)} = "
                        f"{'~' if inverted else ''}{port_name('cut', source)};")
        for bit in observed:
            value = observe[bit]
            if isinstance(value, str):
                body.append(f"  assign {port_name('obs', bit)} = {value};")
            else:
                net, inverted = value
                wires.add(net)
                body.append(f"  assign {port_name('obs', bit)} = {'~' if inverted else ''}"
                            f"{netlist_net(netlist, net, port_ranges)};")
        port_bits = set()
        for port in netlist.inputs + outputs:
            port_bits.update(netlist.port_bits[port])
        for bit in sorted(wires - port_bits):
            if not bit.startswith("1'b"):
                lines.append(f"  wire {escape(bit)};")
        lines += body
        lines.append("endmodule")
        with open(os.path.join(out_dir, f"{name}.candidate.v"), "w") as handle:
            handle.write("\n".join(lines) + "\n")

        summary.append(f"{name} {len(own_bits)} {len(cut_ports)}")
        print(summary[-1], flush=True)
    with open(os.path.join(out_dir, "parts.txt"), "w") as handle:
        handle.write("\n".join(summary) + "\n")


if __name__ == "__main__":
    main()
