#!/usr/bin/env python3
import argparse
import random
import re
from pathlib import Path

# flops of the platform without a reset or set pin
NO_RESET = re.compile(r"^DFF[HL]Q")

INSTANCE = re.compile(r"^  (\w+) (\\\S+ |\S+) \(", re.M)


def main():
    parser = argparse.ArgumentParser(
        description="write a module that loads random values into the flops without a reset")
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scope", default="tb_gls.u_dut")
    args = parser.parse_args()

    names = [match.group(2) for match in INSTANCE.finditer(Path(args.netlist).read_text())
             if NO_RESET.match(match.group(1))]
    if not names:
        raise SystemExit(f"no flops without a reset in {args.netlist}")
    rng = random.Random(args.seed)
    paths = [f"{args.scope}.{name if name.endswith(' ') else name + ' '}" for name in names]

    # one rising edge on each flop's own clock pin, with its data pin held, before any other edge
    lines = ["module tcn_gls_flop_init;", "", "  initial begin", "    #1;"]
    lines += [f"    force {path}.D = 1'b{rng.getrandbits(1)};" for path in paths]
    lines += [f"    force {path}.CLK = 1'b0;" for path in paths]
    lines.append("    #1;")
    lines += [f"    force {path}.CLK = 1'b1;" for path in paths]
    lines.append("    #1;")
    lines += [f"    force {path}.CLK = 1'b0;" for path in paths]
    lines.append("    #1;")
    lines += [f"    release {path}.D;" for path in paths]
    lines += [f"    release {path}.CLK;" for path in paths]
    lines += ["  end", "", "endmodule", ""]
    Path(args.output).write_text("\n".join(lines))
    print(f"{len(names)} flops without a reset start at random values")


if __name__ == "__main__":
    main()
