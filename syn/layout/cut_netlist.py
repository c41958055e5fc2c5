#!/usr/bin/env python3
"""usage: cut_netlist.py PARTS TOP OUT_DIR GOLDEN.v CANDIDATE.v LIBERTY..

Cuts two flat netlists of one design at the same registers into the parts named in PARTS, so
that each part can be checked on its own with registers paired by name.
"""

import gzip
import os
import re
import sys


# liberty: pin directions, sequential cells

def read_liberty(path, cells):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = handle.read()

    depth = 0
    cell = None
    cell_depth = 0
    pin = None
    pin_depth = 0
    for match in re.finditer(r"(\{)|(\})|\b(cell|pin|bus|ff|latch|memory|statetable)\s*\(\s*\"?([^)\"]*)\"?\s*\)|\bdirection\s*:\s*(\w+)", text):
        if match.group(1):
            depth += 1
        elif match.group(2):
            depth -= 1
            if pin is not None and depth < pin_depth:
                pin = None
            if cell is not None and depth < cell_depth:
                cell = None
        elif match.group(3):
            kind, name = match.group(3), match.group(4).strip()
            if kind == "cell":
                cell = name
                cell_depth = depth + 1
                cells[cell] = {"pins": {}, "seq": False}
            elif cell is None:
                continue
            elif kind in ("pin", "bus"):
                pin = name
                pin_depth = depth + 1
            else:
                cells[cell]["seq"] = True
                cells[cell]["latch"] = cells[cell].get("latch", False) or kind == "latch"
        elif match.group(5) and cell is not None and pin is not None:
            cells[cell]["pins"][pin] = match.group(5)

    # a clock gate keeps its state on an internal pin
    for cell in cells.values():
        if "internal" in cell["pins"].values():
            cell["seq"] = True


# verilog: one flat module of cell instances and assigns

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bBhHdD][0-9a-fA-FxXzZ_]+|\d+|[()\[\]{},;.:=]")


