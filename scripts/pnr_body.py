#!/usr/bin/env python3
# =============================================================================
# pnr_body.py : own logic of a layout unit that holds other units
# =============================================================================
import argparse
from collections import Counter
import fnmatch
import re
import shutil
import subprocess
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
INSTANCE = re.compile(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*(?:\[[^\]]*\]\s*)?\()", re.M)
PORT = re.compile(r"^\s*(input|output)\s*(\[(\d+):(\d+)\])?\s*(\\\S+|\w+)\s*;", re.M)
TOKEN = re.compile(r"\\\S+|[A-Za-z_$][\w$]*")
WHOLE_ASSIGN = re.compile(r"^\s*assign\s+(\\\S+ |\w+)\s*=\s*(\\\S+ |\w+)\s*;", re.M)
SUBSYSTEM = "rdn_dsp_top"

# pins of the subsystem, which keep the figures of its constraints
TOP_INPUTS = ("s_apb_*", "m_axi_*")
TOP_OUTPUTS = ("s_apb_*", "m_axi_*", "irq_host", "fault_*", "tdm_bclk_oe", "tdm_fsync_oe")
SERIAL_PINS = ("clk", "mclk", "tdm_bclk_i", "mclk_rst_n", "tdm_fsync_i", "tdm_sdin", "tdm_fsync_o",
               "tdm_sdout", "tdm_sdout_oe", "tdm_bclk_o")

KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "always", "if", "else",
            "case", "for", "begin", "end", "function", "localparam", "parameter", "generate", "integer"}


class Failure(Exception):
    pass


def layout_units(path):
    units = {}
    for line in path.read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields:
            units[fields[0]] = (fields[1], fields[2])
    return units


def sources(filelist):
    found = []
    for line in Path(filelist).read_text().splitlines():
        line = re.sub(r"(//|#).*$", "", line).strip()
        if not line or line.startswith("+incdir+"):
            continue
        nested = re.match(r"^-f\s+(\S+)$", line)
        if nested:
            found += sources(nested.group(1))
        else:
            found.append(line)
    return found


def held_units(top, filelist, unit_modules):
    """Modules of other units reached from top, without looking inside them."""
    children = {}
    for source in sources(filelist):
        text = re.sub(r"//.*$", "", Path(source).read_text(), flags=re.M)
        for body in re.split(r"\bendmodule\b", text):
            name = MODULE.search(body)
            if name:
                children[name.group(1)] = {match for match in INSTANCE.findall(body)
                                           if match not in KEYWORDS}
    if top not in children:
        raise Failure(f"module {top} is not in {filelist}")
    held, seen, queue = set(), set(), [top]
    while queue:
        module = queue.pop()
        for child in children.get(module, ()):
            if child in seen:
                continue
            seen.add(child)
            if child in unit_modules:
                held.add(child)
            else:
                queue.append(child)
    return held


def port_name(name):
    """Plain name of a port made by the cut, as the budgets name it."""
    return re.sub(r"[^A-Za-z0-9_]", "_", name.lstrip("\\").strip())


def port_bits(text):
    """Port bits of a module, leaving out the inputs of its functions."""
    text = re.sub(r"^\s*function\b.*?^\s*endfunction\b", "", text, flags=re.M | re.S)
    bits = []
    for match in PORT.finditer(text):
        direction, _, high, low, name = match.groups()
        if high is None:
            bits.append((direction, name))
        else:
            bits += [(direction, f"{name}[{bit}]") for bit in range(min(int(high), int(low)),
                                                                  max(int(high), int(low)) + 1)]
    return bits


def top_pin(name, direction):
    """A pin of the subsystem, which the unit constraints time."""
    bare = name.split("[", 1)[0]
    patterns = TOP_INPUTS if direction == "input" else TOP_OUTPUTS
    return bare in SERIAL_PINS or any(fnmatch.fnmatchcase(bare, pattern) for pattern in patterns)


def yosys(script, log):
    with log.open("w") as handle:
        result = subprocess.run(["yosys", "-q", "-s", str(script)], stdout=handle,
                                stderr=subprocess.STDOUT)
    if result.returncode:
        raise Failure(f"yosys stopped with exit {result.returncode}, log in {log}")


