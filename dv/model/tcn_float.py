import numpy as np

import tcn_align
from tcn_model import OUT_MAX, channel_map, fallback_frame, padded


def nine_tap_sum(image):
    h, w = image.shape[0] - 4, image.shape[1] - 4
    total = np.zeros((h, w), dtype=np.float64)
    for dy in (0, 2, 4):
        for dx in (0, 2, 4):
            total += image[dy:dy + h, dx:dx + w]
    return total


# The weight table keeps t within this of the exact penalty, so t can round
# either way where the penalty lies within this less one half of a tie.
PENALTY_BOUND = 0.55


# The requirement's weights in double precision, with exact nine-tap means. The
# penalty 256 (K / 16) d^2 / var is rounded to the nearest integer, as the
# specification states, so the weight is rounded to the nearest Q0.8 step.
# The second set holds the other rounding where the penalty is near a tie and
# the clip rules leave the test in place, and the nearest weight elsewhere.
def requirement_weights(desc, stored, vectors=None):
    frames = desc.frames
    h, w = desc.height, desc.width
    channel = channel_map(h, w)
    reference = desc.ref_index

    gains = np.array([desc.frame[f].gain for f in range(frames)], dtype=np.float64) / 256.0
    signal = np.stack([(stored[f] - desc.pedestal).astype(np.float64) for f in range(frames)])
    scaled = signal * gains[:, None, None]
    clipped = np.stack([stored[f] + np.array(desc.frame[f].black)[channel] - desc.pedestal
                        > desc.clip for f in range(frames)])
    if vectors is not None:
        scaled, clipped, taps = tcn_align.displace(scaled, clipped, vectors)
    else:
        taps = np.stack([nine_tap_sum(padded(scaled[f])) for f in range(frames)])

    mean = np.maximum(taps[reference], 0.0) / 9.0
    ref_clipped = clipped[reference]
    weights = np.zeros((frames, h, w), dtype=np.float64)
    weights[reference] = np.where(ref_clipped, 0.0, 1.0)
    turned = weights.copy()
    for f in range(frames):
        if f == reference:
            continue
        difference = np.abs(taps[f] - taps[reference]) / 9.0
        a = np.array(desc.frame[f].noise_a, dtype=np.float64)[channel]
        b = np.array(desc.frame[f].noise_b, dtype=np.float64)[channel]
        variance = np.maximum(1.0, a * mean / 256.0 + b)
        exact = 256.0 * desc.k / 16.0 * difference ** 2 / variance
        penalty = np.floor(exact + 0.5)
        tested = np.clip(256.0 - penalty, 0.0, 256.0) / 256.0
        tested = np.where(ref_clipped, 1.0, tested)
        weights[f] = np.where(clipped[f], 0.0, tested)

        whole = np.floor(exact)
        near = np.abs(exact - whole - 0.5) <= PENALTY_BOUND - 0.5
        other = np.clip(256.0 - (2.0 * whole + 1.0 - penalty), 0.0, 256.0) / 256.0
        turned[f] = np.where(near & ~ref_clipped & ~clipped[f], other, weights[f])
    return scaled, weights, turned


def normalized(scaled, weights, fallback):
    total = weights.sum(axis=0)
    with np.errstate(invalid="ignore", divide="ignore"):
        merged = 16.0 * (weights * scaled).sum(axis=0) / total
    merged = np.where(total > 0, merged, 16.0 * scaled[fallback])
    return np.clip(merged, 0.0, float(OUT_MAX))


def requirement_merge(desc, stored, vectors=None):
    scaled, weights, _ = requirement_weights(desc, stored, vectors)
    return normalized(scaled, weights, fallback_frame(desc))


# The merge under every other choice of rounding at the near ties, as flat pixel
# indices and outputs, several entries to a pixel with more than one near tie.
def requirement_ties(desc, stored, vectors=None):
    scaled, weights, turned = requirement_weights(desc, stored, vectors)
    fallback = fallback_frame(desc)
    merged = normalized(scaled, weights, fallback)

    frames = desc.frames
    changed = (turned != weights).reshape(frames, -1)
    count = changed.sum(axis=0)
    pixels = np.flatnonzero(count)
    count = count[pixels]
    changed = changed[:, pixels]
    scaled = scaled.reshape(frames, -1)[:, pixels]
    weights = weights.reshape(frames, -1)[:, pixels]
    turned = turned.reshape(frames, -1)[:, pixels]
    rank = np.maximum(np.cumsum(changed, axis=0) - 1, 0)

    owners, outputs = [np.zeros(0, dtype=np.int64)], [np.zeros(0)]
    for choice in range(1, 1 << int(count.max(initial=0))):
        some = count >= choice.bit_length()
        flip = changed[:, some] & ((choice >> rank[:, some]) & 1).astype(bool)
        chosen = np.where(flip, turned[:, some], weights[:, some])
        owners.append(pixels[some])
        outputs.append(normalized(scaled[:, some], chosen, fallback))
    return merged, np.concatenate(owners), np.concatenate(outputs)


# the same quantized weights, with every frame read at its tile's displacement
def float_merge(desc, stored, weights, fallback, vectors=None):
    gains = np.array([desc.frame[f].gain for f in range(desc.frames)], dtype=np.float64) / 256.0
    signal = np.stack([(stored[f] - desc.pedestal).astype(np.float64) for f in range(desc.frames)])
    if vectors is not None:
        signal, _, _ = tcn_align.displace(signal, np.zeros(signal.shape, dtype=bool), vectors)
    scaled = 16.0 * signal * gains[:, None, None]
    w = weights.astype(np.float64)
    total = w.sum(axis=0)

    with np.errstate(invalid="ignore", divide="ignore"):
        merged = (w * scaled).sum(axis=0) / total
    merged = np.where(total > 0, merged, scaled[fallback])
    return np.clip(merged, 0.0, float(OUT_MAX))


def error_figures(output, reference, border=0):
    error = np.abs(output.astype(np.float64) - reference)
    if border:
        error = error[border:-border, border:-border]
    return {
        "within_1": float(np.mean(error <= 1.0)),
        "max": float(error.max()),
    }


# Pixels further than half an LSB from the float output under every rounding
# the near ties allow, and the largest move of the float output among them.
def beyond_ties(output, merged, owners, outputs):
    output = output.astype(np.float64).ravel()
    best = np.abs(output - merged.ravel())
    np.minimum.at(best, owners, np.abs(output[owners] - outputs))
    shift = np.abs(outputs - merged.ravel()[owners])
    return int(np.count_nonzero(best > 0.5)), float(shift.max(initial=0.0))
