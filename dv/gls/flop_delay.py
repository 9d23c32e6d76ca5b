#!/usr/bin/env python3
import argparse
import re
from pathlib import Path

FLOP = re.compile(r"^  (DFF\w+) (\\\S+ |\S+) \((.*?)\);", re.M | re.S)
OUTPUT = re.compile(r"\.(QN?)\((.*?)\)(?=\s*(?:,|\n\s*$|$))", re.S)


def main():
    parser = argparse.ArgumentParser(
        description="copy a netlist with a 1 ps delay from every flop output to its net")
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    text = Path(args.netlist).read_text()
    if text.count("\nendmodule") != 1:
        raise SystemExit(f"{args.netlist} must hold exactly one module")
    wires = []

    def delay(flop):
        body = flop.group(3)
        outputs = OUTPUT.findall(body)
        if len(outputs) != 1:
            raise SystemExit(f"flop {flop.group(2)} has {len(outputs)} outputs")
        pin, net = outputs[0]
        local = f"tcn_gls_flop_{len(wires)}"
        wires.append((local, net.strip()))
        body = OUTPUT.sub(f".{pin}({local})", body)
        return f"  {flop.group(1)} {flop.group(2)} ({body});"

    text = FLOP.sub(delay, text)
    header = text.index(");", text.index("\nmodule ")) + 2
    declarations = "".join(f"\n  wire {local};" for local, _ in wires)
    assigns = "".join(f"  assign #1 {net} = {local};\n" for local, net in wires)
    text = text[:header] + declarations + text[header:]
    text = text.replace("\nendmodule", "\n" + assigns + "endmodule")
    Path(args.output).write_text("`timescale 1ps / 1ps\n" + text)
    print(f"{len(wires)} flop outputs delayed by 1 ps")


if __name__ == "__main__":
    main()
