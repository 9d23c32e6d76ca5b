#!/usr/bin/env python3
"""Cut the simulation VCD into an active and an idle activity file for OpenSTA's read_vcd.

Each pin to annotate gets one 1-bit variable, named by its OpenSTA path and carrying the value
of the RTL bit it stands for, inverted on a QN pin. Clock-gate outputs are not in the files,
and get the share of each window's cycles in which their gate was open.
"""
import argparse
import itertools
import json
import os
import re
import sys

CELL_SUFFIX = re.compile(r"\$_[A-Z0-9_]+_$")
RANGE = re.compile(r"^\[(-?\d+):(-?\d+)\]$")
UNPACKED = re.compile(r"^(.*?)((?:\[\d+\])+)$")

# Registers of the synthesis wrappers of the RAMs have no twin in the simulation model, and
# take the signal that matches them. The 1R1W wrapper keeps them in its g_hold block, which
# exists only with READ_HOLD set. hold_q and read_q follow rdata_o and the read enable one
# cycle late, which leaves their toggle counts unchanged. The one-port read_q takes req_i,
# which also counts writes, and the row registers take the top address bits, which also move
# without a read. Both are upper bounds.
WRAPPER_RULES = [
    (re.compile(r"\.g_flops\."), "."),
    (re.compile(r"\.g_macros\.(?:g_hold\.)?hold_q(\[\d+\])$"), r".rdata_o\1"),
    (re.compile(r"\.g_macros\.(?:g_hold\.)?read_q$"), ".re_i"),
    (re.compile(r"\.g_macros\.(?:g_hold\.)?read_q$"), ".req_i"),
]
# slang lowers an unpacked array kept as registers to one word of a one-word memory, element
# e at bits e * W upward, with unused bits below an array that does not start at 0
MEMORY_WORD = re.compile(r"^(.*)\[0\]\[(\d+)\]$")
ROW_REGISTER = re.compile(r"^(.*)\.g_macros\.(read_row_q|row_q)(?:\[(\d+)\])?$")
ROW_ADDRESS = {"read_row_q": "raddr_i", "row_q": "addr_i"}
RESET_TO_ONE = re.compile(r"_[PN][PN]1[PN]?_$")
# The RAM wrappers' row gates exist only in synthesis. Row r opens with the wrapper's request,
# write or read enable and the top address bits equal to r.
RAM_GATE = re.compile(r"^(.*)\.g_macros\.g_rows\[(\d+)\]\.u_(row|write|read)_gate$")
RAM_GATE_PORTS = {"row": ("req_i", "addr_i"), "write": ("we_i", "waddr_i"),
                  "read": ("re_i", "raddr_i")}
CHANNEL_INPUT = re.compile(r"^(\w*_axis?_(?:ar|aw|r|w|b|t))(?!valid_i$)\w+_i$")


def vcd_id(number):
    text = ""
    while True:
        text += chr(33 + number % 94)
        number //= 94
        if number == 0:
            return text


def read_windows(path, period):
    marks = {}
    for line in open(path):
        fields = line.split()
        if len(fields) == 2 and fields[1].isdigit():
            marks[fields[0]] = int(fields[1])
    windows = []
    job = 0
    while f"job_{job}_start" in marks:
        start, end = marks[f"job_{job}_start"], marks.get(f"job_{job}_end")
        if end is None:
            sys.exit(f"power_vcd: job_{job}_end is missing")
        windows.append(("active", start * period, end * period))
        if f"gap_{job}_end" in marks:
            windows.append(("gap", end * period, marks[f"gap_{job}_end"] * period))
        job += 1
    if not any(kind == "gap" for kind, _, _ in windows):
        sys.exit("power_vcd: no job_N_start, job_N_end and gap_N_end marks")
    return windows


