import copy
from dataclasses import asdict, dataclass, field

import numpy as np

import tcn_ltm_fixed as fixed
import tcn_ltm_regs as regs

PUSH_OK = 0
PUSH_HALTED = 1
PUSH_FULL = 2
PUSH_SIZE = 3
PUSH_LEVELS = 4
PUSH_ALIGN = 5
PUSH_STRIDE = 6
PUSH_GAIN_LIMITS = 7
PUSH_WEIGHT = 8
PUSH_PEDESTAL = 9

SEQ_THREE_PASS = 0
SEQ_FUSED = 1

QUEUE_DEPTH = 4
BEAT_BYTES = 16
PAGE_BYTES = 4096
CHUNK_BEATS = 16
CHUNK_BYTES = CHUNK_BEATS * BEAT_BYTES
HIST_WORDS = 68
HIST_BYTES = 4 * HIST_WORDS
RAW_MASK = (1 << 20) - 1
MIN_SIZE = 64
MAX_WIDTH = 8192
MAX_HEIGHT = 6144

PASS_NAMES = {regs.PASS_PYRAMID: "pyramid", regs.PASS_RECON: "recon", regs.PASS_APPLY: "apply",
              regs.PASS_FUSED: "fused"}


def roundup16(n):
    return (n + 15) // 16 * 16


@dataclass
class Descriptor:
    seq: int = SEQ_THREE_PASS
    levels: int = 5
    bayer: int = 0
    in_16: int = 0
    out_14: int = 1
    gain_in: int = 0
    hist: int = 1
    curve_bank: int = 0
    width: int = 128
    height: int = 64
    job_id: int = 0
    p_in: int = 0
    in_clip: int = RAW_MASK
    p_out: int = 0
    shift: int = 0
    weight_r: int = 64
    weight_gr: int = 64
    weight_gb: int = 64
    weight_b: int = 64
    gain_min: int = -(1 << 15)
    gain_max: int = (1 << 15) - 1
    hist_low: int = 0
    hist_shift: int = 10
    in_base: int = 0
    in_stride: int = 0
    out_base: int = 0
    out_stride: int = 0
    level_base: int = 0
    e_base: int = 0
    gain_in_base: int = 0
    gain_out_base: int = 0
    hist_base: int = 0

    def copy(self):
        return copy.copy(self)

    def fields(self):
        return asdict(self)

    def staging(self):
        return regs.staging_words(self.fields())

    @property
    def fused(self):
        return self.seq == SEQ_FUSED

    @property
    def out_width(self):
        return 14 if self.out_14 else 12

    @property
    def pixel_bytes(self):
        return 2 if self.in_16 else 4

    @property
    def reads_gain_in(self):
        return self.fused and bool(self.gain_in)

    def used_addresses(self):
        names = ["in_base", "in_stride", "out_base", "out_stride", "level_base", "gain_out_base"]
        if self.levels >= 3:
            names.append("e_base")
        if self.hist:
            names.append("hist_base")
        if self.reads_gain_in:
            names.append("gain_in_base")
        return names

    def arithmetic_job(self):
        return fixed.Job(bayer=self.bayer,
                         weights=(self.weight_r, self.weight_gr, self.weight_gb, self.weight_b),
                         pedestal_in=self.p_in, pedestal_out=self.p_out, levels=self.levels,
                         shift=self.shift, out_width=self.out_width, gain_min=self.gain_min,
                         gain_max=self.gain_max, hist_low=self.hist_low,
                         hist_shift=self.hist_shift, in_clip=self.in_clip)


def validate(desc, queued=0, halted=False):
    if halted:
        return PUSH_HALTED
    if queued >= QUEUE_DEPTH:
        return PUSH_FULL
    if desc.width % 2 or desc.height % 2 or not MIN_SIZE <= desc.width <= MAX_WIDTH \
            or not MIN_SIZE <= desc.height <= MAX_HEIGHT:
        return PUSH_SIZE
    if not 2 <= desc.levels <= 5:
        return PUSH_LEVELS
    if any(getattr(desc, name) % 16 for name in desc.used_addresses()):
        return PUSH_ALIGN
    if desc.in_stride < desc.width * desc.pixel_bytes or desc.out_stride < 2 * desc.width:
        return PUSH_STRIDE
    if desc.gain_min > desc.gain_max:
        return PUSH_GAIN_LIMITS
    if max(desc.weight_r, desc.weight_gr, desc.weight_gb, desc.weight_b) > 256:
        return PUSH_WEIGHT
    if desc.p_out >= 1 << desc.out_width:
        return PUSH_PEDESTAL
    return PUSH_OK


