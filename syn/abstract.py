#!/usr/bin/env python3
# =============================================================================
# abstract.py : LEF and Liberty black box of a unit
# =============================================================================
"""Write a pin-only LEF macro and Liberty cell for one synthesized unit.

Usage: abstract.py NETLIST NAME OUTDIR [MODULE]. Only the port declarations
of MODULE (NAME by default) are read from NETLIST, the unit's synthesized or
elaborated netlist. The parent's repair step links the unit through
these views. Every input pin has the input capacitance of the buffer that
the unit's own repair step puts on each of its ports, and no pin has a
timing arc.
"""

import re
import sys
from pathlib import Path

PORT_BUFFER_CAP_FF = 0.5065
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")


def read_ports(text, name):
    match = re.search(rf"^module\s+{re.escape(name)}\s*\(", text, re.M)
    if not match:
        raise SystemExit(f"abstract: no module {name}")
    body = text[match.end():text.index("endmodule", match.end())]
    ports = []
    for line in body.splitlines():
        port = PORT_LINE.match(line)
        if port:
            high = int(port.group(2)) if port.group(2) else None
            low = int(port.group(3)) if port.group(3) else None
            ports.append((port.group(4), port.group(1), high, low))
    if not ports:
        raise SystemExit(f"abstract: module {name} has no ports")
    return ports


def bits(port):
    name, _, high, low = port
    if high is None:
        return [name]
    step = 1 if high >= low else -1
    return [f"{name}[{index}]" for index in range(low, high + step, step)]


def lef(name, ports):
    lines = ["VERSION 5.7 ;", 'BUSBITCHARS "[]" ;', f"MACRO {name}",
             f"  FOREIGN {name} 0 0 ;", "  SIZE 10.000 BY 10.000 ;", "  CLASS BLOCK ;"]
    for port in ports:
        direction = port[1].upper()
        for pin in bits(port):
            lines += [f"  PIN {pin}", f"    DIRECTION {direction} ;", "    USE SIGNAL ;",
                      "    PORT", "      LAYER M4 ;", "      RECT 0.000 0.000 0.024 0.024 ;",
                      "    END", f"  END {pin}"]
    lines += [f"END {name}", "END LIBRARY", ""]
    return "\n".join(lines)


def liberty(name, ports):
    lines = [f"library ({name}) {{", "  delay_model : table_lookup;",
             '  time_unit : "1ps";', '  voltage_unit : "1V";', '  current_unit : "1mA";',
             "  capacitive_load_unit (1,ff);", '  pulling_resistance_unit : "1kohm";',
             '  leakage_power_unit : "1pW";', "  nom_voltage : 0.7;"]
    ranges = sorted({(high, low) for _, _, high, low in ports if high is not None})
    for high, low in ranges:
        if high < low:
            raise SystemExit(f"abstract: ascending range [{high}:{low}]")
        lines += [f"  type (bus_{high}_{low}) {{", "    base_type : array;",
                  "    data_type : bit;", f"    bit_width : {high - low + 1};",
                  f"    bit_from : {high};", f"    bit_to : {low};", "    downto : true;", "  }"]
    lines += [f"  cell ({name}) {{", "    area : 100;", "    dont_touch : true;",
              "    dont_use : true;"]
    for port_name, direction, high, low in ports:
        attributes = [f"direction : {direction};"]
        if direction == "input":
            attributes.append(f"capacitance : {PORT_BUFFER_CAP_FF};")
        if high is None:
            lines.append(f"    pin ({port_name}) {{ {' '.join(attributes)} }}")
        else:
            lines.append(f"    bus ({port_name}) {{ bus_type : bus_{high}_{low}; "
                         f"{' '.join(attributes)} }}")
    lines += ["  }", "}", ""]
    return "\n".join(lines)


def main():
    if len(sys.argv) not in (4, 5):
        sys.exit("usage: abstract.py NETLIST NAME OUTDIR [MODULE]")
    name = sys.argv[2]
    module = sys.argv[4] if len(sys.argv) == 5 else name
    ports = read_ports(Path(sys.argv[1]).read_text(), module)
    out = Path(sys.argv[3])
    out.mkdir(parents=True, exist_ok=True)
    (out / f"{name}.lef").write_text(lef(name, ports))
    (out / f"{name}.lib").write_text(liberty(name, ports))


if __name__ == "__main__":
    main()
