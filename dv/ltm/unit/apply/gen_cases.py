"""Write the apply unit's cases from the bit-exact model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

import tcn_ltm_fixed as fixed  # noqa: E402

PASS_APPLY = 2
PASS_FUSED = 3

CASES = [
    # three-pass apply with a width off the chunk, both clamps and a pedestal on each side
    dict(name="apply_clamped", kind=PASS_APPLY, width=202, height=68, in_16=0, out_14=1,
         bayer=1, weights=(70, 90, 110, 60), p_in=256, p_out=64, shift=6,
         gain_min=-9 * 512 + 7, gain_max=-2 * 1024 + 100, out_base=0x3F40, out_stride=432,
         detail_slope=1.0, levels=3),
    # fused with the plane of an earlier frame, 16-bit input, 12-bit output, odd level sizes
    dict(name="fused_plane", kind=PASS_FUSED, width=330, height=66, in_16=1, out_14=0,
         bayer=2, weights=(64, 64, 64, 64), p_in=64, p_out=16, shift=2,
         gain_min=-(1 << 15), gain_max=(1 << 15) - 1, out_base=0xFF30, out_stride=672,
         detail_slope=1.5, plane="previous"),
    # fused without a plane, so one clamped gain everywhere, with odd quad width and height
    dict(name="fused_none", kind=PASS_FUSED, width=194, height=66, in_16=0, out_14=1,
         bayer=3, weights=(80, 40, 40, 100), p_in=0, p_out=100, shift=3,
         gain_min=1000, gain_max=5000, out_base=0x20000, out_stride=400,
         detail_slope=1.0, plane=None),
    # the smallest width with 16-bit input, and a tall frame that wraps the ring many times
    dict(name="apply_tall", kind=PASS_APPLY, width=64, height=402, in_16=1, out_14=1,
         bayer=0, weights=(256, 0, 128, 200), p_in=1000, p_out=0, shift=0,
         gain_min=-(1 << 15), gain_max=(1 << 15) - 1, out_base=0x7FFF0, out_stride=4096 + 16,
         detail_slope=0.5),
    # the widest frame, so the ring uses its whole depth
    dict(name="apply_wide", kind=PASS_APPLY, width=8192, height=64, in_16=0, out_14=1,
         bayer=1, weights=(64, 64, 64, 64), p_in=128, p_out=32, shift=5,
         gain_min=-4 * 2048, gain_max=3 * 2048, out_base=0x100000, out_stride=16384 + 48,
         detail_slope=1.25),
    # a deep output shift with a lifted base curve, so t is in the thirties and the outputs
    # are a few codes, rounded also below black
    dict(name="apply_deep", kind=PASS_APPLY, width=96, height=64, in_16=0, out_14=0,
         bayer=2, weights=(64, 128, 128, 64), p_in=40, p_out=5, shift=20,
         gain_min=-(1 << 15), gain_max=3 * 2048 + 500, out_base=0x8000, out_stride=192,
         detail_slope=2.0, base="lifted"),
    # t from 35 to 38 on large pixels, where a rounding half of 2^36 meets products near 2^36
    dict(name="apply_deeper", kind=PASS_APPLY, width=96, height=64, in_16=0, out_14=0,
         bayer=2, weights=(64, 128, 128, 64), p_in=40, p_out=5, shift=23,
         gain_min=0, gain_max=4 * 2048 - 1, out_base=0xA000, out_stride=208,
         detail_slope=2.0, base="lifted"),
    # a gain of 2^15 or more everywhere, so t is 0 and no rounding half is added
    dict(name="fused_full_gain", kind=PASS_FUSED, width=66, height=64, in_16=0, out_14=1,
         bayer=1, weights=(64, 64, 64, 64), p_in=2000, p_out=3, shift=0,
         gain_min=15 * 2048 + 100, gain_max=(1 << 15) - 1, out_base=0x9000, out_stride=144,
         detail_slope=1.0, plane=None),
    # fused without a plane and a zero gain, which gives the scaled input
    dict(name="fused_unit", kind=PASS_FUSED, width=130, height=64, in_16=1, out_14=0,
         bayer=0, weights=(64, 64, 64, 64), p_in=300, p_out=200, shift=4,
         gain_min=-100, gain_max=100, out_base=0x4000, out_stride=272,
         detail_slope=1.0, plane=None),
]


def detail_points(slope):
    return [int(round(512 * j * slope)) for j in range(1, 17)]


def random_frame(rng, height, width, pedestal, in_16):
    raw = fixed.random_raw(rng, height, width, pedestal)
    if in_16:
        raw = np.minimum(raw, (1 << 16) - 1)
    return raw.astype(np.int64)


# a case folder holds config.txt, quads.hex (G0 and the four raw pixels of each quad), plane.hex
# (gain-plane words, only with a plane) and expect.hex (output pixels), all in raster order
def write_case(folder, case, rng):
    os.makedirs(folder, exist_ok=True)
    width, height = case["width"], case["height"]
    job = fixed.Job(bayer=case["bayer"], weights=case["weights"], pedestal_in=case["p_in"],
                    pedestal_out=case["p_out"], levels=case.get("levels", int(rng.integers(2, 6))),
                    shift=case["shift"], out_width=14 if case["out_14"] else 12,
                    gain_min=case["gain_min"], gain_max=case["gain_max"])
    bank = fixed.Bank(detail=[detail_points(case["detail_slope"]) for _ in range(4)])
    if case.get("base") == "lifted":
        bank.base = [min(7168 + 2048 * i, (1 << 16) - 1) for i in range(33)]
    raw = random_frame(rng, height, width, case["p_in"], case["in_16"])

    plane_mode = case.get("plane", "same")
    if case["kind"] == PASS_APPLY:
        levels, recon, _, out = fixed.three_pass(raw, job, bank)
        plane = recon.gain_plane
        g0 = levels.g0
    elif plane_mode == "previous":
        earlier = random_frame(rng, height, width, case["p_in"], case["in_16"])
        _, previous, _, _ = fixed.fused(earlier, job, bank, None)
        plane = previous.gain_plane
        levels, _, _, out = fixed.fused(raw, job, bank, plane)
        g0 = levels.g0
    else:
        plane = None
        levels, _, _, out = fixed.fused(raw, job, bank, None)
        g0 = levels.g0

    config = dict(kind=case["kind"], width=width, height=height, in_16=case["in_16"],
                  out_14=case["out_14"], p_in=case["p_in"], p_out=case["p_out"],
                  shift=case["shift"], gain_min=case["gain_min"], gain_max=case["gain_max"],
                  gain_in=int(plane is not None), out_base=case["out_base"],
                  out_stride=case["out_stride"])
    with open(os.path.join(folder, "config.txt"), "w") as f:
        for key, value in config.items():
            f.write(f"{key} {value}\n")
        f.write("range " + " ".join(str(v) for v in bank.range_table) + "\n")

    quad_height, quad_width = g0.shape
    with open(os.path.join(folder, "quads.hex"), "w") as f:
        for y in range(quad_height):
            for x in range(quad_width):
                px = [raw[2 * y + j, 2 * x + i] for j in (0, 1) for i in (0, 1)]
                f.write(f"{g0[y, x]:04x} " + " ".join(f"{p:05x}" for p in px) + "\n")

    if plane is not None:
        with open(os.path.join(folder, "plane.hex"), "w") as f:
            for word in plane.ravel():
                f.write(f"{int(word):08x}\n")

    with open(os.path.join(folder, "expect.hex"), "w") as f:
        for value in out.ravel():
            f.write(f"{int(value):04x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    names = []
    for case in CASES:
        write_case(os.path.join(args.out, case["name"]), case, rng)
        names.append(case["name"])
    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
