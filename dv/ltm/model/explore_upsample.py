import argparse

import numpy as np

import tcn_ltm_fixed as fixed
import tcn_ltm_float as flt
import tcn_ltm_scene as scene

WIDTH = 1024
HEIGHT = 64
EDGE = 256

KERNELS = {
    "dilated": fixed.KERNEL,
    "3/2": {0: ((-1, 1), (0, 2), (1, 1)), 1: ((0, 1), (1, 1))},
    "3/4": {0: ((-1, 1), (0, 2), (1, 1)), 1: ((-1, 1), (0, 3), (1, 3), (2, 1))},
    "5/4": {0: ((-2, 1), (-1, 2), (0, 2), (1, 2), (2, 1)),
            1: ((-1, 1), (0, 2), (1, 2), (2, 1))},
}


def gaussian_table(sigma, floor):
    d = np.arange(16) * fixed.RANGE_STEP / 2048.0
    return [max(int(round(255 * np.exp(-0.5 * (v / sigma) ** 2))), floor) for v in d]


def frame(edge, bayer=0):
    return scene.render(scene.edge_scene(WIDTH, HEIGHT, edge), bayer=bayer)


def run_three_pass(model, raw, job, bank, kernel):
    if model == "float":
        return flt.three_pass(raw, job, bank, kernel).output
    return fixed.three_pass(raw, job, bank, kernel)[3]


def run_fused(model, previous_raw, raw, job, bank, kernel):
    if model == "float":
        previous = flt.fused(previous_raw, job, bank, None, kernel)
        return flt.fused(raw, job, bank, previous, kernel).output
    previous = fixed.fused(previous_raw, job, bank, None, kernel)[1]
    return fixed.fused(raw, job, bank, previous.gain_plane, kernel)[3]


def survey(bank, kernel, phases, model="float"):
    rows = []
    for levels in (2, 3, 4, 5):
        job = fixed.Job(levels=levels)
        figures = [scene.edge_figures(run_three_pass(model, frame(EDGE + p), job, bank, kernel),
                                      job, EDGE + p) for p in phases]
        textures = [t for f in figures for t in (f.texture_bright, f.texture_dark)]
        rows.append((f"three-pass N={levels}", max(f.halo for f in figures),
                     min(f.tone for f in figures), max(f.tone for f in figures),
                     min(textures), max(textures)))
    job = fixed.Job(levels=5)
    for motion in (2, 4, 8):
        figures = [scene.edge_figures(run_fused(model, frame(EDGE + p - m), frame(EDGE + p), job,
                                                bank, kernel), job, EDGE + p)
                   for p in phases for m in (motion, -motion)]
        textures = [t for f in figures for t in (f.texture_bright, f.texture_dark)]
        rows.append((f"fused {motion} quads", max(f.halo for f in figures),
                     min(f.tone for f in figures), max(f.tone for f in figures),
                     min(textures), max(textures)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--kernel", default="dilated", choices=KERNELS)
    parser.add_argument("--sigma", type=float, nargs="*", default=[])
    parser.add_argument("--floor", type=int, default=1)
    parser.add_argument("--phases", type=int, default=8)
    parser.add_argument("--model", default="float", choices=("float", "fixed"))
    parser.add_argument("--accuracy", action="store_true")
    args = parser.parse_args()

    tables = [("default", fixed.DEFAULT_RANGE)]
    tables += [(f"gauss {s}", gaussian_table(s, args.floor)) for s in args.sigma]
    for name, table in tables:
        bank = fixed.Bank(range_table=table)
        print(f"{args.model} model, kernel {args.kernel}, range {name}: {table}")
        for row in survey(bank, KERNELS[args.kernel], range(args.phases), args.model):
            print("  {:18s} halo {:.3f}  tone {:.3f}..{:.3f}  texture {:.3f}..{:.3f}".format(*row))
    if args.accuracy:
        gain, beyond, worst = accuracy(strong_bank())
        print(f"accuracy: log gain {gain:.5f} stop, output beyond 1 LSB {beyond:.2e}, "
              f"worst {worst:.3f} LSB")


def strong_bank():
    base = [round(2048 * (2 + 0.9 * i - 0.017 * i * i)) for i in range(33)]

    def detail(gain, knee=0.5, tail=0.5):
        points = []
        for j in range(1, 17):
            d = j / 4
            m = gain * d if d <= knee else gain * knee + tail * (d - knee)
            points.append(round(2048 * m))
        return points

    return fixed.Bank(base=base, detail=[detail(2.0), detail(1.5), detail(0.5, 1.0, 0.25),
                                         detail(1.25)])


def natural_frame(width, height, seed, bayer=0):
    rng = np.random.default_rng(seed)
    levels = rng.uniform(3.0, 19.0, size=(5, 8))
    log_map = scene.regions_scene(width, height, levels, rng, texture=0.3)
    log_map[:, width // 4:width // 4 + 40] += 2.0
    return scene.render(log_map, bayer=bayer, pedestal=256, color=scene.COLOR_RESPONSE,
                        noise=(4.0, 3.0), rng=rng)


def accuracy(bank, width=1024, height=576, seeds=(1, 2, 3, 4)):
    job = fixed.Job(levels=5, pedestal_in=256, pedestal_out=64, weights=(60, 70, 70, 56))
    gain_error = 0.0
    beyond_one = 0
    total = 0
    worst = 0.0
    for seed in seeds:
        raw = natural_frame(width, height, seed, bayer=seed % 4)
        job.bayer = seed % 4
        _, _, e0, out = fixed.three_pass(raw, job, bank)
        reference = flt.three_pass(raw, job, bank)
        gain_error = max(gain_error, np.abs(e0 / 2048.0 - reference.gain_log).max())
        given = flt.scale_output(raw, job, e0 / 2048.0)
        error = np.abs(out - given)
        beyond_one += np.count_nonzero(error > 1.0)
        total += error.size
        worst = max(worst, error.max())
    return gain_error, beyond_one / total, worst


if __name__ == "__main__":
    main()