def tokens(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    return TOKEN.findall(text)


def bit_name(name):
    return name[1:] if name.startswith("\\") else name


class Netlist:
    def __init__(self, path, top, cells):
        with open(path) as handle:
            words = tokens(handle.read())
        self.inputs = []
        self.outputs = []
        self.ranges = {}
        self.instances = {}
        self.assigns = []
        position = 0
        in_top = False
        while position < len(words):
            word = words[position]
            if word == "module":
                in_top = bit_name(words[position + 1]) == top
                position = words.index(";", position) + 1
                continue
            if not in_top:
                position += 1
                continue
            if word == "endmodule":
                break
            if word in ("input", "output", "wire", "inout"):
                end = words.index(";", position)
                decl = words[position + 1:end]
                width = None
                if decl and decl[0] == "[":
                    width = (int(decl[1]), int(decl[3]))
                    decl = decl[5:]
                for name in decl:
                    if name == ",":
                        continue
                    name = bit_name(name)
                    if word == "input":
                        self.inputs.append(name)
                    elif word == "output":
                        self.outputs.append(name)
                    if width is not None:
                        self.ranges[name] = width
                position = end + 1
                continue
            if word == "assign":
                end = words.index(";", position)
                equal = words.index("=", position)
                self.assigns.append((self.bits(words[position + 1:equal]), self.bits(words[equal + 1:end])))
                position = end + 1
                continue
            end = words.index(";", position)
            self.add_instance(words[position:end], cells)
            position = end + 1
        self.port_bits = {}
        for name in self.inputs + self.outputs:
            self.port_bits[name] = self.expand(name)

    def expand(self, name):
        if name not in self.ranges:
            return [name]
        high, low = self.ranges[name]
        step = -1 if high >= low else 1
        return [f"{name}[{index}]" for index in range(high, low + step, step)]

    def bits(self, words):
        # a net, a bit or part select, a constant or a concatenation, msb first
        result = []
        position = 0
        while position < len(words):
            word = words[position]
            if word in ("{", "}", ","):
                position += 1
                continue
            if "'" in word:
                size, value = word.split("'")
                base = {"b": 2, "h": 16, "d": 10}[value[0].lower()]
                digits = value[1:].replace("_", "")
                number = int(digits, base) if not re.search("[xXzZ]", digits) else 0
                result += [f"1'b{(number >> bit) & 1}" for bit in reversed(range(int(size)))]
                position += 1
                continue
            name = bit_name(word)
            if position + 1 < len(words) and words[position + 1] == "[":
                if words[position + 3] == ":":
                    high, low = int(words[position + 2]), int(words[position + 4])
                    step = -1 if high >= low else 1
                    result += [f"{name}[{index}]" for index in range(high, low + step, step)]
                    position += 6
                else:
                    result.append(f"{name}[{words[position + 2]}]")
                    position += 4
                continue
            result += self.expand(name)
            position += 1
        return result

    def add_instance(self, words, cells):
        cell_type, name = words[0], bit_name(words[1])
        if cell_type not in cells:
            # fill and tap cells have no signal pins and drop out
            if "." in words[2:]:
                raise SystemExit(f"cut_netlist: cell {cell_type} of {name} is in no library")
            return
        pins = {}
        position = words.index("(", 2) + 1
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
        self.instances[name] = (cell_type, pins)


# cones

def drivers(netlist, cells):
    driver = {}
    for name, (cell_type, pins) in netlist.instances.items():
        for pin, bits in pins.items():
            if cells[cell_type]["pins"].get(pin) == "output":
                for bit in bits:
                    driver[bit] = (name, pin)
    for left, right in netlist.assigns:
        for target, source in zip(left, right):
            driver[target] = ("=", source)
    return driver


def cone(netlist, cells, driver, start_bits, cuts):
    # logic in front of the start bits, as far as registers and input ports
    kept = set()
    assigns = {}
    stack = list(start_bits)
    seen = set()
    while stack:
        bit = stack.pop()
        if bit in seen or bit.startswith("1'b"):
            continue
        seen.add(bit)
        source = driver.get(bit)
        if source is None:
            continue
        if source[0] == "=":
            assigns[bit] = source[1]
            stack.append(source[1])
            continue
        name, pin = source
        cell_type, pins = netlist.instances[name]
        if cells[cell_type]["seq"]:
            cuts[bit] = f"cut.{name}.{pin}"
            continue
        if name in kept:
            continue
        kept.add(name)
        for other, bits in pins.items():
            if cells[cell_type]["pins"].get(other) == "input":
                stack += bits
    return kept, assigns


def observed(netlist, cells, registers):
    # instances in front of the output ports and of the given registers, across registers
    driver = drivers(netlist, cells)
    stack = []
    for name in netlist.outputs:
        stack += netlist.port_bits[name]
    for name in registers:
        cell_type, pins = netlist.instances[name]
        for pin, bits in pins.items():
            if cells[cell_type]["pins"].get(pin) == "input":
                stack += bits
    seen = set()
    live = set()
    while stack:
        bit = stack.pop()
        if bit in seen:
            continue
        seen.add(bit)
        source = driver.get(bit)
        if source is None:
            continue
        if source[0] == "=":
            stack.append(source[1])
            continue
        name = source[0]
        if name in live:
            continue
        live.add(name)
        cell_type, pins = netlist.instances[name]
        for pin, bits in pins.items():
            if cells[cell_type]["pins"].get(pin) == "input":
                stack += bits
    return live


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name) else f"\\{name} "


def part_cuts(netlist, cells, registers, outputs):
    # logic in front of every pin of the part's registers and of its output ports
    driver = drivers(netlist, cells)
    start = []
    for name in registers:
        cell_type, pins = netlist.instances[name]
        for pin, bits in pins.items():
            if cells[cell_type]["pins"].get(pin) == "input":
                start += bits
    for name in outputs:
        start += netlist.port_bits[name]
    cuts = {}
    kept, assigns = cone(netlist, cells, driver, start, cuts)

    # nets read from registers of other parts come in by port, those of the part's own stay inside
    rename = {}
    for bit, port in cuts.items():
        if port.split(".", 1)[1].rsplit(".", 1)[0] not in registers:
            rename[bit] = port
    return kept | set(registers), assigns, rename