def read_header(stream, scope):
    """Map every bit of the dumped signals under scope to (VCD id, bit offset)."""
    bits = {}
    widths = {}
    highs = {}
    arrays = {}
    path = []
    depth = len(scope.split("."))
    for line in stream:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "$scope":
            path.append(fields[2])
        elif fields[0] == "$upscope":
            path.pop()
        elif fields[0] == "$var":
            inside = ".".join(path)
            if inside != scope and not inside.startswith(scope + "."):
                continue
            width, code, name = int(fields[2]), fields[3], fields[4]
            prefix = ".".join(path[depth:] + [name])
            widths.setdefault(prefix, width)
            span = RANGE.match(fields[5]) if len(fields) > 6 else None
            low = int(span.group(2)) if span else 0
            high = int(span.group(1)) if span else 0
            step = 1 if high >= low else -1
            highs.setdefault(prefix, max(low, high))
            for offset, index in enumerate(range(low, high + step, step)):
                bits.setdefault(f"{prefix}[{index}]", (code, offset))
            if width == 1:
                bits.setdefault(prefix, (code, 0))
            unpacked = UNPACKED.match(prefix)
            if unpacked:
                indices = tuple(int(i) for i in re.findall(r"\d+", unpacked.group(2)))
                arrays.setdefault(unpacked.group(1), []).append((indices, code, width))
        elif fields[0] == "$enddefinitions":
            break
    else:
        sys.exit("power_vcd: no $enddefinitions in the VCD")

    # Synthesis packs an unpacked array that is not a memory into one vector, element 0 at
    # the most significant end, as a bit-stream cast does. Arrays are taken to count up from 0.
    for base, elements in arrays.items():
        rank = len(elements[0][0])
        firsts = [min(e[0][d] for e in elements) for d in range(rank)]
        dims = [max(e[0][d] for e in elements) + 1 - firsts[d] for d in range(rank)]
        count = 1
        for size in dims:
            count *= size
        for indices, code, width in elements:
            if len(indices) != rank:
                continue
            linear = 0
            for index, first, size in zip(indices, firsts, dims):
                linear = linear * size + index - first
            for offset in range(width):
                bits.setdefault(f"{base}[{(count - 1 - linear) * width + offset}]", (code, offset))
    return bits, widths, highs


def element_widths(widths, cache={}):
    """Width of the elements of every one-dimensional unpacked array, by array name."""
    if not cache:
        for name, width in widths.items():
            element = re.match(r"^(.*)\[\d+\]$", name)
            if element:
                cache.setdefault(element.group(1), width)
        cache.setdefault("", 0)
    return cache


def rtl_names(kind, source, widths, rows):
    """Candidate RTL bit names for one pin, best first."""
    if kind == "port":
        return [source]
    if source == "-":
        return []
    name = CELL_SUFFIX.sub("", source)
    names = [name]
    for pattern, replacement in WRAPPER_RULES:
        if pattern.search(name):
            names.append(pattern.sub(replacement, name))
    word = MEMORY_WORD.match(name)
    if word:
        base, bit = word.group(1), int(word.group(2))
        width = element_widths(widths).get(base)
        if width:
            names.append(f"{base}[{bit // width}][{bit % width}]")
    row = ROW_REGISTER.match(name)
    if row:
        address = f"{row.group(1)}.{ROW_ADDRESS[row.group(2)]}"
        top = widths.get(address, 0) - rows[(row.group(1), row.group(2))]
        names.append(f"{address}[{top + int(row.group(3) or 0)}]")
    return names


def parse_value(text):
    return int(re.sub(r"[xXzZ]", "0", text), 2)


