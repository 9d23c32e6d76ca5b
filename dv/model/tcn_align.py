#!/usr/bin/env python3
import sys

import numpy as np

TILE = 32
BLOCK = 8
G1_BLOCK = 16
G3_RADIUS = 4
FINE_RADIUS = 2
G1_LIMIT = 64
# G2 blocks along each side of a G3 block
G3_SPAN = 4


def ring_order(radius):
    offsets = [(u, v) for v in range(-radius, radius + 1) for u in range(-radius, radius + 1)]
    return sorted(offsets, key=lambda o: (max(abs(o[0]), abs(o[1])), o[1], o[0]))


G3_OFFSETS = ring_order(G3_RADIUS)
FINE_OFFSETS = ring_order(FINE_RADIUS)


def ceil_div(n, d):
    return -(-n // d)


# candidate costs

class Costs:
    def __init__(self, sad, count, accepted, candidates):
        self.sad = sad
        self.count = count
        self.accepted = accepted
        self.candidates = candidates

    @staticmethod
    def joined(parts):
        return Costs(np.concatenate([c.sad for c in parts], axis=1),
                     np.concatenate([c.count for c in parts], axis=1),
                     np.concatenate([c.accepted for c in parts], axis=1),
                     np.concatenate([c.candidates for c in parts], axis=1))

    def best(self):
        blocks, total = self.sad.shape
        best = np.full(blocks, -1)
        best_sad = np.zeros(blocks, dtype=np.int64)
        best_count = np.ones(blocks, dtype=np.int64)
        for n in range(total):
            sad, count = self.sad[:, n], self.count[:, n]
            take = self.accepted[:, n] & ((best < 0) | (sad * best_count < best_sad * count))
            best = np.where(take, n, best)
            best_sad = np.where(take, sad, best_sad)
            best_count = np.where(take, count, best_count)
        return best


def block_costs(ref, alt, row0, col0, size, prediction, offsets, ceiling, limit=None):
    height, width = ref.shape
    span = np.arange(size)
    rows = row0[:, None] + span
    cols = col0[:, None] + span
    inside = (rows < height)[:, :, None] & (cols < width)[:, None, :]
    x = ref[np.minimum(rows, height - 1)[:, :, None], np.minimum(cols, width - 1)[:, None, :]]
    pixels = inside.sum(axis=(1, 2))
    usable = inside & (x < ceiling)

    blocks = len(row0)
    sad = np.zeros((blocks, len(offsets)), dtype=np.int64)
    count = np.zeros((blocks, len(offsets)), dtype=np.int64)
    candidates = np.zeros((blocks, len(offsets), 2), dtype=np.int64)
    for n, (u, v) in enumerate(offsets):
        cu = prediction[:, 0] + u
        cv = prediction[:, 1] + v
        alt_rows = np.clip(rows + cv[:, None], 0, height - 1)
        alt_cols = np.clip(cols + cu[:, None], 0, width - 1)
        y = alt[alt_rows[:, :, None], alt_cols[:, None, :]]
        counted = usable & (y < ceiling)
        sad[:, n] = np.where(counted, np.abs(x - y), 0).sum(axis=(1, 2))
        count[:, n] = counted.sum(axis=(1, 2))
        candidates[:, n, 0] = cu
        candidates[:, n, 1] = cv

    accepted = 4 * count >= pixels[:, None]
    if limit is not None:
        accepted &= (np.abs(candidates) <= limit).all(axis=2)
    return Costs(sad, count, accepted, candidates)


def fallback(final, a, b):
    if b > 0:
        return final[a, b - 1]
    if a > 0:
        return final[a - 1, 0]
    return np.zeros(2, dtype=np.int64)


# The vector of the block to the left is kept unless the best candidate beats it by the
# margin. It counts only where one of the block's searches visits it and does not reject it;
# every visit of one vector has the same cost.
def keeps_left(costs, n, best, left, margin):
    visits = np.flatnonzero((costs.candidates[n] == left).all(axis=1) & costs.accepted[n])
    if len(visits) == 0:
        return False
    slot = visits[0]
    sad_b, count_b = costs.sad[n, best], costs.count[n, best]
    sad_l, count_l = costs.sad[n, slot], costs.count[n, slot]
    return not sad_b * count_l + margin * count_b * count_l < sad_l * count_b


# final vectors in raster order; margin None leaves out the hysteresis (G3)
def resolve(costs, grid_rows, grid_cols, margin=None):
    best = costs.best()
    final = np.zeros((grid_rows, grid_cols, 2), dtype=np.int64)
    for n in range(grid_rows * grid_cols):
        a, b = divmod(n, grid_cols)
        if best[n] < 0:
            final[a, b] = fallback(final, a, b)
        elif margin is not None and b > 0 and keeps_left(costs, n, best[n], final[a, b - 1],
                                                         margin):
            final[a, b] = final[a, b - 1]
        else:
            final[a, b] = costs.candidates[n, best[n]]
    return final


def block_grid(level, size):
    grid_rows = ceil_div(level.shape[0], size)
    grid_cols = ceil_div(level.shape[1], size)
    a, b = np.mgrid[0:grid_rows, 0:grid_cols]
    return grid_rows, grid_cols, size * a.reshape(-1), size * b.reshape(-1)


# G2 seeds

# the G3 block next to the one holding a G2 block, on the side of the G2 block's half, or on
# the other side at the level's edge; -1 when the level is one block across
def neighbour(index, far_half, count):
    near = np.where(far_half, index + 1, index - 1)
    other = np.where(far_half, index - 1, index + 1)
    near = np.where((near < 0) | (near >= count), other, near)
    return np.where((near < 0) | (near >= count), -1, near)


def g2_seeds(g3, a, b):
    rows3, cols3 = g3.shape[:2]
    row3, col3 = a // G3_SPAN, b // G3_SPAN
    side_col = neighbour(col3, b % G3_SPAN >= G3_SPAN // 2, cols3)
    side_row = neighbour(row3, a % G3_SPAN >= G3_SPAN // 2, rows3)
    beside = np.where(side_col[:, None] >= 0, g3[row3, np.maximum(side_col, 0)], 0)
    across = np.where(side_row[:, None] >= 0, g3[np.maximum(side_row, 0), col3], 0)
    return [g3[row3, col3], beside, across]


# one alternate, coarse to fine

def coarse_levels(ref_levels, alt_levels, ceiling, margin):
    _, ref2, ref3 = ref_levels
    _, alt2, alt3 = alt_levels

    rows3, cols3, row0, col0 = block_grid(ref3, BLOCK)
    zero = np.zeros((len(row0), 2), dtype=np.int64)
    costs = block_costs(ref3, alt3, row0, col0, BLOCK, zero, G3_OFFSETS, ceiling)
    g3 = resolve(costs, rows3, cols3)

    # a repeated seed is searched again, which cannot change the best candidate
    rows2, cols2, row0, col0 = block_grid(ref2, BLOCK)
    seeds = g2_seeds(g3, row0 // BLOCK, col0 // BLOCK)
    costs = Costs.joined([block_costs(ref2, alt2, row0, col0, BLOCK, 4 * seed, FINE_OFFSETS,
                                      ceiling) for seed in seeds])
    # G2 pixels average more of the frame and carry less noise, so they take a quarter margin
    g2 = resolve(costs, rows2, cols2, margin >> 2)
    return g3, g2


def fine_level(ref1, alt1, g2, tile_rows, tile_cols, ceiling, margin):
    k, j = np.mgrid[0:tile_rows, 0:tile_cols]
    k, j = k.reshape(-1), j.reshape(-1)
    prediction = 4 * g2[k >> 1, j >> 1]
    costs = block_costs(ref1, alt1, G1_BLOCK * k, G1_BLOCK * j, G1_BLOCK, prediction,
                        FINE_OFFSETS, ceiling, G1_LIMIT)
    return resolve(costs, tile_rows, tile_cols, margin)


# G1 vectors (dx, dy) per frame and tile, the reference left at zero
def estimate(desc, levels):
    tile_cols = ceil_div(desc.width, TILE)
    tile_rows = ceil_div(desc.height, TILE)
    vectors = np.zeros((desc.frames, tile_rows, tile_cols, 2), dtype=np.int64)
    ref_levels = [np.asarray(level, dtype=np.int64) for level in levels[desc.ref_index]]
    for f in range(desc.frames):
        if f == desc.ref_index:
            continue
        alt_levels = [np.asarray(level, dtype=np.int64) for level in levels[f]]
        _, g2 = coarse_levels(ref_levels, alt_levels, desc.ceiling, desc.margin)
        vectors[f] = fine_level(ref_levels[0], alt_levels[0], g2, tile_rows, tile_cols,
                                desc.ceiling, desc.margin)
    return vectors


# displaced windows for the merge

def same_color(index, n):
    index = np.where(index < 0, index % 2, index)
    return np.where(index >= n, n - 2 + index % 2, index)


# centre value, clip flag and 9-tap sum of every pixel, read at its tile's displacement
def displace(scaled, clipped, vectors):
    frames, height, width = scaled.shape
    tile_row = (np.arange(height) // TILE)[:, None]
    tile_col = (np.arange(width) // TILE)[None, :]
    y = np.arange(height)[:, None]
    x = np.arange(width)[None, :]

    moved = np.empty_like(scaled)
    moved_clipped = np.empty_like(clipped)
    taps = np.zeros_like(scaled)
    for f in range(frames):
        row = y + 2 * vectors[f][tile_row, tile_col, 1]
        col = x + 2 * vectors[f][tile_row, tile_col, 0]
        centre_row, centre_col = same_color(row, height), same_color(col, width)
        moved[f] = scaled[f][centre_row, centre_col]
        moved_clipped[f] = clipped[f][centre_row, centre_col]
        for ty in (-2, 0, 2):
            tap_row = same_color(row + ty, height)
            for tx in (-2, 0, 2):
                taps[f] += scaled[f][tap_row, same_color(col + tx, width)]
    return moved, moved_clipped, taps


def record_fields(vectors):
    dx = vectors[..., 0].astype(np.int64) & 0xFF
    dy = vectors[..., 1].astype(np.int64) & 0xFF
    return (dx | dy << 8).reshape(-1).astype(np.uint32)


def record_vectors(records, slot):
    word = records[:, 1 + slot].astype(np.int64)
    dx = (word & 0xFF) - ((word & 0x80) << 1)
    dy = (word >> 8 & 0xFF) - ((word >> 8 & 0x80) << 1)
    return np.stack([dx, dy], axis=1)


# truth from the scene

# A tile is compared only where its motion is unambiguous: a full textured tile away from
# clipped pixels, whose displaced tile lies inside the frame and inside exactly one region of
# uniform motion.
def true_vectors(desc, captures, signals, min_texture, headroom=64):
    tile_cols = ceil_div(desc.width, TILE)
    tile_rows = ceil_div(desc.height, TILE)
    reference = captures[desc.ref_index]
    if reference.region_shifts:
        raise ValueError("the reference capture must move as a whole")
    alternates = [f for f in range(desc.frames) if f != desc.ref_index]
    truth = np.zeros((len(alternates), tile_rows, tile_cols, 2), dtype=np.int64)
    mask = np.zeros((len(alternates), tile_rows, tile_cols), dtype=bool)

    def bright(f, y0, y1, x0, x1):
        black = max(desc.frame[f].black)
        return signals[f][y0:y1, x0:x1].max() + black >= desc.clip - headroom

    ref_signal = signals[desc.ref_index]
    for slot, f in enumerate(alternates):
        capture = captures[f]
        background = np.subtract(capture.shift, reference.shift)
        regions = [(r[:4], np.subtract(r[4:6], reference.shift)) for r in capture.region_shifts]
        for k in range(tile_rows):
            for j in range(tile_cols):
                y0, x0 = TILE * k, TILE * j
                y1, x1 = y0 + TILE, x0 + TILE
                if y1 > desc.height or x1 > desc.width:
                    continue
                tile = ref_signal[y0:y1, x0:x1]
                quads = tile[0::2, 0::2] + tile[0::2, 1::2] + tile[1::2, 0::2] + tile[1::2, 1::2]
                if (quads / 4.0).std() < min_texture or bright(desc.ref_index, y0, y1, x0, x1):
                    continue

                exact = []
                for shift, box in [(background, None)] + [(s, b) for b, s in regions]:
                    dx, dy = int(shift[0]), int(shift[1])
                    ty0, ty1, tx0, tx1 = y0 + dy, y1 + dy, x0 + dx, x1 + dx
                    if ty0 < 0 or tx0 < 0 or ty1 > desc.height or tx1 > desc.width:
                        continue
                    if box is None:
                        covered = any(tx0 < bx1 and bx0 < tx1 and ty0 < by1 and by0 < ty1
                                      for (bx0, by0, bx1, by1), _ in regions)
                    else:
                        bx0, by0, bx1, by1 = box
                        covered = not (bx0 <= tx0 and tx1 <= bx1 and by0 <= ty0 and ty1 <= by1)
                    if not covered and not bright(f, ty0, ty1, tx0, tx1):
                        exact.append((dx // 2, dy // 2))
                if len(set(exact)) == 1:
                    truth[slot, k, j] = exact[0]
                    mask[slot, k, j] = True
    return truth, mask


# self-test against a plain per-pixel search

def scalar_cost(ref, alt, r0, c0, size, u, v, ceiling):
    height, width = ref.shape
    sad = count = pixels = 0
    for r in range(r0, min(r0 + size, height)):
        for c in range(c0, min(c0 + size, width)):
            pixels += 1
            x = int(ref[r, c])
            y = int(alt[min(max(r + v, 0), height - 1), min(max(c + u, 0), width - 1)])
            if x < ceiling and y < ceiling:
                sad += abs(x - y)
                count += 1
    return sad, count, 4 * count >= pixels


def scalar_search(ref, alt, r0, c0, size, predictions, radius, ceiling, limit=None):
    results = []
    for n, prediction in enumerate(predictions):
        if prediction in predictions[:n]:
            continue
        for distance in range(radius + 1):
            for v in range(-radius, radius + 1):
                for u in range(-radius, radius + 1):
                    if max(abs(u), abs(v)) != distance:
                        continue
                    cu, cv = prediction[0] + u, prediction[1] + v
                    if limit is not None and (abs(cu) > limit or abs(cv) > limit):
                        continue
                    sad, count, ok = scalar_cost(ref, alt, r0, c0, size, cu, cv, ceiling)
                    results.append(((cu, cv), sad, count, ok))
    best = None
    for vector, sad, count, ok in results:
        if ok and (best is None or sad * best[2] < best[1] * count):
            best = (vector, sad, count)
    return best, {vector: (sad, count, ok) for vector, sad, count, ok in results}


# final vectors of a level's blocks in raster order, with the hysteresis against the block to
# the left unless margin is None; kept counts the blocks that keep it against a better vector
def scalar_grid(ref, alt, size, predict, radius, ceiling, margin=None, limit=None, kept=None):
    rows, cols = ceil_div(ref.shape[0], size), ceil_div(ref.shape[1], size)
    final = {}
    for a in range(rows):
        for b in range(cols):
            best, table = scalar_search(ref, alt, size * a, size * b, size, predict(a, b),
                                        radius, ceiling, limit)
            if best is None:
                final[a, b] = final[a, b - 1] if b else final[a - 1, 0] if a else (0, 0)
                continue
            vector = best[0]
            left = final.get((a, b - 1))
            if margin is not None and left is not None and left in table and table[left][2]:
                sad_l, count_l, _ = table[left]
                if not (best[1] * count_l + margin * best[2] * count_l < sad_l * best[2]):
                    if kept is not None and left != vector:
                        kept.append(size)
                    vector = left
            final[a, b] = vector
    return final


def scalar_neighbour(index, far_half, count):
    for side in ((1, -1) if far_half else (-1, 1)):
        if 0 <= index + side < count:
            return index + side
    return None


def scalar_seeds(g3, a, b, rows3, cols3):
    row3, col3 = a // 4, b // 4
    side_col = scalar_neighbour(col3, b % 4 >= 2, cols3)
    side_row = scalar_neighbour(row3, a % 4 >= 2, rows3)
    beside = (0, 0) if side_col is None else g3[row3, side_col]
    across = (0, 0) if side_row is None else g3[side_row, col3]
    return [tuple(4 * e for e in vector) for vector in (g3[row3, col3], beside, across)]


def scalar_estimate(desc, levels, distinct=None, kept=None):
    tile_cols, tile_rows = ceil_div(desc.width, TILE), ceil_div(desc.height, TILE)
    out = np.zeros((desc.frames, tile_rows, tile_cols, 2), dtype=np.int64)
    ref1, ref2, ref3 = levels[desc.ref_index]
    for f in range(desc.frames):
        if f == desc.ref_index:
            continue
        alt1, alt2, alt3 = levels[f]
        g3 = scalar_grid(ref3, alt3, BLOCK, lambda a, b: [(0, 0)], G3_RADIUS, desc.ceiling)
        rows3, cols3 = ceil_div(ref3.shape[0], BLOCK), ceil_div(ref3.shape[1], BLOCK)

        def predict(a, b):
            seeds = scalar_seeds(g3, a, b, rows3, cols3)
            if distinct is not None:
                distinct.append(len(set(seeds)))
            return seeds

        g2 = scalar_grid(ref2, alt2, BLOCK, predict, FINE_RADIUS, desc.ceiling,
                         desc.margin >> 2, kept=kept)
        final = scalar_grid(ref1, alt1, G1_BLOCK,
                            lambda k, j: [tuple(4 * e for e in g2[k >> 1, j >> 1])], FINE_RADIUS,
                            desc.ceiling, desc.margin, G1_LIMIT, kept)
        for (k, j), vector in final.items():
            out[f, k, j] = vector
    return out


def self_test():
    sys.path.insert(0, __file__.rsplit("/", 1)[0])
    import tcn_model as model

    rng = np.random.default_rng(21)
    trials = [(160, 96, 0, 0), (130, 98, 1, 40), (256, 192, 2, 0), (320, 256, 0, 300),
              (776, 520, 1, 20)]
    distinct, kept = [], []
    for width, height, reference, margin in trials:
        desc = model.Descriptor(mode=model.MODE_BRACKET, frames=3, width=width, height=height)
        desc.ref_index = reference
        desc.margin = margin
        desc.ceiling = 2500
        y, x = np.mgrid[0:height, 0:width]
        base = 1200 + 900 * np.sin(0.11 * x + 0.05 * y) * np.cos(0.07 * y - 0.03 * x)
        levels = []
        for f in range(3):
            shift = rng.integers(-40, 41, 2) * 2
            frame = np.roll(base, (shift[1], shift[0]), axis=(0, 1))
            # blocks of their own motion, so that the G2 seeds differ
            for top in range(0, height - 256, 256):
                for left in range(0, width - 256, 256):
                    moved = np.roll(base, tuple(rng.integers(-60, 61, 2) * 2), axis=(0, 1))
                    frame[top:top + 256, left:left + 256] = moved[top:top + 256, left:left + 256]
            frame = frame + rng.normal(0, 30, frame.shape)
            frame[20:40, 50:90] = 4095
            frame[64 * f:64 * f + 80, 32:120] = 4095
            stored = np.clip(np.rint(frame), 0, 4095).astype(np.int64)
            desc.frame[f].gain = 256
            levels.append(model.pyramid(desc, f, stored))
        fast = estimate(desc, levels)
        slow = scalar_estimate(desc, levels, distinct, kept)
        assert (fast == slow).all(), f"{width}x{height}: vectorized and scalar search differ"
        print(f"ok   {width}x{height} ref {reference} margin {margin}")
    for seeds in (2, 3):
        assert distinct.count(seeds) > 0, f"no G2 block with {seeds} distinct seeds"
    print(f"ok   G2 blocks with 1 to 3 distinct seeds: {[distinct.count(n) for n in range(1, 4)]}")
    for size, level in ((BLOCK, "G2"), (G1_BLOCK, "G1")):
        assert kept.count(size) > 0, f"no {level} block keeps the left vector against a better one"
    print(f"ok   G2 and G1 blocks keeping the left vector: {kept.count(BLOCK)}, "
          f"{kept.count(G1_BLOCK)}")

    scaled = rng.integers(-500, 5000, (2, 70, 100))
    clipped = scaled > 4000
    vectors = np.zeros((2, 3, 4, 2), dtype=np.int64)
    moved, moved_clipped, taps = displace(scaled, clipped, vectors)
    assert (moved == scaled).all() and (moved_clipped == clipped).all()
    assert (taps[1] == model.tap_sum(model.padded(scaled[1]))).all()
    vectors[1, 1, 2] = (-3, 5)
    moved, _, taps = displace(scaled, clipped, vectors)
    assert moved[1, 40, 70] == scaled[1, 50, 64]
    assert taps[1, 63, 64] == sum(scaled[1][same_color(np.array(73 + a), 70),
                                            same_color(np.array(58 + b), 100)]
                                  for a in (-2, 0, 2) for b in (-2, 0, 2))

    desc = model.Descriptor(mode=model.MODE_BRACKET, frames=3, width=100, height=70, clip=3000)
    for f, gain in enumerate((256, 512, 1024)):
        desc.frame[f].gain = gain
        desc.frame[f].noise_a = [200] * 4
        desc.frame[f].noise_b = [9] * 4
    stored = [rng.integers(0, 4096, (70, 100)) for _ in range(3)]
    still = model.merge(desc, stored)
    aligned = model.merge(desc, stored, np.zeros((3, 3, 4, 2), dtype=np.int64))
    assert (still.output == aligned.output).all() and (still.weights == aligned.weights).all()
    print("ok   displaced windows")


if __name__ == "__main__":
    self_test()