def cut_body(unit, units_path, out, blackboxes):
    """Cut the units held by a unit out of its RTL. Gives the body's source,
    the number of held units and of dropped ports, or None for a unit that
    holds no other unit."""
    units = layout_units(units_path)
    if unit not in units:
        raise Failure(f"{unit} is not a layout unit")
    top, filelist = units[unit]
    unit_modules = {module for module, _ in units.values()} - {top}
    held = held_units(top, filelist, unit_modules)
    shutil.rmtree(out, ignore_errors=True)
    if not held:
        return None
    out.mkdir(parents=True)

    # The units below are read as black boxes and cut out at their pins,
    # which become ports named after the instance and the pin.
    boxes = " ".join(f"--blackboxed-module {module}" for module in sorted(held | set(blackboxes)))
    cells = " ".join(f"{top}/t:{module}" for module in sorted(held))
    raw = out / "cut.v"
    cut = out / "cut.il"
    (out / "cut.ys").write_text(
        f"read_slang -f {filelist} --top {top} {boxes}\n"
        f"hierarchy -top {top}\n"
        "proc\n"
        f"expose -evert -sep __ {cells}\n"
        "opt_clean\n"
        f"write_rtlil {cut}\n"
        f"write_verilog -noattr {raw}\n")
    yosys(out / "cut.ys", out / "cut.log")

    # A port copied whole to another port is a wire between two units and
    # holds no cell, so both ends leave the body where nothing else uses
    # them.
    text = raw.read_text()
    ports = {match.group(5): match.group(1) for match in PORT.finditer(text)}
    copies = [(target.strip(), source.strip()) for target, source in WHOLE_ASSIGN.findall(text)
              if ports.get(target.strip()) == "output" and ports.get(source.strip()) == "input"]
    dropped = {target for target, _ in copies}
    uses = Counter(TOKEN.findall(text))
    copy_count = {}
    for _, source in copies:
        copy_count[source] = copy_count.get(source, 0) + 1
    for source, count in copy_count.items():
        # header, input and wire declarations, and the copies themselves
        if uses[source] == 3 + count:
            dropped.add(source)

    renamed = {name: port_name(name) for name in ports}
    if len(set(renamed.values())) != len(renamed):
        raise Failure("two ports of the cut take the same plain name")

    body = out / f"{top}.v"
    lines = [f"read_rtlil {cut}", f"cd {top}"]
    for name, plain in sorted(renamed.items()):
        if name.startswith("\\"):
            lines.append(f"rename {name[1:]} {plain}")
    lines.append("cd")
    for name in sorted(dropped):
        lines.append(f"delete -port {top}/w:{renamed[name]}")
    # the bit-wise mux has no Verilog form of its own
    lines += ["opt_clean", "bwmuxmap", f"write_verilog -noattr {body}"]
    (out / "ports.ys").write_text("\n".join(lines) + "\n")
    yosys(out / "ports.ys", out / "ports.log")
    return body, len(held), len(dropped)


def main():
    parser = argparse.ArgumentParser(description="own logic of a unit that holds other units")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--units", type=Path, required=True, help="list of layout units")
    parser.add_argument("--out", type=Path, required=True, help="folder of the cut sources")
    parser.add_argument("--blackbox", action="append", default=[], help="macro kept as a cell")
    args = parser.parse_args()

    try:
        result = cut_body(args.unit, args.units, args.out, args.blackbox)
        if result is None:
            return 0
        body, held, dropped = result
        top, filelist = layout_units(args.units)[args.unit]

        # Every port bit must have its budget, but for the clocks, which the
        # budgets do not time, and the pins of the subsystem, which the unit
        # constraints time.
        budget = args.units.parent / "budgets" / f"{args.unit}.sdc"
        if not budget.is_file():
            raise Failure(f"{budget} is missing")
        listed = set()
        for group in re.findall(r"\{([^{}]*)\}", budget.read_text()):
            listed.update(group.split())
        patterns = [name for name in listed if "*" in name]
        unbudgeted = []
        for direction, bit in port_bits(body.read_text()):
            base = bit.split("[", 1)[0]
            if re.fullmatch(r"(\w+__)?(clk|mclk|tdm_bclk_i)", base):
                continue
            if bit in listed or any(fnmatch.fnmatchcase(bit, pattern) for pattern in patterns):
                continue
            if top == SUBSYSTEM and "__" not in base and top_pin(bit, direction):
                continue
            unbudgeted.append(bit)
        if unbudgeted:
            raise Failure(f"{len(unbudgeted)} port bits have no budget in {budget}, "
                          f"among them {' '.join(unbudgeted[:5])}")

        # the models of the macros, which synthesis and the check read as
        # black boxes
        models = [source for source in sources(filelist)
                  if set(MODULE.findall(Path(source).read_text())) & set(args.blackbox)]
        (args.out / "body.f").write_text("\n".join([str(body)] + models) + "\n")
        bits = len(port_bits(body.read_text()))
        print(f"pnr_body: {args.unit}: {held} units cut out, {dropped} ports of wires "
              f"between them dropped, {bits} port bits left")
    except Failure as failure:
        print(f"pnr_body: {failure}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
