#!/usr/bin/env python3
"""Writes a view of a unit for the proof from reset, in which each data output
named in the list of qualified outputs reads as zero while its valid is low.

Usage: tools/eq_view.py REF.v MODULE INNER LIST OUT.v

REF.v is the reference that gatesyn ref wrote of MODULE, whose port list the
view copies. INNER is the module that the view instantiates (MODULE for the
reference, the netlist's module for the netlist). LIST holds lines of
MODULE OUTPUT QUALIFIER.. where the output is masked by the AND of the
qualifiers, each an output of the unit that is itself compared unmasked.
Exit 1 when an entry names no output of the unit, or a qualifier is itself
masked by a valid that the entry leaves out.
"""
import re
import sys


def ports(ref_text, module):
    body = re.search(r'^module ' + re.escape(module) + r'\s*\(.*?\);(.*?)^endmodule', ref_text,
                     re.S | re.M)
    if not body:
        raise ValueError(f'no module {module}')
    found = []
    for match in re.finditer(r'^\s*(input|output)\s+(\[\d+:\d+\]\s*)?(\\\S+|\w+)\s*;', body.group(1),
                             re.M):
        direction, width, name = match.groups()
        found.append((direction, (width or '').strip(), name.lstrip('\\')))
    return found


def escaped(name):
    return name if re.fullmatch(r'[A-Za-z_]\w*', name) else f'\\{name} '


def main():
    ref_path, module, inner, list_path, out_path = sys.argv[1:6]
    unit_ports = ports(open(ref_path).read(), module)
    widths = {name: width for _, width, name in unit_ports}
    outputs = {name for direction, _, name in unit_ports if direction == 'output'}
    masks = {}
    for number, line in enumerate(open(list_path), 1):
        words = line.split('#', 1)[0].split()
        if not words or words[0] != module:
            continue
        if len(words) < 3 or words[1] not in outputs or any(q not in outputs for q in words[2:]):
            print(f'{list_path}:{number}: {line.strip()} names no output of {module}')
            return 1
        masks[words[1]] = words[2:]
    # A masked qualifier stands only beside its own qualifiers, so that the
    # product is the same as of the compared outputs.
    for name, qualifiers in masks.items():
        for qualifier in qualifiers:
            if qualifier in masks and not set(masks[qualifier]) <= set(qualifiers):
                print(f'{name}: qualifier {qualifier} is masked by others')
                return 1

    lines = [f'module {module}_view (']
    lines.append(',\n'.join(f'    {escaped(name)}' for _, _, name in unit_ports))
    lines.append(');')
    for direction, width, name in unit_ports:
        lines.append(f'  {direction} {width + " " if width else ""}{escaped(name)};')
    for name in sorted(outputs):
        width = widths[name]
        lines.append(f'  wire {width + " " if width else ""}{escaped("unit." + name)};')
    lines.append(f'  {inner} u_unit (')
    connections = []
    for direction, _, name in unit_ports:
        net = name if direction == 'input' else 'unit.' + name
        connections.append(f'    .{escaped(name)}({escaped(net)})')
    lines.append(',\n'.join(connections))
    lines.append('  );')
    for name in sorted(outputs):
        if name in masks:
            bits = 1
            width = widths[name]
            if width:
                high, low = (int(x) for x in width.strip('[]').split(':'))
                bits = high - low + 1
            # The proof's reader takes no replication, so the valid is spread by hand.
            valid = escaped('valid.' + name)
            qualifier = ' & '.join(escaped('unit.' + q) for q in masks[name])
            lines.append(f'  wire {valid};')
            lines.append(f'  assign {valid} = {qualifier};')
            lines.append(f'  assign {escaped(name)} = {escaped("unit." + name)} & {{{", ".join([valid] * bits)}}};')
        else:
            lines.append(f'  assign {escaped(name)} = {escaped("unit." + name)};')
    lines.append('endmodule')
    open(out_path, 'w').write('\n'.join(lines) + '\n')
    print(f'{len(masks)} of {len(outputs)} outputs masked')
    return 0


if __name__ == '__main__':
    sys.exit(main())
