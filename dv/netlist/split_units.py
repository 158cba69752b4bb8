#!/usr/bin/env python3
"""Split the joined nh_smt netlist into one file per unit and one for the top."""

import argparse
import filecmp
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\?\S+?)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\b")


def unit_of(name):
    # Yosys names a kept submodule "\<module>$<unit>.<path>"
    if name.startswith("\\"):
        if "$" not in name:
            sys.exit(f"split_units: cannot tell the unit of module {name}")
        return name.split("$", 1)[1].split(".", 1)[0]
    return name


def keep(path):
    # A part that has not changed keeps its time stamp, so that only the units
    # synthesized again are flattened and built again
    new = path.with_name(path.name + ".new")
    if path.exists() and filecmp.cmp(path, new, shallow=False):
        new.unlink()
    else:
        new.replace(path)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("netlists", nargs="+", type=Path)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    files = {}
    stubs = {}
    pending = []
    current = None
    name = None
    header_open = False
    for netlist in args.netlists:
        with netlist.open() as text:
            for line in text:
                if current is None:
                    match = MODULE.match(line)
                    if not match:
                        # Attributes and comments go with the next module, and
                        # blank lines are dropped so that a unit's part does
                        # not depend on the file before it
                        if line.strip():
                            pending.append(line)
                        continue
                    name = match.group(1)
                    unit = unit_of(name)
                    if unit not in files:
                        files[unit] = (args.out / f"{unit}.v.new").open("w")
                    current = files[unit]
                    current.writelines(pending)
                    pending = []
                    header_open = False
                    if name == unit and unit != args.top:
                        stubs[unit] = []
                        header_open = True
                current.write(line)
                if name in stubs:
                    stub = stubs[name]
                    if header_open:
                        stub.append(line)
                    elif PORT.match(line):
                        stub.append(line)
                    header_open = header_open and not line.rstrip().endswith(");")
                if line.startswith("endmodule"):
                    if name in stubs:
                        stubs[name].append("endmodule\n")
                    current = None
    if current is not None:
        sys.exit("split_units: the netlist ends inside a module")

    for handle in files.values():
        handle.close()
    if args.top not in files:
        sys.exit(f"split_units: no module {args.top} in the netlist")
    units = sorted(unit for unit in files if unit != args.top)
    for unit in units:
        if unit not in stubs:
            sys.exit(f"split_units: unit {unit} has submodules but no module of its own")
        (args.out / f"{unit}.stub.v.new").write_text("(* blackbox *)\n" + "".join(stubs[unit]))
    for unit in files:
        keep(args.out / f"{unit}.v")
    for unit in units:
        keep(args.out / f"{unit}.stub.v")
    (args.out / "units.txt").write_text("".join(f"{unit}\n" for unit in units))


if __name__ == "__main__":
    main()
