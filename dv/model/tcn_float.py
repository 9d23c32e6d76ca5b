import numpy as np

import tcn_align
from tcn_model import OUT_MAX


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


def error_figures(output, reference):
    error = np.abs(output.astype(np.float64) - reference)
    return {
        "within_1": float(np.mean(error <= 1.0)),
        "max": float(error.max()),
    }
