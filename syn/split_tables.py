#!/usr/bin/env python3
"""Split the kept table modules off a block's netlist."""

import re
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
END = re.compile(r"^\s*endmodule\b")
INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+\S)")
PORT = re.compile(r"^\s*(input|output|inout)\s*(\[[^\]]*\])?\s*([^;]+);")
VARIANT = r"([_$]\S+)?"


def cut(path):
    """Cut a Verilog file into its modules, each a name and its lines."""
    modules = []
    current = None
    for line in path.read_text().splitlines(keepends=True):
        match = MODULE.match(line)
        if match and current is None:
            current = (match.group(1), [])
        if current is None:
            continue
        current[1].append(line)
        if END.match(line):
            modules.append(current)
            current = None
    if current is not None:
        sys.exit(f"split_tables: module {current[0]} of {path} has no end")
    return modules


def ports(lines):
    """Return the port declarations of a module as a set of direction, range and name."""
    found = set()
    for line in lines:
        match = PORT.match(line)
        if match:
            for name in match.group(3).split(","):
                found.add((match.group(1), (match.group(2) or "").replace(" ", ""), name.strip()))
    return found


def table_of(name, tables):
    """Return the table that a module name stands for, or None."""
    plain = name[1:] if name.startswith("\\") else name
    found = [t for t in tables if re.fullmatch(re.escape(t) + VARIANT, plain)]
    if len(found) > 1:
        sys.exit(f"split_tables: module {name} fits several tables: {' '.join(found)}")
    return found[0] if found else None


def main():
    if len(sys.argv) < 6:
        sys.exit("usage: split_tables.py BOXES NETLIST TOP OUT_DIR TABLE...")
    boxes, netlist, top = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3]
    out_dir, tables = Path(sys.argv[4]), sys.argv[5:]
    out_dir.mkdir(parents=True, exist_ok=True)

    modules = cut(netlist)
    if top not in [name for name, _ in modules]:
        sys.exit(f"split_tables: no module {top} in {netlist}")
    expected = {name: ports(lines) for name, lines in cut(boxes)}

    # Write each table module under the one name that its testbench instantiates
    variants = {}
    block = []
    for name, lines in modules:
        table = table_of(name, tables)
        if table is None:
            block.append((name, lines))
            continue
        if ports(lines) != expected.get(table):
            sys.exit(f"split_tables: module {name} of {netlist} has other ports than {table} in {boxes}")
        index = sum(1 for t in variants.values() if t == table)
        variants[name] = table
        text = MODULE.sub(lambda m: m.group(0).replace(m.group(1), f"{table}_gates"), "".join(lines), count=1)
        path = out_dir / f"{table}__{index}.v"
        path.write_text(text)
        print(f"split_tables: {name} -> {path.name}")

    missing = [t for t in tables if t not in variants.values()]
    if missing:
        sys.exit(f"split_tables: no module of {' '.join(missing)} in {netlist}")

    # Keep the rest, with every variant instantiated under its table's name
    with open(out_dir / "block.v", "w") as handle:
        for name, lines in block:
            for line in lines:
                match = INSTANCE.match(line)
                if match and match.group(2) in variants and not MODULE.match(line):
                    line = match.group(1) + variants[match.group(2)] + line[match.end(2):]
                handle.write(line)
    print(f"split_tables: {len(block)} other modules -> block.v")


if __name__ == "__main__":
    main()
