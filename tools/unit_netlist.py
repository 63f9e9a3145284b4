#!/usr/bin/env python3
"""Cut one module and the modules below it out of a hierarchical netlist.

With --apart, the instances of the named modules (and of their variants
MODULE__hash) are left out of the unit. Each net between them and the unit
becomes a port of the unit, and --assembled writes a module that puts the
unit and the instances left out back together, for the equivalence check.
"""
import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*\(",
                      re.M)
HEADER = re.compile(r"module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*?)\);", re.S)
DECLARATION = re.compile(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+\s|[A-Za-z_][\w$]*)\s*;",
                         re.M)
TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*")
BIT = re.compile(r"\s*(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?\s*")
CONSTANT = re.compile(r"\s*(\d+)'([bh])([0-9a-fA-FxXzZ_]+)\s*")
PIN = re.compile(r"^\s*\.(\\\S+\s|[A-Za-z_][\w$]*)\s*\((.*)\)\s*,?\s*$")

# Buffer that carries a net from a table output straight to an output port
FEED_CELL = ("BUFx2_ASAP7_75t_R", "A", "Y")


def split_modules(text):
    modules = {}
    starts = [m for m in MODULE.finditer(text)]
    for match in starts:
        end = text.find("endmodule", match.start())
        if end < 0:
            sys.exit(f"module {match.group(1)} has no endmodule")
        modules[match.group(1)] = text[match.start():end + len("endmodule")]
    return modules


def declarations(text):
    """Name to (kind, msb, lsb) of every port and wire, msb None for a scalar."""
    found = {}
    for match in DECLARATION.finditer(text):
        kind, msb, lsb, name = match.groups()
        name = name.strip()
        if kind != "wire" or name not in found:
            found[name] = (kind, None if msb is None else int(msb), None if lsb is None else int(lsb))
    return found


def bits_of(expression, widths):
    """The bits of a connection, most significant first, as (name, index) or ('const', value)."""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        if not expression.endswith("}"):
            raise ValueError(f"cannot read {expression[:80]}")
        bits = []
        depth = 0
        start = 1
        for position, char in enumerate(expression[1:-1], start=1):
            if char == "{":
                depth += 1
            elif char == "}":
                depth -= 1
            elif char == "," and depth == 0:
                bits.extend(bits_of(expression[start:position], widths))
                start = position + 1
        bits.extend(bits_of(expression[start:-1], widths))
        return bits
    match = CONSTANT.fullmatch(expression)
    if match:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        if base == "h":
            if re.search(r"[xXzZ]", digits):
                raise ValueError(f"cannot read {expression}")
            digits = bin(int(digits, 16))[2:]
        digits = digits.lower().rjust(width, "0")[-width:]
        return [("const", digit) for digit in digits]
    match = BIT.fullmatch(expression)
    if not match:
        raise ValueError(f"cannot read {expression[:80]}")
    name, high, low = match.group(1).strip(), match.group(2), match.group(3)
    if high is not None:
        high = int(high)
        low = high if low is None else int(low)
        step = -1 if high >= low else 1
        return [(name, index) for index in range(high, low + step, step)]
    if name not in widths:
        raise ValueError(f"undeclared net {name}")
    _, msb, lsb = widths[name]
    if msb is None:
        return [(name, None)]
    step = -1 if msb >= lsb else 1
    return [(name, index) for index in range(msb, lsb + step, step)]


def port_name(instance, pin, index):
    """A new port's name. Escaped parts (generate blocks, interface pins) become plain."""
    name = f"{instance}_{pin}" if index is None else f"{instance}_{pin}_{index}"
    if re.fullmatch(r"[A-Za-z_][\w$]*", name):
        return name
    return re.sub(r"_*[^A-Za-z0-9_]+_*", "_", name).strip("_")


def net_text(bit):
    name, index = bit
    if name == "const":
        return f"1'b{index}"
    spaced = name + " " if name.startswith("\\") else name
    return spaced if index is None else f"{spaced}[{index}]"


