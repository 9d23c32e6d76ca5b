#!/usr/bin/env python3
import json
import math
import sys
import time
import traceback
from collections import Counter
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_case  # noqa: E402
import tcn_align  # noqa: E402
import tcn_denoise  # noqa: E402
import tcn_model as model  # noqa: E402
from tcn_float import (PENALTY_BOUND, beyond_ties, error_figures, float_merge,  # noqa: E402
                       requirement_merge, requirement_ties)
import tcn_scene as scene  # noqa: E402
from tcn_regs import registers  # noqa: E402

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"


def burst_descriptor(frames=4, width=64, height=64, **fields):
    desc = model.Descriptor(mode=model.MODE_BURST, frames=frames, width=width, height=height)
    desc.pedestal = 64
    desc.clip = 3500
    desc.k = 16
    for f in range(frames):
        desc.frame[f].gain = 256
        desc.frame[f].black = [64, 64, 64, 64]
        desc.frame[f].noise_a = [128] * 4
        desc.frame[f].noise_b = [4] * 4
    for key, value in fields.items():
        setattr(desc, key, value)
    lay = model.layout(width, height, desc.pyramid)
    desc.in_base = 0x1000_0000
    desc.frame_pitch = (lay.region + 255) // 256 * 256
    desc.out_base = 0x4000_0000
    desc.out_stride = model.up64(4 * width)
    desc.stats_base = 0x7000_0000
    return desc