# plane geometry

@dataclass
class Layout:
    widths: list
    heights: list
    g_offset: dict
    g_stride: dict
    e_offset: dict
    e_stride: dict
    gain_stride: int
    level_bytes: int
    e_bytes: int


def layout(desc):
    widths = [desc.width // 2]
    heights = [desc.height // 2]
    for _ in range(desc.levels):
        widths.append((widths[-1] + 1) // 2)
        heights.append((heights[-1] + 1) // 2)
    g_offset, g_stride = {1: 0}, {}
    for k in range(1, desc.levels + 1):
        g_stride[k] = roundup16(2 * widths[k])
        g_offset[k + 1] = g_offset[k] + g_stride[k] * heights[k]
    e_offset, e_stride = {2: 0}, {}
    for k in range(2, desc.levels):
        e_stride[k] = roundup16(4 * widths[k])
        e_offset[k + 1] = e_offset[k] + e_stride[k] * heights[k]
    return Layout(widths, heights, g_offset, g_stride, e_offset, e_stride,
                  roundup16(4 * widths[1]), g_offset[desc.levels + 1],
                  e_offset[max(desc.levels, 2)])


@dataclass
class Plane:
    name: str
    base: int
    stride: int
    row_bytes: int
    rows: int
    chunked: bool = False
    chunk_beats: int = CHUNK_BEATS

    @property
    def ideal_bytes(self):
        return self.row_bytes * self.rows

    @property
    def row_beats(self):
        return (self.row_bytes + BEAT_BYTES - 1) // BEAT_BYTES

    @property
    def span(self):
        return self.base, (self.rows - 1) * self.stride + self.row_bytes

    def beats(self):
        rows = self.base // BEAT_BYTES + np.arange(self.rows) * (self.stride // BEAT_BYTES)
        return (rows[:, None] + np.arange(self.row_beats)[None, :]).ravel()

    # position of a beat in the order the specification gives, None outside the rows
    def locate(self, beat):
        offset = beat * BEAT_BYTES - self.base
        if offset < 0:
            return None
        y, x = divmod(offset, self.stride)
        x //= BEAT_BYTES
        if y >= self.rows or x >= self.row_beats:
            return None
        if not self.chunked:
            return y * self.row_beats + x
        chunks = (self.row_beats + self.chunk_beats - 1) // self.chunk_beats
        chunk, inside = divmod(x, self.chunk_beats)
        return (((y // 2) * chunks + chunk) * 2 + y % 2) * self.chunk_beats + inside


@dataclass
class Pass:
    kind: int
    level: int
    reads: list
    writes: list

    @property
    def name(self):
        name = PASS_NAMES[self.kind]
        return f"{name} {self.level}" if self.kind == regs.PASS_RECON else name

    @property
    def full_resolution(self):
        return self.kind != regs.PASS_RECON


def planes(desc):
    lay = layout(desc)
    found = {
        "raw": Plane("raw", desc.in_base, desc.in_stride, desc.width * desc.pixel_bytes,
                     desc.height, True),
        "out": Plane("out", desc.out_base, desc.out_stride, 2 * desc.width, desc.height, True,
                     CHUNK_BEATS * 2 // desc.pixel_bytes),
        "gain_out": Plane("gain_out", desc.gain_out_base, lay.gain_stride, 4 * lay.widths[1],
                          lay.heights[1]),
    }
    if desc.reads_gain_in:
        found["gain_in"] = Plane("gain_in", desc.gain_in_base, lay.gain_stride,
                                 4 * lay.widths[1], lay.heights[1])
    for k in range(1, desc.levels + 1):
        found[f"g{k}"] = Plane(f"g{k}", desc.level_base + lay.g_offset[k], lay.g_stride[k],
                               2 * lay.widths[k], lay.heights[k])
    for k in range(2, desc.levels):
        found[f"e{k}"] = Plane(f"e{k}", desc.e_base + lay.e_offset[k], lay.e_stride[k],
                               4 * lay.widths[k], lay.heights[k])
    if desc.hist:
        found["hist"] = Plane("hist", desc.hist_base, HIST_BYTES, HIST_BYTES, 1)
    return found


def pass_sequence(desc):
    plane = planes(desc)
    levels = [plane[f"g{k}"] for k in range(1, desc.levels + 1)]
    hist = [plane["hist"]] if desc.hist else []
    sequence = []
    if desc.fused:
        reads = [plane["raw"]] + ([plane["gain_in"]] if desc.reads_gain_in else [])
        sequence.append(Pass(regs.PASS_FUSED, 0, reads, [plane["out"]] + levels + hist))
    else:
        sequence.append(Pass(regs.PASS_PYRAMID, 0, [plane["raw"]], levels + hist))
    for k in range(desc.levels - 1, 0, -1):
        reads = [plane[f"g{k}"], plane[f"g{k + 1}"]]
        if k + 1 < desc.levels:
            reads.append(plane[f"e{k + 1}"])
        written = plane[f"e{k}"] if k >= 2 else plane["gain_out"]
        sequence.append(Pass(regs.PASS_RECON, k, reads, [written]))
    if not desc.fused:
        sequence.append(Pass(regs.PASS_APPLY, 0, [plane["raw"], plane["gain_out"]],
                             [plane["out"]]))
    return sequence


# The levels of the reconstruction count as one pass, so a plane read at two levels counts once.
def ideal_bytes(desc):
    total = 0
    recon_reads, recon_writes = {}, {}
    for step in pass_sequence(desc):
        if step.kind == regs.PASS_RECON:
            recon_reads.update({p.name: p.ideal_bytes for p in step.reads})
            recon_writes.update({p.name: p.ideal_bytes for p in step.writes})
        else:
            total += sum(p.ideal_bytes for p in step.reads + step.writes)
    return total + sum(recon_reads.values()) + sum(recon_writes.values())


def pass_ideal_bytes(step):
    return sum(p.ideal_bytes for p in step.reads + step.writes)


# the pass that first reads (or writes) a plane, and the ERR_INFO source of an error there
def first_access(desc, name, write):
    for index, step in enumerate(pass_sequence(desc)):
        if any(p.name == name for p in (step.writes if write else step.reads)):
            return index, step
    raise ValueError(f"no pass {'writes' if write else 'reads'} {name}")


def error_source(step, name, write):
    if write:
        if name == "out":
            return 0
        if name == "hist":
            return 3
        return 1 if name[1:].isdigit() and name[0] == "g" else 2
    if step.kind == regs.PASS_RECON:
        if name == f"g{step.level}":
            return 0
        return 1 if name == f"g{step.level + 1}" else 2
    return 0 if name == "raw" else 1


# pass of the sequence at a STATUS PASS and LEVEL
def pass_index(desc, kind, level=0):
    for index, step in enumerate(pass_sequence(desc)):
        if step.kind == kind and (kind != regs.PASS_RECON or step.level == level):
            return index
    raise ValueError(f"the job has no pass {kind} at level {level}")


# sparse byte memory with a written flag per byte

class Memory:
    def __init__(self):
        self.pages = {}

    def copy(self):
        other = Memory()
        other.pages = {n: (v.copy(), w.copy()) for n, (v, w) in self.pages.items()}
        return other

    def _page(self, number):
        if number not in self.pages:
            self.pages[number] = (np.zeros(PAGE_BYTES, np.uint8), np.zeros(PAGE_BYTES, bool))
        return self.pages[number]

    def _store(self, address, data, mark):
        data = np.asarray(data, dtype=np.uint8).reshape(-1)
        offset = 0
        while offset < len(data):
            number, start = divmod(address + offset, PAGE_BYTES)
            count = min(PAGE_BYTES - start, len(data) - offset)
            values, written = self._page(number)
            values[start:start + count] = data[offset:offset + count]
            if mark:
                written[start:start + count] = True
            offset += count

    def preload(self, address, data):
        self._store(address, data, False)

    def write(self, address, data):
        self._store(address, data, True)

    def read(self, address, count):
        out = np.zeros(count, np.uint8)
        offset = 0
        while offset < count:
            number, start = divmod(address + offset, PAGE_BYTES)
            size = min(PAGE_BYTES - start, count - offset)
            if number in self.pages:
                out[offset:offset + size] = self.pages[number][0][start:start + size]
            offset += size
        return out

    def write_rows(self, plane, rows):
        rows = np.ascontiguousarray(rows)
        for y in range(plane.rows):
            self.write(plane.base + y * plane.stride, rows[y].view(np.uint8))

    def read_rows(self, plane, dtype):
        data = [self.read(plane.base + y * plane.stride, plane.row_bytes)
                for y in range(plane.rows)]
        return np.stack(data).view(dtype)

    def byte_count(self):
        return int(sum(written.sum() for _, written in self.pages.values()))

    def runs(self, line_bytes=64, written_only=True):
        for number in sorted(self.pages):
            values, written = self.pages[number]
            mask = written if written_only else np.ones(PAGE_BYTES, bool)
            edges = np.flatnonzero(np.diff(np.concatenate(([0], mask.view(np.int8), [0]))))
            for start, stop in zip(edges[0::2], edges[1::2]):
                position = start
                while position < stop:
                    limit = min(stop, (position // line_bytes + 1) * line_bytes)
                    yield number * PAGE_BYTES + position, values[position:limit].tobytes()
                    position = limit


# curve banks

@dataclass
class Bank:
    base: list = field(default_factory=lambda: [0] * regs.BASE_POINTS)
    detail: list = field(default_factory=lambda: [[0] * regs.DETAIL_POINTS
                                                  for _ in range(regs.DETAIL_CURVES)])
    range_table: list = field(default_factory=lambda: [0] * regs.RANGE_POINTS)

    def copy(self):
        return copy.deepcopy(self)

    def arithmetic_bank(self):
        return fixed.Bank(base=list(self.base), detail=[list(d) for d in self.detail],
                          range_table=list(self.range_table))

    def words(self, bank):
        out = [(regs.base_point(bank, i), v) for i, v in enumerate(self.base)]
        for k in range(regs.DETAIL_CURVES):
            out += [(regs.detail_point(bank, k + 1, j + 1), v)
                    for j, v in enumerate(self.detail[k])]
        out += [(regs.range_point(bank, i), v) for i, v in enumerate(self.range_table)]
        return out

    def set_word(self, offset, value):
        if offset < 0x100:
            self.base[offset // 4] = value & regs.POINT_MASK
        elif offset < 0x200:
            k, j = divmod((offset - 0x100) // 4, regs.DETAIL_POINTS)
            self.detail[k][j] = value & regs.POINT_MASK
        else:
            self.range_table[(offset - 0x200) // 4] = value & regs.RANGE_MASK

    def get_word(self, offset):
        if offset < 0x100:
            return self.base[offset // 4]
        if offset < 0x200:
            k, j = divmod((offset - 0x100) // 4, regs.DETAIL_POINTS)
            return self.detail[k][j]
        return self.range_table[(offset - 0x200) // 4]


def bank_of(address):
    for bank, base in enumerate(regs.BANK_BASES):
        if base <= address < base + 0x400:
            return bank, address - base
    return None, None


# one job from its descriptor to the memory writes

@dataclass
class JobResult:
    desc: Descriptor
    layout: Layout
    passes: list
    raw: np.ndarray
    g0: np.ndarray
    levels: list
    hist: np.ndarray
    clipped: int
    e_planes: dict
    gain_plane: np.ndarray
    gain_in: np.ndarray
    e0: np.ndarray
    output: np.ndarray
    bank: Bank = None


def read_raw(memory, desc):
    plane = planes(desc)["raw"]
    if desc.in_16:
        return memory.read_rows(plane, "<u2").astype(np.int64)
    return memory.read_rows(plane, "<u4").astype(np.int64) & RAW_MASK


def hist_record(counts, clipped):
    record = np.zeros(HIST_WORDS, np.uint32)
    record[:fixed.HIST_BINS] = np.minimum(counts, fixed.COUNT_MAX)
    record[fixed.HIST_BINS] = min(clipped, fixed.COUNT_MAX)
    return record


def run_job(memory, desc, bank):
    lay = layout(desc)
    plane = planes(desc)
    job = desc.arithmetic_job()
    curves = bank.arithmetic_bank()

    # full-resolution pass
    raw = read_raw(memory, desc)
    g0 = fixed.g0_plane(raw, job)
    counts, clipped = fixed.histogram(g0, raw, job)
    levels = fixed.pyramid(g0, desc.levels)
    gain_in = None
    if desc.fused:
        if desc.reads_gain_in:
            gain_in = memory.read_rows(plane["gain_in"], "<u4")
            e1, g1 = fixed.unpack_gain_plane(gain_in)
            e0 = fixed.final_gain(g0, e1, g1, job, curves)
        else:
            e0 = fixed.final_gain(g0, None, None, job, curves)
        output = fixed.scale_output(raw, job, e0)
        memory.write_rows(plane["out"], output.astype("<u2"))
    for k in range(1, desc.levels + 1):
        memory.write_rows(plane[f"g{k}"], levels[k].astype("<u2"))
    if desc.hist:
        memory.write_rows(plane["hist"], hist_record(counts, clipped).astype("<u4")[None, :])

    # reconstruction, then the apply of a three-pass job from the plane it wrote
    stored = fixed.reconstruct(levels, curves)
    for k in range(desc.levels - 1, 1, -1):
        memory.write_rows(plane[f"e{k}"], stored[k].astype("<i4"))
    gain_plane = fixed.pack_gain_plane(fixed.gain_plane_e1(stored[1]), levels[1])
    memory.write_rows(plane["gain_out"], gain_plane.astype("<u4"))
    if not desc.fused:
        words = memory.read_rows(plane["gain_out"], "<u4")
        e1, g1 = fixed.unpack_gain_plane(words)
        e0 = fixed.final_gain(g0, e1, g1, job, curves)
        output = fixed.scale_output(raw, job, e0)
        memory.write_rows(plane["out"], output.astype("<u2"))

    return JobResult(desc.copy(), lay, pass_sequence(desc), raw, g0, levels,
                     counts, clipped, {k: stored[k] for k in range(2, desc.levels)}, gain_plane,
                     gain_in, e0, output, bank.copy())


# the engine as software sees it: queue, curve banks, halts and completions

@dataclass
class Queued:
    desc: Descriptor
    bank: Bank


class Engine:
    def __init__(self, memory=None):
        self.memory = memory or Memory()
        self.banks = [Bank(), Bank()]
        self.queue = []
        self.accepted = []
        self.results = []
        self.dropped = []
        self.completed = 0
        self.halted = False
        self.push_code = 0
        self.halt_cause = None
        self.axi_errors = 0
        self.proto_errors = 0
        self.done_base = 0
        self.stopped = []

    def locked(self, bank):
        return any(entry.desc.curve_bank == bank for entry in self.queue)

    def push(self, desc):
        code = validate(desc, len(self.queue), self.halted)
        self.push_code = code
        if code == PUSH_OK:
            entry = Queued(desc.copy(), self.banks[desc.curve_bank].copy())
            self.queue.append(entry)
            self.accepted.append(entry.desc)
        return code

    def curve_write(self, address, value):
        bank, offset = bank_of(address)
        if bank is None or not regs.is_mapped(address) or self.locked(bank):
            return False
        self.banks[bank].set_word(offset, value)
        return True

    def curve_read(self, address):
        bank, offset = bank_of(address)
        return self.banks[bank].get_word(offset)

    # jobs complete in queue order, so the memory sees them one after the other
    def wait_done(self, count):
        while self.completed < count:
            if not self.queue:
                raise ValueError(f"JOBS_DONE {count} waits for a job never pushed")
            entry = self.queue.pop(0)
            self.results.append(run_job(self.memory, entry.desc, entry.bank))
            self.completed += 1
        return self.results[-1] if self.results else None

    def abort(self):
        if self.halted:
            return False
        self.dropped.extend(entry.desc for entry in self.queue)
        self.queue = []
        self.halted = True
        return True

    def clear_halt(self):
        self.halted = False
        self.halt_cause = None

    # The running job of a halt or reset leaves the planes of the passes it began partly
    # written. Jobs still queued write nothing.
    def stop_running(self, reached):
        if self.queue:
            self.stopped.append((self.queue[0].desc, reached, self.completed))

    def error_halt(self, reached):
        self.axi_errors += 1
        if self.halted:
            return False
        self.stop_running(reached)
        self.abort()
        self.halt_cause = "error"
        return True

    def abort_running(self, reached):
        if self.halted:
            return False
        self.stop_running(reached)
        self.abort()
        self.halt_cause = "abort"
        return True

    def reset(self, reached=None):
        if reached is not None:
            self.stop_running(reached)
        self.banks = [Bank(), Bank()]
        self.dropped.extend(entry.desc for entry in self.queue)
        self.queue = []
        self.halted = False
        self.halt_cause = None
        self.push_code = 0
        self.axi_errors = 0
        self.proto_errors = 0
        self.done_base = self.completed

    def queue_count(self):
        return len(self.queue)
