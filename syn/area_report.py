import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

PLATFORM = "ihp-sg13g2"
FLOP = re.compile(r"sg13g2_s?df")
MACRO = re.compile(r"RM_IHPSG13_[12]P_(\d+)x(\d+)_")

SKIPPED = [
    re.compile(r"\d+\. Printing statistics\."),
    re.compile(r"[|+ -]*(Local|Count|Area)[\w ,]*\.?"),
    re.compile(r"\|\s+\|"),
    re.compile(r"\d+\s+-\s+(wires|wire bits|public wires|public wire bits|ports|port bits|memories|"
               r"memory bits|processes|submodules)"),
    re.compile(r"-\s+-\s+(memories|memory bits|processes)"),
    re.compile(r"of which used for sequential elements: [\d.]+ \((-?nan|[\d.]+)%\)"),
]
SECTION = re.compile(r"=== (.+) ===")
CELLS = re.compile(r"(\d+)\s+[\d.E+-]+\s+cells")
CELL = re.compile(r"(\d+)\s+(?:[\d.E+-]+|-)\s+(\S+)")
CHIP_AREA = re.compile(r"Chip area for (?:top )?module '\\(.+)': ([\d.]+)")


class Unit:
    def __init__(self):
        self.cells = 0
        self.area = 0.0
        self.flops = 0
        self.macros = 0
        self.macro_bits = 0
        self.flop_ram_bits = 0


def fail(message):
    sys.exit(f"area report: {message}")


def unit_of(module, top):
    """First instance below the top in a module name such as gr_llr$gr_siso_window.u_llr."""
    if module == top:
        return "(top level)"
    name, _, path = module.partition("$")
    parts = path.split(".")
    if not name or parts[0] != top or len(parts) < 2:
        fail(f"module {module} is not below {top}")
    return parts[1]


def read_stat(path, top):
    units = defaultdict(Unit)
    modules = set()
    section = None
    in_hierarchy = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or any(pattern.fullmatch(line) for pattern in SKIPPED):
            continue
        if match := SECTION.fullmatch(line):
            in_hierarchy = match[1] == "design hierarchy"
            section = None if in_hierarchy else match[1]
            if section:
                modules.add(section)
            continue
        if in_hierarchy:
            if CELL.fullmatch(line) or CHIP_AREA.fullmatch(line):
                continue
        elif section and (match := CELLS.fullmatch(line)):
            units[unit_of(section, top)].cells += int(match[1])
            continue
        elif section and (match := CHIP_AREA.fullmatch(line)):
            if match[1] != section:
                fail(f"line {number}: area of {match[1]} inside {section}")
            units[unit_of(section, top)].area += float(match[2])
            continue
        elif section and (match := CELL.fullmatch(line)):
            count, cell = int(match[1]), match[2]
            unit = units[unit_of(section, top)]
            if FLOP.match(cell):
                unit.flops += count
            elif macro := MACRO.match(cell):
                unit.macros += count
                unit.macro_bits += count * int(macro[1]) * int(macro[2])
            continue
        fail(f"{path}:{number}: line not understood: {raw!r}")
    if top not in modules:
        fail(f"{path} has no statistics of {top}")
    return units


def instances(data, module):
    """Number of instances of a module below the tops of a Yosys JSON netlist."""
    parents = defaultdict(list)
    for name, info in data["modules"].items():
        for cell in info["cells"].values():
            if cell["type"] in data["modules"]:
                parents[cell["type"]].append(name)
    if module not in parents:
        return 1
    return sum(instances(data, parent) for parent in parents[module])


def read_memories(path, top, units):
    """RAM bits that synthesis maps to flops, from the memories left before mapping."""
    data = json.loads(path.read_text())
    for name, info in data["modules"].items():
        for cell in info["cells"].values():
            if not cell["type"].startswith("$mem"):
                continue
            parameters = cell["parameters"]
            if int(parameters["WR_PORTS"], 2) == 0:
                continue  # a constant table
            bits = int(parameters["SIZE"], 2) * int(parameters["WIDTH"], 2)
            units[unit_of(name, top)].flop_ram_bits += bits * instances(data, name)


def main():
    parser = argparse.ArgumentParser(description="Cells, area, flops and RAM bits by unit.")
    parser.add_argument("work", type=Path, help="flow folder of the run")
    parser.add_argument("top")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    stat = args.work / "reports" / PLATFORM / args.top / args.variant / "synth_stat.txt"
    memories = args.work / "results" / PLATFORM / args.top / args.variant / "mem.json"
    for path in (stat, memories):
        if not path.is_file():
            fail(f"{path} is missing")
    units = read_stat(stat, args.top)
    read_memories(memories, args.top, units)

    columns = [("unit", 14), ("cells", 10), ("area um2", 12), ("flops", 8), ("macros", 8),
               ("RAM bits in flops", 19), ("RAM bits in macros", 20)]
    total = Unit()
    rows = []
    for name in sorted(units, key=lambda name: -units[name].cells):
        rows.append((name, units[name]))
        for field in vars(total):
            setattr(total, field, getattr(total, field) + getattr(units[name], field))
    rows.append(("total", total))

    print(f"{args.top}, hierarchical synthesis")
    print("".join(f"{title:<{width}}" if index == 0 else f"{title:>{width}}"
                  for index, (title, width) in enumerate(columns)))
    for name, unit in rows:
        values = [unit.cells, round(unit.area), unit.flops, unit.macros, unit.flop_ram_bits,
                  unit.macro_bits]
        print(f"{name:<{columns[0][1]}}" + "".join(f"{value:>{width},}" for value, (_, width)
                                                  in zip(values, columns[1:])))


if __name__ == "__main__":
    main()
