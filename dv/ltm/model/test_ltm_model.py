#!/usr/bin/env python3
import contextlib
import io
import json
import math
import sys
import tempfile
import time
import traceback
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import check_case  # noqa: E402
import gen_case  # noqa: E402
import tcn_ltm_fixed as fixed  # noqa: E402
import tcn_ltm_model as model  # noqa: E402
import tcn_ltm_regs as regs  # noqa: E402
import tcn_ltm_scene as scene  # noqa: E402

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"


# scalar arithmetic, one sample at a time

LOG2_T = [math.floor(2048 * math.log2(1 + i / 64) + 0.5) for i in range(65)]
EXP2_X = [math.floor(32768 * 2 ** (i / 64) + 0.5) for i in range(65)]
COLORS = {0: "r gr gb b", 1: "gr r b gb", 2: "gb b r gr", 3: "b gb gr r"}


def clamp(v, low, high):
    return min(max(v, low), high)


def s_g0(y):
    v = max(y, 256)
    lead = v.bit_length() - 1
    m = (v << (14 - lead)) % (1 << 14) if lead <= 14 else (v >> (lead - 14)) % (1 << 14)
    i, r = m >> 8, m % 256
    return (lead - 8) * 2048 + LOG2_T[i] + (((LOG2_T[i + 1] - LOG2_T[i]) * r + 128) >> 8)


