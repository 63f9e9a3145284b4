#!/usr/bin/env python3
"""Cut one module and the modules below it out of a hierarchical netlist."""
import argparse
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", re.M)
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$]*)\s*\(",
                      re.M)


def split_modules(text):
    modules = {}
    starts = [m for m in MODULE.finditer(text)]
    for match in starts:
        end = text.find("endmodule", match.start())
        if end < 0:
            sys.exit(f"module {match.group(1)} has no endmodule")
        modules[match.group(1)] = text[match.start():end + len("endmodule")]
    return modules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("module")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        modules = split_modules(handle.read())

    def children(name):
        return {m.group(1) for m in INSTANCE.finditer(modules[name]) if m.group(1) in modules}

    if args.module not in modules:
        sys.exit(f"no module {args.module} in {args.netlist}")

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
