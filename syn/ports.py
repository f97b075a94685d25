#!/usr/bin/env python3
# ============================================================================
# ports.py  Unit ports driven through logic after a register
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
    sys.exit(1 if missing or extra else 0)


if __name__ == "__main__":
    main()
