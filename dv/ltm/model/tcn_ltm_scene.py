from dataclasses import dataclass

import numpy as np

import tcn_ltm_fixed as fixed

RAW_MAX = (1 << 20) - 1

# relative response of the colour sites
COLOR_RESPONSE = {"r": 0.6, "gr": 1.0, "gb": 1.0, "b": 0.5}
NEUTRAL = {"r": 1.0, "gr": 1.0, "gb": 1.0, "b": 1.0}

# far windows of the edge measurements, in quads
FAR_GAP = 128
FAR_MARGIN = 8


@dataclass
class EdgeFigures:
    bright: float
    dark: float
    tone: float
    halo: float
    texture_bright: float
    texture_dark: float
    profile: np.ndarray


def texture_sign(quad_height, quad_width, period=4):
    y, x = np.mgrid[0:quad_height, 0:quad_width]
    half = period // 2
    return np.where(((x // half) + (y // half)) % 2 == 0, 1.0, -1.0)


def edge_scene(width, height, edge, bright=18.0, dark=6.0, texture=0.25, period=4):
    quad_height, quad_width = height // 2, width // 2
    x = np.arange(quad_width)
    level = np.where(x < edge, bright, dark)[None, :].repeat(quad_height, axis=0)
    return level + texture * texture_sign(quad_height, quad_width, period)


def gradient_scene(width, height, low=2.0, high=19.0, texture=0.0, period=4):
    quad_height, quad_width = height // 2, width // 2
    ramp = np.linspace(low, high, quad_width)[None, :].repeat(quad_height, axis=0)
    return ramp + texture * texture_sign(quad_height, quad_width, period)


def regions_scene(width, height, levels, rng, texture=0.25, period=4):
    quad_height, quad_width = height // 2, width // 2
    rows, cols = np.asarray(levels).shape
    y = np.minimum(np.arange(quad_height) * rows // quad_height, rows - 1)
    x = np.minimum(np.arange(quad_width) * cols // quad_width, cols - 1)
    level = np.asarray(levels, dtype=np.float64)[y[:, None], x[None, :]]
    jitter = rng.uniform(-1.0, 1.0, size=(quad_height, quad_width)) * texture
    return level + jitter


def moving_edge(width, height, start, step, frames, **scene):
    return [edge_scene(width, height, start + f * step, **scene) for f in range(frames)]


def render(log_map, bayer=0, pedestal=0, color=NEUTRAL, noise=None, clip=RAW_MAX, rng=None):
    quad_height, quad_width = log_map.shape
    signal = np.repeat(np.repeat(2.0 ** log_map, 2, axis=0), 2, axis=1)
    response = np.zeros((2, 2))
    for c in range(4):
        response[c // 2, c % 2] = color[fixed.BAYER_COLORS[bayer][c]]
    signal = signal * np.tile(response, (quad_height, quad_width))

    # noise is (electrons per code, read noise in codes)
    if noise is not None:
        gain, read = noise
        rng = rng or np.random.default_rng(1)
        signal = rng.poisson(np.maximum(signal, 0) * gain) / gain
        signal = signal + rng.normal(0.0, read, size=signal.shape)

    raw = np.floor(signal + 0.5) + pedestal
    return np.clip(raw, 0, min(clip, RAW_MAX)).astype(np.uint32)


def output_log(out, job):
    weights = dict(zip(("r", "gr", "gb", "b"), job.weights))
    total = np.zeros((out.shape[0] // 2, out.shape[1] // 2))
    for c in range(4):
        y, x = divmod(c, 2)
        name = fixed.BAYER_COLORS[job.bayer][c]
        total += weights[name] * (out[y::2, x::2].astype(np.float64) - job.pedestal_out)
    return np.log2(np.maximum(total, 1.0) / 256.0)


def edge_figures(out, job, edge, period=4):
    log = output_log(out, job)
    quad_height, quad_width = log.shape
    profile = log.mean(axis=0)
    x = np.arange(quad_width)
    bright_far = (x >= FAR_MARGIN) & (x < edge - FAR_GAP)
    dark_far = (x >= edge + FAR_GAP) & (x < quad_width - FAR_MARGIN)
    bright = profile[bright_far].mean()
    dark = profile[dark_far].mean()
    level = np.where(x < edge, bright, dark)
    halo = np.abs(profile - level).max()

    sign = texture_sign(quad_height, quad_width, period)

    def amplitude(columns):
        window = log[:, columns]
        s = sign[:, columns]
        return 0.5 * (window[s > 0].mean() - window[s < 0].mean())

    return EdgeFigures(bright, dark, bright - dark, halo, amplitude(bright_far),
                       amplitude(dark_far), profile)
