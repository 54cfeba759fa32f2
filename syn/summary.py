#!/usr/bin/env python3
"""Table of worst slack, cells and area per unit from the synthesis and timing reports."""

import os
import re
import sys


class ReportError(Exception):
    pass


def find(path, pattern, what, after=None):
    if not os.path.exists(path):
        raise ReportError(f"{os.path.basename(path)} missing")
    text = open(path, errors="replace").read()
    if after is not None:
        if after not in text:
            raise ReportError(f"no {after} in {os.path.basename(path)}")
        text = text[text.index(after):]
    match = re.search(pattern, text, re.M)
    if not match:
        raise ReportError(f"no {what} in {os.path.basename(path)}")
    return match


def worst_path(path):
    """Start, end and slack of the worst path in a report_checks listing.

    The listing is grouped by path group (the input delay limit and the clock),
    so the worst path need not come first.
    """
    text = open(path, errors="replace").read() if os.path.exists(path) else ""
    if "No paths found" in text:
        return ("-", "-", None)
    find(path, r"^Startpoint: (\S+)", "startpoint")
    paths = re.findall(r"^Startpoint: (\S+).*?^Endpoint: (\S+).*?^\s*(-?[\d.]+)\s+slack "
                       r"\((?:MET|VIOLATED)\)", text, re.M | re.S)
    if len(paths) != text.count("\nStartpoint: ") + text.startswith("Startpoint: "):
        raise ReportError(f"unparsed path in {os.path.basename(path)}")
    start, end, slack = min(paths, key=lambda entry: float(entry[2]))
    return (start, end, float(slack))


def unit_row(out, unit):
    folder = os.path.join(out, unit)
    top = "aln_top" if unit == "aln_top_reduced" else unit
    if os.path.exists(os.path.join(folder, "failed")):
        raise ReportError(open(os.path.join(folder, "failed")).read().strip())
    mode = find(os.path.join(folder, "mode.txt"), r"^(flat|hierarchical|split)$", "mode").group(1)

    # The totals of a hierarchical netlist follow the modules
    stat = os.path.join(folder, f"{top}.stat.txt")
    totals = "=== design hierarchy ===" if mode != "flat" else None
    cells = int(find(stat, r"^\s*(\d+)\s+\S+\s+cells$", "cell count", totals).group(1))
    area = float(find(stat, r"Chip area for (?:top )?module .*: ([\d.]+)", "chip area",
                      totals).group(1))
    slack_rpt = os.path.join(folder, f"{top}.slack.rpt")
    worst = float(find(slack_rpt, r"^worst slack max (\S+)", "worst slack").group(1))
    tns = float(find(slack_rpt, r"^tns max (\S+)", "total negative slack").group(1))
    buffered = find(os.path.join(folder, f"{top}.area.rpt"),
                    r"^Design area ([\d.]+) u\^2", "design area").group(1)
    crowded = int(find(os.path.join(folder, f"{top}.fanout.rpt"),
                       r"^high-fanout nets: (\d+)", "fanout count").group(1))
    macros = int(find(os.path.join(folder, "macros.log"), r"(\d+) RAM macros",
                      "macro count").group(1))
    find(os.path.join(folder, "abc_script.txt"), r"^\S+\.script", "ABC script")
    scripts = re.findall(r"^(\S+)\.script", open(os.path.join(folder, "abc_script.txt")).read(),
                         re.M)
    script = "+".join(sorted(set(scripts)))
    seconds = find(os.path.join(folder, "seconds"), r"^(\d+)", "run time").group(1)
    commit = find(os.path.join(folder, "commit.txt"), r"^([0-9a-f]{7})", "commit").group(1)
    if mode != "flat":
        find(os.path.join(folder, f"{top}.instances.rpt"), r"^Endpoints in \S+$",
             "submodule paths")
    start, end, path_slack = worst_path(os.path.join(folder, f"{top}.paths.rpt"))
    if path_slack is not None and abs(path_slack - worst) > 1.0:
        raise ReportError(f"worst path slack {path_slack} differs from worst slack {worst}")
    return [unit, mode, f"{worst:.0f}", f"{tns:.0f}", str(cells), f"{area:.0f}",
            f"{float(buffered):.0f}", str(macros), str(crowded), script, seconds, commit,
            start, end]


def main():
    out = sys.argv[1]
    units = sys.argv[2:]
    header = ["unit", "mode", "wns_ps", "tns_ps", "cells", "area_um2", "area_buffered_um2",
              "ram_macros", "fanout_over_32", "abc", "seconds", "commit", "worst_start",
              "worst_end"]
    rows = []
    errors = []
    for unit in units:
        try:
            rows.append(unit_row(out, unit))
        except (ReportError, ValueError) as error:
            errors.append(f"{unit}: {error}")
    widths = [max(len(row[index]) for row in [header] + rows) for index in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for error in errors:
        print(f"error: {error}")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
