# =============================================================================
# netlist.py : reading and relinking Yosys Verilog netlists
# =============================================================================
"""Modules, black-box instances and their parameters in write_verilog output."""

import re

MODULE_LINE = re.compile(r"^module\s+(\\\S+|[\w$]+)\s*\(")
PARAMETER_START = re.compile(r"^(\s+)(\\\S+|[\w$]+) #\($")
PARAMETER_ITEM = re.compile(r"^\s+\.(\\\S+|[\w$]+)\((.*)\),?$")
PARAMETER_END = re.compile(r"^\s+\) (\\\S+|[\w$]+)\s*\($")
INSTANCE_LINE = re.compile(r"^(\s+)(\\\S+|[\w$]+) (\\\S+|[\w$]+)\s*\($")
LITERAL = re.compile(r"^(\d+)?'(s?)([bdh])([0-9a-fA-F_xXzZ]+)$")


class NetlistError(Exception):
    pass


def plain(name):
    return name[1:] if name.startswith("\\") else name


def value_of(literal):
    """Integer of a Verilog literal as write_verilog prints it."""
    text = literal.strip()
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    match = LITERAL.match(text)
    if not match or re.search(r"[xXzZ]", match.group(4)):
        raise NetlistError(f"unsupported parameter value {literal!r}")
    base = {"b": 2, "d": 10, "h": 16}[match.group(3)]
    value = int(match.group(4).replace("_", ""), base)
    width = int(match.group(1)) if match.group(1) else 32
    if match.group(2) and value >> (width - 1):
        value -= 1 << width
    return value


def read_modules(text):
    """Module name to its lines, in file order."""
    modules = {}
    name = None
    lines = []
    for line in text.splitlines(keepends=True):
        if name is None:
            match = MODULE_LINE.match(line)
            if match:
                name = plain(match.group(1))
                lines = [line]
            continue
        lines.append(line)
        if line.startswith("endmodule"):
            if name in modules:
                raise NetlistError(f"module {name} defined twice")
            modules[name] = lines
            name = None
    if name is not None:
        raise NetlistError(f"module {name} has no endmodule")
    return modules


def scan(lines, wanted):
    """Instances of wanted modules in one module: index range, type, name, params."""
    found = []
    index = 0
    while index < len(lines):
        line = lines[index].rstrip("\n")
        match = PARAMETER_START.match(line)
        if match and plain(match.group(2)) in wanted:
            params = {}
            end = index + 1
            while True:
                if end >= len(lines):
                    raise NetlistError(f"unterminated parameters of {match.group(2)}")
                text = lines[end].rstrip("\n")
                closing = PARAMETER_END.match(text)
                if closing:
                    break
                item = PARAMETER_ITEM.match(text)
                if not item:
                    raise NetlistError(f"unparsed parameter line {text!r}")
                params[plain(item.group(1))] = item.group(2)
                end += 1
            found.append({"first": index, "last": end, "indent": match.group(1),
                          "module": plain(match.group(2)), "path": plain(closing.group(1)),
                          "params": params})
            index = end + 1
            continue
        match = INSTANCE_LINE.match(line)
        if match and plain(match.group(2)) in wanted:
            found.append({"first": index, "last": index, "indent": match.group(1),
                          "module": plain(match.group(2)), "path": plain(match.group(3)),
                          "params": {}})
        index += 1
    return found


def instances(modules, wanted):
    """Instances of wanted modules in every module, with their parameters."""
    result = []
    for name, lines in modules.items():
        for instance in scan(lines, wanted):
            instance["parent"] = name
            result.append(instance)
    return result


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else "\\" + name + " "


def relink(lines, wanted, rename):
    """The module lines with each wanted instance renamed and its parameters dropped.

    rename(instance) gives the new module name of an instance.
    """
    result = []
    last = -1
    for instance in scan(lines, wanted):
        result += lines[last + 1:instance["first"]]
        result.append(f"{instance['indent']}{escaped(rename(instance))} "
                      f"{escaped(instance['path'])} (\n")
        last = instance["last"]
    result += lines[last + 1:]
    return result
