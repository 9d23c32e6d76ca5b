#!/usr/bin/env python3
"""Write reconstruction test cases from the bit-exact model.

OUT/cases.txt names one folder per case. A folder holds:

case.txt      one setting per line, decimal: "levels N", "size K W H" for K = 0 to N,
              "e_base K ADDR" and "e_stride K BYTES" for K = 1 to N - 1 (E_BASE of level 1
              is GAIN_OUT_BASE), "ready BEAT_PCT BURST_PCT", "valid PCT", "flush_at CYCLE"
              (0 for none), then "pass K" for every level pass in order
curves.hex    the base points, the detail points (curve 1 first) and the range entries,
              one 16-bit word per line
fine_K.hex    G(K) rows as 16-byte beats, most significant byte first on each line
coarse_K.hex  G(K+1) rows as beats
coarse_e_K.hex  E(K+1) rows as beats, when K + 1 < N
expect_K.hex  the plane words the pass writes, one 32-bit word per sample, row by row

Bytes of a beat past the end of a row are random, as memory would hold.
"""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import tcn_ltm_fixed as fixed  # noqa: E402


def roundup16(n):
    return (n + 15) // 16 * 16


def beats(rows, sample_bytes, rng):
    lines = []
    for row in rows:
        data = b"".join(int(v).to_bytes(sample_bytes, "little") for v in row)
        data += rng.integers(0, 256, roundup16(len(data)) - len(data), dtype=np.uint8).tobytes()
        for offset in range(0, len(data), 16):
            lines.append(data[offset:offset + 16][::-1].hex())
    return lines


def write_lines(path, lines):
    path.write_text("\n".join(lines) + "\n")


def strong_bank(rng):
    base = np.cumsum(rng.integers(0, 2048, 33)) + int(rng.integers(0, 4096))
    detail = []
    for _ in range(4):
        slope = rng.uniform(0.0, 2.5)
        points = [int(np.clip(512 * j * slope + rng.integers(-300, 300), 0, 65535))
                  for j in range(1, 17)]
        detail.append(points)
    return fixed.Bank(base=np.clip(base, 0, 65535).tolist(), detail=detail,
                      range_table=rng.integers(0, 256, 16).tolist())


def extreme_bank(rng):
    # gains at both ends of the E and Q4.11 ranges, and a falling last detail segment
    base = [65535 if i % 2 else 0 for i in range(33)]
    detail = [[65535 if j > 8 else 0 for j in range(1, 17)] for _ in range(4)]
    detail[0][15] = 0
    return fixed.Bank(base=base, detail=detail, range_table=[0] * 8 + [255] * 8)


def make_case(folder, rng, height, width, levels, bank, plane_base, ready, valid, flush_at,
              passes=None):
    folder.mkdir(parents=True, exist_ok=True)
    raw = fixed.random_raw(rng, height, width, 0)
    job = fixed.Job(levels=levels)
    planes = fixed.pyramid_pass(raw, job).planes
    stored = fixed.reconstruct(planes, bank)
    gain_plane = fixed.pack_gain_plane(fixed.gain_plane_e1(stored[1]), planes[1])

    sizes = fixed.level_sizes(height, width, levels)
    config = [f"levels {levels}"]
    config += [f"size {k} {w} {h}" for k, (h, w) in enumerate(sizes)]
    base = plane_base
    for k in range(1, levels):
        config.append(f"e_base {k} {base}")
        stride = roundup16(4 * sizes[k][1])
        config.append(f"e_stride {k} {stride}")
        base = roundup16(base + stride * sizes[k][0] + 4096 + int(rng.integers(0, 64)) * 16)
    config.append(f"ready {ready[0]} {ready[1]}")
    config.append(f"valid {valid}")
    config.append(f"flush_at {flush_at}")
    for k in passes or range(levels - 1, 0, -1):
        config.append(f"pass {k}")
        write_lines(folder / f"fine_{k}.hex", beats(planes[k], 2, rng))
        write_lines(folder / f"coarse_{k}.hex", beats(planes[k + 1], 2, rng))
        if k + 1 < levels:
            e_words = stored[k + 1].astype(np.int64) & 0xFFFFFFFF
            write_lines(folder / f"coarse_e_{k}.hex", beats(e_words, 4, rng))
        words = gain_plane if k == 1 else stored[k].astype(np.int64) & 0xFFFFFFFF
        write_lines(folder / f"expect_{k}.hex", [f"{int(v):08x}" for v in words.ravel()])
    (folder / "case.txt").write_text("\n".join(config) + "\n")

    points = list(bank.base) + [p for curve in bank.detail for p in curve] + list(bank.range_table)
    write_lines(folder / "curves.hex", [f"{int(p) & 0xFFFF:04x}" for p in points])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    names = []

    def case(name, *rest, **options):
        make_case(out / name, rng, *rest, **options)
        names.append(name)

    # the smallest frame at N = 5, level 5 one sample wide, with a flush in the first pass
    case("small_n5", 64, 64, 5, strong_bank(rng), 0x10000, (100, 100), 100, 40)
    # odd level sizes at every level, random stalls on every channel
    case("odd_n3", 52, 76, 3, strong_bank(rng), 0x200000 + 4096 - 32, (70, 70), 70, 0)
    case("odd_n4", 90, 150, 4, fixed.Bank(), 0x300000 + 4096 - 16 * 7, (60, 80), 50, 0)
    # rows of several bursts that cross 4 KB pages, default tables
    case("wide_n2", 40, 1100, 2, fixed.Bank(), 0x400000 + 4096 - 16 * 5, (70, 70), 100, 0)
    # a write master that takes a beat in few cycles, so the credit holds the samples back
    case("stall_n3", 64, 128, 3, strong_bank(rng), 0x480000, (8, 30), 100, 0)
    # saturated gains
    case("extreme_n3", 64, 96, 3, extreme_bank(rng), 0x500000, (100, 100), 100, 0)
    # the widest level 1, 2048 samples over a coarse row of 1024
    case("widest_n2", 16, 8192, 2, strong_bank(rng), 0x700000 + 4096 - 16 * 3, (80, 80), 90, 0)
    # full rate, for the cycle count
    case("rate_n3", 64, 512, 3, strong_bank(rng), 0x600000, (100, 100), 100, 0)
    (out / "cases.txt").write_text("\n".join(names) + "\n")
    print(f"{len(names)} cases in {out}")


if __name__ == "__main__":
    main()
