#!/usr/bin/env python3
import argparse
import random
import re
from pathlib import Path

# flops of the platform without a reset or set pin
NO_RESET = re.compile(r"^DFF[HL]Q")

FLOP = re.compile(r"^  (\w+) (\\\S+ |\S+) \((.*?)\);", re.M | re.S)
CLOCK = re.compile(r"\.CLK\((.*?)\)\s*(?:,|$)", re.S)
OUTPUT = re.compile(r"\.(QN?)\((.*?)\)(?=\s*(?:,|\n\s*$|$))", re.S)


def bare(name):
    return name.strip().lstrip("\\")


# only * and ? are wildcards, because flop names hold bit indices in brackets
def glob(pattern):
    text = re.escape(pattern).replace(r"\*", ".*").replace(r"\?", ".")
    return re.compile(text + "$")


def main():
    parser = argparse.ArgumentParser(
        description="write a module that loads start values into the flops without a reset")
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scope", default="tb_gls.u_dut")
    parser.add_argument("--zero", action="append", default=[], metavar="PATTERN",
                        help="flops whose instance or output net matches this pattern (* and ? as"
                        " wildcards) start at 0")
    parser.add_argument("--unknown", action="store_true",
                        help="leave the flops that match no --zero pattern unknown")
    args = parser.parse_args()

    flops = []
    clocks = {}
    patterns = {pattern: glob(pattern) for pattern in args.zero}
    matched = {pattern: 0 for pattern in args.zero}
    for match in FLOP.finditer(Path(args.netlist).read_text()):
        if not NO_RESET.match(match.group(1)):
            continue
        pin, net = OUTPUT.search(match.group(3)).groups()
        names = (bare(match.group(2)), bare(net))
        hits = [pattern for pattern, regex in patterns.items()
                if any(regex.match(name) for name in names)]
        for pattern in hits:
            matched[pattern] += 1
        if not hits and args.unknown:
            continue

        # a cell with an inverted output holds the complement of its net
        zero = 1 if pin == "QN" else 0
        flops.append((match.group(2), zero if hits else None))
        clocks[CLOCK.search(match.group(3)).group(1).strip()] = None

    for pattern, count in matched.items():
        if count == 0:
            raise SystemExit(f"no flop without a reset matches {pattern}")
    if not flops:
        raise SystemExit(f"no flops to load in {args.netlist}")
    rng = random.Random(args.seed)

    def path(name):
        return f"{args.scope}.{name if name.endswith(' ') else name + ' '}"

    # One rising edge on every clock net of these flops, with their data pins held, before any
    # other edge. A net is forced once, not once per flop, because each force reaches every pin
    # on the net. The other flops on these nets load their unknown data pins.
    data = [f"{path(name)}.D" for name, _ in flops]
    values = [rng.getrandbits(1) if value is None else value for _, value in flops]
    nets = [path(clock) for clock in clocks]
    lines = ["module tcn_gls_flop_init;", "", "  initial begin", "    #1;"]
    lines += [f"    force {pin} = 1'b{value};" for pin, value in zip(data, values)]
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
    zeros = sum(value is not None for _, value in flops)
    rest = "" if args.unknown else f", {len(flops) - zeros} at random values"
    print(f"{len(flops)} flops without a reset on {len(clocks)} clock nets: {zeros} at 0{rest}")


if __name__ == "__main__":
    main()
