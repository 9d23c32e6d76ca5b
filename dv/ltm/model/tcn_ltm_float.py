from dataclasses import dataclass

import numpy as np

import tcn_ltm_fixed as fixed


@dataclass
class FloatResult:
    g0: np.ndarray
    levels: list
    e1: np.ndarray
    gain_log: np.ndarray
    output: np.ndarray


def luma(raw, job):
    return fixed.luma(raw, job).astype(np.float64)


def log_luma(y):
    return np.log2(np.maximum(y, 256.0) / 256.0)


def gaussian_down(g):
    taps = np.array([1.0, 4.0, 6.0, 4.0, 1.0]) / 16.0
    height, width = g.shape
    cols = np.arange(0, width, 2)
    rows = np.arange(0, height, 2)
    horizontal = np.zeros((height, len(cols)))
    for t, w in zip(range(-2, 3), taps):
        horizontal += w * g[:, np.clip(cols + t, 0, width - 1)]
    out = np.zeros((len(rows), len(cols)))
    for t, w in zip(range(-2, 3), taps):
        out += w * horizontal[np.clip(rows + t, 0, height - 1), :]
    return out


def pyramid(g0, levels):
    planes = [g0]
    for _ in range(levels):
        planes.append(gaussian_down(planes[-1]))
    return planes


def plain_upsample(coarse, height, width):
    def axis_maps(size, coarse_size):
        x = np.arange(size)
        low = x >> 1
        high = np.minimum(low + (x & 1), coarse_size - 1)
        return low, high

    row_low, row_high = axis_maps(height, coarse.shape[0])
    col_low, col_high = axis_maps(width, coarse.shape[1])
    rows = 0.5 * (coarse[row_low, :] + coarse[row_high, :])
    return 0.5 * (rows[:, col_low] + rows[:, col_high])


def range_weight(diff, table, step=fixed.RANGE_STEP):
    position = np.abs(diff) * 2048.0 / step
    index = np.minimum(np.floor(position).astype(np.int64), len(table) - 1)
    table = np.maximum(np.asarray(table, dtype=np.float64), 1.0)
    upper = table[np.minimum(index + 1, len(table) - 1)]
    frac = np.where(index >= len(table) - 1, 0.0, position - index)
    return table[index] + (upper - table[index]) * frac


def guided_upsample(e_coarse, g_fine, g_coarse, table, kernel=fixed.KERNEL):
    height, width = g_fine.shape
    row_taps = fixed.kernel_taps(height, g_coarse.shape[0], kernel)
    col_taps = fixed.kernel_taps(width, g_coarse.shape[1], kernel)
    total = np.zeros((height, width))
    weight_sum = np.zeros((height, width))
    for row_index, row_weight in row_taps:
        e_rows = e_coarse[row_index, :]
        g_rows = g_coarse[row_index, :]
        for col_index, col_weight in col_taps:
            spatial = row_weight[:, None] * col_weight[None, :]
            guide = g_rows[:, col_index]
            w = spatial * range_weight(g_fine - guide, table)
            total += w * e_rows[:, col_index]
            weight_sum += w
    return total / weight_sum


def base_curve(g, points):
    p = np.asarray(points, dtype=np.float64) / 2048.0
    index = np.clip(np.floor(g).astype(np.int64), 0, 31)
    return p[index] + (p[index + 1] - p[index]) * (g - index)


def detail_curve(d, points):
    q = np.concatenate(([0.0], np.asarray(points, dtype=np.float64) / 2048.0))
    a = np.abs(d) * 4.0
    index = np.minimum(np.floor(a).astype(np.int64), 15)
    m = q[index] + (q[index + 1] - q[index]) * (a - index)
    return np.sign(d) * m


def reconstruct(planes, bank, kernel=fixed.KERNEL):
    levels = len(planes) - 1
    g_top = planes[levels]
    e = base_curve(g_top, bank.base) - g_top
    for k in range(levels - 1, 0, -1):
        fine = planes[k]
        detail = fine - plain_upsample(planes[k + 1], *fine.shape)
        e_up = guided_upsample(e, fine, planes[k + 1], bank.range_table, kernel)
        e = e_up + detail_curve(detail, bank.detail[k - 1]) - detail
    return np.clip(e, -fixed.GAIN_LIMIT / 2048.0, (fixed.GAIN_LIMIT - 1) / 2048.0)


def apply_gain(raw, job, g0, e1, g1, bank, kernel=fixed.KERNEL):
    if e1 is None:
        gain_log = np.zeros(g0.shape)
    else:
        gain_log = guided_upsample(e1, g0, g1, bank.range_table, kernel)
    gain_log = np.clip(gain_log, job.gain_min / 2048.0, job.gain_max / 2048.0)
    return gain_log, scale_output(raw, job, gain_log)


def scale_output(raw, job, gain_log):
    gain = np.repeat(np.repeat(2.0 ** gain_log, 2, axis=0), 2, axis=1)
    signal = raw.astype(np.float64) - job.pedestal_in
    out = signal * gain * 2.0 ** -job.shift + job.pedestal_out
    return np.clip(out, 0.0, float((1 << job.out_width) - 1))


def three_pass(raw, job, bank, kernel=fixed.KERNEL):
    g0 = log_luma(luma(raw, job))
    planes = pyramid(g0, job.levels)
    e1 = reconstruct(planes, bank, kernel)
    gain_log, out = apply_gain(raw, job, g0, e1, planes[1], bank, kernel)
    return FloatResult(g0, planes, e1, gain_log, out)


def fused(raw, job, bank, previous=None, kernel=fixed.KERNEL):
    g0 = log_luma(luma(raw, job))
    planes = pyramid(g0, job.levels)
    if previous is None:
        gain_log, out = apply_gain(raw, job, g0, None, None, bank, kernel)
    else:
        gain_log, out = apply_gain(raw, job, g0, previous.e1, previous.levels[1], bank, kernel)
    e1 = reconstruct(planes, bank, kernel)
    return FloatResult(g0, planes, e1, gain_log, out)
