#!/usr/bin/env python3
"""Liberty model of a black box, its pins timed as syn/NAME.pins classes them."""

import argparse
import json
import re
import sys

TOKEN = re.compile(r'"(?:[^"\\]|\\.)*"|[{}();:,]|[^\s{}();:,"]+')


def tokens(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = text.replace("\\\n", " ")
    return TOKEN.findall(text)


class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = []  # (name, value) or (name, [args]) in file order
        self.groups = []

    def find(self, kind, arg=None):
        for group in self.groups:
            if group.kind == kind and (arg is None or group.args == [arg]):
                return group
        return None

    def attr(self, name):
        for key, value in self.attrs:
            if key == name:
                return value
        return None


def parse(text):
    words = tokens(text)
    root = Group("root", [])
    stack = [root]
    i = 0
    while i < len(words):
        word = words[i]
        if word == "}":
            stack.pop()
            i += 1
        elif word == ";":
            i += 1
        elif i + 1 < len(words) and words[i + 1] == ":":
            value = words[i + 2]
            stack[-1].attrs.append((word, value.strip('"')))
            i += 3
        elif i + 1 < len(words) and words[i + 1] == "(":
            j = i + 2
            args = []
            while words[j] != ")":
                if words[j] != ",":
                    args.append(words[j].strip('"'))
                j += 1
            if j + 1 < len(words) and words[j + 1] == "{":
                group = Group(word, args)
                stack[-1].groups.append(group)
                stack.append(group)
                i = j + 2
            else:
                stack[-1].attrs.append((word, args))
                i = j + 1
        else:
            raise SystemExit(f"box_model.py: Liberty not understood at '{word}'")
    return root


def table(kind, template, index_1, index_2, rows):
    lines = [f"{kind} ({template}) {{"]
    lines.append(f'  index_1 ("{", ".join(index_1)}");')
    lines.append(f'  index_2 ("{", ".join(index_2)}");')
    body = ", \\\n    ".join('"' + ", ".join(row) + '"' for row in rows)
    lines.append(f"  values ( \\\n    {body} \\\n  );")
    lines.append("}")
    return lines


def arc_tables(arc, template, delay=None):
    """The rise and fall tables of a timing arc, delays replaced by a constant if given."""
    lines = []
    for kind in ("cell_rise", "rise_transition", "cell_fall", "fall_transition"):
        group = arc.find(kind)
        if group is None or group.args != [template]:
            raise SystemExit(f"box_model.py: register arc lacks {kind} on {template}")
        index_1 = [v.strip() for v in group.attr("index_1")[0].split(",")]
        index_2 = [v.strip() for v in group.attr("index_2")[0].split(",")]
        rows = [[v.strip() for v in row.split(",")] for row in group.attr("values")]
        if delay is not None and kind.startswith("cell_"):
            rows = [[f"{delay:g}"] * len(row) for row in rows]
        lines += table(kind, template, index_1, index_2, rows)
    return lines


def sdc_figures(path):
    figures = {}
    uncertainty = None
    for line in open(path):
        match = re.match(r"\s*set\s+(\w+)\s+([0-9.]+)\s*$", line)
        if match:
            figures[match.group(1)] = float(match.group(2))
        match = re.match(r"\s*set_clock_uncertainty\s+([0-9.]+)\b", line)
        if match:
            uncertainty = float(match.group(1))
    for name in ("clock_period", "input_max", "output_max"):
        if name not in figures:
            raise SystemExit(f"box_model.py: {path} sets no {name}")
    if uncertainty is None:
        raise SystemExit(f"box_model.py: {path} sets no clock uncertainty")
    return figures, uncertainty


def pin_classes(path, ports):
    """The class of every bit of every port, checked to cover each bit once."""
    classes = {name: [None] * len(port["bits"]) for name, port in ports.items()}
    for number, line in enumerate(open(path), 1):
        line = line.split("#")[0].split()
        if not line:
            continue
        name, bits, kind = line
        if name not in classes or kind not in ("register", "budget", "clock"):
            raise SystemExit(f"box_model.py: {path}:{number}: unknown pin or class")
        width = len(classes[name])
        high, low = (width - 1, 0) if bits == "all" else map(int, bits.split(":"))
        if not width > high >= low >= 0:
            raise SystemExit(f"box_model.py: {path}:{number}: bits outside {name}[{width - 1}:0]")
        for bit in range(low, high + 1):
            if classes[name][bit] is not None:
                raise SystemExit(f"box_model.py: {path}:{number}: {name}[{bit}] given twice")
            classes[name][bit] = kind
    for name, bits in classes.items():
        if None in bits:
            raise SystemExit(f"box_model.py: {path}: {name}[{bits.index(None)}] has no class")
    return classes


def pin_patterns(ports, classes, direction):
    """Hierarchical pin patterns of the budget bits of one direction."""
    patterns = []
    for name, bits in classes.items():
        if ports[name]["direction"] != direction or "budget" not in bits:
            continue
        if len(bits) == 1:
            patterns.append(f"*/{name}")
        elif all(kind == "budget" for kind in bits):
            patterns.append(f"*/{name}[*]")
        else:
            patterns += [f"*/{name}[{bit}]" for bit, kind in enumerate(bits) if kind == "budget"]
    return patterns


def write_exceptions(path, cell, ports, classes):
    # A budget output of one box that meets a budget input of another has
    # both port delays against it, more than the period, although no logic
    # of the top lies between them. Such a path is timed by neither run.
    outputs = pin_patterns(ports, classes, "output")
    inputs = pin_patterns(ports, classes, "input")
    with open(path, "w") as handle:
        handle.write(f"# paths between budget pins of two {cell} boxes, written by syn/box_model.py\n")
        if outputs and inputs:
            handle.write(f"set_false_path -through [get_pins -hierarchical {{{' '.join(outputs)}}}] \\\n"
                         f"  -to [get_pins -hierarchical {{{' '.join(inputs)}}}]\n")
        else:
            handle.write("# none, since the box lacks budget outputs or budget inputs\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cell", required=True, help="module kept as a black box")
    parser.add_argument("--ports", required=True, help="port list as JSON")
    parser.add_argument("--pins", required=True, help="timing class of every pin")
    parser.add_argument("--sdc", required=True, help="constraints of the module alone")
    parser.add_argument("--register-lib", required=True, help="Liberty file of the register cell")
    parser.add_argument("--register", required=True, help="register cell with a true output")
    parser.add_argument("-o", "--output", required=True, help="Liberty model")
    parser.add_argument("--exceptions", help="SDC of the paths that the budgets leave untimed")
    args = parser.parse_args()

    ports = json.load(open(args.ports))["modules"][args.cell]["ports"]
    classes = pin_classes(args.pins, ports)
    figures, uncertainty = sdc_figures(args.sdc)
    period = figures["clock_period"]
    input_budget = period - figures["input_max"] - uncertainty
    output_budget = period - figures["output_max"] - uncertainty

    kit = parse(open(args.register_lib).read()).groups[0]
    cell = kit.find("cell", args.register)
    if cell is None:
        raise SystemExit(f"box_model.py: no cell {args.register} in {args.register_lib}")
    data_pin = cell.find("pin", "D")
    clock_pin = next(p for p in cell.groups if p.kind == "pin" and p.attr("clock") == "true")
    output_pin = next(p for p in cell.groups if p.kind == "pin" and p.attr("direction") == "output")
    if output_pin.attr("function") != "IQ":
        raise SystemExit(f"box_model.py: {args.register} does not put out its stored value")
    arc = next(t for t in output_pin.groups
               if t.kind == "timing" and t.attr("timing_type") == "rising_edge")
    template = arc.find("cell_rise").args[0]
    template_group = kit.find("lu_table_template", template)

    units = {key: value for key, value in kit.attrs
             if key in ("time_unit", "voltage_unit", "current_unit", "pulling_resistance_unit",
                        "leakage_power_unit", "nom_process", "nom_temperature", "nom_voltage")
             or key.endswith("_pct_rise") or key.endswith("_pct_fall")
             or key == "slew_derate_from_library"}

    out = [f"library ({args.cell}_box) {{", "  delay_model : table_lookup;"]
    for key, value in units.items():
        quoted = f'"{value}"' if key.endswith("_unit") else value
        out.append(f"  {key} : {quoted};")
    out.append(f"  capacitive_load_unit ({', '.join(kit.attr('capacitive_load_unit'))});")
    out.append(f"  lu_table_template ({template}) {{")
    for key, value in template_group.attrs:
        if isinstance(value, list):
            out.append(f'    {key} ("{", ".join(value)}");')
        else:
            out.append(f"    {key} : {value};")
    out.append("  }")

    for name, port in ports.items():
        width = len(port["bits"])
        if width > 1:
            out.append(f"  type ({name}_bus) {{ base_type : array; data_type : bit; "
                       f"bit_width : {width}; bit_from : {width - 1}; bit_to : 0; downto : true; }}")

    out.append(f"  cell ({args.cell}) {{")
    out.append("    area : 0;")
    clock_name = None
    for name, bits in classes.items():
        if "clock" in bits:
            clock_name = name
    if clock_name is None:
        raise SystemExit("box_model.py: no clock pin")

    def timing(kind, direction):
        if kind == "clock":
            return []
        if direction == "input":
            if kind == "register":
                raise SystemExit("box_model.py: register inputs are not modelled, give them a budget")
            value = f"{input_budget:g}"
            return [f'timing () {{ related_pin : "{clock_name}"; timing_type : setup_rising;',
                    f'  rise_constraint (scalar) {{ values ("{value}"); }}',
                    f'  fall_constraint (scalar) {{ values ("{value}"); }}', "}"]
        delay = output_budget if kind == "budget" else None
        return ([f'timing () {{ related_pin : "{clock_name}"; timing_type : rising_edge; '
                 "timing_sense : non_unate;"]
                + ["  " + line for line in arc_tables(arc, template, delay)] + ["}"])

    for name, bits in classes.items():
        direction = ports[name]["direction"]
        head = [f"direction : {direction};"]
        if direction == "input":
            source = clock_pin if bits[0] == "clock" else data_pin
            head.append(f"capacitance : {source.attr('capacitance')};")
        if bits[0] == "clock":
            head.append("clock : true;")
        width = len(bits)
        if width == 1:
            out.append(f"    pin ({name}) {{")
            out += ["      " + line for line in head + timing(bits[0], direction)]
            out.append("    }")
            continue
        out.append(f"    bus ({name}) {{")
        out.append(f"      bus_type : {name}_bus;")
        out += ["      " + line for line in head]
        low = 0
        while low < width:
            high = low
            while high + 1 < width and bits[high + 1] == bits[low]:
                high += 1
            out.append(f"      pin ({name}[{high}:{low}]) {{")
            out += ["        " + line for line in timing(bits[low], direction)]
            out.append("      }")
            low = high + 1
        out.append("    }")
    out += ["  }", "}"]

    with open(args.output, "w") as handle:
        handle.write("\n".join(out) + "\n")
    if args.exceptions:
        write_exceptions(args.exceptions, args.cell, ports, classes)
    print(f"box_model.py: {args.output}: {args.cell}, registers at {args.register}, "
          f"budget inputs due {figures['input_max']:g} ps and outputs at {output_budget:g} ps "
          f"after the edge")


if __name__ == "__main__":
    sys.exit(main())
