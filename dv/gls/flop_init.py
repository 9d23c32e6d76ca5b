#!/usr/bin/env python3
import argparse
import random
import re
from pathlib import Path

# flops of the platform without a reset or set pin
NO_RESET = re.compile(r"^DFF[HL]Q")

FLOP = re.compile(r"^  (\w+) (\\\S+ |\S+) \((.*?)\);", re.M | re.S)
CLOCK = re.compile(r"\.CLK\((.*?)\)\s*(?:,|$)", re.S)


def main():
    parser = argparse.ArgumentParser(
        description="write a module that loads random values into the flops without a reset")
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scope", default="tb_gls.u_dut")
    args = parser.parse_args()

    names = []
    clocks = {}
    for match in FLOP.finditer(Path(args.netlist).read_text()):
        if NO_RESET.match(match.group(1)):
            names.append(match.group(2))
            clock = CLOCK.search(match.group(3)).group(1).strip()
            clocks[clock] = None
    if not names:
        raise SystemExit(f"no flops without a reset in {args.netlist}")
    rng = random.Random(args.seed)

    def path(name):
        return f"{args.scope}.{name if name.endswith(' ') else name + ' '}"

    # One rising edge on every clock net of these flops, with their data pins held, before any
    # other edge. A net is forced once, not once per flop, because each force reaches every pin
    # on the net.
    data = [f"{path(name)}.D" for name in names]
    nets = [path(clock) for clock in clocks]
    lines = ["module tcn_gls_flop_init;", "", "  initial begin", "    #1;"]
    lines += [f"    force {pin} = 1'b{rng.getrandbits(1)};" for pin in data]
    lines += [f"    force {net} = 1'b0;" for net in nets]
    lines.append("    #1;")
    lines += [f"    force {net} = 1'b1;" for net in nets]
    lines.append("    #1;")
    lines += [f"    force {net} = 1'b0;" for net in nets]
    lines.append("    #1;")
    lines += [f"    release {pin};" for pin in data]
    lines += [f"    release {net};" for net in nets]
    lines += ["  end", "", "endmodule", ""]
    Path(args.output).write_text("\n".join(lines))
    print(f"{len(names)} flops without a reset on {len(clocks)} clock nets start at random values")


if __name__ == "__main__":
    main()
