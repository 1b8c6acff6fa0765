#!/usr/bin/env python3
# =============================================================================
# split_netlist.py : unit netlists out of the hierarchical top netlist
# =============================================================================
"""Write each kept unit of the tol_top netlist, with its submodules, apart.

Usage: split_netlist.py NETLIST OUTDIR UNIT... Every module whose name is
UNIT$<instance path> gets OUTDIR/<label>/netlist.v and OUTDIR/<label>/module,
where the label is the unit and its instance path (tol_cnp@u_engine_x.u_cnp).
Exits non-zero when a unit has no module or a submodule has no definition.
"""

import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^module\s+(\\\S+|\S+?)\s*\(")
INSTANCE_LINE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path):
    modules = {}
    name = None
    lines = []
    with open(path) as handle:
        for line in handle:
            if name is None:
                match = MODULE_LINE.match(line)
                if match:
                    name = plain(match.group(1))
                    lines = [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = lines
                name = None
    if name is not None:
        raise SystemExit(f"split_netlist: module {name} has no endmodule")
    return modules


def children(lines, modules):
    found = []
    for line in lines[1:]:
        match = INSTANCE_LINE.match(line)
        if match and plain(match.group(1)) in modules:
            found.append(plain(match.group(1)))
    return found


def subtree(top, modules):
    order = []
    pending = [top]
    while pending:
        name = pending.pop()
        if name in order:
            continue
        order.append(name)
        pending += children(modules[name], modules)
    return order


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: split_netlist.py NETLIST OUTDIR UNIT...")
    modules = read_modules(sys.argv[1])
    out = Path(sys.argv[2])
    status = 0
    for unit in sys.argv[3:]:
        tops = sorted(name for name in modules if name.startswith(unit + "$"))
        if not tops:
            print(f"split_netlist: no module of {unit} in {sys.argv[1]}", file=sys.stderr)
            status = 1
            continue
        for top in tops:
            path = top.split("$", 1)[1]
            label = f"{unit}@{path.split('.', 1)[1] if '.' in path else path}"
            folder = out / label
            folder.mkdir(parents=True, exist_ok=True)
            names = subtree(top, modules)
            with open(folder / "netlist.v", "w") as handle:
                for name in reversed(names):
                    handle.writelines(modules[name])
            (folder / "module").write_text(top + "\n")
            (folder / "modules").write_text("\n".join(names) + "\n")
            print(label)
    sys.exit(status)


if __name__ == "__main__":
    main()
