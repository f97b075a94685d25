#!/usr/bin/env python3
# ============================================================================
# ports.py  Unit ports through logic and unit input-to-output paths
# ============================================================================

import json
import re
import sys

UNIT = re.compile(r"^nkr_[a-z]+\$nkr_top\.u_[a-z]+$")


def sdc_settings(path):
    """Port patterns and lists of nkr.sdc that take a port out of the shared class."""
    text = open(path).read()
    patterns = [re.compile(value) for value in
                re.findall(r"^set (?:chip|apb|reset)_pattern +\{(.*)\}", text, re.M)]
    loop = set()
    for value in re.findall(r"^set loop_(?:requests|grants) +\{(.*)\}", text, re.M):
        loop.update(value.split())
    listed = re.search(r"^set shared_ports \{(.*?)^\}", text, re.M | re.S)
    if len(patterns) != 3 or not loop or not listed:
        sys.exit(f"{path}: port classes not found")
    return patterns, loop, set(listed.group(1).split())


def output_drivers(module):
    """Cell type driving every bit, 'input' for a feed-through."""
    driver = {}
    for port in module["ports"].values():
        if port["direction"] == "input":
            for bit in port["bits"]:
                driver[bit] = "input"
    for cell in module["cells"].values():
        directions = cell.get("port_directions", {})
        for pin, bits in cell["connections"].items():
            if directions.get(pin) == "output":
                for bit in bits:
                    driver[bit] = cell["type"]
    return driver


def through_logic(bits, driver):
    """True if a non-constant bit comes from anything but a flip-flop."""
    for bit in bits:
        if isinstance(bit, str):
            continue
        kind = driver.get(bit, "undriven")
        if not (kind.startswith("$") and "dff" in kind):
            return True
    return False


def shared_ports(design):
    shared = set()

    # Unit outputs
    for name, module in design.items():
        if not UNIT.match(name):
            continue
        driver = output_drivers(module)
        for port_name, port in module["ports"].items():
            if port["direction"] == "output" and through_logic(port["bits"], driver):
                shared.add(port_name)

    # Unit inputs behind gates of the top level or a shared output
    top = design["nkr_top"]
    source = {}
    for cell in top["cells"].values():
        unit = UNIT.match(cell["type"]) is not None
        for pin, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(pin) == "output":
                for bit in bits:
                    source[bit] = pin if unit else None
    for cell in top["cells"].values():
        if not UNIT.match(cell["type"]):
            continue
        for pin, bits in cell["connections"].items():
            if cell["port_directions"][pin] != "input":
                continue
            for bit in bits:
                if isinstance(bit, str) or bit not in source:
                    continue
                if source[bit] is None or source[bit] in shared:
                    shared.add(pin)
                    break
    return shared


# ----------------------------------------------------------------------------
# Combinational paths from unit inputs to unit outputs
# ----------------------------------------------------------------------------
# Cells whose output bit i depends on input bit i of each data port and on
# every bit of the select
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$mux", "$bwmux",
           "$_AND_", "$_OR_", "$_XOR_", "$_XNOR_", "$_NOT_", "$_BUF_", "$_MUX_"}
SELECTS = {"S"}
CLOCKS = {"CLK", "RD_CLK", "WR_CLK", "C"}


def parameter(cell, name):
    value = cell.get("parameters", {}).get(name, "0")
    if isinstance(value, int):
        return value
    value = value.strip()
    return int(value, 2) if value and set(value) <= {"0", "1"} else 0


def state_cell(cell):
    """True for a cell whose outputs start a path: a flop, a clocked RAM read
    or a macro (its read data is registered)."""
    kind = cell["type"]
    if not kind.startswith("$"):
        return True
    if "dff" in kind or kind in {"$memwr", "$memwr_v2", "$meminit", "$meminit_v2"}:
        return True
    if kind in {"$memrd", "$memrd_v2"}:
        return parameter(cell, "CLK_ENABLE") != 0
    if kind in {"$mem", "$mem_v2"}:
        return parameter(cell, "RD_CLK_ENABLE") != 0
    return False


