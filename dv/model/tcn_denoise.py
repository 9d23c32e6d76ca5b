import numpy as np

OUT_MAX = (1 << 20) - 1
DIFF_MAX = 65535
OFFSETS = (-4, -2, 0, 2, 4)
HALO = 4
TAPS = len(OFFSETS) ** 2
STRENGTH_ENTRIES = 16
STRENGTH_SHIFT = 7
MEAN_SHIFT = 24

# round(2^24 / k), entry 0 unused
RECIP25 = np.array([0] + [((1 << (MEAN_SHIFT + 1)) // k + 1) // 2 for k in range(1, TAPS + 1)],
                   dtype=np.int64)


def mirror_index(n, halo=HALO):
    # -4 reads 4 and n + 3 reads n - 5, which keeps the color
    index = np.arange(-halo, n + halo)
    index = np.where(index < 0, -index, index)
    return np.where(index >= n, 2 * (n - 1) - index, index)


def centre_variance(values, noise_a, noise_b):
    h, w = values.shape
    y, x = np.mgrid[0:h, 0:w]
    channel = 2 * (y % 2) + (x % 2)
    a = np.asarray(noise_a, dtype=np.int64)[channel]
    b = np.asarray(noise_b, dtype=np.int64)[channel]
    level = np.minimum(DIFF_MAX, values >> 4)
    return np.maximum(1, ((a * level) >> 8) + b)


def include_threshold(limit):
    # largest t with 16 t^2 < limit, -1 where limit is 0
    limit = np.asarray(limit, dtype=np.int64)
    below = np.maximum(limit - 1, 0) >> 4
    t = np.floor(np.sqrt(below.astype(np.float64))).astype(np.int64)
    t = np.where(t * t > below, t - 1, t)
    t = np.where((t + 1) * (t + 1) <= below, t + 1, t)
    return np.where(limit > 0, t, -1)


def strength_of(wsum, table):
    table = np.asarray(table, dtype=np.int64)
    return table[np.minimum(STRENGTH_ENTRIES - 1, wsum >> STRENGTH_SHIFT)]


def denoise(values, wsum, h, strength, noise_a, noise_b):
    values = np.asarray(values, dtype=np.int64)
    wsum = np.asarray(wsum, dtype=np.int64)
    rows, cols = values.shape
    pad = values[np.ix_(mirror_index(rows), mirror_index(cols))]
    threshold = include_threshold(int(h) * centre_variance(values, noise_a, noise_b))

    total = np.zeros_like(values)
    count = np.zeros_like(values)
    for dy in OFFSETS:
        for dx in OFFSETS:
            tap = pad[HALO + dy:HALO + dy + rows, HALO + dx:HALO + dx + cols]
            d = np.minimum(DIFF_MAX, np.abs(tap - values) >> 4)
            keep = (d <= threshold) | (dy == 0 and dx == 0)
            total += np.where(keep, tap, 0)
            count += keep

    mean = (total * RECIP25[count] + (1 << (MEAN_SHIFT - 1))) >> MEAN_SHIFT
    step = (strength_of(wsum, strength) * (mean - values) + 128) >> 8
    return np.clip(values + step, 0, OUT_MAX)


def denoise_job(desc, values, wsum):
    ref = desc.frame[desc.ref_index]
    return denoise(values, wsum, desc.h, desc.dn_strength, ref.noise_a, ref.noise_b)


def rectangles(width, height, tile=32, shift_x=8, shift_y=4):
    # one per merge tile, in raster order
    cols = -(-width // tile)
    rows = -(-height // tile)

    def spans(count, size, shift):
        starts = [0] + [tile * n - shift for n in range(1, count)]
        ends = starts[1:] + [size]
        return list(zip(starts, ends))

    return [(x0, y0, x1, y1) for y0, y1 in spans(rows, height, shift_y)
            for x0, x1 in spans(cols, width, shift_x)]
