import numpy as np

FULL_SCALE = (1 << 20) - 1
CURVE_N = 81


# SETTINGS
class Settings:
    def __init__(self, width=256, height=64, local=1, cfa=0, s_sel=1, bw_sel=2, bank=0,
                 lfloor=0, k=64, rate=128, cr=54, cg=183, cb=19):
        self.width = width
        self.height = height
        self.local = local
        self.cfa = cfa
        self.s_sel = s_sel
        self.bw_sel = bw_sel
        self.bank = bank
        self.lfloor = lfloor
        self.k = k
        self.rate = rate
        self.cr = cr
        self.cg = cg
        self.cb = cb

    @property
    def spacing(self):
        return 32 << self.s_sel

    def copy(self, **changes):
        s = Settings(**self.__dict__)
        for key, value in changes.items():
            setattr(s, key, value)
        return s

    def words(self):
        return [self.width, self.height, self.local, self.cfa, self.s_sel, self.bw_sel,
                self.bank, self.lfloor, self.k, self.rate, self.cr, self.cg, self.cb]

    def geometry(self):
        return (self.width, self.height, self.s_sel, self.lfloor, self.bw_sel)


def reset_curve():
    return [(3072 * i + 40) // 80 for i in range(CURVE_N)]


def half_slope_curve():
    """out = L/2 + 2 stops, the curve of the global ramp finding."""
    return [min(4095, 32 * i + 512) for i in range(CURVE_N)]


def random_rising_curve(rng):
    steps = rng.integers(0, 90, CURVE_N - 1)
    curve = np.concatenate([[rng.integers(0, 200)], steps]).cumsum()
    return [int(min(v, 4095)) for v in curve]


def s_curve():
    """A non-linear curve that lifts shadows and compresses highlights."""
    b = np.arange(CURVE_N) / 4.0
    out = 12.0 * (1.0 - np.exp(-b / 7.0)) / (1.0 - np.exp(-20.0 / 7.0))
    return [int(round(v * 256)) for v in np.minimum(out, 4095 / 256)]


# SCENE FILE
class Scene:
    """A sequence of settings, curve tables and frames, written as the harness reads it."""

    def __init__(self, name):
        self.name = name
        self.items = []

    def cfg(self, settings):
        self.items.append(("cfg", settings))

    def curve(self, bank, values):
        assert len(values) == CURVE_N
        self.items.append(("curve", (bank, list(values))))

    def frame(self, pixels):
        pixels = np.asarray(pixels)
        assert pixels.min() >= 0 and pixels.max() <= FULL_SCALE
        self.items.append(("frame", pixels.astype(np.int64)))

    def frames(self):
        return [p for kind, p in self.items if kind == "frame"]

    def write(self, path):
        with open(path, "w") as f:
            for kind, value in self.items:
                if kind == "cfg":
                    f.write("cfg " + " ".join(str(v) for v in value.words()) + "\n")
                elif kind == "curve":
                    f.write("curve %d " % value[0] + " ".join(str(v) for v in value[1]) + "\n")
                else:
                    f.write("frame\n")
                    np.savetxt(f, value, fmt="%d")


# PIXELS
def bayer_gains(cfa, gains_rgb):
    """Per-position gain of a quad, positions 0 top left to 3 bottom right."""
    r, g, b = gains_rgb
    quad = np.full(4, g, dtype=float)
    quad[cfa] = r
    quad[3 - cfa] = b
    return quad


def mosaic(level, cfa, gains_rgb=(1.0, 1.0, 1.0)):
    """Linear level per pixel site to a Bayer frame with colour gains by quad position."""
    h, w = level.shape
    quad = bayer_gains(cfa, gains_rgb)
    gain = np.empty((h, w))
    gain[0::2, 0::2] = quad[0]
    gain[0::2, 1::2] = quad[1]
    gain[1::2, 0::2] = quad[2]
    gain[1::2, 1::2] = quad[3]
    return level * gain


def to_codes(values):
    return np.clip(np.floor(values + 0.5), 0, FULL_SCALE).astype(np.int64)


def add_noise(values, rng, read_noise=2.0, gain=0.25):
    """Shot plus read noise, in codes."""
    shot = rng.poisson(np.maximum(values, 0) / gain) * gain
    return shot + rng.normal(0.0, read_noise, values.shape)


def flat_quads(width, height, levels):
    """Frame whose quads are flat (four equal pixels), quad levels in raster order."""
    q = np.asarray(levels, dtype=np.int64).reshape(height // 2, width // 2)
    return np.repeat(np.repeat(q, 2, axis=0), 2, axis=1)


def hdr_frame(s, rng, t=0, noise=True):
    """Gradient background, flat patches, an edge 8 stops high, a ramp and noise."""
    w, h = s.width, s.height
    y, x = np.mgrid[0:h, 0:w].astype(float)
    stops = 6.0 + 7.0 * x / w + 3.0 * y / h
    left = int(w * 0.55) + 3 * t
    stops[:, left:] = np.minimum(stops[:, left:] + 8.0, 19.6)
    py = h // 4
    stops[py:py + h // 5, w // 10:w // 10 + w // 6] = 2.0
    stops[h // 2:h // 2 + h // 4, w // 3:w // 3 + w // 8] = 17.5
    stops[h - 8:, :] = 20.0 * x[h - 8:, :] / w
    level = mosaic(2.0 ** stops, s.cfa, (0.8, 1.0, 0.6))
    if noise:
        level = add_noise(level, rng)
    return to_codes(level)


def dark_frame(s, rng):
    """Low codes with noise, where one code dominates the error bound."""
    w, h = s.width, s.height
    level = 2.0 ** rng.uniform(0.0, 6.0, (h, w))
    level[rng.random((h, w)) < 0.01] = 0.0
    return to_codes(add_noise(level, rng, read_noise=1.0))


def random_frame(s, rng):
    """Every pixel log-uniform over the 20 stops."""
    codes = to_codes(2.0 ** rng.uniform(0.0, 20.0, (s.height, s.width)))
    codes[rng.random(codes.shape) < 0.02] = 0
    return codes


def two_regions(s, low_stops, high_stops, edge, vertical=True, gains=(1.0, 1.0, 1.0)):
    """Two flat regions, the lower one before the edge column (or line)."""
    w, h = s.width, s.height
    y, x = np.mgrid[0:h, 0:w]
    pos = x if vertical else y
    stops = np.where(pos < edge, low_stops, high_stops)
    return to_codes(mosaic(2.0 ** stops, s.cfa, gains))


def ramp_levels(count, rng):
    """Non-decreasing codes over the 20 stops, dense at the bottom, at 2^19.5 and at the top."""
    parts = [
        np.arange(0, 600),
        np.round(2.0 ** np.linspace(9.2, 19.4, count // 3)),
        741455 + np.arange(count // 6),
        np.round(2.0 ** np.linspace(19.5, 20.0, count // 6)),
        FULL_SCALE - 4000 + np.arange(4001),
    ]
    levels = np.clip(np.concatenate(parts), 0, FULL_SCALE).astype(np.int64)
    levels = np.sort(levels)
    extra = rng.integers(0, FULL_SCALE + 1, max(0, count - levels.size))
    levels = np.sort(np.concatenate([levels, extra]))[:count]
    return levels