class Writer:
    """One output VCD made of windows laid end to end."""

    def __init__(self, path, outputs):
        self.stream = open(path, "w")
        self.state = None
        self.time = 0
        self.offset = 0
        self.transitions = 0
        self.seam_transitions = 0
        self.stream.write("$timescale 1ps $end\n$scope module power $end\n")
        for number, (pin, _) in enumerate(outputs):
            self.stream.write(f"$var wire 1 {vcd_id(number)} {pin} $end\n")
        self.stream.write("$upscope $end\n$enddefinitions $end\n")

    def open_window(self, start, values):
        """Continue from the values of every pin at simulation time start."""
        self.offset = self.time - start
        if self.state is None:
            self.state = list(values)
            self.stream.write("#0\n$dumpvars\n")
            for number, value in enumerate(values):
                self.stream.write(f"{value}{vcd_id(number)}\n")
            self.stream.write("$end\n")
            return
        changed = [(n, value) for n, value in enumerate(values) if value != self.state[n]]
        self.seam_transitions += len(changed)
        self.emit(self.time, changed)

    def emit(self, time, changes):
        if not changes:
            return
        self.stream.write(f"#{time}\n")
        for number, value in changes:
            self.state[number] = value
            self.stream.write(f"{value}{vcd_id(number)}\n")
        self.transitions += len(changes)

    def close_window(self, end):
        self.time = end + self.offset

    def close(self):
        self.stream.write(f"#{self.time}\n")
        self.stream.close()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("vcd")
    parser.add_argument("results", help="results.txt of the case, with the window marks")
    parser.add_argument("targets", help="pins to annotate, written by power.tcl")
    parser.add_argument("outdir")
    parser.add_argument("--scope", default="tb_top.u_dut")
    parser.add_argument("--period", type=int, default=2600, help="clock period in ps")
    args = parser.parse_args()

    windows = read_windows(args.results, args.period)
    stream = open(args.vcd)
    bits, widths, highs = read_header(stream, args.scope)
    targets = [line.split() for line in open(args.targets)]

    # row registers per RAM wrapper
    rows = {}
    for kind, _, _, source in targets:
        row = ROW_REGISTER.match(CELL_SUFFIX.sub("", source))
        if row:
            key = (row.group(1), row.group(2))
            rows[key] = rows.get(key, 0) + 1

    # Yosys recodes a state machine one-hot, so its state register has more bits than the RTL
    # signal. The bit that resets to 1 stands for the state the machine rests in, taken from
    # the first window's start, and the others for the remaining codes in rising order. That
    # order is a guess, but the resting state, which the gaps see, is exact. Flops that
    # synthesis creates with no name and no named twin take OpenSTA's propagated activity.
    recoded = {}
    for kind, pin, port, source in targets:
        bit = re.match(r"^(.*)\[(\d+)\]$", CELL_SUFFIX.sub("", source))
        if kind == "register" and bit and int(bit.group(2)) > highs.get(bit.group(1), 1 << 30):
            recoded[bit.group(1)] = []
    for kind, pin, port, source in targets:
        bit = re.match(r"^(.*)\[(\d+)\]$", CELL_SUFFIX.sub("", source))
        if kind == "register" and bit and bit.group(1) in recoded:
            rests = RESET_TO_ONE.search(source) is not None
            recoded[bit.group(1)].append((not rests, int(bit.group(2)), pin, port == "QN"))
    derived = [pin for kind, pin, _, source in targets if kind == "register" and source == "-"]

    # pins fed by each dumped signal, as (bit offset, output number, inverted), and the state
    # decoders of each recoded register, as (rank, output number, inverted)
    fanout = {}
    decoders = {}
    outputs = []
    unmatched = []
    for name, flops in recoded.items():
        code = (bits.get(name) or bits.get(f"{name}[0]") or (None,))[0]
        if code is None:
            unmatched += [pin for _, _, pin, _ in flops]
            continue
        fanout.setdefault(code, [])
        for rank, (_, _, pin, inverted) in enumerate(sorted(flops)):
            decoders.setdefault(code, []).append((rank, len(outputs), inverted))
            outputs.append((pin, inverted))
    state_pins = {pin for flops in recoded.values() for _, _, pin, _ in flops}
    for kind, pin, port, source in targets:
        inverted = port == "QN"
        if kind == "gate" or source == "-" or pin in state_pins:
            continue
        for name in rtl_names(kind, source, widths, rows):
            if name in bits:
                code, offset = bits[name]
                fanout.setdefault(code, []).append((offset, len(outputs), inverted))
                outputs.append((pin, inverted))
                break
        else:
            unmatched.append(pin)

    # A gate passes a cycle when its enable is high just before the rising edge of its own clock,
    # which is itself gated for a gate behind another. Gates are (pin, clock, enable, row select).
    gate_rows = {}
    for kind, _, _, source in targets:
        ram = RAM_GATE.match(source)
        if kind == "gate" and ram:
            key = (ram.group(1), ram.group(3))
            gate_rows[key] = gate_rows.get(key, 0) + 1
    gates = []
    watch = {}
    for kind, pin, _, source in targets:
        if kind != "gate":
            continue
        ram = RAM_GATE.match(source)
        select = None
        if ram:
            wrapper, row, port = ram.group(1), int(ram.group(2)), ram.group(3)
            enable_name, address_name = RAM_GATE_PORTS[port]
            enable, clock = bits.get(f"{wrapper}.{enable_name}"), bits.get(f"{wrapper}.clk_i")
            row_bits = (gate_rows[(wrapper, port)] - 1).bit_length()
            if row_bits:
                address = f"{wrapper}.{address_name}"
                low = bits.get(f"{address}[{widths.get(address, 0) - row_bits}]")
                select = (low[0], low[1], row_bits, row) if low else False
        else:
            enable, clock = bits.get(f"{source}.en_latched"), bits.get(f"{source}.clk_i")
        if enable is None or clock is None or select is False:
            unmatched.append(pin)
            continue
        for code in {enable[0], clock[0]} | ({select[0]} if select else set()):
            fanout.setdefault(code, [])
        for code in {enable[0]} | ({select[0]} if select else set()):
            watch.setdefault(code, []).append(len(gates))
        gates.append((pin, clock[0], enable, select))
    with open(f"{args.outdir}/unmatched.txt", "w") as out:
        out.write("".join(f"{pin}\n" for pin in unmatched))
    with open(f"{args.outdir}/derived.txt", "w") as out:
        out.write("".join(f"{pin}\n" for pin in derived))

    # The memory model drives random R and B payloads while their valid is low, to catch a
    # block that uses them. An interconnect holds them instead, so an input of a channel with a
    # valid keeps its value while that valid is low.
    inputs = {re.sub(r"\[\d+\]$", "", source) for kind, _, _, source in targets if kind == "port"}
    valid_of = {}
    for name in inputs:
        channel = CHANNEL_INPUT.match(name)
        payload = bits.get(name) or bits.get(f"{name}[0]")
        valid = f"{channel.group(1)}valid_i" if channel else None
        if valid in inputs and valid in bits and payload:
            valid_of[payload[0]] = bits[valid][0]
    valids = set(valid_of.values())

    writers = {kind: Writer(f"{args.outdir}/{kind}.vcd", outputs) for kind in ("active", "gap")}
    values = {code: 0 for code in fanout}
    latent = {code: 0 for code in valid_of}
    pin_values = [1 if inverted else 0 for _, inverted in outputs]

    # rising edges of each gate clock, and the edge count at which each gate last opened
    edges = {clock: 0 for _, clock, _, _ in gates}
    since = [None] * len(gates)
    open_cycles = {kind: [0] * len(gates) for kind in writers}

    def gate_open(number):
        _, _, (code, offset), select = gates[number]
        if not (values[code] >> offset) & 1:
            return False
        if select is None:
            return True
        code, offset, width, row = select
        return (values[code] >> offset) & ((1 << width) - 1) == row

    def update_gate(number):
        clock = gates[number][1]
        if gate_open(number):
            if since[number] is None:
                since[number] = edges[clock]
        elif since[number] is not None:
            open_cycles[inside][number] += edges[clock] - since[number]
            since[number] = None

    # state code each decoder rank stands for, fixed when the first window opens
    codes_of = {}

    def snapshot():
        if not codes_of:
            for code, ranks in decoders.items():
                rest = values[code]
                others = (v for v in itertools.count() if v != rest)
                codes_of[code] = [rest] + list(itertools.islice(others, len(ranks) - 1))
        for code, sinks in fanout.items():
            word = values[code]
            for offset, number, inverted in sinks:
                pin_values[number] = ((word >> offset) & 1) ^ inverted
        for code, ranks in decoders.items():
            for rank, number, inverted in ranks:
                pin_values[number] = int(values[code] == codes_of[code][rank]) ^ inverted
        return pin_values

    window = 0
    inside = None
    time = 0
    step = []
    pending = []

    # window edges fall between dumped times
    def advance(new_time):
        nonlocal window, inside
        while window < len(windows):
            kind, start, end = windows[window]
            if inside is None and start <= new_time:
                writers[kind].open_window(start, snapshot())
                inside = kind
                for number in range(len(gates)):
                    update_gate(number)
            if inside is not None and end <= new_time:
                writers[inside].close_window(end)
                for number, (_, clock, _, _) in enumerate(gates):
                    if since[number] is not None:
                        open_cycles[inside][number] += edges[clock] - since[number]
                        since[number] = None
                inside = None
                window += 1
                continue
            break

    def apply(code, new):
        old = values[code]
        values[code] = new
        diff = old ^ new
        if inside is None or not diff:
            return
        for offset, number, inverted in fanout[code]:
            if (diff >> offset) & 1:
                pending.append((number, ((new >> offset) & 1) ^ inverted))
        for rank, number, inverted in decoders.get(code, ()):
            state = codes_of[code][rank]
            if (old == state) != (new == state):
                pending.append((number, int(new == state) ^ inverted))
        for number in watch.get(code, ()):
            update_gate(number)

    # the changes of one dumped time, valids first
    def settle():
        for code, new in step:
            if code in edges and new and not values[code]:
                edges[code] += 1
        for code, new in step:
            if code in valids:
                apply(code, new)
        for code, new in step:
            if code in valid_of:
                latent[code] = new
            elif code not in valids:
                apply(code, new)
        for code, valid in valid_of.items():
            if values[valid] and latent[code] != values[code]:
                apply(code, latent[code])
        step.clear()
        if inside is not None and pending:
            writer = writers[inside]
            writer.emit(time + writer.offset, pending)
        pending.clear()

    for line in stream:
        head = line[0]
        if head in "$ \n":
            continue
        if head == "#":
            settle()
            time = int(line[1:])
            advance(time)
            continue
        if head == "b":
            text, code = line[1:].split()
            if code in fanout:
                step.append((code, parse_value(text)))
        else:
            code = line[1:].strip()
            if code in fanout:
                step.append((code, 1 if head == "1" else 0))
    settle()
    advance(float("inf"))
    if window < len(windows):
        sys.exit(f"power_vcd: the VCD ends in window {window} ({windows[window][0]})")

    # merged frames and their size, for the energy figures
    meta = json.load(open(os.path.join(os.path.dirname(args.results), "case_meta.json")))
    sizes = {job["width"] * job["height"] for job in meta["jobs"]}
    if len(sizes) != 1:
        sys.exit("power_vcd: the jobs of the case differ in size")
    summary = {"frames": sum(1 for kind, _, _ in windows if kind == "active"),
               "pixels": sizes.pop()}
    for kind, writer in writers.items():
        writer.close()
        duration = sum(end - start for k, start, end in windows if k == kind)
        summary[f"{kind}_cycles"] = duration // args.period
        print(f"power_vcd: {kind} {duration // args.period} cycles, "
              f"{writer.transitions} transitions, {writer.seam_transitions} of them at window "
              f"seams")
    with open(f"{args.outdir}/windows.txt", "w") as out:
        out.write("".join(f"{key} {value}\n" for key, value in summary.items()))
    with open(f"{args.outdir}/gates.txt", "w") as out:
        for number, (pin, _, _, _) in enumerate(gates):
            shares = [open_cycles[kind][number] / summary[f"{kind}_cycles"] for kind in writers]
            out.write(f"{pin} {shares[0]:.6f} {shares[1]:.6f}\n")
    print(f"power_vcd: {len(valid_of)} input payloads held while their valid is low")
    print(f"power_vcd: {len(state_pins)} flop outputs of {len(recoded)} recoded state machines "
          f"decoded, {len(derived)} unnamed flops left to OpenSTA, listed in "
          f"{args.outdir}/derived.txt")
    print(f"power_vcd: {len(gates)} clock gates matched, open share in {args.outdir}/gates.txt")
    print(f"power_vcd: {len(outputs)} pins matched, {len(unmatched)} unmatched, "
          f"listed in {args.outdir}/unmatched.txt")


if __name__ == "__main__":
    main()
