#!/usr/bin/env python3
# =============================================================================
# pnr_budgets.py : port budgets of the layout units from the whole design
# =============================================================================
import argparse
import csv
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

from pnr_body import port_name, top_pin

STATIC_INPUTS = ("rst_n", "instance_id")


class Failure(Exception):
    pass


def read_table(path, columns):
    if not path.is_file():
        raise Failure(f"{path} is missing")
    with path.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if not rows:
        raise Failure(f"{path} holds no pin")
    missing = set(columns) - set(rows[0])
    if missing:
        raise Failure(f"{path} lacks the columns {sorted(missing)}")
    return rows


def number(text, path, row):
    if text == "-":
        return None
    try:
        return float(text)
    except ValueError:
        raise Failure(f"{path}: cannot read {text!r} for {row['instance']}/{row['pin']}") from None


def core_period(sdc):
    match = re.search(r"^set core_period\s+(\d+(?:\.\d+)?)", sdc.read_text(), re.M)
    if not match:
        raise Failure(f"{sdc} sets no core_period")
    return float(match.group(1))


def layout_units(units_file):
    units = {}
    for line in units_file.read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields:
            units[fields[0]] = fields[1]
    return units


def port_widths(netlist):
    """Bits of every port of each module kept in the netlist of synthesis."""
    widths = defaultdict(dict)
    module = None
    for line in netlist.read_text().splitlines():
        match = re.match(r"^\s*module\s+(\\\S+|\w+)", line)
        if match:
            module = re.sub(r"(\$v?\d+|__[0-9a-f]+)$", "", match.group(1).lstrip("\\"))
            continue
        match = re.match(r"^\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*(\w+)\s*;", line)
        if module and match:
            direction, high, low, name = match.groups()
            if high is None:
                bits = [name]
            else:
                bits = [f"{name}[{bit}]" for bit in range(min(int(high), int(low)),
                                                        max(int(high), int(low)) + 1)]
            widths[module].update({bit: direction for bit in bits})
    return widths


def add_unconnected(rows, widths):
    """Rows for the port bits that the netlist leaves unconnected at an
    instance, which no path crosses and the timer does not list."""
    listed = defaultdict(set)
    modules = {}
    for row in rows:
        listed[row["instance"]].add(row["pin"])
        modules[row["instance"]] = row["module"]
    added = []
    for instance, module in modules.items():
        for bit, direction in widths.get(module, {}).items():
            if bit in listed[instance] or bit.split("[", 1)[0] in ("clk", "mclk", "tdm_bclk_i"):
                continue
            added.append({"instance": instance, "module": module, "direction": direction, "pin": bit,
                          "arrival_max": "-", "required_max": "-", "arrival_min": "-",
                          "required_min": "-"})
    return rows + added, len(added)


def bit_order(name):
    match = re.match(r"^(.*?)(?:\[(\d+)\])?$", name)
    return match.group(1), int(match.group(2) or 0)


def budgets(rows, period, path):
    """Per module and pin: direction, max and min delays, and the slacks."""
    pins = defaultdict(lambda: {"direction": None, "max": [], "min": [], "slack": []})
    for row in rows:
        pin = pins[(row["module"], row["pin"])]
        pin["direction"] = row["direction"]
        arrival_max = number(row["arrival_max"], path, row)
        required_max = number(row["required_max"], path, row)
        arrival_min = number(row["arrival_min"], path, row)
        required_min = number(row["required_min"], path, row)
        if arrival_max is not None and required_max is not None:
            pin["slack"].append((required_max - arrival_max, row["instance"]))
        if row["direction"] == "input":
            if arrival_max is not None:
                pin["max"].append(arrival_max)
            if arrival_min is not None:
                pin["min"].append(arrival_min)
        else:
            if required_max is not None:
                pin["max"].append(period - required_max)
            if required_min is not None:
                pin["min"].append(-required_min)
    return pins


