import numpy as np
from scipy import ndimage

BINS = 16
MAX_LOG = 8191 / 256.0


def quads(pixels):
    """Frame to quads, shape (line pairs, quads per pair, 4 positions)."""
    p = np.asarray(pixels, dtype=np.int64)
    return np.stack([p[0::2, 0::2], p[0::2, 1::2], p[1::2, 0::2], p[1::2, 1::2]], axis=-1)


def luma(q, s):
    """Y in codes. The luma is the specification's own integer sum, exact in float64 too."""
    r = q[..., s.cfa]
    b = q[..., 3 - s.cfa]
    greens = [i for i in range(4) if i not in (s.cfa, 3 - s.cfa)]
    g = (q[..., greens[0]] + q[..., greens[1]]) // 2
    return (s.cr * r + s.cg * g + s.cb * b) / 256.0


def log2_clamped(v):
    v = np.asarray(v, dtype=float)
    return np.log2(np.maximum(v, 1.0))


class Grid:
    def __init__(self, values, settings):
        self.values = values  # (nx, ny, bins), stops
        self.geometry = settings.geometry()


def vertices(n, spacing):
    return (n - 1) // spacing + 2


def build(l, s, previous):
    """Splat to the nearest vertex, [1 2 1] on every axis, exact quotient, temporal blend."""
    spacing = s.spacing
    bw = 0.25 * (1 << s.bw_sel)
    floor_stops = s.lfloor / 256.0
    pairs, columns = l.shape
    nx = vertices(s.width, spacing)
    ny = vertices(s.height, spacing)
    x = 2 * np.arange(columns)
    y = 2 * np.arange(pairs)
    u = np.broadcast_to(((x + spacing // 2) // spacing)[None, :], l.shape)
    v = np.broadcast_to(((y + spacing // 2) // spacing)[:, None], l.shape)
    z = np.clip(np.floor((l - floor_stops) / bw + 0.5), 0, BINS - 1).astype(int)

    sums = np.zeros((nx, ny, BINS))
    counts = np.zeros((nx, ny, BINS))
    np.add.at(sums, (u.ravel(), v.ravel(), z.ravel()), l.ravel())
    np.add.at(counts, (u.ravel(), v.ravel(), z.ravel()), 1.0)

    kernel = np.array([1.0, 2.0, 1.0])
    for axis in (2, 0, 1):
        sums = ndimage.correlate1d(sums, kernel, axis=axis, mode="constant", cval=0.0)
        counts = ndimage.correlate1d(counts, kernel, axis=axis, mode="constant", cval=0.0)

    empty = np.minimum(floor_stops + np.arange(BINS) * bw, MAX_LOG)
    with np.errstate(invalid="ignore", divide="ignore"):
        values = np.where(counts > 0, sums / np.where(counts > 0, counts, 1.0),
                          np.broadcast_to(empty, sums.shape))
    if previous is not None:
        r = min(s.rate, 256) / 256.0
        values = previous.values + r * (values - previous.values)
    return Grid(values, s)


def slice_grid(grid, l, s):
    """Trilinear interpolation at (x / S, y / S, (L - Lfloor) / Bw), bins clamped."""
    spacing = s.spacing
    bw = 0.25 * (1 << s.bw_sel)
    pairs, columns = l.shape
    x = np.broadcast_to((2 * np.arange(columns) / spacing)[None, :], l.shape)
    y = np.broadcast_to((2 * np.arange(pairs) / spacing)[:, None], l.shape)
    z = np.clip((l - s.lfloor / 256.0) / bw, 0.0, BINS - 1)
    coords = np.stack([x.ravel(), y.ravel(), z.ravel()])
    b = ndimage.map_coordinates(grid.values, coords, order=1, mode="nearest", prefilter=False)
    return b.reshape(l.shape)


def curve_of(curve, b):
    """Linear interpolation of the table, one entry per 1/4 stop, held above 20 stops."""
    table = np.asarray(curve, dtype=float) / 256.0
    return np.interp(4.0 * b, np.arange(table.size), table)


class FloatLtm:
    """Follows a sequence of clean frames and the grid ownership rules."""

    def __init__(self):
        self.active = None
        self.last_built = None
        self.curves = {}

    def run(self, pixels, s, curve):
        q = quads(pixels)
        l = log2_clamped(luma(q, s))

        # Grid ownership for fault-free frames
        if self.last_built is not None and self.last_built.geometry == s.geometry():
            self.active = self.last_built
        elif self.active is not None and self.active.geometry != s.geometry():
            self.active = None
        grid_valid = self.active is not None

        if s.local and grid_valid:
            b = slice_grid(self.active, l, s)
        else:
            b = l.copy()
        self.last_built = build(l, s, self.active)

        out_log = curve_of(curve, b) + (min(s.k, 256) / 64.0) * (l - b)
        gain = out_log - l
        exponent = gain[..., None] + log2_clamped(q)
        out_q = np.clip(np.floor(2.0 ** exponent + 0.5), 0, 4095)
        out = np.empty(np.asarray(pixels).shape)
        out[0::2, 0::2] = out_q[..., 0]
        out[0::2, 1::2] = out_q[..., 1]
        out[1::2, 0::2] = out_q[..., 2]
        out[1::2, 1::2] = out_q[..., 3]
        return l, b, out, grid_valid
