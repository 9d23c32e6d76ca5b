from dataclasses import dataclass, field

import numpy as np

RAW_MAX = 4095

# relative response of red, green and blue sites
COLOR_RESPONSE = (0.55, 1.0, 0.45)


def bayer_colors(height, width, bayer):
    layouts = {
        0: ((0, 1), (1, 2)),
        1: ((1, 0), (2, 1)),
        2: ((1, 2), (0, 1)),
        3: ((2, 1), (1, 0)),
    }
    quad = np.array(layouts[bayer])
    y, x = np.mgrid[0:height, 0:width]
    return quad[y % 2, x % 2]


def smooth_texture(height, width, rng, low, high, waves=6):
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    image = np.zeros((height, width))
    for _ in range(waves):
        fx, fy = rng.uniform(-0.08, 0.08, size=2)
        phase = rng.uniform(0, 2 * np.pi)
        image += rng.uniform(0.3, 1.0) * np.sin(2 * np.pi * (fx * x + fy * y) + phase)
    for _ in range(3):
        cx, cy = rng.uniform(0, width), rng.uniform(0, height)
        radius = rng.uniform(4, max(6, min(width, height) / 3))
        image += rng.uniform(-1, 1) * np.exp(-((x - cx) ** 2 + (y - cy) ** 2) / (2 * radius ** 2))
    image -= image.min()
    span = image.max()
    if span > 0:
        image /= span
    return low + (high - low) * image


def layered_texture(height, width, rng, low, high, scales=(160, 80, 40, 20)):
    # coarse waves keep the upper pyramid levels textured, so a coarse-to-fine search can lock
    y, x = np.mgrid[0:height, 0:width].astype(np.float64)
    image = np.zeros((height, width))
    for scale in scales:
        for _ in range(3):
            fx, fy = rng.uniform(-1, 1, size=2) / scale
            image += np.sin(2 * np.pi * (fx * x + fy * y) + rng.uniform(0, 2 * np.pi))
    image -= image.min()
    span = image.max()
    if span > 0:
        image /= span
    return low + (high - low) * image


@dataclass
class Capture:
    exposure: float = 1.0
    exp_index: int = 0
    shift: tuple = (0, 0)
    region_shifts: list = field(default_factory=list)
    offset_rects: list = field(default_factory=list)


@dataclass
class Scene:
    # noiseless signal in DN above black at exposure 1.0
    truth: np.ndarray
    bayer: int = 0
    # border drawn around the frame, so a shifted capture brings in new content instead of wrapping
    margin: int = 0


def make_scene(spec, width, height, bayer, rng):
    margin = spec.get("margin", 0)
    if margin % 2:
        raise ValueError("the scene margin must be even to keep the Bayer phase")
    width, height = width + 2 * margin, height + 2 * margin
    kind = spec.get("texture", "smooth")
    low, high = spec.get("level", [200, 3000])
    if kind == "flat":
        base = np.full((height, width), float(low))
    elif kind == "layered":
        base = layered_texture(height, width, rng, low, high)
    elif kind == "ramp":
        base = np.linspace(low, high, width)[None, :].repeat(height, axis=0)
    else:
        base = smooth_texture(height, width, rng, low, high)

    # a logarithmic scale keeps the span's end points and spreads the levels evenly in stops
    scale = spec.get("scale", "linear")
    if scale == "log":
        if low <= 0 or high <= low:
            raise ValueError("a logarithmic scale needs 0 < low < high")
        base = low * (high / low) ** ((base - low) / (high - low))
    elif scale != "linear":
        raise ValueError(f"unknown scale {scale}")

    if spec.get("color", True):
        response = np.array(COLOR_RESPONSE)[bayer_colors(height, width, bayer)]
        base = base * response

    y, x = np.mgrid[0:height, 0:width] - margin
    for cx, cy, radius, value in spec.get("highlights", []):
        inside = (x - cx) ** 2 + (y - cy) ** 2 <= radius ** 2
        base = np.where(inside, float(value), base)
    for x0, y0, x1, y1, value in spec.get("rects", []):
        base[y0 + margin:y1 + margin, x0 + margin:x1 + margin] = float(value)
    for axis, start, thickness, value in spec.get("lines", []):
        base[axis_span(axis, start + margin, start + margin + thickness)] = float(value)
    for axis, start, delta in spec.get("steps", []):
        base[axis_span(axis, start + margin, None)] += float(delta)
    return Scene(base, bayer, margin)


def axis_span(axis, start, stop):
    # "x" picks columns, "y" rows
    if axis == "x":
        return np.s_[:, start:stop]
    if axis == "y":
        return np.s_[start:stop, :]
    raise ValueError(f"unknown axis {axis}")


def shifted(image, dx, dy, margin=0):
    if dx % 2 or dy % 2:
        raise ValueError("shifts must be even to keep the Bayer phase")
    if not margin:
        return np.roll(image, (dy, dx), axis=(0, 1))
    if abs(dx) > margin or abs(dy) > margin:
        raise ValueError(f"shift {dx}, {dy} is beyond the scene margin {margin}")
    height, width = image.shape[0] - 2 * margin, image.shape[1] - 2 * margin
    return image[margin - dy:margin - dy + height, margin - dx:margin - dx + width].copy()


def capture_signal(scene, capture):
    signal = shifted(scene.truth, *capture.shift, scene.margin)
    for x0, y0, x1, y1, dx, dy in capture.region_shifts:
        moved = shifted(scene.truth, dx, dy, scene.margin)
        signal[y0:y1, x0:x1] = moved[y0:y1, x0:x1]
    signal = signal * capture.exposure
    for x0, y0, x1, y1, delta in capture.offset_rects:
        signal[y0:y1, x0:x1] += delta
    return signal


def expose(signal, black, rng, photon_gain=None, read_noise=0.0, shot="poisson"):
    height, width = signal.shape
    channel = 2 * (np.arange(height)[:, None] % 2) + (np.arange(width)[None, :] % 2)
    black_map = np.asarray(black, dtype=np.float64)[channel]
    mean = np.maximum(signal, 0.0)
    if shot == "gaussian":
        spread = np.sqrt((photon_gain or 0.0) * mean + read_noise * read_noise)
        value = mean + spread * rng.normal(0.0, 1.0, size=signal.shape)
    elif shot != "poisson":
        raise ValueError(f"unknown shot noise {shot}")
    else:
        if photon_gain:
            electrons = rng.poisson(mean / photon_gain)
            value = electrons * photon_gain
        else:
            value = mean
        if read_noise:
            value = value + rng.normal(0.0, read_noise, size=signal.shape)
    return np.clip(np.rint(value + black_map), 0, RAW_MAX).astype(np.int64)


def inject_defects(raw, rng, hot=0, cold=0, margin=0):
    height, width = raw.shape
    out = raw.copy()
    positions = []
    count = hot + cold
    if count == 0:
        return out, positions
    ys = rng.integers(margin, height - margin, size=count)
    xs = rng.integers(margin, width - margin, size=count)
    for n, (y, x) in enumerate(zip(ys, xs)):
        value = RAW_MAX if n < hot else 0
        out[y, x] = value
        positions.append((int(x), int(y), int(value)))
    return out, positions


def noise_model(gain, photon_gain, read_noise):
    # variance of a scaled alternate at reference mean m, as A (Q8.8) and B
    relative = gain / 256.0
    a = int(round(256 * relative * (photon_gain or 0.0)))
    b = int(round(relative * relative * read_noise * read_noise))
    return min(a, 0xFFFF), min(max(b, 0), 0xFFFF)