def write_budget(path, unit, module, pins, generator):
    inputs = defaultdict(list)
    outputs = defaultdict(list)
    untimed = []
    for (owner, name), pin in pins.items():
        if owner != module or top_pin(name, pin["direction"]):
            continue
        # A pin that no timed path crosses in the design leaves the unit the
        # whole period, and its hold is taken at the clock edge.
        if pin["max"]:
            delay_max = math.ceil(max(pin["max"]))
        else:
            delay_max = 0
            untimed.append(name)
        delay_min = math.floor(min(pin["min"])) if pin["min"] else 0
        table = inputs if pin["direction"] == "input" else outputs
        table[(delay_max, delay_min)].append(name)

    lines = [
        "# " + "=" * 77,
        f"# {path.name} : port budgets of the layout unit {unit}",
        "# " + "=" * 77,
        f"# Generated by {generator} from the synthesis of the whole design.",
        "# Times in picoseconds on the core clock, from the static timer on the",
        "# netlist of synthesis, with wire loads for max delays and none for min.",
        f"# Pins that no timed path crosses in the design: {len(untimed)}.",
        "",
    ]
    for command, table in (("set_input_delay", inputs), ("set_output_delay", outputs)):
        for (delay_max, delay_min), names in sorted(table.items(), key=lambda item: min(
                bit_order(name) for name in item[1])):
            ports = " ".join(sorted(names, key=bit_order))
            lines.append(f"{command} -clock clk -max {delay_max:5d} [get_ports {{{ports}}}]")
            lines.append(f"{command} -clock clk -min {delay_min:5d} [get_ports {{{ports}}}]")
    path.write_text("\n".join(lines) + "\n")
    return sum(len(names) for names in inputs.values()) + sum(len(names) for names in outputs.values())


def held_rows(rows, module, modules, top):
    """Border rows of the units directly inside the instance of a module,
    with the instance named as in the cut of that module."""
    if module == top:
        prefix = ""
    else:
        instances = sorted({row["instance"] for row in rows if row["module"] == module})
        if len(instances) != 1:
            raise Failure(f"module {module} has {len(instances)} instances, not one")
        prefix = instances[0] + "/"
    held = []
    for row in rows:
        if not row["instance"].startswith(prefix) or row["module"] == module:
            continue
        local = row["instance"][len(prefix):]
        if "/" in local or row["module"] not in modules:
            continue
        held.append(dict(row, instance=local))
    return held


def write_body_budget(path, unit, module, rows, pins, period, generator, top, own):
    """Budgets of the own logic of a module that holds units, whose ports
    are the pins of those units, seen from outside them, and the module's
    own pins."""
    table = defaultdict(lambda: {"max": [], "min": []})
    for row in rows:
        base, bit = bit_order(row["pin"])
        name = port_name(f"{row['instance']}__{base}") + (f"[{bit}]" if "[" in row["pin"] else "")
        if row["direction"] == "output":
            direction = "input"
            delay_max = number(row["arrival_max"], path, row)
            delay_min = number(row["arrival_min"], path, row)
        else:
            direction = "output"
            required_max = number(row["required_max"], path, row)
            required_min = number(row["required_min"], path, row)
            delay_max = None if required_max is None else period - required_max
            delay_min = None if required_min is None else -required_min
        entry = table[(direction, name)]
        if delay_max is not None:
            entry["max"].append(delay_max)
        if delay_min is not None:
            entry["min"].append(delay_min)

    # the module's own pins, timed from outside it
    if own:
        for (owner, name), pin in pins.items():
            if owner != module:
                continue
            entry = table[(pin["direction"], name)]
            entry["max"].extend(pin["max"])
            entry["min"].extend(pin["min"])

    groups = defaultdict(list)
    untimed = 0
    for (direction, name), entry in table.items():
        if not entry["max"]:
            untimed += 1
        delay_max = math.ceil(max(entry["max"])) if entry["max"] else 0
        delay_min = math.floor(min(entry["min"])) if entry["min"] else 0
        groups[(direction, delay_max, delay_min)].append(name)

    static = " ".join(name + "*" for name in STATIC_INPUTS)
    lines = [
        "# " + "=" * 77,
        f"# {path.name} : port budgets of the layout unit {unit}",
        "# " + "=" * 77,
        f"# Generated by {generator} from the synthesis of the whole design.",
        "# Times in picoseconds on the core clock, from the static timer on the",
        "# netlist of synthesis, with wire loads for max delays and none for min.",
        "# Each port that joins the pin of a unit cut out of this one is timed",
        "# from the other side of that pin. Ports of the wires that join two units",
        "# alone are not in the layout, so each group applies to the ports that",
        "# it finds.",
        f"# Pins that no timed path crosses in the design: {untimed}.",
        "",
    ]
    if not own:
        lines += [
            "# resets and the instance number, as in the subsystem's constraints",
            f"set_input_delay -clock clk -max {0.3 * period:g} [get_ports -quiet {{{static}}}]",
            f"set_input_delay -clock clk -min 0 [get_ports -quiet {{{static}}}]",
            "",
        ]
    lines += [
        "proc budget {command delay_max delay_min names} {",
        "  set ports [get_ports -quiet $names]",
        "  if {[llength $ports]} {",
        "    $command -clock clk -max $delay_max $ports",
        "    $command -clock clk -min $delay_min $ports",
        "  }",
        "}",
        "",
    ]
    for (direction, delay_max, delay_min), names in sorted(
            groups.items(), key=lambda item: (item[0][0], min(bit_order(name) for name in item[1]))):
        command = "set_input_delay" if direction == "input" else "set_output_delay"
        ports = " ".join(sorted(names, key=bit_order))
        lines.append(f"budget {command} {delay_max} {delay_min} {{{ports}}}")
    path.write_text("\n".join(lines) + "\n")
    return len(table)