def reference_output(stored, desc):
    scaled = (stored - desc.pedestal) * desc.frame[desc.ref_index].gain
    return np.clip((scaled + 8) // 16, 0, model.OUT_MAX)


# normalization

def test_normalize_against_fractions():
    rng = np.random.default_rng(11)
    w = np.arange(1, 2049, dtype=np.int64)
    limit = (1 << 35) - 1
    cases = []
    for target in (1, 2, 1000, 65535, (1 << 20) - 2, (1 << 20) - 1, 1 << 20):
        for offset in (-1, 0, 1):
            cases.append(16 * w * target - 8 * w + offset)
    for _ in range(8):
        cases.append(rng.integers(-limit, limit, size=w.shape))
        cases.append(16 * w * rng.integers(0, 1 << 20, size=w.shape) + rng.integers(-8, 8) * w)
    checked = 0
    for s in cases:
        s = np.clip(s, -limit - 1, limit)
        got = model.normalize(s, w)
        for si, wi, gi in zip(s.tolist(), w.tolist(), got.tolist()):
            if si <= 0:
                want = 0
            else:
                want = min((1 << 20) - 1, int(Fraction(si, 16 * wi) + Fraction(1, 2)))
            assert gi == want, f"S={si} W={wi}: model {gi}, exact {want}"
            checked += 1
    assert checked >= 2048 * 30


# weights

D9_MAX = 9 * 2 * 4095 * 4095
M9_MAX = 9 * 4095 * 4095


def scalar_weight(d9, m9, a, b, k):
    d = abs(d9)
    v = max(20736, ((9 * a * max(m9, 0)) >> 8) + 20736 * b)
    ev = v.bit_length() - 1
    vm = v >> (ev - 15) if ev >= 15 else v << (15 - ev)
    r0 = int(Fraction(1 << 25, 513 + 2 * ((vm >> 7) & 255)) + Fraction(1, 2))
    r = r0 + ((r0 * ((1 << 31) - vm * r0)) >> 31)
    if d == 0:
        return 256, 0, None
    sd = d.bit_length() - 1 - 15
    dm = d >> sd if sd >= 0 else d << -sd
    q = dm * dm
    top = q >> 31 & 1
    p2 = ((q >> (15 + top)) * r >> 16) * k
    e = 2 * sd + top - ev + 11
    t = p2 << e if e >= 0 else (p2 + (1 << (-e - 1))) >> -e
    return (256 - t if t < 256 else 0), t, e


def ideal_penalty(d9, m9, a, b, k):
    var = max(Fraction(1), Fraction(a * max(m9, 0), 9 * 256 * 256) + b)
    return 256 * Fraction(k, 16) * Fraction(abs(d9), 9 * 256) ** 2 / var


def test_reciprocal_exhaustive():
    for i in range(256):
        assert model.RECIP[i] == round(Fraction(1 << 25, 513 + 2 * i))
    assert model.RECIP[0] == 65408 and model.RECIP[255] == 32800
    vm = np.arange(1 << 15, 1 << 16, dtype=np.int64)
    r0 = model.RECIP[(vm >> 7) & 255]
    g = (1 << 31) - vm * r0
    r = model.reciprocal(vm)
    assert np.abs(g).max() <= 1 << 22
    assert r.min() >= 1 << 15 and r.max() < 1 << 16
    assert np.abs(r - np.exp2(31) / vm).max() < 1.25


def test_weight_by_hand():
    def check(d9, m9, a, b, k, want=None, exponent=None):
        w, t, e = scalar_weight(d9, m9, a, b, k)
        got = int(model.weight(d9, m9, a, b, k))
        assert got == w, f"D9 {d9} M9 {m9} A {a} B {b} K {k}: model {got}, table {w}"
        ideal = ideal_penalty(d9, m9, a, b, k)
        if w > 0:
            assert abs(t - ideal) <= Fraction(55, 100), (d9, m9, a, b, k, t, float(ideal))
        else:
            assert ideal >= Fraction(25545, 100), (d9, m9, a, b, k, float(ideal))
        if want is not None:
            assert w == want, f"D9 {d9} M9 {m9} A {a} B {b} K {k}: {w}, expected {want}"
        if exponent is not None:
            assert e == exponent, (d9, m9, a, b, k, e)
        return w

    # d 10 and m 1000 pixels, var 128 * 1000 / 256 + 4 = 504, K 0.5: t = 25.4
    check(9 * 256 * 10, 9 * 256 * 1000, 128, 4, 8, 231)
    check(-9 * 256 * 10, 9 * 256 * 1000, 128, 4, 8, 231)

    # no difference, or K 0
    check(0, 80000, 300, 9, 255, 256)
    check(0, M9_MAX, 65535, 65535, 255, 256)
    check(D9_MAX, 0, 0, 0, 0, 256)
    check(1, 0, 0, 1, 0, 256)

    # small d: a quarter pixel over var 1 at K 1.0 is 16, and one LSB of D9 rounds away
    check(576, 0, 0, 1, 16, 240)
    check(1, 0, 0, 1, 255, 256)
    check(9 * 256, 0, 0, 1, 16, 0)
    check(9 * 256 - 9, 0, 0, 1, 16, 2)

    # largest d, alone and over the largest variance
    check(D9_MAX, 0, 0, 0, 1, 0)
    check(-D9_MAX, M9_MAX, 65535, 65535, 255, 0)
    check(D9_MAX // 64, M9_MAX, 65535, 65535, 16)

    # a negative reference sum counts as zero
    assert check(1152, -5000, 65535, 1, 16, 192) == check(1152, 0, 65535, 1, 16)
    assert check(20000, -(1 << 27), 40000, 3, 200) == check(20000, 0, 0, 3, 200)

    # variance floor: B 0, and a term below one LSB of V
    assert check(1152, 0, 0, 0, 16, 192) == check(1152, 28, 1, 0, 16) == 192
    assert check(1152, 0, 0, 1, 16) == 192

    # largest V: var 65535 * 65504 / 256 + 65535, about 2^24
    big = 9 * 256 * 2048
    check(big, M9_MAX, 65535, 65535, 16)
    check(big, M9_MAX, 65535, 65535, 255)
    check(9 * 4095 * 4095 // 2, M9_MAX, 65535, 65535, 4, 0)

    # exponent ends
    check(1, M9_MAX, 65535, 65535, 255, 256, -57)
    check((1 << 29) - 1, 0, 0, 0, 255, 0, 24)

    # ties: d 288 over V 20736 gives t = K / 4 exactly, and p1 lands just below 2^15
    for k, want in ((2, 256), (6, 255), (10, 254), (254, 193)):
        ideal = ideal_penalty(288, 0, 0, 1, k)
        assert ideal.denominator == 2
        assert 256 - want in (math.floor(ideal), math.ceil(ideal))
        check(288, 0, 0, 1, k, want)

    # K 255 against the rounding on either side of a step
    check(288, 0, 0, 1, 255, 192)
    check(287, 0, 0, 1, 255)
    check(289, 0, 0, 1, 255)


def test_weight_worst_truncations():
    # Every truncation is near its largest loss and t rounds down from just
    # below a half. In the last case the floor in V raises t and it rounds up.
    bound = Fraction(str(PENALTY_BOUND))
    for args in ((2131903, 134698429, 56545, 9, 239), (-4267263, 120753004, 64246, 11, 61),
                 (3902, 640681, 1, 0, 6)):
        w, t, _ = scalar_weight(*args)
        assert int(model.weight(*args)) == w, args
        ideal = ideal_penalty(*args)
        assert 0 < w < 256 and ideal <= 256, (args, w, float(ideal))
        assert abs(t - ideal) <= bound, (args, t, float(ideal))


def random_weight_inputs(rng, count):
    def pick(extremes, values):
        chosen = rng.integers(0, 2 * len(extremes), count)
        for i, value in enumerate(extremes):
            values = np.where(chosen == i, value, values)
        return values

    a = pick((0, 1, 65535), rng.integers(0, 65536, count))
    b = pick((0, 1, 65535), rng.integers(0, 65536, count))
    k = pick((0, 1, 255), rng.integers(0, 256, count))
    spread = np.exp2(rng.uniform(0, 27.2, count)).astype(np.int64)
    m9 = np.where(rng.random(count) < 0.5, rng.integers(-1000, M9_MAX + 1, count), spread)
    m9 = pick((0, M9_MAX, -1, -M9_MAX), m9)

    # most differences aim at a penalty below 320, the rest cover the whole range
    var = np.maximum(1.0, a * np.maximum(m9, 0) / (9.0 * 256 * 256) + b)
    aim = rng.uniform(0, 320, count)
    aimed = 9 * 256 * np.sqrt(aim * 16 / np.maximum(k, 1) * var / 256)
    spread = np.exp2(rng.uniform(0, 28.2, count))
    d = np.where(rng.random(count) < 0.8, aimed, spread)
    d = pick((0, 1, D9_MAX), np.clip(np.rint(d), 0, D9_MAX).astype(np.int64))
    d9 = np.where(rng.random(count) < 0.5, d, -d)
    return d9, m9, a, b, k


def test_weight_against_formula():
    rng = np.random.default_rng(5)
    partial = 0
    for _ in range(8):
        d9, m9, a, b, k = random_weight_inputs(rng, 500_000)
        w = model.weight(d9, m9, a, b, k)
        assert w.min() >= 0 and w.max() <= 256

        var = np.maximum(1.0, a * np.maximum(m9, 0) / (9.0 * 256 * 256) + b)
        ideal = 256.0 * (k / 16.0) * (d9 / (9.0 * 256)) ** 2 / var
        t = 256 - w
        inside = w > 0
        error = np.abs(t - ideal)
        assert (w[d9 == 0] == 256).all()
        stray = np.count_nonzero(error[inside] > PENALTY_BOUND)
        assert stray == 0, f"{stray} penalties stray, largest {error[inside].max()}"
        zero = ideal[~inside]
        assert (zero >= 256 - PENALTY_BOUND).all(), f"weight 0 at penalty {zero.min()}"
        partial += np.count_nonzero((w > 0) & (w < 256))

        for i in rng.choice(len(w), 3000, replace=False):
            args = (int(d9[i]), int(m9[i]), int(a[i]), int(b[i]), int(k[i]))
            assert int(w[i]) == scalar_weight(*args)[0], args
    assert partial > 1_000_000, partial


# invariants

def test_static_noiseless_burst_returns_input():
    rng = np.random.default_rng(3)
    for frames, reference in ((2, 0), (4, 3), (8, 5)):
        desc = burst_descriptor(frames, 96, 64, ref_index=reference)
        image = rng.integers(0, 4096, (64, 96))
        image[10:20, 10:40] = 4095
        stored = [image.copy() for _ in range(frames)]
        result = model.merge(desc, stored)
        assert (result.output == reference_output(image, desc)).all()
        assert result.reference_clipped.any()


def test_rejected_alternates_return_reference():
    rng = np.random.default_rng(4)
    for frames, reference in ((2, 1), (5, 0), (8, 7)):
        desc = burst_descriptor(frames, 64, 96, ref_index=reference, clip=4095)
        image = rng.integers(100, 1500, (96, 64))
        stored = []
        for f in range(frames):
            stored.append(image if f == reference else np.clip(image + 1200 + 50 * f, 0, 4095))
        result = model.merge(desc, stored)
        alternates = [f for f in range(frames) if f != reference]
        assert (result.weights[alternates] == 0).all()
        assert (result.output == reference_output(image, desc)).all()


def test_clip_rules_and_fallback():
    desc = burst_descriptor(3, 64, 64, mode=model.MODE_BRACKET, ref_index=0, clip=3000)
    desc.frame[1].gain = 512
    desc.frame[2].gain = 1024
    base = np.full((64, 64), 1000)
    stored = [base.copy(), base // 2 + 32, base // 4 + 48]
    stored[0][:, :32] = 4000
    stored[1][:, :16] = 4000
    stored[2][:, :8] = 4000
    result = model.merge(desc, stored)
    assert (result.weights[0][:, :32] == 0).all()
    assert (result.weights[1][:, 16:32] == 256).all()
    assert (result.weights[1][:, :16] == 0).all()
    assert (result.weights[2][:, :8] == 0).all()
    scaled = (4000 - 64) * 1024
    assert (result.output[:, :8] == (scaled + 8) // 16).all()
    assert result.fallback == 2


def test_float_model_agrees():
    rng = np.random.default_rng(8)
    desc = burst_descriptor(4, 64, 64, mode=model.MODE_BRACKET, clip=3800)
    for f, gain in enumerate((256, 512, 384, 1024)):
        desc.frame[f].gain = gain
    truth = rng.uniform(50, 3000, (64, 64))
    stored = [np.clip(np.rint(truth * 256 / desc.frame[f].gain + rng.normal(0, 3, truth.shape))
                      + 64 - 64 + 64, 0, 4095).astype(np.int64) for f in range(4)]
    result = model.merge(desc, stored)
    reference = float_merge(desc, stored, result.weights, result.fallback)
    figures = error_figures(result.output, reference)
    assert figures["max"] <= 0.5 + 1e-9 and figures["within_1"] == 1.0, figures


def test_requirement_model_by_hand():
    # d 10, m 1000, var 128 * 1000 / 256 + 4 = 504, K 0.5: penalty 25.4 rounds to 25
    desc = burst_descriptor(2, 64, 64, k=8)
    stored = [np.full((64, 64), 1064), np.full((64, 64), 1074)]
    image = requirement_merge(desc, stored)
    want = 16.0 * (256 * 1000 + 231 * 1010) / (256 + 231)
    assert np.abs(image - want).max() < 1e-6, (image[0, 0], want)
    assert int(model.merge(desc, stored).weights[1, 0, 0]) == 231

    # d 1, var 1, K 1.0: a penalty of exactly 256 leaves the alternate out
    desc = burst_descriptor(2, 64, 64, k=16)
    desc.frame[1].noise_a = [0] * 4
    desc.frame[1].noise_b = [1] * 4
    stored = [np.full((64, 64), 1064), np.full((64, 64), 1065)]
    assert np.abs(requirement_merge(desc, stored) - 16000.0).max() < 1e-6

    # noiseless static burst with a clipped area returns its input
    rng = np.random.default_rng(9)
    desc = burst_descriptor(4, 64, 64)
    image = rng.integers(64, 4096, (64, 64))
    image[8:20, 8:20] = 4095
    image = [image] * 4
    assert (requirement_merge(desc, image) == reference_output(image[0], desc)).all()


def test_requirement_near_ties():
    # var 40960 at K 1.0: d 100 gives a penalty of exactly 62.5 and d 150 gives 140.625,
    # and var 29184 with d 171 gives 256.5, a tie between two weights of 0
    desc = burst_descriptor(4, 64, 64, clip=1400)
    for f, noise in ((1, 40960), (2, 40960), (3, 29184)):
        desc.frame[f].noise_a = [0] * 4
        desc.frame[f].noise_b = [noise] * 4
    desc.frame[0].black = [64, 64, 500, 64]
    desc.frame[1].black = [64, 64, 64, 500]
    stored = [np.full((64, 64), level) for level in (1064, 1164, 914, 1235)]
    merged, owners, outputs = requirement_ties(desc, stored)
    assert (merged == requirement_merge(desc, stored)).all()

    # one entry a pixel, none where the reference or the tied alternate is clipped
    inside = model.channel_map(64, 64) < 2
    assert np.array_equal(np.sort(owners), np.flatnonzero(inside))
    nearest = 16.0 * (256 * 1000 + 193 * 1100 + 115 * 850) / (256 + 193 + 115)
    turned = 16.0 * (256 * 1000 + 194 * 1100 + 115 * 850) / (256 + 194 + 115)
    stepped = 16.0 * (256 * 1000 + 193 * 1100 + 114 * 850) / (256 + 193 + 114)
    assert np.abs(merged[inside] - nearest).max() < 1e-6
    assert np.abs(outputs - turned).max() < 1e-6

    # the design's output under each weight, correctly rounded
    base = np.floor(merged + 0.5)
    for value, beyond in ((nearest, 0), (turned, 0), (stepped, inside.sum())):
        output = np.where(inside, np.floor(value + 0.5), base)
        assert beyond_ties(output, merged, owners, outputs)[0] == beyond, (value, beyond)
    assert abs(beyond_ties(base, merged, owners, outputs)[1] - (turned - nearest)) < 1e-6
    assert np.abs(np.floor(turned + 0.5) - nearest) > 2


# the weight table before the nine-tap sums were kept whole: d and m floored to
# whole pixels, var an integer and the reciprocal without a Newton step
def whole_pixel_weight(d9, m9, a, b, k):
    d = np.minimum(65535, ((np.abs(np.asarray(d9, dtype=np.int64)) >> 8) * 7282) >> 16)
    m = np.minimum(65535, ((np.maximum(np.asarray(m9, dtype=np.int64), 0) >> 8) * 7282) >> 16)
    var = np.maximum(1, ((np.asarray(a, dtype=np.int64) * m) >> 8) + np.asarray(b, dtype=np.int64))
    q = d * d
    ev = model.msb(var)
    r = np.asarray(model.RECIP)[(model.shift_down(var, ev - 8)) & 255]
    sq = model.msb(np.maximum(q, 1)) - 15
    qm = model.shift_down(q, sq)
    p2 = ((qm * r) >> 16) * k
    e = sq - ev + 4
    t = np.where(e >= 0, p2 << np.maximum(e, 0), p2 >> np.maximum(-e, 0))
    return np.where(q == 0, 256, np.where(t < 256, 256 - t, 0))


def test_weight_table_meets_target():
    # the static burst of case accuracy_static8, which whole-pixel means of d and m miss
    spec = json.loads((CASES / "accuracy_static8.json").read_text())
    job = gen_case.Job(0, spec["jobs"][0], spec["seed"])
    desc = job.desc
    stored = [model.store_values(desc, f, job.raw[f]) for f in range(desc.frames)]
    target = requirement_merge(desc, stored)
    table = model.weight
    try:
        for weight, meets in ((whole_pixel_weight, False), (table, True)):
            model.weight = weight
            error = np.abs(model.merge(desc, stored).output - target)
            within = np.count_nonzero(error <= 1.0)
            met = within * 1000 >= 999 * error.size and error.max() <= 4
            assert met == meets, (weight.__name__, within / error.size, error.max())
    finally:
        model.weight = table


def scalar_merge(desc, stored):
    h, w = desc.height, desc.width
    ref = desc.ref_index

    def at(image, y, x):
        y = y % 2 if y < 0 else (h - 2 + y % 2 if y >= h else y)
        x = x % 2 if x < 0 else (w - 2 + x % 2 if x >= w else x)
        return int(image[y][x])

    def scaled(f, y, x):
        return (at(stored[f], y, x) - desc.pedestal) * desc.frame[f].gain

    out = np.zeros((h, w), dtype=np.int64)
    for y in range(h):
        for x in range(w):
            c = 2 * (y % 2) + x % 2
            taps = [(y + a, x + b) for a in (-2, 0, 2) for b in (-2, 0, 2)]
            clipped = [int(stored[f][y][x]) + desc.frame[f].black[c] - desc.pedestal > desc.clip
                       for f in range(desc.frames)]
            m9 = sum(scaled(ref, ty, tx) for ty, tx in taps)
            s_total = w_total = 0
            for f in range(desc.frames):
                if f == ref:
                    wf = 0 if clipped[f] else 256
                elif clipped[f]:
                    wf = 0
                elif clipped[ref]:
                    wf = 256
                else:
                    d9 = sum(scaled(f, ty, tx) - scaled(ref, ty, tx) for ty, tx in taps)
                    wf = scalar_weight(d9, m9, desc.frame[f].noise_a[c],
                                       desc.frame[f].noise_b[c], desc.k)[0]
                s_total += wf * scaled(f, y, x)
                w_total += wf
            if w_total == 0:
                gains = [desc.frame[f].gain for f in range(desc.frames)]
                order = [ref] + [f for f in range(desc.frames) if f != ref]
                best = next(f for f in order if gains[f] == max(gains))
                out[y, x] = min(max((scaled(best, y, x) + 8) // 16, 0), (1 << 20) - 1)
            elif s_total <= 0:
                out[y, x] = 0
            else:
                out[y, x] = min((1 << 20) - 1, (s_total + 8 * w_total) // (16 * w_total))
    return out


def test_merge_against_scalar_loop():
    rng = np.random.default_rng(21)
    desc = burst_descriptor(3, 38, 34, mode=model.MODE_BRACKET, ref_index=1, clip=3000, k=23)
    for f, gain in enumerate((256, 700, 128)):
        desc.frame[f].gain = gain
        desc.frame[f].black = [64, 60, 70, 66]
        desc.frame[f].noise_a = [100 + f, 200, 300, 400]
        desc.frame[f].noise_b = [9, 1, 30, 200 + f]
    base = rng.uniform(0, 3000, (34, 38))
    stored = []
    for f in range(3):
        frame = base * 256 / desc.frame[f].gain + 64 + rng.normal(0, 6, base.shape)
        frame[5:9, 5:12] = 4095
        stored.append(np.clip(np.rint(frame), 0, 4095).astype(np.int64))
    stored[2][20:30, 0:4] = 4095
    result = model.merge(desc, stored)
    partial = (result.weights[0] > 0) & (result.weights[0] < 256)
    assert partial.mean() > 0.3 and (result.weights.sum(axis=0) == 0).any()
    assert (result.output == scalar_merge(desc, stored)).all()


def test_pyramid_against_scalar_loop():
    rng = np.random.default_rng(22)
    desc = burst_descriptor(2, 70, 66, pyramid=1, pedestal=30)
    desc.frame[0].gain = 900
    desc.ceiling = 9000
    stored = rng.integers(0, 4096, (66, 70))
    g1, g2, g3 = model.pyramid(desc, 0, stored)
    taps = (1, 4, 6, 4, 1)

    def reduce(level, rows, cols):
        h, w = len(level), len(level[0])
        out = [[0] * cols for _ in range(rows)]
        for r in range(rows):
            for c in range(cols):
                total = 0
                for a in range(-2, 3):
                    for b in range(-2, 3):
                        y = min(max(4 * r + 1 + a, 0), h - 1)
                        x = min(max(4 * c + 1 + b, 0), w - 1)
                        total += taps[a + 2] * taps[b + 2] * level[y][x]
                out[r][c] = (total + 128) // 256
        return out

    level1 = [[0] * 35 for _ in range(33)]
    for r in range(33):
        for c in range(35):
            quad = sum(int(stored[2 * r + i][2 * c + j]) - 30 for i in (0, 1) for j in (0, 1))
            level1[r][c] = min(max((quad * 900 + 512) // 1024, 0), 9000)
    level2 = reduce(level1, 9, 9)
    level3 = reduce(level2, 3, 3)
    assert g1.tolist() == level1 and g2.tolist() == level2 and g3.tolist() == level3


# layout and validation

def test_layout_by_hand():
    lay = model.layout(66, 98, True)
    assert (lay.rs, lay.w1, lay.h1, lay.s1, lay.o1) == (128, 33, 49, 128, 12544)
    assert (lay.w2, lay.h2, lay.s2, lay.o2) == (9, 13, 64, 18816)
    assert (lay.w3, lay.h3, lay.s3, lay.o3, lay.region) == (3, 4, 64, 19648, 19904)
    lay = model.layout(1024, 768, True)
    assert (lay.rs, lay.o1, lay.s1, lay.o2, lay.s2, lay.o3, lay.region) == \
        (1536, 1179648, 1024, 1572864, 256, 1597440, 1598976)
    assert model.layout(1024, 768, False).region == 1536 * 768
    lay = model.layout(64, 64, True)
    assert (lay.rs, lay.o1, lay.o2, lay.o3, lay.region) == (128, 8192, 10240, 10752, 10880)


def test_validation_order():
    desc = burst_descriptor(2, 64, 64)
    assert model.validate(desc) == model.PUSH_OK
    assert model.validate(desc, queue_count=4, halted=True) == model.PUSH_QUEUE_FULL
    assert model.validate(desc, halted=True) == model.PUSH_HALTED

    def code(**fields):
        trial = desc.copy()
        for key, value in fields.items():
            setattr(trial, key, value)
        return model.validate(trial)

    assert code(mode=3) == model.PUSH_MODE
    assert code(mode=model.MODE_VIDEO, frames=4) == model.PUSH_MODE
    assert code(frames=9, ref_index=9) == model.PUSH_MODE
    assert code(ref_index=2) == model.PUSH_REF_INDEX
    assert code(width=66, height=62, in_base=0x100) == model.PUSH_SIZE
    assert code(mode=model.MODE_VIDEO, width=3842, frame_pitch=1 << 24) == model.PUSH_SIZE
    assert code(out_stride=4 * 64 - 64) == model.PUSH_ALIGNMENT
    assert code(stats_base=0x7000_0080) == model.PUSH_ALIGNMENT
    assert code(frame_pitch=256, align=1) == model.PUSH_PITCH
    assert code(curve=1, pedestal=100) == model.PUSH_PEDESTAL
    assert code(curve=1, denoise=1, pedestal=100) == model.PUSH_PEDESTAL
    assert code(curve=1, denoise=1) == model.PUSH_OK
    assert code(curve=1, out_stride=2 * 64) == model.PUSH_OK
    assert code(out_stride=2 * 64) == model.PUSH_ALIGNMENT
    assert code(pedestal=65) == model.PUSH_PEDESTAL
    trial = desc.copy()
    trial.frame[1].gain = 300
    assert model.validate(trial) == model.PUSH_GAIN
    trial.mode = model.MODE_BRACKET
    assert model.validate(trial) == model.PUSH_OK
    trial.frame[2].gain = 0
    assert model.validate(trial) == model.PUSH_OK


# ingest

def beats_for(frame, exposure=0):
    height, width = frame.shape
    pairs = frame.reshape(height, width // 2, 2)
    tdata = (pairs[..., 0] | pairs[..., 1] << 16).reshape(-1).astype(np.uint32)
    tuser = np.zeros(len(tdata), np.uint8)
    tuser[0] = 1 | exposure << 1
    tlast = np.zeros((height, width // 2), np.uint8)
    tlast[:, -1] = 1
    return model.Beats(tdata, tuser, tlast.reshape(-1))


def test_ingest_faults():
    rng = np.random.default_rng(9)
    desc = burst_descriptor(3, 64, 64, line_timeout=1000)
    ingest = model.IngestModel()
    ingest.push(desc)
    frames = [rng.integers(0, 4096, (64, 64)) for _ in range(3)]

    short = beats_for(frames[0])
    keep = np.ones(len(short.tdata), bool)
    keep[32 * 5 + 10:32 * 6] = False
    short = model.Beats(short.tdata[keep], short.tuser[keep], short.tlast[keep].copy())
    short.tlast[32 * 5 + 9] = 1
    cut = beats_for(frames[1])
    cut = model.Beats(cut.tdata[:32 * 40 + 7], cut.tuser[:32 * 40 + 7], cut.tlast[:32 * 40 + 7])
    stop = beats_for(frames[2])
    stop = model.Beats(stop.tdata[:32 * 50], stop.tuser[:32 * 50], stop.tlast[:32 * 50])
    ingest.play([short, cut, stop, model.Gap(999)])
    assert not ingest.done
    ingest.play([model.Gap(1000)])

    job = ingest.done[0]
    assert ingest.frame_errors == 3 and job.frame_error
    want = frames[0].copy()
    want[5, 20:] = 0
    assert (job.frames[0] == want).all()
    want = frames[1].copy()
    want[40, 14:] = 0
    want[41:] = 0
    assert (job.frames[1] == want).all()
    want = frames[2].copy()
    want[50:] = 0
    assert (job.frames[2] == want).all()


def test_ingest_long_and_extra_lines():
    rng = np.random.default_rng(13)
    desc = burst_descriptor(2, 64, 64)
    frames = [rng.integers(0, 4096, (64, 64)) for _ in range(5)]
    ingest = model.IngestModel()
    ingest.play([beats_for(frames[4])])
    assert ingest.frames_dropped == 1
    ingest.push(desc)

    long = beats_for(frames[0])
    extra = model.Beats(np.arange(7, dtype=np.uint32), np.zeros(7, np.uint8),
                        np.array([0, 0, 0, 0, 0, 0, 1], np.uint8))
    insert = 32 * 3
    long.tlast[insert - 1] = 0
    long = model.Beats(np.concatenate([long.tdata[:insert], extra.tdata, long.tdata[insert:]]),
                       np.concatenate([long.tuser[:insert], extra.tuser, long.tuser[insert:]]),
                       np.concatenate([long.tlast[:insert], extra.tlast, long.tlast[insert:]]))
    more = beats_for(frames[1])
    surplus = beats_for(frames[2])
    surplus.tuser[0] = 0
    ingest.play([long, surplus, more, surplus])

    job = ingest.done[0]
    assert (job.frames[0] == frames[0]).all() and (job.frames[1] == frames[1]).all()
    assert ingest.frame_errors == 1 and job.frame_error
    assert ingest.job is None


def test_ingest_missing_last():
    rng = np.random.default_rng(14)
    desc = burst_descriptor(3, 64, 64)
    frames = [rng.integers(0, 4096, (64, 64)) for _ in range(3)]
    ingest = model.IngestModel()
    ingest.push(desc)

    # last lines without tlast, the first followed at once by a start of frame
    first = beats_for(frames[0])
    first.tlast[-1] = 0
    second = beats_for(frames[1])
    second.tlast[-1] = 0
    together = model.Beats(np.concatenate([first.tdata, second.tdata]),
                           np.concatenate([first.tuser, second.tuser]),
                           np.concatenate([first.tlast, second.tlast]))
    ingest.play([together, model.Gap(40), beats_for(frames[2])])

    job = ingest.done[0]
    assert all((job.frames[f] == frames[f]).all() for f in range(3))
    assert ingest.frame_errors == 2 and job.frame_error


def test_exposure_match_pairing():
    rng = np.random.default_rng(10)
    desc = burst_descriptor(2, 64, 64, exp_match=1, mode=model.MODE_BRACKET)
    desc.frame[0].exp_index = 2
    desc.frame[1].exp_index = 5
    first, second = desc.copy(), desc.copy()
    frames = [rng.integers(0, 4096, (64, 64)) for _ in range(6)]
    ingest = model.IngestModel()
    ingest.push(first)
    ingest.play([beats_for(frames[0], 5), beats_for(frames[1], 2), beats_for(frames[2], 5)])
    ingest.push(second)
    ingest.play([beats_for(frames[3], 2), beats_for(frames[4], 2), beats_for(frames[5], 5)])
    assert len(ingest.done) == 2
    assert (ingest.done[0].frames[0] == frames[1]).all()
    assert (ingest.done[0].frames[1] == frames[2]).all()
    assert (ingest.done[1].frames[0] == frames[4]).all()
    assert (ingest.done[1].frames[1] == frames[5]).all()
    assert ingest.seq_errors == 1 and ingest.done[1].sequence_error
    assert ingest.frames_dropped == 1


# pixel processing and memory

def test_defect_replacement():
    raw = np.full((64, 64), 1000, dtype=np.int64)
    raw[10, 10] = 4095
    raw[0, 1] = 0
    raw[60, 61] = 0
    raw[2, 2] = 2000
    raw[63, 63] = 2000
    out = model.correct_defects(raw, 0, 200)
    assert out[10, 10] == 1000 and out[60, 61] == 1000 and out[2, 2] == 1000

    # border pixels take their missing neighbours from the opposite side, never themselves
    assert out[0, 1] == 1000 and out[63, 63] == 1000
    edge = np.full((64, 64), 1000, dtype=np.int64)
    edge[1, 0] = 4095
    edge[62, 63] = 0
    assert model.correct_defects(edge, 1, 200)[1, 0] == 1000
    assert model.correct_defects(edge, 1, 200)[62, 63] == 1000
    raw[20, 20] = 1150
    assert model.correct_defects(raw, 0, 200)[20, 20] == 1150


def test_packing_and_pyramid():
    stored = np.array([[0x123, 0xABC, 0x001, 0xFFF]])
    assert model.pack_raw(stored).tobytes() == bytes([0x23, 0xC1, 0xAB, 0x01, 0xF0, 0xFF])

    desc = burst_descriptor(2, 64, 64, pyramid=1)
    desc.ceiling = 3000
    flat = np.full((64, 64), 64 + 500)
    g1, g2, g3 = model.pyramid(desc, 0, flat)
    assert g1.shape == (32, 32) and (g1 == 500).all()
    assert g2.shape == (8, 8) and (g2 == 500).all() and (g3 == 500).all()
    desc.frame[0].gain = 2048
    g1, _, _ = model.pyramid(desc, 0, flat)
    assert (g1 == 3000).all()


def test_statistics_record():
    desc = burst_descriptor(3, 66, 40, ref_index=1, stats=1)
    image = np.full((40, 66), 800)
    image[0:4, 0:5] = 4095
    stored = [image, image, np.clip(image + 1500, 0, 3000)]
    result = model.merge(desc, stored)
    records = model.statistics(desc, result)
    assert records.shape == (6, 8)
    assert records[0, 0] == 20 and records[4, 0] == (1 << 24 | 1 << 16)
    assert records[0, 1] >> 16 == 256 * (1024 - 20) // 1024
    assert records[1, 1] >> 16 == 256
    assert records[3, 2] == 0 and (records[:, 3:] == 0).all()


def test_scene_noise_and_shifts():
    signal = np.full((256, 256), 900.0)
    first = scene.expose(signal, [64] * 4, np.random.default_rng(1), 0.5, 3.0)
    again = scene.expose(signal, [64] * 4, np.random.default_rng(1), 0.5, 3.0)
    assert (first == again).all()
    variance = first.astype(np.float64).var()
    assert abs(variance - (0.5 * 900 + 9 + 1 / 12)) < 0.05 * variance
    assert abs(first.mean() - 964) < 0.5

    for level in (900.0, 10.0):
        gaussian = scene.expose(np.full((256, 256), level), [64] * 4, np.random.default_rng(1),
                                2.7, 4.0, "gaussian")
        variance = gaussian.astype(np.float64).var()
        assert abs(variance - (2.7 * level + 16 + 1 / 12)) < 0.05 * variance
        assert abs(gaussian.mean() - (level + 64)) < 0.5

    truth = scene.Scene(np.arange(64 * 64, dtype=np.float64).reshape(64, 64))
    moved = scene.capture_signal(truth, scene.Capture(shift=(4, -2),
                                                      region_shifts=[(0, 0, 8, 8, 2, 2)]))
    assert moved[10, 10] == truth.truth[12, 6] and moved[3, 3] == truth.truth[1, 1]
    try:
        scene.shifted(truth.truth, 1, 0)
    except ValueError:
        pass
    else:
        raise AssertionError("odd shift accepted")


def test_header_parse():
    regs = registers()
    assert regs.DESC_CTRL == 0x100 and regs.FRAME_NOISE(7, 3) == 0x2FC
    assert regs.DESC_DN_STRENGTH(2) == 0x128 and regs.IRQ_FRAME_DROPPED == 0x100
    assert regs.field("DESC_SIZE_HEIGHT", 6144) == 6144 << 16


def test_large_job_speed():
    rng = np.random.default_rng(12)
    desc = burst_descriptor(4, 1024, 768, stats=1, defect=1, threshold=200)
    raw = [rng.integers(0, 4096, (768, 1024)) for _ in range(4)]
    start = time.time()
    memory = model.MemoryImage()
    model.run_job(desc, raw, memory)
    lines = sum(1 for _ in memory.runs())
    elapsed = time.time() - start
    assert lines > 0 and elapsed < 60, f"{elapsed:.1f} s"


# estimator

# runs the estimator with replace(slot, final, a, b) in place of the G2 fallback rule. The G2
# call of resolve is told from the G3 and G1 ones by its three seeds' candidates per block.
def estimate_with_g2_fallback(desc, levels, replace):
    resolve, rule = tcn_align.resolve, tcn_align.fallback
    g2_candidates = 3 * len(tcn_align.FINE_OFFSETS)
    slots = iter(range(desc.frames))

    def patched(costs, grid_rows, grid_cols, margin=None):
        if costs.sad.shape[1] != g2_candidates:
            return resolve(costs, grid_rows, grid_cols, margin)
        slot = next(slots)
        tcn_align.fallback = lambda final, a, b: replace(slot, final, a, b)
        try:
            return resolve(costs, grid_rows, grid_cols, margin)
        finally:
            tcn_align.fallback = rule

    tcn_align.resolve = patched
    try:
        return tcn_align.estimate(desc, levels)
    finally:
        tcn_align.resolve = resolve


def test_g2_fallback_decides_case_vectors():
    spec = json.loads((CASES / "align_g2_fallback.json").read_text())
    job = gen_case.Job(0, spec["jobs"][0], spec["seed"])
    desc = job.desc
    stored = [model.store_values(desc, f, job.raw[f]) for f in range(desc.frames)]
    levels = [model.pyramid(desc, f, stored[f]) for f in range(desc.frames)]
    alternates = [f for f in range(desc.frames) if f != desc.ref_index]
    targets = [(slot, k, j, (dx, dy)) for slot, k, j, dx, dy in
               spec["checks"]["vectors"]["expected"]]
    rule = tcn_align.fallback

    # unchanged run, noting the G2 blocks that take the fallback
    taken = set()

    def record(slot, final, a, b):
        taken.add((slot, a, b))
        return rule(final, a, b)

    vectors = estimate_with_g2_fallback(desc, levels, record)
    assert (vectors == tcn_align.estimate(desc, levels)).all()

    # each target tile's G2 block falls back, its G1 search is accepted around that vector,
    # and its own G1 fallback would give another vector
    ref = [np.asarray(level, dtype=np.int64) for level in levels[desc.ref_index]]
    grids = []
    for f in alternates:
        alt = [np.asarray(level, dtype=np.int64) for level in levels[f]]
        grids.append(tcn_align.coarse_levels(ref, alt, desc.ceiling, desc.margin)[1])
    sources = set()
    for slot, k, j, expected in targets:
        f, a, b = alternates[slot], k >> 1, j >> 1
        assert (slot, a, b) in taken, (slot, k, j)
        assert tuple(vectors[f, k, j]) == expected, (slot, k, j, vectors[f, k, j])
        alt1 = np.asarray(levels[f][0], dtype=np.int64)
        costs = tcn_align.block_costs(ref[0], alt1, np.array([16 * k]), np.array([16 * j]), 16,
                                      4 * grids[slot][a, b][None, :], tcn_align.FINE_OFFSETS,
                                      desc.ceiling, tcn_align.G1_LIMIT)
        assert costs.accepted.any(), (slot, k, j)
        assert tuple(rule(vectors[f], k, j)) != expected, (slot, k, j)
        sources.add("left" if b > 0 else "above")
    assert sources == {"left", "above"}

    # a wrong G2 fallback must move every target tile off the scene's motion
    def zero(slot, final, a, b):
        return np.zeros(2, dtype=np.int64)

    def other_alternate(slot, final, a, b):
        return rule(grids[slot - 1], a, b)

    def wrong_neighbour(slot, final, a, b):
        if a == 0:
            return rule(final, a, b)
        return final[a - 1, b] if b > 0 else final[a - 1, -1]

    rng = np.random.default_rng(5)

    def random_vector(slot, final, a, b):
        right = rule(final, a, b)
        while True:
            vector = rng.integers(-16, 17, 2)
            if (vector != right).any():
                return vector

    replacements = [zero, other_alternate, wrong_neighbour] + [random_vector] * 6
    for replace in replacements:
        changed = estimate_with_g2_fallback(desc, levels, replace)
        for slot, k, j, expected in targets:
            found = tuple(changed[alternates[slot], k, j])
            assert found != expected, (replace.__name__, slot, k, j)


# denoiser

def search_threshold(limit):
    # largest t with 16 t^2 < limit, searched down from a bound above it
    if limit == 0:
        return -1
    t = math.isqrt(limit // 16) + 1
    while 16 * t * t >= limit:
        t -= 1
    return t


def scalar_threshold(h, var):
    return -1 if h == 0 else search_threshold(h * var)


def scalar_denoise(values, wsum, h, strength, noise_a, noise_b, counts=None):
    rows, cols = len(values), len(values[0])

    def at(y, x):
        y = -y if y < 0 else (2 * (rows - 1) - y if y >= rows else y)
        x = -x if x < 0 else (2 * (cols - 1) - x if x >= cols else x)
        return int(values[y][x])

    out = [[0] * cols for _ in range(rows)]
    for y in range(rows):
        for x in range(cols):
            u = int(values[y][x])
            c = 2 * (y % 2) + x % 2
            var = max(1, ((noise_a[c] * min(65535, u >> 4)) >> 8) + noise_b[c])
            t = scalar_threshold(h, var)
            count = total = 0
            for dy in (-4, -2, 0, 2, 4):
                for dx in (-4, -2, 0, 2, 4):
                    v = at(y + dy, x + dx)
                    d = min(65535, abs(v - u) >> 4)
                    if (dy, dx) == (0, 0) or d <= t:
                        count += 1
                        total += v
            if counts is not None:
                counts[count] += 1
            recip = round(Fraction(1 << 24, count))
            mean = (total * recip + (1 << 23)) >> 24
            s = strength[min(15, int(wsum[y][x]) >> 7)]
            out[y][x] = min(max(u + ((s * (mean - u) + 128) >> 8), 0), (1 << 20) - 1)
    return out


def test_denoise_threshold_rule():
    # d <= t must include exactly the neighbors with 16 d^2 < H var
    rng = np.random.default_rng(33)
    largest = 255 * (((65535 * 65535) >> 8) + 65535)
    limits = [0, 1, 15, 16, 17, 31, 32, 33, largest, (1 << 32) - 1]
    for t in list(range(0, 300)) + rng.integers(300, 16384, 300).tolist() + [16383]:
        limits += [16 * t * t - 1, 16 * t * t, 16 * t * t + 1]
    limits = [v for v in limits if 0 <= v < 1 << 32]
    limits += rng.integers(0, 1 << 32, 4000).tolist()
    limit = np.array(limits, dtype=np.int64)
    t = tcn_denoise.include_threshold(limit)
    assert t.tolist() == [search_threshold(v) for v in limits]
    assert largest < 1 << 32 and t.max() < 16384

    near = np.clip(t[:, None] + np.arange(-2, 3)[None, :], 0, 65535)
    far = rng.integers(0, 65536, (len(limits), 40))
    for d in (near, far, np.array([[0, 1, 2, 65534, 65535]])):
        assert ((d <= t[:, None]) == (16 * d * d < limit[:, None])).all()

    for h in (0, 1, 16, 255):
        for var in (1, 2, 15, 16, 17, 1000, 16842495):
            t = scalar_threshold(h, var)
            assert t == tcn_denoise.include_threshold(np.array([h * var]))[0]
            assert all((16 * d * d < h * var) == (d <= t) for d in range(0, min(65536, t + 3)))


def test_denoise_reciprocals():
    for k in range(1, 26):
        assert tcn_denoise.RECIP25[k] == round(Fraction(1 << 24, k))
        error = Fraction(int(tcn_denoise.RECIP25[k]), 1 << 24) - Fraction(1, k)
        assert abs(error) <= Fraction(1, 1 << 25)
    # the mean of a full-scale window reaches 2^20, one above any u
    full = (1 << 20) - 1
    top = [(k * full * int(tcn_denoise.RECIP25[k]) + (1 << 23)) >> 24 for k in range(1, 26)]
    assert max(top) == 1 << 20 and min(top) == (1 << 20) - 1


def random_denoise_frame(rng, rows, cols):
    base = rng.uniform(0, 1 << 20, (rows // 8 + 1, cols // 8 + 1))
    smooth = np.kron(base, np.ones((8, 8)))[:rows, :cols]
    values = np.clip(smooth + rng.normal(0, 3000, (rows, cols)), 0, (1 << 20) - 1)
    values = values.astype(np.int64)
    values[0:6, 0:6] = (1 << 20) - 1
    values[rows - 8:, cols - 6:] = 0
    dark = values[rows // 3:rows // 3 + 8, cols // 2:cols // 2 + 8]
    dark[:] = rng.integers(0, 64, dark.shape)
    return values


def test_denoise_against_scalar_loop():
    rng = np.random.default_rng(31)
    noise = [([0, 300, 5000, 65535], [4000, 0, 65535, 900]),
             ([65535] * 4, [65535] * 4),
             ([256, 0, 0, 256], [0, 1, 0, 1])]
    compared = 0
    counts = Counter()
    for rows, cols in ((38, 42), (10, 12), (6, 8), (64, 66)):
        values = random_denoise_frame(rng, rows, cols)
        wsum = rng.integers(0, 2049, (rows, cols))
        wsum[:, :cols // 4] = 0
        wsum[0, :] = 2048
        strength = sorted(rng.integers(0, 256, 16).tolist(), reverse=True)
        strength[0] = 255
        for noise_a, noise_b in noise:
            for h in (0, 1, 16, 77, 255):
                got = tcn_denoise.denoise(values, wsum, h, strength, noise_a, noise_b)
                want = scalar_denoise(values.tolist(), wsum.tolist(), h, strength, noise_a, noise_b,
                                      counts)
                assert got.tolist() == want, \
                    f"{rows}x{cols} H {h}: {np.count_nonzero(got != np.array(want))} differ"
                if h == 0:
                    assert (got == values).all()
                compared += got.size
    assert (got != values).mean() > 0.5 and (got == (1 << 20) - 1).any() and (got == 0).any()
    assert compared > 50000 and set(counts) == set(range(1, 26))


def test_denoise_by_hand():
    # 25 R25[25] is 2^24 + 9, which lifts a flat field by one from 2^23 / 9 upward
    wsum = np.zeros((64, 64), dtype=np.int64)
    wsum[:, 32:] = 2048
    table = [255] + [0] * 14 + [128]
    for level, lift in ((20000, 0), (932067, 0), (932068, 1), ((1 << 20) - 100, 1),
                        ((1 << 20) - 1, 0)):
        flat = np.full((64, 64), level)
        out = tcn_denoise.denoise(flat, wsum, 16, table, [256] * 4, [0] * 4)
        assert (out == level + lift).all(), level

    # centre 1600 with var 100 + 80: a tap 480 away is included once H * var exceeds 14400
    image = np.full((64, 64), 1600)
    image[30, 30] = 2080
    table = [255] * 16
    for h, expected in ((80, 1600), (81, 1619)):
        out = tcn_denoise.denoise(image, np.zeros((64, 64), np.int64), h, table,
                                  [256] * 4, [80] * 4)
        for y, x in ((28, 28), (26, 26), (34, 34), (26, 34), (30, 26)):
            assert out[y, x] == expected, (h, y, x, out[y, x])
        assert out[29, 28] == 1600 and out[24, 24] == 1600 and out[36, 36] == 1600

    # a line 3 pixels inside an edge is seen twice from the row or column 2 further out,
    # once through its mirror image: 10 of 25 taps give a mean of 1792, 5 of 25 give 1696
    image = np.full((64, 64), 1600)
    image[3, :] = 2080
    image[:, 60] = 2080
    out = tcn_denoise.denoise(image, np.zeros((64, 64), np.int64), 81, table, [256] * 4, [80] * 4)
    assert out[1, 10] == 1791 and out[5, 10] == 1696 and out[7, 10] == 1696
    assert out[9, 10] == 1600 and out[2, 10] == 1600 and out[2, 11] == 1600
    assert out[20, 62] == 1791 and out[20, 58] == 1696 and out[20, 56] == 1696
    assert out[20, 54] == 1600 and out[20, 61] == 1600


def test_denoise_rectangles_cover_frame():
    for width, height in ((64, 64), (66, 98), (98, 70), (130, 66), (8192, 6144)):
        rects = tcn_denoise.rectangles(width, height)
        cols, rows = -(-width // 32), -(-height // 32)
        assert len(rects) == cols * rows
        hits = np.zeros((height, width), dtype=np.int64)
        for x0, y0, x1, y1 in rects:
            assert x0 % 8 == 0 and x1 - x0 <= 40 and y1 - y0 <= 36
            hits[y0:y1, x0:x1] += 1
        assert (hits == 1).all()
        assert rects == sorted(rects, key=lambda r: (r[1], r[0]))


def test_denoise_job_hooks():
    rng = np.random.default_rng(32)
    for bayer in range(4):
        desc = burst_descriptor(3, 66, 70, ref_index=2, denoise=1, h=40 + 10 * bayer, stats=1,
                                bayer=bayer)
        desc.dn_strength = list(range(240, 0, -15))
        desc.frame[2].noise_a = [100, 200, 300, 400]
        desc.frame[2].noise_b = [9, 40, 3, 70]
        view = scene.make_scene({"level": [200, 3000]}, 66, 70, bayer, rng)
        raw = [scene.expose(view.truth, [64] * 4, rng, 1.0, 4.0) for _ in range(3)]
        raw[1][10:20, 10:20] = 4095
        assert model.validate(desc) == model.PUSH_OK
        result = model.run_job(desc, raw, model.MemoryImage())
        total = result.merge.weights.sum(axis=0)
        want = scalar_denoise(result.merge.output.tolist(), total.tolist(), desc.h,
                              desc.dn_strength, desc.frame[2].noise_a, desc.frame[2].noise_b)
        assert result.image.tolist() == want, bayer
        assert (result.image != result.merge.output).mean() > 0.3, bayer
        plain = desc.copy()
        plain.denoise = 0
        assert (model.run_job(plain, raw).records == result.records).all()


def main():
    tests = [(name, item) for name, item in globals().items() if name.startswith("test_")]
    passed = failed = 0
    for name, test in tests:
        start = time.time()
        try:
            test()
        except Exception:
            failed += 1
            print(f"FAIL {name}")
            traceback.print_exc()
        else:
            passed += 1
            print(f"ok   {name} ({time.time() - start:.1f} s)")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