def bit_dependencies(module):
    """For each bit driven by a cell without state, the bits it depends on."""
    depends = {}
    for cell in module["cells"].values():
        if state_cell(cell):
            continue
        directions = cell.get("port_directions", {})
        inputs = {pin: bits for pin, bits in cell["connections"].items()
                  if directions.get(pin) == "input" and pin not in CLOCKS}
        outputs = [bits for pin, bits in cell["connections"].items()
                   if directions.get(pin) == "output"]
        everything = [bit for bits in inputs.values() for bit in bits]
        for bits in outputs:
            for index, bit in enumerate(bits):
                if isinstance(bit, str):
                    continue
                if cell["type"] in BITWISE:
                    deps = [b[index] for pin, b in inputs.items()
                            if pin not in SELECTS and index < len(b)]
                    deps += inputs.get("S", [])
                elif cell["type"] == "$pmux":
                    width = len(bits)
                    deps = [inputs["A"][index]] + inputs["B"][index::width] + inputs["S"]
                else:
                    deps = everything
                depends.setdefault(bit, []).extend(deps)
    return depends


def input_output_paths(module):
    """Pairs of (input port, output port) joined through logic only."""
    ports = module["ports"]
    inputs = [name for name, port in ports.items() if port["direction"] == "input"]
    source = {}
    for index, name in enumerate(inputs):
        for bit in ports[name]["bits"]:
            if not isinstance(bit, str):
                source[bit] = source.get(bit, 0) | (1 << index)
    depends = bit_dependencies(module)

    # Input ports reaching each bit, as a mask, by a depth-first walk
    # backward from the outputs
    reach = {}

    def mask_of(start):
        stack = [(start, False)]
        open_bits = set()
        while stack:
            bit, expanded = stack.pop()
            if bit in reach:
                continue
            if expanded:
                mask = source.get(bit, 0)
                for dep in depends.get(bit, []):
                    if not isinstance(dep, str):
                        mask |= reach[dep]
                reach[bit] = mask
                open_bits.discard(bit)
                continue
            if bit in open_bits:
                sys.exit("combinational loop in the elaborated RTL")
            open_bits.add(bit)
            stack.append((bit, True))
            stack.extend((dep, False) for dep in depends.get(bit, [])
                         if not isinstance(dep, str) and dep not in reach)
        return reach[start]

    paths = set()
    for name, port in ports.items():
        if port["direction"] != "output":
            continue
        mask = 0
        for bit in port["bits"]:
            if not isinstance(bit, str):
                mask |= mask_of(bit)
        for index, input_name in enumerate(inputs):
            if mask >> index & 1:
                paths.add((input_name, name))
    return paths


def main():
    design = json.load(open(sys.argv[1]))["modules"]
    patterns, loop, listed = sdc_settings(sys.argv[2])

    found = {name for name in shared_ports(design)
             if name not in loop and not any(p.search(name) for p in patterns)}
    for name in sorted(found):
        print(name)

    missing = found - listed
    extra = listed - found
    for name in sorted(missing):
        print(f"not in {sys.argv[2]}: {name}", file=sys.stderr)
    for name in sorted(extra):
        print(f"listed in {sys.argv[2]} but registered: {name}", file=sys.stderr)

    # Input-to-output paths of each unit, allowed only within the loop of
    # weight-store requests and grants
    outside = 0
    with open(sys.argv[3], "w") as report:
        for name in sorted(design):
            match = UNIT.match(name)
            if not match:
                continue
            unit = name.split("$")[0]
            for source, sink in sorted(input_output_paths(design[name])):
                allowed = source in loop and sink in loop
                outside += not allowed
                report.write(f"{unit:10} {source:24} -> {sink:24} {'loop' if allowed else 'outside the loop'}\n")
    sys.exit(1 if missing or extra or outside else 0)


if __name__ == "__main__":
    main()
