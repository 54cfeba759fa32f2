#!/usr/bin/env python3
"""Timing and abstract models for the RAM black boxes of one synthesized unit."""

import re
import sys

# RAM timing at the slow corner, in picoseconds
# The black boxes stand for register-file macros that are not generated yet.
# Their read data is taken as valid 300 ps after the clock edge and their
# inputs as needing 150 ps of setup, a little worse than a flop of the library
# because a macro drives its outputs from a sense stage.
CLOCK_TO_OUTPUT = 300
SETUP = 150
OUTPUT_TRANSITION = 40
INPUT_CAPACITANCE = 1.0

PORT_PATTERN = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);")


def read_macros(path):
    macros = {}
    name = None
    for line in open(path):
        header = re.match(r"^module\s+(\S+)\s*\(", line)
        if header:
            name = header.group(1)
            macros[name] = []
            continue
        port = PORT_PATTERN.match(line)
        if port and name:
            direction, msb, lsb, pin = port.groups()
            width = int(msb) - int(lsb) + 1 if msb else 0
            macros[name].append((pin, direction, width))
    return macros


def timing(pin):
    if pin == "clk_i":
        return ""
    if pin.endswith("_o"):
        return f"""      timing () {{
        related_pin : "clk_i";
        timing_type : rising_edge;
        cell_rise (scalar) {{ values ("{CLOCK_TO_OUTPUT}"); }}
        cell_fall (scalar) {{ values ("{CLOCK_TO_OUTPUT}"); }}
        rise_transition (scalar) {{ values ("{OUTPUT_TRANSITION}"); }}
        fall_transition (scalar) {{ values ("{OUTPUT_TRANSITION}"); }}
      }}
"""
    return f"""      timing () {{
        related_pin : "clk_i";
        timing_type : setup_rising;
        rise_constraint (scalar) {{ values ("{SETUP}"); }}
        fall_constraint (scalar) {{ values ("{SETUP}"); }}
      }}
"""


def write_liberty(path, library, cells):
    widths = sorted({width for ports in cells.values() for _, _, width in ports if width})
    with open(path, "w") as out:
        out.write(f"library ({library}) {{\n")
        out.write('  delay_model : table_lookup;\n  time_unit : "1ps";\n')
        out.write('  voltage_unit : "1V";\n  current_unit : "1mA";\n')
        out.write("  capacitive_load_unit (1, ff);\n")
        out.write('  pulling_resistance_unit : "1kohm";\n  leakage_power_unit : "1pW";\n')
        out.write("  nom_process : 1;\n  nom_temperature : 100;\n  nom_voltage : 0.63;\n")
        for width in widths:
            out.write(f"  type (bus{width}) {{\n    base_type : array;\n    data_type : bit;\n")
            out.write(f"    bit_width : {width};\n    bit_from : {width - 1};\n")
            out.write("    bit_to : 0;\n    downto : true;\n  }\n")
        for cell, ports in cells.items():
            out.write(f"  cell ({cell}) {{\n    area : 0;\n    is_macro_cell : true;\n")
            for pin, direction, width in ports:
                kind = f"bus ({pin})" if width else f"pin ({pin})"
                out.write(f"    {kind} {{\n")
                if width:
                    out.write(f"      bus_type : bus{width};\n")
                out.write(f"      direction : {direction};\n")
                if direction == "input":
                    out.write(f"      capacitance : {INPUT_CAPACITANCE};\n")
                if pin == "clk_i":
                    out.write("      clock : true;\n")
                out.write(timing(pin))
                out.write("    }\n")
            out.write("  }\n")
        out.write("}\n")


def write_lef(path, cells):
    with open(path, "w") as out:
        out.write('VERSION 5.8 ;\nBUSBITCHARS "[]" ;\nDIVIDERCHAR "/" ;\n')
        for cell, ports in cells.items():
            pins = []
            for pin, direction, width in ports:
                names = [f"{pin}[{bit}]" for bit in range(width)] if width else [pin]
                pins += [(name, direction) for name in names]
            height = max(2.0, 0.144 * len(pins))
            out.write(f"MACRO {cell}\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n")
            out.write(f"  SIZE 20.0 BY {height:.3f} ;\n")
            for index, (name, direction) in enumerate(pins):
                low = 0.144 * index
                out.write(f"  PIN {name}\n    DIRECTION {direction.upper()} ;\n")
                out.write("    USE SIGNAL ;\n    PORT\n      LAYER M4 ;\n")
                out.write(f"        RECT 0 {low:.3f} 0.024 {low + 0.024:.3f} ;\n")
                out.write("    END\n  END " + name + "\n")
            out.write(f"END {cell}\n")
        out.write("END LIBRARY\n")


def main():
    top, netlist, macros_file, out_netlist, out_lib, out_lef = sys.argv[1:7]
    macros = read_macros(macros_file)
    names = {old: f"{top}_ram{index}" for index, old in enumerate(sorted(macros))}
    cells = {names[old]: ports for old, ports in macros.items()}

    # Escaped instance-path names become the short cell names
    text = open(netlist).read()
    for old, new in names.items():
        escaped = old if old.startswith("\\") else "\\" + old
        text = text.replace(escaped + " ", new + " ")
    open(out_netlist, "w").write(text)

    write_liberty(out_lib, f"{top}_macros", cells)
    write_lef(out_lef, cells)
    print(f"{top}: {len(cells)} RAM macros")


if __name__ == "__main__":
    main()
