#!/usr/bin/env python3
"""Cell count and area of a split unit, summed from the statistics of its parts."""

import os
import re
import sys


def module_totals(path):
    text = open(path, errors="replace").read()
    module = re.search(r"^=== (\S+) ===$", text, re.M)
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", text, re.M)
    area = re.search(r"Chip area for module '\\?(\S+)': ([\d.]+)", text)
    if not (module and cells and area):
        raise SystemExit(f"split_stat: {os.path.basename(path)} has no module, cell count or area")
    return module.group(1), int(cells.group(1)), float(area.group(2)), text


def main():
    out, top = sys.argv[1], sys.argv[2]
    parts = os.path.join(out, "parts")
    names = [line.split() for line in open(os.path.join(parts, "names.txt")) if line.strip()]
    if not names:
        raise SystemExit("split_stat: no parts listed")

    # The top counts each part instance as one cell of unknown area
    _, cells, area, top_text = module_totals(os.path.join(parts, "top.stat.txt"))
    rows = [(top, cells, area)]
    for name, module in names:
        found, part_cells, part_area, _ = module_totals(os.path.join(parts, f"{name}.stat.txt"))
        if found != module:
            raise SystemExit(f"split_stat: {name}.stat.txt is for {found}, not {module}")
        if not re.search(rf"^\s+1\s+-\s+{re.escape(module)}$", top_text, re.M):
            raise SystemExit(f"split_stat: {module} is not instantiated once in the top")
        rows.append((module, part_cells, part_area))
        cells += part_cells - 1
        area += part_area

    with open(os.path.join(out, f"{top}.stat.txt"), "w") as handle:
        handle.write("Summed from the statistics of the separately mapped parts\n\n")
        for module, module_cells, module_area in rows:
            handle.write(f"   {module}: {module_cells} cells, {module_area:.3f} um2\n")
        handle.write("\n=== design hierarchy ===\n\n")
        handle.write(f"   {cells} {area:.3f} cells\n\n")
        handle.write(f"   Chip area for top module '\\{top}': {area:.6f}\n")


if __name__ == "__main__":
    main()
