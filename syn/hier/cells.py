#!/usr/bin/env python3
"""Cells of every unit including its submodules, and RAM macros by shape, from the module statistics."""
import re
import sys
from pathlib import Path

CELL_LINE = re.compile(r"^\s*(\d+)\s+(?:\S+\s+)?(\S+)$")


def fail(message):
    sys.exit(f"cells.py: {message}")


def read_stat(path):
    """Cell types and counts of one module, from its Yosys stat section, whose area column is absent where no cell has a known area."""
    lines = path.read_text().splitlines()
    try:
        start = lines.index(f"=== {path.stem} ===")
    except ValueError:
        fail(f"{path}: no statistics of module {path.stem}")
    counts = None
    for line in lines[start:]:
        found = CELL_LINE.match(line)
        if counts is None:
            if found and found[2] == "cells":
                counts = {}
            continue
        if not found:
            break
        counts[found[2].lstrip("\\")] = int(found[1])
    if not counts:
        fail(f"{path}: no cell list")
    return counts


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: cells.py WORK TOP")
    work, top = Path(sys.argv[1]), sys.argv[2]
    stats = {path.stem: read_stat(path) for path in (work / "modules").glob("*.stat")}
    if top not in stats:
        fail(f"no statistics of {top}")

    # Own cells, submodule instances and macros of every module
    totals = {}

    def total(module):
        if module not in totals:
            cells, macros = 0, {}
            for name, count in stats[module].items():
                if name in stats:
                    sub_cells, sub_macros = total(name)
                    cells += count * sub_cells
                    for shape, number in sub_macros.items():
                        macros[shape] = macros.get(shape, 0) + count * number
                elif name.startswith("fake"):
                    macros[name] = macros.get(name, 0) + count
                else:
                    cells += count
            totals[module] = (cells, macros)
        return totals[module]

    # Units are the modules the top instances. dl_top_reduced only wraps
    # dl_top, so a top with a single submodule is looked through.
    unit_parent = top
    while True:
        children = [name for name in stats[unit_parent] if name in stats]
        if len(children) != 1 or stats[unit_parent][children[0]] != 1:
            break
        unit_parent = children[0]
    lines = []
    for name, count in stats[unit_parent].items():
        if name in stats:
            cells, _ = total(name)
            lines.append(f"cells {name} {count * cells}")
    top_cells, top_macros = total(top)
    lines.append(f"cells {top} {top_cells}")
    lines += [f"macros {shape} {number}" for shape, number in sorted(top_macros.items())]
    (work / "cells.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
