#!/usr/bin/env python3
"""Write upsample test vectors, one sample per line, from the bit-exact model.

Each line is one hex word, most significant field first: the 16 range table
entries (entry 15 first, 8 bits each), the fine guide (16 bits), the tap valid
bits (12 bits), the nine tap guides (tap 8 first, 16 bits each), the nine tap
values (tap 8 first, 24-bit two's complement) and the expected value (24-bit
two's complement).
"""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import tcn_ltm_fixed as fixed  # noqa: E402

TAPS = 9
E_MIN = -(1 << 21)
E_MAX = (1 << 21) - 1
G_MAX = (1 << 16) - 1


def reference(fine_g, valid, tap_g, tap_e, table):
    weight = fixed.range_weight(np.int64(fine_g) - np.asarray(tap_g, dtype=np.int64), table)
    weight = np.where(np.asarray(valid, dtype=bool), weight, 0)
    total = int(np.sum(weight * np.asarray(tap_e, dtype=np.int64)))
    weight_sum = int(np.sum(weight))
    return (2 * total + weight_sum) // (2 * weight_sum)


def line(table, fine_g, valid, tap_g, tap_e, expected):
    text = "".join(f"{int(v) & 0xFF:02x}" for v in reversed(table))
    text += f"{int(fine_g):04x}"
    text += f"{sum(int(v) << t for t, v in enumerate(valid)):03x}"
    text += "".join(f"{int(v):04x}" for v in reversed(tap_g))
    text += "".join(f"{int(v) & 0xFFFFFF:06x}" for v in reversed(tap_e))
    text += f"{int(expected) & 0xFFFFFF:06x}"
    return text


class Writer:
    def __init__(self):
        self.lines = []

    def tap(self, table, fine_g, valid, tap_g, tap_e, expected=None):
        valid = list(valid)
        tap_g = [g if v else 0 for g, v in zip(tap_g, valid)]
        tap_e = [e if v else 0 for e, v in zip(tap_e, valid)]
        if expected is None:
            expected = reference(fine_g, valid, tap_g, tap_e, table)
        self.lines.append(line(table, fine_g, valid, tap_g, tap_e, expected))


# a plane upsampled by the model, cut into the taps of each fine sample
def plane_case(out, e_coarse, g_fine, g_coarse, table):
    result = fixed.guided_upsample(e_coarse, g_fine, g_coarse, table)
    height, width = g_fine.shape
    rows = fixed.kernel_taps(height, g_coarse.shape[0])
    cols = fixed.kernel_taps(width, g_coarse.shape[1])
    for y in range(height):
        for x in range(width):
            valid, tap_g, tap_e = [], [], []
            for row_index, row_weight in rows:
                for col_index, col_weight in cols:
                    used = bool(row_weight[y] and col_weight[x])
                    valid.append(used)
                    tap_g.append(int(g_coarse[row_index[y], col_index[x]]) if used else 0)
                    tap_e.append(int(e_coarse[row_index[y], col_index[x]]) if used else 0)
            out.tap(table, g_fine[y, x], valid, tap_g, tap_e, result[y, x])


def random_table(rng):
    kind = rng.integers(0, 4)
    if kind == 0:
        return rng.integers(0, 256, 16).tolist()
    if kind == 1:
        return sorted(rng.integers(0, 256, 16).tolist(), reverse=True)
    if kind == 2:
        table = rng.integers(0, 256, 16)
        table[rng.random(16) < 0.4] = 0
        return table.tolist()
    return [255] + rng.integers(0, 3, 15).tolist()


def random_valid(rng):
    kind = rng.integers(0, 4)
    if kind == 0:
        return [1] * TAPS
    if kind == 1:
        return [1, 1, 1, 1, 1, 1, 0, 0, 0] if rng.integers(0, 2) else [1, 1, 0, 1, 1, 0, 1, 1, 0]
    if kind == 2:
        return [1, 1, 0, 1, 1, 0, 0, 0, 0]
    while True:
        valid = rng.integers(0, 2, TAPS).tolist()
        if sum(valid) >= 4:
            return valid


