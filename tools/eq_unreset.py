#!/usr/bin/env python3
"""Registers that the reset leaves unset, as eqcheck lists them, against the
list of data registers that need no reset.

Usage: tools/eq_unreset.py REF.v RESETS.txt LIST MODULE OUT.txt

REF.v is the reference that gatesyn ref wrote, RESETS.txt the output of
`eqcheck resets --design 1` on it. Every register with an unset bit must match
an entry of MODULE in LIST, and every entry must match such a register. OUT.txt
gets one line per register: name, bits set, unset and shown, and the entry it
matched. Exit 0 when both hold, 1 otherwise, 2 on input that cannot be read.
"""
import collections
import re
import sys


def read_registers(ref_path):
    text = open(ref_path).read()
    cells = {}
    for match in re.finditer(r'\\\$(\w+)\s+#\((.*?)\)\s+(\S+)\s*\((.*?)\);', text, re.S):
        kind, _, name, body = match.groups()
        output = re.search(r'\.Q\(([^;]*?)\)\s*$', body.strip(), re.S)
        if output:
            cells[name] = output.group(1).strip().lstrip('\\').strip()
    return cells


def read_resets(resets_path, cells):
    counts = collections.defaultdict(collections.Counter)
    summary = None
    unread = []
    for line in open(resets_path):
        words = line.split()
        if not words:
            continue
        if words[0] in ('set', 'unset', 'shown'):
            cell = words[-1].split('[')[0]
            if cell not in cells:
                unread.append(line.strip())
                continue
            counts[cells[cell]][words[0]] += 1
        elif re.match(r'^\d+ set, \d+ unset', line):
            summary = line.strip()
        else:
            unread.append(line.strip())
    return counts, summary, unread


def read_list(list_path, module):
    entries = []
    for number, line in enumerate(open(list_path), 1):
        line = line.split('#', 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 3:
            raise ValueError(f'{list_path}:{number}: wants MODULE PATTERN CLASS')
        if words[0] == module:
            pattern = re.escape(words[1]).replace(r'\*', '.*')
            entries.append((words[1], re.compile(pattern + r'$'), words[2]))
    return entries


def main():
    ref_path, resets_path, list_path, module, out_path = sys.argv[1:6]
    try:
        cells = read_registers(ref_path)
        counts, summary, unread = read_resets(resets_path, cells)
        entries = read_list(list_path, module)
    except (OSError, ValueError) as error:
        print(f'cannot read: {error}')
        return 2
    if summary is None or unread:
        print(f'cannot read the reset listing: {unread[:3] or "no summary line"}')
        return 2
    used = collections.Counter()
    unlisted = []
    with open(out_path, 'w') as out:
        for name in sorted(counts):
            count = counts[name]
            unset = count['unset'] + count['shown']
            matched = [entry for entry in entries if entry[1].match(name)]
            label = '-'
            if unset:
                if matched:
                    label = f'{matched[0][0]} ({matched[0][2]})'
                    used[matched[0][0]] += 1
                else:
                    label = 'UNLISTED'
                    unlisted.append(name)
            out.write(f"{name} set {count['set']} unset {count['unset']} shown {count['shown']} {label}\n")

    if unlisted and not entries:
        print(f'untraced: {module} has no entry in {list_path}, and {len(unlisted)} registers without reset')
        return 1
    stale = [entry[0] for entry in entries if not used[entry[0]]]
    registers = sum(1 for name in counts if counts[name]['unset'] + counts[name]['shown'])
    print(f'{summary}; {registers} registers with unset bits, {len(entries)} entries')
    for name in unlisted:
        print(f'unlisted register without reset: {name}')
    for pattern in stale:
        print(f'entry matches no register without reset: {pattern}')
    return 1 if unlisted or stale else 0


if __name__ == '__main__':
    sys.exit(main())