def s_luma(raw, desc):
    weight = {"r": desc.weight_r, "gr": desc.weight_gr, "gb": desc.weight_gb, "b": desc.weight_b}
    names = COLORS[desc.bayer].split()
    h, w = raw.shape[0] // 2, raw.shape[1] // 2
    y_plane = [[0] * w for _ in range(h)]
    for qy in range(h):
        for qx in range(w):
            total = 0
            for c in range(4):
                p = int(raw[2 * qy + c // 2, 2 * qx + c % 2])
                total += weight[names[c]] * max(p - desc.p_in, 0)
            y_plane[qy][qx] = total
    return y_plane


def s_down(g):
    h_taps = (1, 4, 6, 4, 1)
    rows, cols = len(g), len(g[0])
    out = []
    for j in range((rows + 1) // 2):
        line = []
        for i in range((cols + 1) // 2):
            v = 0
            for a in range(-2, 3):
                for b in range(-2, 3):
                    v += h_taps[a + 2] * h_taps[b + 2] * \
                        g[clamp(2 * j + b, 0, rows - 1)][clamp(2 * i + a, 0, cols - 1)]
            line.append((v + 128) >> 8)
        out.append(line)
    return out


def s_detail(fine, coarse):
    rows, cols = len(fine), len(fine[0])
    crow, ccol = len(coarse), len(coarse[0])
    out = []
    for y in range(rows):
        ya, yb = y >> 1, min((y >> 1) + y % 2, crow - 1)
        line = []
        for x in range(cols):
            xa, xb = x >> 1, min((x >> 1) + x % 2, ccol - 1)
            u4 = coarse[ya][xa] + coarse[ya][xb] + coarse[yb][xa] + coarse[yb][xb]
            line.append(4 * fine[y][x] - u4)
        out.append(line)
    return out


def s_base(g, points):
    i, f = g >> 11, g % 2048
    return points[i] + (((points[i + 1] - points[i]) * f + 1024) >> 11)


def s_detail_curve(d, points):
    q = [0] + list(points)
    a = abs(d)
    j = min(a >> 11, 15)
    f = a - 2048 * j
    m = 4 * q[j] + ((4 * (q[j + 1] - q[j]) * f + 1024) >> 11)
    return m if d >= 0 else -m


def s_taps(x, size):
    if x % 2 == 0:
        a = x // 2
        picks = (a - 2, a, a + 2)
    else:
        a = (x - 1) // 2
        picks = (a - 1, a + 2)
    return [clamp(p, 0, size - 1) for p in picks]


def s_range(d, table):
    r = [max(v, 1) for v in table]
    i, f = d >> 9, d % 512
    if i >= 15:
        return 256 * r[15]
    return 256 * r[i] + (((r[i + 1] - r[i]) * f + 1) >> 1)


def s_guided(e_c, g_f, g_c, table):
    rows, cols = len(g_f), len(g_f[0])
    out = []
    for y in range(rows):
        line = []
        for x in range(cols):
            total = weights = 0
            for cy in s_taps(y, len(g_c)):
                for cx in s_taps(x, len(g_c[0])):
                    w = s_range(abs(g_f[y][x] - g_c[cy][cx]), table)
                    weights += w
                    total += w * e_c[cy][cx]
            line.append((2 * total + weights) // (2 * weights))
        out.append(line)
    return out


def s_reconstruct(levels, bank):
    n = len(levels) - 1
    e = [[(s_base(v, bank.base) - v) << 5 for v in row] for row in levels[n]]
    stored = {}
    for k in range(n - 1, 0, -1):
        up = s_guided(e, levels[k], levels[k + 1], bank.range_table)
        d = s_detail(levels[k], levels[k + 1])
        e = [[clamp(up[y][x] + ((s_detail_curve(d[y][x], bank.detail[k - 1]) - d[y][x]) << 3),
                    -(1 << 21), (1 << 21) - 1) for x in range(len(d[0]))] for y in range(len(d))]
        stored[k] = e
    return stored


def s_scale(p, e0, desc):
    n, f = e0 >> 11, e0 % 2048
    i, s = f >> 5, f % 32
    mantissa = EXP2_X[i] + (((EXP2_X[i + 1] - EXP2_X[i]) * s + 16) >> 5)
    t = 15 + desc.shift - n
    h = 1 << (t - 1) if t >= 1 else 0
    top = (1 << desc.out_width) - 1
    return clamp((((p - desc.p_in) * mantissa + h) >> t) + desc.p_out, 0, top)


def s_job(raw, desc, bank, gain_in=None):
    g0 = [[s_g0(v) for v in row] for row in s_luma(raw, desc)]
    levels = [g0]
    for _ in range(desc.levels):
        levels.append(s_down(levels[-1]))
    stored = s_reconstruct(levels, bank)
    e1 = [[clamp((v + 16) >> 5, -32768, 32767) for v in row] for row in stored[1]]
    if desc.fused:
        if gain_in is None:
            guide_e = None
        else:
            words = [[int(v) for v in row] for row in gain_in]
            guide_e = [[(w >> 16) - (1 << 16) if w >> 31 else w >> 16 for w in row]
                       for row in words]
            guide_g = [[w & 0xFFFF for w in row] for row in words]
    else:
        guide_e, guide_g = e1, levels[1]
    if guide_e is None:
        e0 = [[clamp(0, desc.gain_min, desc.gain_max) for _ in row] for row in g0]
    else:
        e0 = [[clamp(v, desc.gain_min, desc.gain_max) for v in row]
              for row in s_guided(guide_e, g0, guide_g, bank.range_table)]
    out = np.zeros(raw.shape, np.int64)
    for y in range(raw.shape[0]):
        for x in range(raw.shape[1]):
            out[y, x] = s_scale(int(raw[y, x]), e0[y // 2][x // 2], desc)
    bins = [0] * 64
    clipped = 0
    for qy, row in enumerate(g0):
        for qx, g in enumerate(row):
            bins[clamp((g - desc.hist_low) >> desc.hist_shift, 0, 63)] += 1
            quad = raw[2 * qy:2 * qy + 2, 2 * qx:2 * qx + 2]
            clipped += int((quad >= desc.in_clip).any())
    return {"g0": g0, "levels": levels, "stored": stored, "e1": e1, "e0": e0, "out": out,
            "bins": bins, "clipped": clipped}


def random_bank(rng, strong=True):
    bank = model.Bank()
    if strong:
        slopes = rng.uniform(-0.3, 1.2, 33)
        stops = np.concatenate(([rng.uniform(0, 6)], rng.uniform(0, 6) + np.cumsum(slopes)))[:33]
        bank.base = [int(v) for v in np.clip(np.round(stops * 2048), 0, 0xFFFF)]
        for k in range(4):
            steps = rng.uniform(0.0, 2.5, 16)
            bank.detail[k] = [int(v) for v in np.clip(np.round(np.cumsum(steps) * 512), 0,
                                                      0xFFFF)]
    else:
        bank.base = list(fixed.IDENTITY_BASE)
        bank.detail = [list(fixed.IDENTITY_DETAIL) for _ in range(4)]
    bank.range_table = [int(v) for v in rng.integers(0, 256, 16)]
    bank.range_table[int(rng.integers(0, 16))] = 0
    return bank


def random_desc(rng, width=64, height=64, **fields):
    desc = model.Descriptor(width=width, height=height, levels=int(rng.integers(2, 6)),
                            bayer=int(rng.integers(0, 4)), p_in=int(rng.integers(0, 600)),
                            p_out=int(rng.integers(0, 300)), shift=int(rng.integers(0, 6)),
                            out_14=int(rng.integers(0, 2)),
                            weight_r=int(rng.integers(0, 257)), weight_gr=int(rng.integers(0, 257)),
                            weight_gb=int(rng.integers(0, 257)), weight_b=int(rng.integers(0, 257)),
                            hist_low=int(rng.integers(0, 20000)),
                            hist_shift=int(rng.integers(0, 16)),
                            in_clip=int(rng.integers(1000, 1 << 20)))
    low = int(rng.integers(-32768, 0))
    desc.gain_min, desc.gain_max = low, int(rng.integers(low, 32768))
    for key, value in fields.items():
        setattr(desc, key, value)
    return desc


def random_raw(rng, desc):
    raw = fixed.random_raw(rng, desc.height, desc.width, desc.p_in).astype(np.int64)
    return np.clip(raw, 0, 0xFFFF if desc.in_16 else model.RAW_MASK)


# arithmetic against the scalar reading of the specification

def compare_job(rng, desc, bank, raw, gain_in=None):
    job = desc.arithmetic_job()
    curves = bank.arithmetic_bank()
    expected = s_job(raw, desc, bank, gain_in)
    g0 = fixed.g0_plane(raw, job)
    assert np.array_equal(g0, np.array(expected["g0"])), "G0"
    levels = fixed.pyramid(g0, desc.levels)
    for k in range(1, desc.levels + 1):
        assert np.array_equal(levels[k], np.array(expected["levels"][k])), f"G({k})"
    stored = fixed.reconstruct(levels, curves)
    for k in range(1, desc.levels):
        assert np.array_equal(stored[k], np.array(expected["stored"][k])), f"E({k})"
    counts, clipped = fixed.histogram(g0, raw, job)
    assert counts.tolist() == expected["bins"] and clipped == expected["clipped"], "histogram"

    memory = model.Memory()
    desc = desc.copy()
    desc.in_base, desc.in_stride = 0x1000, desc.width * desc.pixel_bytes + 32
    desc.out_base, desc.out_stride = 0x100000, 2 * desc.width + 16
    desc.level_base, desc.e_base = 0x200010, 0x300020
    desc.gain_in_base, desc.gain_out_base, desc.hist_base = 0x400000, 0x500030, 0x600000
    rows = raw.astype("<u2" if desc.in_16 else "<u4")
    for y in range(desc.height):
        memory.preload(desc.in_base + y * desc.in_stride, rows[y].view(np.uint8))
    if gain_in is not None:
        plane = model.planes(desc)["gain_in"]
        for y in range(plane.rows):
            memory.preload(plane.base + y * plane.stride, gain_in[y].astype("<u4").view(np.uint8))
    result = model.run_job(memory, desc, bank)
    assert np.array_equal(result.output, expected["out"]), "output"
    e1, g1 = fixed.unpack_gain_plane(result.gain_plane)
    assert np.array_equal(e1, np.array(expected["e1"])) and np.array_equal(g1, levels[1]), \
        "gain plane"
    assert np.array_equal(result.e0, np.array(expected["e0"])), "E(0)"
    return result


def test_arithmetic_against_scalar():
    rng = np.random.default_rng(21)
    for trial in range(8):
        desc = random_desc(rng, width=64 + 2 * int(rng.integers(0, 12)),
                           height=64 + 2 * int(rng.integers(0, 6)), in_16=trial % 2)
        desc.levels = 2 + trial % 4
        bank = random_bank(rng, strong=trial % 4 != 3)
        raw = random_raw(rng, desc)
        compare_job(rng, desc, bank, raw)


def test_fused_against_scalar():
    rng = np.random.default_rng(22)
    for trial in range(4):
        desc = random_desc(rng, seq=model.SEQ_FUSED, gain_in=int(trial % 2 == 0))
        bank = random_bank(rng)
        raw = random_raw(rng, desc)
        lay = model.layout(desc)
        gain_in = None
        if desc.gain_in:
            e1 = rng.integers(-32768, 32768, (lay.heights[1], lay.widths[1]))
            g1 = rng.integers(0, 47105, (lay.heights[1], lay.widths[1]))
            gain_in = fixed.pack_gain_plane(e1, g1)
        if trial == 3:
            desc.gain_min, desc.gain_max = 1000, 3000
        compare_job(rng, desc, bank, raw, gain_in)


def test_log2_corners():
    values = [0, 1, 255, 256, 257, 511, 512, 16383, 16384, 16385, 32767, (1 << 31) - 1,
              (1 << 30), (1 << 30) + 12345]
    values += [(256 + i) << s for i in range(0, 256, 17) for s in range(0, 22)]
    got = fixed.log2_fixed(np.array(values, dtype=np.int64)).tolist()
    assert got == [s_g0(v) for v in values], "G0 corners"
    assert s_g0((1 << 31) - 1) == 47104


def test_identity_and_flat():
    rng = np.random.default_rng(23)
    for trial in range(4):
        desc = random_desc(rng, in_16=trial % 2, out_14=trial // 2, gain_min=-5,
                           gain_max=5, levels=2 + trial)
        bank = random_bank(rng, strong=False)
        raw = random_raw(rng, desc)
        raw[0, :8] = [0, 1, desc.p_in, desc.p_in + 1, 0xFFFF, 0xFFFF, 0, 0]
        result = compare_job(rng, desc, bank, raw)
        half = (1 << (desc.shift - 1)) if desc.shift else 0
        expected = np.clip(((raw - desc.p_in + half) >> desc.shift) + desc.p_out, 0,
                           (1 << desc.out_width) - 1)
        assert np.array_equal(result.output, expected), "identity"
    desc = random_desc(rng, levels=5)
    raw = np.full((64, 64), 7000, np.int64)
    result = compare_job(rng, desc, random_bank(rng), raw)
    assert np.unique(result.e0).size == 1, "flat frame"


# descriptor, layout and registers

def test_validation_codes():
    good = model.Descriptor(width=128, height=64, levels=3, in_base=0x1000, in_stride=512,
                            out_base=0x2000, out_stride=256, level_base=0x3000, e_base=0x4000,
                            gain_out_base=0x5000, gain_in_base=0x6008, hist_base=0x7000)
    assert model.validate(good) == model.PUSH_OK
    assert model.validate(good, halted=True) == model.PUSH_HALTED
    assert model.validate(good, queued=4) == model.PUSH_FULL
    assert model.validate(good, queued=3) == model.PUSH_OK
    cases = [
        ({"width": 127}, model.PUSH_SIZE), ({"height": 65}, model.PUSH_SIZE),
        ({"width": 62}, model.PUSH_SIZE), ({"width": 8194, "in_stride": 32800,
                                            "out_stride": 16400}, model.PUSH_SIZE),
        ({"height": 6146}, model.PUSH_SIZE), ({"levels": 1}, model.PUSH_LEVELS),
        ({"levels": 6}, model.PUSH_LEVELS), ({"levels": 0}, model.PUSH_LEVELS),
        ({"in_base": 0x1008}, model.PUSH_ALIGN), ({"out_stride": 264}, model.PUSH_ALIGN),
        ({"e_base": 0x4004}, model.PUSH_ALIGN), ({"e_base": 0x4004, "levels": 2}, model.PUSH_OK),
        ({"hist_base": 4}, model.PUSH_ALIGN), ({"hist_base": 4, "hist": 0}, model.PUSH_OK),
        ({"seq": 1, "gain_in": 1}, model.PUSH_ALIGN), ({"seq": 0, "gain_in": 1}, model.PUSH_OK),
        ({"in_stride": 496}, model.PUSH_STRIDE), ({"in_16": 1, "in_stride": 256}, model.PUSH_OK),
        ({"in_16": 1, "in_stride": 240}, model.PUSH_STRIDE),
        ({"out_stride": 240}, model.PUSH_STRIDE), ({"gain_min": 5, "gain_max": 4},
                                                   model.PUSH_GAIN_LIMITS),
        ({"gain_min": -4, "gain_max": -4}, model.PUSH_OK), ({"weight_gb": 257}, model.PUSH_WEIGHT),
        ({"weight_r": 256}, model.PUSH_OK), ({"p_out": 4096, "out_14": 0}, model.PUSH_PEDESTAL),
        ({"p_out": 4095, "out_14": 0}, model.PUSH_OK), ({"p_out": 16383}, model.PUSH_OK),
        ({"width": 63, "levels": 9}, model.PUSH_SIZE),
        ({"in_base": 8, "in_stride": 8}, model.PUSH_ALIGN),
        ({"gain_min": 5, "gain_max": 4, "weight_b": 300}, model.PUSH_GAIN_LIMITS),
    ]
    for fields, code in cases:
        desc = good.copy()
        for key, value in fields.items():
            setattr(desc, key, value)
        assert model.validate(desc) == code, f"{fields}: {model.validate(desc)} for {code}"


def test_layout_against_formula():
    for width, height, levels in ((64, 64, 5), (258, 130, 5), (1024, 576, 5), (130, 66, 2)):
        desc = model.Descriptor(width=width, height=height, levels=levels)
        lay = model.layout(desc)
        w, h = width // 2, height // 2
        g_off, e_off = 0, 0
        for k in range(1, levels + 1):
            w, h = -(-w // 2), -(-h // 2)
            assert (lay.widths[k], lay.heights[k]) == (w, h)
            assert lay.g_offset[k] == g_off and lay.g_stride[k] == -(-2 * w // 16) * 16
            g_off += lay.g_stride[k] * h
            if 2 <= k < levels:
                assert lay.e_offset[k] == e_off
                e_off += -(-4 * w // 16) * 16 * h
        assert lay.level_bytes == g_off and lay.e_bytes == e_off
    desc = model.Descriptor(width=64, height=64, levels=5)
    assert model.layout(desc).widths == [32, 16, 8, 4, 2, 1]
    desc = model.Descriptor(width=258, height=130, levels=5)
    lay = model.layout(desc)
    assert all(v % 2 for v in lay.widths) and all(v % 2 for v in lay.heights)


def test_registers():
    desc = model.Descriptor(seq=1, levels=5, bayer=3, in_16=1, out_14=1, gain_in=1, hist=1,
                            curve_bank=1, width=8192, height=6144, job_id=0xBEEF, p_in=0xFFFFF,
                            in_clip=0x12345, p_out=0x3FFF, shift=31, weight_r=256, weight_gr=1,
                            weight_gb=255, weight_b=128, gain_min=-32768, gain_max=32767,
                            hist_low=0xFFFF, hist_shift=15, in_base=0xFF_FFFF_FFF0,
                            in_stride=0xFFFFF0, out_base=0x12_3456_7890)
    words = desc.staging()
    assert words[regs.DESC_CTRL] == 1 | 5 << 1 | 3 << 4 | 1 << 6 | 1 << 7 | 1 << 8 | 1 << 9 \
        | 1 << 10
    assert words[regs.DESC_SIZE] == 8192 | 6144 << 16
    assert words[regs.DESC_OUT] == 0x3FFF | 31 << 16
    assert words[regs.DESC_WEIGHT0] == 256 | 1 << 16 and words[regs.DESC_WEIGHT1] == 255 | 128 << 16
    assert words[regs.DESC_GAIN_LIMITS] == 0x7FFF8000
    assert words[regs.DESC_HIST] == 0xFFFF | 15 << 16
    assert words[regs.DESC_IN_BASE_LO] == 0xFFFFFFF0 and words[regs.DESC_IN_BASE_HI] == 0xFF
    assert words[regs.DESC_OUT_BASE_LO] == 0x34567890 and words[regs.DESC_OUT_BASE_HI] == 0x12
    for name in regs.FIELDS:
        register = regs.FIELDS[name][0]
        assert regs.field_value(name, words[register]) == getattr(desc, name), name
    assert len(regs.bank_words(0)) == 33 + 64 + 16
    assert regs.bank_words(1)[-1] == 0xC00 + 0x200 + 60
    assert regs.detail_point(0, 4, 16) == 0x800 + 0x100 + 0xC0 + 60
    for address in (0x024, 0x028, 0x040, 0x0FC, 0x128, 0x12C, 0x13C, 0x14C, 0x178, 0x884,
                    0x8FC, 0xA40, 0xBFC, 0xE40):
        assert not regs.is_mapped(address), hex(address)
    for address in (0x000, 0x03C, 0x174, 0x880, 0x9FC, 0xA3C, 0xC00, 0xE3C):
        assert regs.is_mapped(address), hex(address)


def test_bank_lock_and_queue():
    engine = model.Engine()
    desc = model.Descriptor(width=64, height=64, levels=2, in_stride=256, out_stride=128)
    assert engine.curve_write(0x804, 0x12345) and engine.banks[0].base[1] == 0x2345
    assert engine.curve_write(0xA00, 0x1FF) and engine.banks[0].range_table[0] == 0xFF
    assert engine.push(desc) == model.PUSH_OK
    assert not engine.curve_write(0x808, 7) and engine.banks[0].base[2] == 0
    assert engine.curve_write(0xC08, 7) and engine.banks[1].base[2] == 7
    for _ in range(3):
        assert engine.push(desc) == model.PUSH_OK
    assert engine.push(desc) == model.PUSH_FULL
    engine.wait_done(4)
    assert engine.curve_write(0x808, 7)
    assert engine.abort() and engine.push(desc) == model.PUSH_HALTED and not engine.abort()
    engine.clear_halt()
    assert engine.push(desc) == model.PUSH_OK


def test_memory():
    memory = model.Memory()
    data = np.arange(300, dtype=np.uint8)
    memory.write(4096 - 100, data)
    assert np.array_equal(memory.read(4096 - 100, 300), data)
    assert memory.byte_count() == 300
    memory.preload(0x9000, np.ones(10, np.uint8))
    assert memory.byte_count() == 300
    runs = list(memory.runs())
    assert sum(len(b) for _, b in runs) == 300 and all(len(b) <= 64 for _, b in runs)
    assert runs[0][0] == 4096 - 100


# the pass splitter against traffic drawn from the pass sequence

def plane_bursts(plane, order_shuffle=None):
    beats = []
    for y in range(plane.rows):
        first = (plane.base + y * plane.stride) // model.BEAT_BYTES
        beats.append([first + x for x in range(plane.row_beats)])
    bursts = []

    def cut(run):
        start = 0
        while start < len(run):
            page_end = ((run[start] * model.BEAT_BYTES) // 4096 + 1) * 4096 // model.BEAT_BYTES
            stop = min(start + 16, len(run), start + page_end - run[start])
            bursts.append((run[start] * model.BEAT_BYTES, stop - start - 1))
            start = stop

    if plane.chunked:
        for y in range(0, plane.rows, 2):
            for chunk in range(0, plane.row_beats, plane.chunk_beats):
                cut(beats[y][chunk:chunk + plane.chunk_beats])
                cut(beats[y + 1][chunk:chunk + plane.chunk_beats])
    else:
        for row in beats:
            cut(row)
    return bursts


def synthetic_log(meta, rng, latency=80, fence=30, faults=()):
    lines = []
    cycle = 100
    for n, job in enumerate(meta["jobs"]):
        for step in job["passes"]:
            reads = [b for p in step["reads"] for b in plane_bursts(check_case.make_plane(p))]
            writes = [b for p in step["writes"] for b in plane_bursts(check_case.make_plane(p))]
            for address, length in reads:
                cycle += int(rng.integers(1, 4))
                lines.append((cycle, "AR", f"AR {cycle} {address:010x} {length} 0"))
                lines.append((cycle + latency, "RL", f"RL {cycle + latency} 0 0"))
            last = cycle
            for address, length in writes:
                cycle += int(rng.integers(1, 4))
                lines.append((cycle, "AW", f"AW {cycle} {address:010x} {length} 1"))
                last = max(last, cycle + length + latency)
                lines.append((cycle + length + latency, "B", f"B {cycle + length + latency} 1 0"))
            cycle = last + fence
    order = {"AR": 0, "RL": 1, "AW": 2, "B": 3}
    lines.sort(key=lambda item: (item[0], order[item[1]]))
    text = [line for _, _, line in lines]
    for fault in faults:
        text = fault(text)
    return "\n".join(text) + "\n"


def build_case(case, folder):
    builder = gen_case.CaseBuilder(case, folder)
    return builder.build()


def split(meta, text, folder):
    (Path(folder) / "axi_log.txt").write_text(text)
    windows = check_case.job_windows(meta)
    extra = check_case.split_passes(check_case.read_axi_log(Path(folder) / "axi_log.txt"),
                                    windows)
    return windows, extra


def test_pass_splitter():
    rng = np.random.default_rng(24)
    case = {"seed": 3, "jobs": [
        {"desc": {"seq": "three_pass", "width": 258, "height": 130, "levels": 5}},
        {"desc": {"seq": "fused", "width": 130, "height": 66, "levels": 4, "in_16": 1}},
        {"desc": {"seq": "fused", "width": 128, "height": 64, "levels": 2, "gain_in": 1},
         "gain_in": "job1"}]}
    with tempfile.TemporaryDirectory() as folder:
        meta = build_case(case, folder)
        windows, extra = split(meta, synthetic_log(meta, rng), folder)
        assert extra == 0
        assert len(windows) == 6 + 4 + 2
        for w in windows:
            assert w.complete, w.name
            assert not (w.reads_outside or w.reads_missing() or w.read_order
                        or w.writes_outside or w.writes_repeated or w.write_order), w.name
        for n, job in enumerate(meta["jobs"]):
            moved = sum(w.read_bytes + w.write_bytes for w in windows if w.job == n)
            assert job["ideal_bytes"] <= moved <= 1.25 * job["ideal_bytes"], (n, moved)

        # faults the splitter must see
        def swap_writes(text):
            index = [i for i, line in enumerate(text) if line.startswith("AW")][:2]
            first, second = text[index[0]].split(), text[index[1]].split()
            text[index[0]] = " ".join(first[:2] + second[2:])
            text[index[1]] = " ".join(second[:2] + first[2:])
            return text

        def stray_read(text):
            index = next(i for i, line in enumerate(text) if line.startswith("AR"))
            parts = text[index].split()
            text.insert(index + 1, f"AR {parts[1]} {0x1234560:010x} 0 3")
            return text

        windows, _ = split(meta, synthetic_log(meta, rng, faults=[swap_writes]), folder)
        assert sum(w.write_order for w in windows) == 1
        windows, _ = split(meta, synthetic_log(meta, rng, faults=[stray_read]), folder)
        assert sum(w.reads_outside for w in windows) == 1


def test_ideal_bytes():
    desc = model.Descriptor(seq=model.SEQ_FUSED, gain_in=1, width=1024, height=576, levels=5)
    levels = 2 * (256 * 144 + 128 * 72 + 64 * 36 + 32 * 18 + 16 * 9)
    e_planes = 4 * (128 * 72 + 64 * 36 + 32 * 18)
    gain = 4 * 256 * 144
    expected = 1024 * 576 * 4 + gain + 1024 * 576 * 2 + levels + model.HIST_BYTES \
        + levels + 2 * e_planes + gain
    assert model.ideal_bytes(desc) == expected
    desc.seq, desc.gain_in = model.SEQ_THREE_PASS, 0
    expected = 2 * 1024 * 576 * 4 + 2 * gain + 1024 * 576 * 2 + 2 * levels \
        + model.HIST_BYTES + 2 * e_planes
    assert model.ideal_bytes(desc) == expected


# a full check of a folder whose design files come from the model, then with faults

def write_design_files(builder, folder, rng, outputs=None):
    folder = Path(folder)
    meta = json.loads((folder / "case_meta.json").read_text())
    (folder / "axi_log.txt").write_text(synthetic_log(meta, rng))
    (folder / "results.txt").write_text("status PASS\nmismatches 0\n")
    memory = builder.engine.memory.copy()
    for n, image in (outputs or {}).items():
        memory.write_rows(model.planes(builder.engine.results[n].desc)["out"], image.astype("<u2"))
    for name, (base, size) in meta["dumps"].items():
        data = memory.read(base, size)
        lines = [data[i:i + 16].tobytes().hex() for i in range(0, size, 16)]
        (folder / f"{name}.hex").write_text("\n".join(lines) + "\n")


def quiet_check(folder):
    checker = check_case.Checker(folder)
    text = io.StringIO()
    with contextlib.redirect_stdout(text):
        checker.run()
    return checker, [line for line in text.getvalue().splitlines() if line.endswith("FAIL")]


def quiet_check_model(folder):
    checker = check_case.Checker(folder, model_only=True)
    text = io.StringIO()
    with contextlib.redirect_stdout(text):
        checker.run()
    return checker, [line for line in text.getvalue().splitlines() if line.endswith("FAIL")]


def test_checks_find_faults():
    rng = np.random.default_rng(25)
    case = {"seed": 5, "banks": {"0": {"base": {"slope": 0.3, "at0": 6.0}}}, "jobs": [
        {"desc": {"seq": "three_pass", "width": 128, "height": 64, "levels": 3, "p_in": 64,
                  "gain_min": -4096, "gain_max": 1024, "weight_r": 90, "weight_b": 30},
         "scene": {"kind": "random", "low": 2, "high": 19, "texture": 0.5,
                   "color": "response"}}],
        "checks": {"quad_gain": {"jobs": [0]}, "clamps": {"jobs": [0], "min_share": 0.02},
                   "accuracy": {"job": 0}}}
    with tempfile.TemporaryDirectory() as folder:
        builder = gen_case.CaseBuilder(case, folder)
        builder.build()
        write_design_files(builder, folder, rng)
        checker, failures = quiet_check(folder)
        assert checker.failed == 0 and checker.passed > 10, failures

        # one pixel of each of a few quads scaled with the next quad's gain
        result = builder.engine.results[0]
        desc = result.desc
        job = desc.arithmetic_job()
        e0 = result.e0.copy()
        shifted = np.roll(e0, 1, axis=1)
        changed = fixed.scale_output(result.raw, job, shifted)
        out = result.output.copy()
        picks = np.argwhere(e0 != shifted)[:20]
        for y, x in picks:
            out[2 * y + 1, 2 * x + 1] = changed[2 * y + 1, 2 * x + 1]
        write_design_files(builder, folder, rng, {0: out})
        _, failures = quiet_check(folder)
        assert any("need two gains" in line for line in failures), failures
        assert any("out words differing" in line for line in failures), failures

        # a gain beyond the upper clamp on a few quads
        above = e0.copy()
        above[:, :4] = desc.gain_max + 300
        write_design_files(builder, folder, rng,
                           {0: fixed.scale_output(result.raw, job, above)})
        _, failures = quiet_check(folder)
        assert any("outside the clamps" in line for line in failures), failures


# The probe check on results made up for one sweep from the abort, with the last response 5
# cycles and the rise of irq_o 7 cycles after each ABORT write.
def probe_results(last, lost=(), skipped=()):
    values, n = {}, 0
    for offset in range(last + 1):
        if offset in skipped:
            continue
        anchor = 1000 * (n + 1)
        values.update({f"probe_{n}_channel": "R", f"probe_{n}_anchor": "abort",
                       f"probe_{n}_offset": offset, f"probe_{n}_anchor_cycle": anchor,
                       f"probe_{n}_taken": anchor + offset, f"probe_{n}_halt": n,
                       f"probe_{n}_counted": 0 if offset in lost else 1, f"probe_{n}_sent": 1,
                       f"halt_{n}_end": anchor + 7, f"halt_{n}_by_irq": int(offset > 7),
                       f"halt_{n}_last_response": anchor + 5})
        n += 1
    return values


def probe_failures(values, last):
    checker = object.__new__(check_case.Checker)
    checker.results, checker.passed, checker.failed = values, 0, 0
    text = io.StringIO()
    with contextlib.redirect_stdout(text):
        checker.check_probes({"channel": "R", "from": "abort", "offsets": [0, last]})
    return [line for line in text.getvalue().splitlines() if line.endswith("FAIL")]


def test_probe_check():
    assert probe_failures(probe_results(16), 16) == []
    failures = probe_failures(probe_results(16, lost={6}), 16)
    assert len(failures) == 1 and "not counted once" in failures[0], failures
    failures = probe_failures(probe_results(16, skipped={4}), 16)
    assert any("offsets 0 to 16" in line for line in failures), failures
    assert any("within 4 of the last response" in line for line in failures), failures
    failures = probe_failures(probe_results(12), 12)
    assert len(failures) == 1 and "irq_o rose at 7" in failures[0], failures


# the tone figures against the scene generator's own measure

def test_edge_figures():
    job = fixed.Job(levels=3)
    raw = scene.render(scene.edge_scene(1024, 64, 259))
    _, _, _, out = fixed.three_pass(raw, job, fixed.Bank())
    desc = model.Descriptor(levels=3).fields()
    mine = check_case.edge_figures(out, desc, 259)
    theirs = scene.edge_figures(out, job, 259)
    assert abs(mine["tone"] - theirs.tone) < 1e-9 and abs(mine["halo"] - theirs.halo) < 1e-9
    assert abs(mine["texture_bright"] - theirs.texture_bright) < 1e-9
    assert 5.7 <= mine["tone"] <= 6.3 and mine["halo"] <= 0.5


# every case builds, and its checks hold on the model's own images; the largest frames are left
# to the top-level run, which builds them anyway
def test_case_files():
    for path in sorted(CASES.glob("*.json")):
        case = json.loads(path.read_text())
        assert "description" in case and case.get("jobs"), path.name
        pixels = max(job["desc"].get("width", 128) * job["desc"].get("height", 64)
                     for job in case["jobs"])
        if pixels > 200_000:
            continue
        case["name"] = path.stem
        with tempfile.TemporaryDirectory() as folder:
            build_case(case, folder)
            checker, failures = quiet_check_model(folder)
            assert checker.failed == 0, (path.name, failures)


def main():
    tests = [(name, fn) for name, fn in globals().items() if name.startswith("test_")]
    failed = 0
    for name, fn in tests:
        start = time.time()
        try:
            fn()
            print(f"PASS {name} ({time.time() - start:.1f} s)")
        except Exception:
            failed += 1
            print(f"FAIL {name}")
            traceback.print_exc()
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