def random_values(rng, count):
    kind = rng.integers(0, 4)
    if kind == 0:
        return rng.integers(E_MIN, E_MAX + 1, count).tolist()
    if kind == 1:
        return rng.choice([E_MIN, E_MIN + 1, -1, 0, 1, E_MAX - 1, E_MAX], count).tolist()
    if kind == 2:
        return (int(rng.integers(E_MIN, E_MAX - 64)) + rng.integers(0, 64, count)).tolist()
    return rng.integers(-300, 300, count).tolist()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Writer()

    # planes through the model, odd sizes for the clamped edges
    for table in (fixed.DEFAULT_RANGE, random_table(rng), [0] * 16):
        coarse = (int(rng.integers(3, 8)), int(rng.integers(3, 10)))
        fine = (2 * coarse[0] - int(rng.integers(0, 2)), 2 * coarse[1] - int(rng.integers(0, 2)))
        g_coarse = rng.integers(0, 40000, coarse)
        g_coarse[:, coarse[1] // 2:] += 4096
        g_fine = np.clip(np.repeat(np.repeat(g_coarse, 2, 0), 2, 1)[:fine[0], :fine[1]]
                         + rng.integers(-900, 900, fine), 0, G_MAX)
        e_coarse = rng.integers(E_MIN, E_MAX + 1, coarse)
        plane_case(out, e_coarse, g_fine, g_coarse, table)
        for value in (E_MIN, E_MAX, 0, -1, int(rng.integers(E_MIN, E_MAX))):
            plane_case(out, np.full(coarse, value, dtype=np.int64), g_fine, g_coarse, table)

    # one coarse plane with random guides
    g_coarse = rng.integers(0, G_MAX + 1, (4, 5))
    g_fine = rng.integers(0, G_MAX + 1, (8, 9))
    plane_case(out, rng.integers(E_MIN, E_MAX + 1, (4, 5)), g_fine, g_coarse, random_table(rng))

    # random taps
    for _ in range(12):
        table = random_table(rng)
        for _ in range(150):
            fine_g = int(rng.integers(0, G_MAX + 1))
            spread = int(rng.choice([64, 600, 3000, 9000, 65536]))
            tap_g = np.clip(fine_g + rng.integers(-spread, spread + 1, TAPS), 0, G_MAX).tolist()
            out.tap(table, fine_g, random_valid(rng), tap_g, random_values(rng, TAPS))

    # one tap far above the others in weight
    dominant = [255] + [0] * 15
    for _ in range(150):
        fine_g = int(rng.integers(8192, G_MAX - 8192))
        valid = random_valid(rng)
        first = [t for t in range(TAPS) if valid[t]][int(rng.integers(0, sum(valid)))]
        tap_g = [fine_g + int(rng.choice([-1, 1])) * int(rng.integers(512, 8000)) for _ in range(TAPS)]
        tap_g[first] = fine_g
        values = random_values(rng, TAPS)
        values[first] = int(rng.choice([E_MIN, E_MAX, int(rng.integers(E_MIN, E_MAX))]))
        out.tap(dominant, fine_g, valid, tap_g, values)

    # weight sums at and near both ends, every tap at one weight
    for table, offset in (([0] * 16, 0), ([1] * 16, 0), ([255] * 16, 0), ([255, 254] + [1] * 14, 3),
                          ([255] * 16, 7000)):
        for _ in range(100):
            fine_g = int(rng.integers(0, G_MAX + 1))
            valid = [1] * TAPS if table[0] == 255 else random_valid(rng)
            tap_g = np.clip(fine_g + rng.integers(-offset, offset + 1, TAPS), 0, G_MAX).tolist()
            out.tap(table, fine_g, valid, tap_g, random_values(rng, TAPS))

    # halves: four taps of equal weight whose sum of values is 2 modulo 4
    for _ in range(100):
        fine_g = int(rng.integers(0, G_MAX + 1))
        values = rng.integers(E_MIN // 2, E_MAX // 2, 4).tolist()
        values[3] += (2 - sum(values)) % 4
        out.tap([1] * 16, fine_g, [1, 1, 0, 1, 1, 0, 0, 0, 0], [fine_g] * TAPS,
                [values[0], values[1], 0, values[2], values[3], 0, 0, 0, 0])

    path = Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(out.lines) + "\n")
    print(f"{len(out.lines)} vectors in {path}")


if __name__ == "__main__":
    main()
