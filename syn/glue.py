#!/usr/bin/env python3
"""Replace the black-box instances in a module by ports of the module.

Only bits between a box and the module's own logic become ports. Bits between
two boxes, or between a box and a port of the module, stay outside the part.
"""
import json
import re
import sys
from pathlib import Path


def port_name(cell, pin, taken):
    base = re.sub(r"[^A-Za-z0-9_]+", "_", f"{cell}__{pin}").strip("_")
    name = base
    index = 1
    while name in taken:
        index += 1
        name = f"{base}_{index}"
    taken.add(name)
    return name


def is_net(bit):
    return isinstance(bit, int)


def main():
    source, target, report, top_name, *boxes = sys.argv[1:]
    design = json.loads(Path(source).read_text())
    top = design["modules"][top_name]
    ports = top["ports"]
    cells = top["cells"]
    netnames = top["netnames"]
    boxes = set(boxes)
    box_cells = {name: cell for name, cell in cells.items() if cell["type"] in boxes}

    # drivers and loads, of the module's own cells and of the boxes
    driven = {False: set(), True: set()}
    loads = {False: set(), True: set()}
    for name, cell in cells.items():
        directions = cell.get("port_directions")
        if directions is None:
            sys.exit(f"glue: no pin directions for {name} ({cell['type']})")
        boxed = name in box_cells
        for pin, bits in cell["connections"].items():
            nets = {bit for bit in bits if is_net(bit)}
            if directions[pin] == "output":
                driven[boxed] |= nets
            else:
                loads[boxed] |= nets

    # the module's own ports keep the bits its own logic drives or reads. the clock and reset stay
    # for the constraints, even in a part without flops.
    kept = {}
    for name, port in ports.items():
        if port["direction"] == "output":
            bits = [bit for bit in port["bits"] if not (is_net(bit) and bit in driven[True])]
        else:
            bits = port["bits"]
        kept[name] = bits
    out_bits = {bit for name, bits in kept.items() if ports[name]["direction"] == "output"
                for bit in bits if is_net(bit)}
    for name, port in ports.items():
        if port["direction"] == "input" and name not in ("clk_i", "rst_ni"):
            kept[name] = [bit for bit in port["bits"]
                          if is_net(bit) and (bit in loads[False] or bit in out_bits)]

    dropped = []
    for name in list(ports):
        bits = kept[name]
        if len(bits) == len(ports[name]["bits"]):
            continue
        dropped.append((name, ports[name]["direction"], len(ports[name]["bits"]) - len(bits)))
        # a narrowed port loses its net name, which still has the full width
        netnames.pop(name, None)
        if bits:
            ports[name]["bits"] = bits
        else:
            del ports[name]

    # box pins become ports where the boxes meet the module's own logic
    taken = set(ports) | set(netnames)
    exported = set(out_bits)
    imported = set()
    added = []
    for name in sorted(box_cells):
        cell = box_cells[name]
        directions = cell["port_directions"]
        for pin in sorted(cell["connections"]):
            bits = cell["connections"][pin]
            if directions[pin] == "output":
                keep = [bit for bit in bits if is_net(bit) and bit not in imported
                        and (bit in loads[False] or bit in out_bits)]
                imported |= set(keep)
                direction = "input"
            else:
                keep = [bit for bit in bits if is_net(bit) and bit in driven[False]
                        and bit not in exported]
                exported |= set(keep)
                direction = "output"
            keep = list(dict.fromkeys(keep))
            if keep:
                new = port_name(name, pin, taken)
                ports[new] = {"direction": direction, "bits": keep}
                added.append((new, direction, len(keep), name, pin, len(bits)))
        del cells[name]

    # boxes clocked by the module's own logic, such as a clock gate, and the port carrying that clock
    port_of_bit = {bit: name for name, port in ports.items() if port["direction"] == "output"
                   for bit in port["bits"] if is_net(bit)}
    gated = []
    for name in sorted(box_cells):
        for bit in box_cells[name]["connections"].get("clk_i", []):
            if is_net(bit) and bit in driven[False] and bit in port_of_bit:
                gated.append((name, port_of_bit[bit]))

    Path(target).write_text(json.dumps({"creator": design.get("creator", ""),
                                        "modules": {top_name: top}}))
    with open(report, "w") as out:
        out.write(f"black boxes {len(box_cells)}\n")
        for direction in ("input", "output"):
            width = sum(len(port["bits"]) for port in ports.values()
                        if port["direction"] == direction)
            out.write(f"{direction} bits {width}\n")
        for name, direction, width in dropped:
            out.write(f"{direction} {name} less {width} bits outside the part\n")
        for new, direction, width, cell, pin, full in added:
            out.write(f"{direction} {new} {width} of {full} bits of {cell}.{pin}\n")
        for cell, port in gated:
            out.write(f"clock {cell} {port}\n")


if __name__ == "__main__":
    main()