def statements(body):
    """Instance statements as (type, name, start, end) offsets into body."""
    found = []
    for match in INSTANCE.finditer(body):
        if match.group(1) in ("module", "input", "output", "inout", "wire", "assign"):
            continue
        start = body.rfind("\n", 0, match.start(1)) + 1
        end = body.find(");", match.end())
        found.append((match.group(1), match.group(2), start, end + 2))
    return found


def cut_apart(modules, top, apart_names):
    text = modules[top]
    header = HEADER.search(text)
    if not header:
        sys.exit(f"cannot read the header of {top}")
    port_order = [name.strip() for name in header.group(2).split(",")]
    body = text[header.end():text.rindex("endmodule")]
    nets = declarations(body)

    def is_apart(module_name):
        return any(module_name == name or module_name.startswith(name + "__") for name in apart_names)

    # Instances left out, with every pin as bits
    apart = []
    kept_parts = []
    last = 0
    for module_name, instance, start, end in statements(body):
        if not is_apart(module_name):
            continue
        if module_name not in modules:
            sys.exit(f"module {module_name} of {instance} is not in the netlist")
        pins = declarations(modules[module_name])
        connections = []
        for line in body[start:end].splitlines()[1:-1]:
            match = PIN.match(line)
            if not match:
                sys.exit(f"{instance}: cannot read the line {line.strip()[:80]}")
            pin = match.group(1).strip()
            if pin not in pins or pins[pin][0] not in ("input", "output"):
                sys.exit(f"{instance}: pin {pin} has no direction in {module_name}")
            direction, msb, lsb = pins[pin]
            try:
                bits = bits_of(match.group(2), nets)
            except ValueError as error:
                sys.exit(f"{instance}.{pin}: {error}")
            indexes = [None] if msb is None else list(range(msb, lsb - 1, -1)) if msb >= lsb else \
                list(range(msb, lsb + 1))
            if bits and len(bits) != len(indexes):
                sys.exit(f"{instance}.{pin}: {len(bits)} bits on a pin of {len(indexes)}")
            connections.append((pin, direction, list(zip(indexes, bits))))
        apart.append((module_name, instance, connections))
        kept_parts.append(body[last:start])
        last = end
    kept_parts.append(body[last:])
    if not apart:
        sys.exit(f"{top} holds no instance of {' '.join(apart_names)}")
    rest = "".join(kept_parts)

    # Nets that the rest of the unit still names
    used = set()
    for line in rest.splitlines():
        if not DECLARATION.match(line):
            used.update(match.group(0) for match in TOKEN.finditer(line))
    driven_apart = {bit for _, _, connections in apart for _, direction, pairs in connections
                    if direction == "output" for _, bit in pairs}

    renamed = {}      # internal net to its new port
    new_ports = []    # (name, direction)
    feeds = []        # (input port, output bit)
    wrapper_wires = {}  # bit of the left-out side to its wire in the assembled module
    for module_name, instance, connections in apart:
        short = instance[2:] if instance.startswith("u_") else instance
        for pin, direction, pairs in connections:
            for index, bit in pairs:
                port = port_name(short, pin, index)
                name, bit_index = bit
                if name == "const":
                    continue
                kind = nets.get(name, (None,))[0]
                if kind is None:
                    sys.exit(f"{instance}.{pin}: undeclared net {name}")
                if kind in ("input", "output"):
                    if direction == "output" and kind == "input":
                        sys.exit(f"{instance}.{pin} drives the input {name}")
                    if direction == "output" and bit not in wrapper_wires:
                        new_ports.append((port, "input"))
                        feeds.append((port, bit))
                        wrapper_wires[bit] = port
                    continue
                if bit_index is not None:
                    sys.exit(f"{instance}.{pin}: bus bit {net_text(bit)} of the unit is not handled")
                if name in renamed or name not in used:
                    continue
                if direction == "output":
                    renamed[name] = port
                    new_ports.append((port, "input"))
                elif bit not in driven_apart:
                    renamed[name] = port
                    new_ports.append((port, "output"))

    taken = set(port_order)
    for name, _ in new_ports:
        if name in taken:
            sys.exit(f"two ports of {top} are named {name}")
        taken.add(name)

    # Unit without the instances
    def rename(match):
        return renamed.get(match.group(0), match.group(0))

    lines = []
    for line in rest.splitlines():
        match = DECLARATION.match(line)
        if match and match.group(1) == "wire" and match.group(4).strip() in renamed:
            continue
        lines.append(line)
    rest = TOKEN.sub(rename, "\n".join(lines))

    ports = port_order + [name for name, _ in new_ports]
    unit = [f"module {top}({', '.join(port + ' ' if port.startswith(chr(92)) else port for port in ports)});"]
    for name, direction in new_ports:
        unit.append(f"  {direction} {name};")
    unit.append(rest.rstrip())
    for number, (port, bit) in enumerate(feeds):
        cell, input_pin, output_pin = FEED_CELL
        unit.append(f"  {cell} table_feed_{number} (")
        unit.append(f"    .{input_pin}({port}),")
        unit.append(f"    .{output_pin}({net_text(bit)})")
        unit.append("  );")
    unit.append("endmodule")

    # Unit and instances put back together
    port_lines = [line for line in body.splitlines()
                  if (m := DECLARATION.match(line)) and m.group(1) in ("input", "output", "inout")]
    assembled = [f"module {top}_assembled({', '.join(p + ' ' if p.startswith(chr(92)) else p for p in port_order)});"]
    assembled.extend(port_lines)
    internal = sorted({bit[0] for _, _, connections in apart for _, _, pairs in connections
                       for _, bit in pairs if bit[0] != "const" and nets[bit[0]][0] == "wire"})
    assembled.extend(f"  wire {net_text((name, None))};" for name in internal)
    assembled.extend(f"  wire {port};" for port, _ in feeds)
    assembled.append(f"  {top} u_unit (")
    connections = [f"    .{net_text((port, None))}({net_text((port, None))})" for port in port_order]
    inverse = {port: name for name, port in renamed.items()}
    for port, _ in new_ports:
        connections.append(f"    .{port}({net_text((inverse.get(port, port), None))})")
    assembled.append(",\n".join(connections))
    assembled.append("  );")
    for module_name, instance, pins in apart:
        assembled.append(f"  {module_name} {net_text((instance, None))} (")
        connections = []
        for pin, _, pairs in pins:
            bits = [net_text((wrapper_wires[bit], None)) if bit in wrapper_wires else net_text(bit)
                    for _, bit in pairs]
            pin_text = net_text((pin, None))
            connections.append(f"    .{pin_text}({{ {', '.join(bits)} }})" if bits else f"    .{pin_text}()")
        assembled.append(",\n".join(connections))
        assembled.append("  );")
    assembled.append("endmodule")
    return "\n".join(unit), "\n".join(assembled), len(new_ports), len(feeds)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("module")
    parser.add_argument("--apart", nargs="*", default=[], help="modules whose instances stay out")
    parser.add_argument("--assembled", help="file for the unit with the instances put back")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        modules = split_modules(handle.read())

    if args.module not in modules:
        sys.exit(f"no module {args.module} in {args.netlist}")
    if args.apart:
        unit, assembled, port_count, feed_count = cut_apart(modules, args.module, args.apart)
        modules[args.module] = unit
        print(f"{args.module}: {port_count} ports to the instances left out, {feed_count} fed through",
              file=sys.stderr)
        if args.assembled:
            with open(args.assembled, "w") as handle:
                handle.write(assembled + "\n")

    def children(name):
        return {m.group(1) for m in INSTANCE.finditer(modules[name]) if m.group(1) in modules}

    wanted = []
    pending = [args.module]
    while pending:
        name = pending.pop()
        if name in wanted:
            continue
        wanted.append(name)
        pending.extend(sorted(children(name)))
    for name in reversed(wanted):
        print(modules[name])
        print()


if __name__ == "__main__":
    main()