def main():
    parser = argparse.ArgumentParser(description="port budgets of the layout units")
    parser.add_argument("--borders", type=Path, required=True, help="times at the unit borders")
    parser.add_argument("--sdc", type=Path, required=True, help="constraints of the subsystem")
    parser.add_argument("--units", type=Path, required=True, help="list of layout units")
    parser.add_argument("--out", type=Path, required=True, help="folder of the budget files")
    parser.add_argument("--netlist", type=Path, required=True, help="netlist of synthesis")
    parser.add_argument("--top", default="rdn_dsp_top", help="top module of the design")
    parser.add_argument("only", nargs="*", help="units to write, all by default")
    args = parser.parse_args()

    try:
        period = core_period(args.sdc)
        rows = read_table(args.borders, ("instance", "module", "direction", "pin", "arrival_max",
                                         "required_max", "arrival_min", "required_min"))
        if not args.netlist.is_file():
            raise Failure(f"{args.netlist} is missing")
        rows, unconnected = add_unconnected(rows, port_widths(args.netlist))
        print(f"pnr_budgets: {unconnected} port bits that the netlist leaves unconnected")
        pins = budgets(rows, period, args.borders)
        units = layout_units(args.units)
        modules = {module for module, _ in pins}
        unit_modules = set(units.values())
        args.out.mkdir(parents=True, exist_ok=True)

        failed = False
        for unit in args.only or units:
            if unit not in units:
                raise Failure(f"{unit} is not a layout unit")
            module = units[unit]
            held = held_rows(rows, module, unit_modules, args.top) if module in modules or \
                module == args.top else []
            if held:
                count = write_body_budget(args.out / f"{unit}.sdc", unit, module, held, pins, period,
                                          "scripts/pnr_budgets.py", args.top, module != args.top)
                print(f"pnr_budgets: {unit}: {count} pins of its own and of the units inside it")
                continue
            if module not in modules:
                print(f"pnr_budgets: {unit}: module {module} is not in the design")
                failed = True
                continue
            count = write_budget(args.out / f"{unit}.sdc", unit, module, pins, "scripts/pnr_budgets.py")
            print(f"pnr_budgets: {unit}: {count} pins")

        # A border whose two sides take more than the period misses in the
        # whole design too.
        conflicts = sorted((min(pin["slack"]), module, name) for (module, name), pin in pins.items()
                           if pin["slack"] and min(pin["slack"])[0] < 0)
        for (slack, instance), module, name in conflicts:
            print(f"pnr_budgets: conflict at {instance}/{name} ({module}): the two sides take "
                  f"{-slack:.1f} ps more than the period")
        if conflicts or failed:
            return 1
    except Failure as failure:
        print(f"pnr_budgets: {failure}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
