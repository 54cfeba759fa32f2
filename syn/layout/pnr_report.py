#!/usr/bin/env python3
"""Layout figures of every block from the OpenROAD flow's reports."""

import argparse
import json
import re
import sys
from pathlib import Path


def fail(message):
    sys.exit(f"pnr_report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def find(text, pattern, path):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        fail(f"no '{pattern}' in {path}")
    return match.group(1)


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        fail(f"no {key} in {path}")
    return data[key]


def synth_cells(work, block):
    path = work / "reports/asap7" / block / "base/synth_stat.txt"
    return int(find(read(path), r"^\s+(\d+)\s+[\d.E+-]+\s+cells$", path))


# ASAP7 register-file macro and the halo of MACRO_PLACE_HALO in config.mk
MACRO_NAME = "fakeregfile_128x64"
MACRO_WIDTH = 8.36
MACRO_HEIGHT = 33.6
MACRO_HALO_X = 10.0
MACRO_HALO_Y = 4.0


def tiling_side(macros, cell_area):
    """Smallest square core that holds the macros in rows and the cells at 40%."""
    width = MACRO_WIDTH + 2 * MACRO_HALO_X
    height = MACRO_HEIGHT + 2 * MACRO_HALO_Y
    side = height
    while (int(side // width) * int(side // height) < macros
           or side**2 < macros * width * height + cell_area / 0.40):
        side += 0.1
    return side


def utilization(work, block):
    """Core utilization at which the pins and the macros of the block fit.

    The pin placer puts a pin every two tracks on M4 and M5, 9.68 pins per
    micron of die edge in ASAP7 (824 positions on an 85.16 um edge). A block
    with RAM macros also needs a core in which the macros with their halos
    tile in rows next to room for the other cells. Either edge gets a quarter
    more than it needs, and the core is taken as square.
    """
    path = work / "reports/asap7" / block / "base/synth_stat.txt"
    text = read(path)
    pins = int(find(text, r"^\s+(\d+)\s+- port bits$", path))
    area = float(find(text, r"^\s+Chip area for module .*: ([\d.]+)$", path))
    match = re.search(rf"^\s+(\d+)\s+\S+\s+{MACRO_NAME}$", text, re.MULTILINE)
    macros = int(match.group(1)) if match else 0
    side = 1.25 * max(pins / 9.68 / 4,
                      tiling_side(macros, area - macros * MACRO_WIDTH * MACRO_HEIGHT)
                      if macros else 0)
    return round(max(0.5, min(40.0, 100 * area / side**2)), 1)


# Slow and fast corner of CORNERS in config.mk
CORNERS = ("WC", "BC")


def figures(work, block):
    reports = work / "reports/asap7" / block / "base"
    logs = work / "logs/asap7" / block / "base"
    corners = reports / "6_corners.rpt"
    text = read(corners)

    def slack(corner, check, kind):
        pattern = rf"^slack {corner} {check} wns (\S+) tns (\S+)$"
        match = re.search(pattern, text, re.MULTILINE)
        if not match:
            fail(f"no {corner} {check} slack in {corners}")
        return float(match.group(1 if kind == "wns" else 2))

    checks = {f"{check}_{kind}_{corner.lower()}": slack(corner, check, kind)
              for corner in CORNERS for check in ("setup", "hold") for kind in ("wns", "tns")}
    return {
        **checks,
        "cells": int(find(text, r"^cells (\d+)$", corners)),
        "area": metric(logs / "6_report.json", "finish__design__instance__area"),
        "utilization": metric(logs / "6_report.json", "finish__design__instance__utilization"),
        "drc": metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"),
        "unrouted": int(find(text, r"^unrouted nets (\d+)$", corners)),
    }


# Results of the flow's stages, in order
STAGES = (("1_synth.odb", "synthesis"), ("2_floorplan.odb", "floorplan"),
          ("3_place.odb", "placement"), ("4_cts.odb", "clock tree"),
          ("5_1_grt.odb", "global routing"), ("5_route.odb", "detailed routing"),
          ("6_final.odb", "final report"))


def block_status(work, block):
    """Outcome that make pnr wrote for the block, or why there is none."""
    path = work / "status" / block
    if not path.is_file():
        return "not run"
    return path.read_text().strip()


def last_stage(work, block):
    results = work / "results/asap7" / block / "base"
    done = [name for result, name in STAGES if (results / result).is_file()]
    return done[-1] if done else "none"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--max-cells", type=int)
    parser.add_argument("--synth", action="store_true")
    parser.add_argument("--utilization", action="store_true")
    parser.add_argument("work", type=Path)
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    if args.utilization:
        print(utilization(args.work, args.blocks[0]))
        return

    # Size check after synthesis
    if args.synth or args.max_cells is not None:
        for block in args.blocks:
            cells = synth_cells(args.work, block)
            print(f"{block}: {cells} cells after synthesis")
            if args.max_cells is not None and cells > args.max_cells:
                fail(f"{block} is above the limit, split it into its kept submodules")
        return

    header = ("Block", "Setup WNS WC", "Setup WNS BC", "Hold WNS WC", "Hold WNS BC",
              "Setup TNS WC", "Hold TNS BC", "Cells", "Area (um2)", "Util %", "DRC",
              "Unrouted")
    print("{:<26}{:>13}{:>13}{:>12}{:>12}{:>13}{:>12}{:>8}{:>11}{:>7}{:>5}{:>9}".format(*header))
    met = True
    for block in args.blocks:
        outcome = block_status(args.work, block)
        if outcome != "finished":
            print(f"{block:<26}  {outcome} (last stage done: {last_stage(args.work, block)})")
            met = False
            continue
        row = figures(args.work, block)
        print(f"{block:<26}{row['setup_wns_wc']:>13.1f}{row['setup_wns_bc']:>13.1f}"
              f"{row['hold_wns_wc']:>12.1f}{row['hold_wns_bc']:>12.1f}"
              f"{row['setup_tns_wc']:>13.1f}{row['hold_tns_bc']:>12.1f}"
              f"{row['cells']:>8}{row['area']:>11.1f}{100 * row['utilization']:>7.1f}"
              f"{row['drc']:>5}{row['unrouted']:>9}")
        slacks = [row[f"{check}_wns_{corner.lower()}"]
                  for corner in CORNERS for check in ("setup", "hold")]
        met &= min(slacks) >= 0 and row["drc"] == 0 and row["unrouted"] == 0
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
