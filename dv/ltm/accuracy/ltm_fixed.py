import numpy as np
from scipy import ndimage

import ltm_float

BINS = 16
LOG_TABLE = np.array([int(np.floor(4096 * np.log2(1 + i / 32) + 0.5)) for i in range(33)],
                     dtype=np.int64)
EXP_TABLE = np.array([int(np.floor(2.0 ** (15 + f / 256) + 0.5)) for f in range(256)],
                     dtype=np.int64)


def log2_fix(y, frac=8):
    """Q5.8 (or Q5.10) log2(y / 256) by leading one, 33-entry table and interpolation."""
    y = np.asarray(y, dtype=np.int64)
    safe = np.maximum(y, 256)
    e = np.floor(np.log2(safe.astype(float))).astype(np.int64)
    # Correct the float leading-one estimate at exact powers of two
    e = np.where((np.int64(1) << e) > safe, e - 1, e)
    e = np.where((np.int64(1) << (e + 1)) <= safe, e + 1, e)
    m = (safe << (30 - e)) & ((1 << 30) - 1)
    i = m >> 25
    t = (m >> 13) & 4095
    x = LOG_TABLE[i] * 4096 + (LOG_TABLE[i + 1] - LOG_TABLE[i]) * t
    f = (x + (1 << (23 - frac))) >> (24 - frac)
    return np.where(y < 256, 0, ((e - 8) << frac) + f)


def luma_fix(q, s):
    r = q[..., s.cfa]
    b = q[..., 3 - s.cfa]
    greens = [i for i in range(4) if i not in (s.cfa, 3 - s.cfa)]
    g = (q[..., greens[0]] + q[..., greens[1]]) >> 1
    return s.cr * r + s.cg * g + s.cb * b


class Grid:
    def __init__(self, values, settings):
        self.values = values  # (nx, ny, bins) int64, Q5.8
        self.geometry = settings.geometry()


def build(l, s, previous):
    spacing = s.spacing
    shift = 5 + s.s_sel
    bw = 64 << s.bw_sel
    pairs, columns = l.shape
    nx = (s.width - 1) // spacing + 2
    ny = (s.height - 1) // spacing + 2
    x = 2 * np.arange(columns)
    y = 2 * np.arange(pairs)
    u = np.broadcast_to(((x + spacing // 2) >> shift)[None, :], l.shape)
    v = np.broadcast_to(((y + spacing // 2) >> shift)[:, None], l.shape)
    z = np.clip((l - s.lfloor + bw // 2) // bw, 0, BINS - 1)

    sums = np.zeros((nx, ny, BINS), dtype=np.int64)
    counts = np.zeros((nx, ny, BINS), dtype=np.int64)
    np.add.at(sums, (u.ravel(), v.ravel(), z.ravel()), l.ravel())
    np.add.at(counts, (u.ravel(), v.ravel(), z.ravel()), 1)

    kernel = np.array([1, 2, 1], dtype=np.int64)
    for axis in (2, 0, 1):
        sums = ndimage.correlate1d(sums, kernel, axis=axis, mode="constant", cval=0)
        counts = ndimage.correlate1d(counts, kernel, axis=axis, mode="constant", cval=0)

    empty = np.minimum(s.lfloor + np.arange(BINS, dtype=np.int64) * bw, 8191)
    quotient = np.minimum((2 * sums + counts) // np.maximum(2 * counts, 1), 8191)
    values = np.where(counts > 0, quotient, np.broadcast_to(empty, sums.shape))
    if previous is not None:
        r = min(s.rate, 256)
        values = previous.values + ((r * (values - previous.values) + 128) >> 8)
    return Grid(values, s)


def slice_grid(grid, l, s):
    shift = 5 + s.s_sel
    w = 6 + s.bw_sel
    pairs, columns = l.shape
    x = np.broadcast_to((2 * np.arange(columns))[None, :], l.shape)
    y = np.broadcast_to((2 * np.arange(pairs))[:, None], l.shape)
    vx0 = x >> shift
    vy0 = y >> shift
    wx = (x & ((1 << shift) - 1)) << (8 - shift)
    wy = (y & ((1 << shift) - 1)) << (8 - shift)
    t = l - s.lfloor
    z0 = np.where(t < 0, 0, t >> w)
    wz = np.where(t < 0, 0, (t & ((1 << w) - 1)) << (9 - w))
    top = z0 >= BINS - 1
    z0 = np.where(top, BINS - 1, z0)
    wz = np.where(top, 0, wz)
    z1 = np.minimum(z0 + 1, BINS - 1)
    g = grid.values

    def vz(dx, dy):
        a = g[vx0 + dx, vy0 + dy, z0]
        c = g[vx0 + dx, vy0 + dy, z1]
        return (512 * a + wz * (c - a) + 16) >> 5

    def vx(dy):
        a = vz(0, dy)
        return (256 * a + wx * (vz(1, dy) - a) + 128) >> 8

    a = vx(0)
    return (256 * a + wy * (vx(1) - a) + 512) >> 10


def exp2_fix(e):
    e = np.asarray(e, dtype=np.int64)
    n = np.clip(e >> 8, -1, 11)
    f = e & 255
    out = (EXP_TABLE[f] + (np.int64(1) << (14 - n))) >> (15 - n)
    return np.where(e < -256, 0, np.where(e >= 3072, 4095, out))


class FixedLtm:
    def __init__(self):
        self.active = None
        self.last_built = None

    def run(self, pixels, s, curve):
        q = ltm_float.quads(pixels)
        y = luma_fix(q, s)
        l = log2_fix(y)
        fine = log2_fix(y, 10)

        if self.last_built is not None and self.last_built.geometry == s.geometry():
            self.active = self.last_built
        elif self.active is not None and self.active.geometry != s.geometry():
            self.active = None
        grid_valid = self.active is not None

        b = slice_grid(self.active, l, s) if (s.local and grid_valid) else fine.copy()
        self.last_built = build(l, s, self.active)

        c = np.asarray(curve, dtype=np.int64)
        i = b >> 8
        f = b & 255
        high = i >= 80
        i = np.where(high, 80, i)
        f = np.where(high, 0, f)
        c1 = c[np.minimum(i + 1, 80)]
        k = min(s.k, 256)
        out_log = (256 * c[i] + f * (c1 - c[i]) + k * (fine - b) + 32) >> 6
        d = np.clip(out_log - fine, -32768, 32767)
        exponent = (d[..., None] + log2_fix(256 * q, 10) + 2) >> 2
        out_q = exp2_fix(exponent)
        out = np.empty(np.asarray(pixels).shape, dtype=np.int64)
        out[0::2, 0::2] = out_q[..., 0]
        out[0::2, 1::2] = out_q[..., 1]
        out[1::2, 0::2] = out_q[..., 2]
        out[1::2, 1::2] = out_q[..., 3]
        return l, b, out, grid_valid