def write_part(path, top, netlist, cells, registers, outputs, cone_of_part, all_cuts):
    kept, assigns, rename = cone_of_part
    port_ranges = {name: netlist.ranges[name] for name in netlist.inputs + outputs if name in netlist.ranges}

    lines = [f"module {top} ("]
    ports = [escape(name) for name in netlist.inputs]
    ports += [escape(name) for name in outputs]
    ports += [escape(port) for port in sorted(all_cuts)]
    ports += [escape(f"obs.{name}") for name in sorted(registers)]
    lines.append("  " + ",\n  ".join(ports) + ");")
    for name in netlist.inputs:
        width = port_ranges.get(name)
        lines.append(f"  input {'[%d:%d] ' % width if width else ''}{escape(name)};")
    for name in outputs:
        width = port_ranges.get(name)
        lines.append(f"  output {'[%d:%d] ' % width if width else ''}{escape(name)};")
    for port in sorted(all_cuts):
        lines.append(f"  input {escape(port)};")
    for name in sorted(registers):
        lines.append(f"  output {escape('obs.' + name)};")

    def net(bit):
        if bit.startswith("1'b"):
            return bit
        if bit in rename:
            return escape(rename[bit])
        match = re.fullmatch(r"(.*)\[(\d+)\]", bit)
        if match and match.group(1) in port_ranges:
            return f"{escape(match.group(1))}[{match.group(2)}]"
        return escape(bit)

    wires = set()
    body = []
    for name in sorted(kept):
        cell_type, pins = netlist.instances[name]
        connections = []
        for pin, bits in pins.items():
            if pin not in cells[cell_type]["pins"]:
                continue
            wires.update(bits)
            text = ", ".join(net(bit) for bit in bits)
            connections.append(f".{pin}({{{text}}})" if len(bits) > 1 else f".{pin}({text})")
        body.append(f"  {cell_type} {escape(name)} ({', '.join(connections)});")
    for bit, source in sorted(assigns.items()):
        wires.update((bit, source))
        body.append(f"  assign {net(bit)} = {net(source)};")

    # an output port driven straight from a register of another part takes its cut input
    for name in outputs:
        for bit in netlist.port_bits[name]:
            if bit in rename:
                match = re.fullmatch(r"(.*)\[(\d+)\]", bit)
                target = f"{escape(match.group(1))}[{match.group(2)}]" if name in port_ranges else escape(bit)
                body.append(f"  assign {target} = {escape(rename[bit])};")

    # every register of the part is seen at a port, so none of them is swept
    for name in sorted(registers):
        cell_type, pins = netlist.instances[name]
        out = [pin for pin, direction in cells[cell_type]["pins"].items()
               if direction == "output" and pin in pins]
        body.append(f"  assign {escape('obs.' + name)} = {net(pins[out[0]][0])};")

    port_bits = set()
    for name in netlist.inputs + outputs:
        port_bits.update(netlist.port_bits[name])
    for bit in sorted(wires - port_bits):
        if not bit.startswith("1'b") and bit not in rename:
            lines.append(f"  wire {escape(bit)};")
    lines += body
    lines.append("endmodule")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parts_file, top, out_dir, golden_path, candidate_path = sys.argv[1:6]
    cells = {}
    for path in sys.argv[6:]:
        read_liberty(path, cells)
    designs = [Netlist(golden_path, top, cells), Netlist(candidate_path, top, cells)]

    parts = []
    with open(parts_file) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if fields:
                parts.append((fields[0], fields[1:]))
    names = [name for name, _ in parts]
    for needed in ("ports", "rest"):
        if needed not in names:
            parts.append((needed, []))

    def part_of(register):
        best, length = "rest", -1
        for name, prefixes in parts:
            for prefix in prefixes:
                if register.startswith(prefix) and len(prefix) > length:
                    best, length = name, len(prefix)
        return best

    registers = []
    for design in designs:
        registers.append({name for name, (cell_type, _) in design.instances.items() if cells[cell_type]["seq"]})
    # A register of one netlist alone may only be one that nothing observable reads, as
    # layout removes such registers. Any other stops the cut.
    common = registers[0] & registers[1]
    for index, design in enumerate(designs):
        only = registers[index] - common
        if not only:
            continue
        live = observed(design, cells, common)
        kept = sorted(only & live)
        for name in kept[:20]:
            print(f"cut_netlist: register {name} is read but is in one netlist only")
        if kept:
            raise SystemExit(1)
        print(f"cut_netlist: {len(only)} unread registers in one netlist only are left out")
        registers[index] = common

    # ports of each part: the union of the cuts of both netlists
    os.makedirs(out_dir, exist_ok=True)
    summary = []
    for name, _ in parts:
        members = sorted(r for r in registers[0] if part_of(r) == name)
        outputs = designs[0].outputs if name == "ports" else []
        if not members and not outputs:
            continue
        cones = [part_cuts(design, cells, set(members), outputs) for design in designs]
        all_cuts = set(cones[0][2].values()) | set(cones[1][2].values())
        for index, design in enumerate(designs):
            side = "golden" if index == 0 else "candidate"
            write_part(os.path.join(out_dir, f"{name}.{side}.v"), top, design, cells, set(members),
                       outputs, cones[index], all_cuts)
        summary.append(f"{name} {len(members)} {len(all_cuts)}")
    with open(os.path.join(out_dir, "parts.txt"), "w") as handle:
        handle.write("\n".join(summary) + "\n")
    print("\n".join(summary))


if __name__ == "__main__":
    main()
