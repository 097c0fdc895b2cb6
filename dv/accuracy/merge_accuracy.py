import argparse
import itertools
import os
import subprocess
import sys
from dataclasses import dataclass, replace

import numpy as np
from scipy.stats import qmc

MAX_OUT = (1 << 20) - 1
REL_LIMIT = 0.005
LOW_CODES = 64.0
F0_RANGE = 100.0


# FRAME SETTINGS
@dataclass(frozen=True)
class Settings:
    n: int
    f: int
    black: tuple
    ratio: tuple  # Q8.8, ratio[0] is always 256
    knee: tuple
    sat: tuple
    floor: int
    a: tuple  # Q8.8 shot-noise slope
    b: tuple  # read-noise variance
    gen: int = 0
    k2: int = 0x0900

    def cfg_line(self):
        values = [self.n, self.f, *self.black, self.ratio[1], self.ratio[2]]
        for e in range(3):
            values += [self.knee[e], self.sat[e]]
        values.append(self.floor)
        for e in range(3):
            values += [self.a[e], self.b[e]]
        values += [self.gen, self.k2]
        return "cfg " + " ".join(str(v) for v in values)

    def label(self):
        ratios = "/".join(f"{r / 256:g}" for r in self.ratio[1:self.n])
        return (f"N={self.n} F={self.f} BL={self.black[0]} ratios={ratios or '-'} "
                f"knee={self.knee[0]}..{self.sat[0]} GEN={self.gen}")


def uniform(n, f, black, ratios, knee, sat, a, b, gen=0):
    ratio = (256, *ratios, *([0] * (2 - len(ratios))))
    return Settings(n=n, f=f, black=(black,) * 3, ratio=ratio, knee=(knee,) * 3,
                    sat=(sat,) * 3, floor=256, a=(a,) * 3, b=(b,) * 3, gen=gen)


# SPEC INTEGER HELPERS
def recip(m):
    m = int(m)
    i = (m >> 9) & 63
    t = ((1 << 24) + (2 * i + 129)) // (2 * (2 * i + 129))
    h = ((1 << 31) - m * t) >> 9
    g = t * abs(h)
    return t + (g >> 22) if h >= 0 else t - (g >> 22)


def norm(v):
    k = int(v).bit_length() - 1
    m = v >> (k - 15) if k >= 15 else v << (15 - k)
    return m, k


def flat_levels(s):
    q = [0, 0, 0]
    for e in range(s.n - 1):
        if s.ratio[e] == 0:
            q[e] = 4095
            continue
        m, k = norm(s.ratio[e])
        qs = (s.ratio[s.n - 1] * recip(m)) >> (16 + k)
        q[e] = min(4095, qs + (qs >> 4) + 4)
    return q


# FLOAT64 MERGE
def float_merge(s, x, unt):
    """Same formula as the fixed-point merge with exact arithmetic, on the output scale."""
    x = x.astype(np.float64)
    count = x.shape[0]
    q = flat_levels(s)
    satf = np.zeros((count, 3), bool)
    rolloff = np.zeros((count, 3))
    y = np.zeros((count, 3))
    var = np.ones((count, 3))
    for e in range(3):
        r = s.ratio[e] / 256.0
        p = np.maximum(0.0, x[:, e] - s.black[e])
        y[:, e] = p * r
        satf[:, e] = x[:, e] >= s.sat[e]
        span = max(0, s.sat[e] - s.knee[e])
        if span > 0:
            slope = np.minimum(1.0, np.maximum(s.sat[e] - x[:, e], q[e]) / span)
        else:
            slope = np.zeros(count)
        rolloff[:, e] = np.where(satf[:, e], 0.0, np.where(x[:, e] <= s.knee[e], 1.0, slope))
        var[:, e] = np.maximum(1.0, r * r * (s.a[e] / 256.0 * p + s.b[e]))

    untrusted = np.stack([(unt >> e) & 1 for e in range(3)], axis=1).astype(bool)
    intact = (~untrusted) & (~satf)
    intact[:, s.n:] = False
    excluded = np.zeros((count, 3), bool)
    for e in range(3):
        others = np.zeros(count, bool)
        for j in range(s.n):
            if j != e:
                others |= intact[:, j]
        excluded[:, e] = (e >= s.n) | (untrusted[:, e] & others)

    floor = max(1, min(s.floor, 32768)) / 32768.0
    rolloff[:, s.n - 1] = np.maximum(rolloff[:, s.n - 1], floor)
    rolloff[excluded] = 0.0

    weight = rolloff / var
    merged = (weight * y).sum(axis=1) / weight.sum(axis=1) * (1 << s.f)
    for e in range(s.n - 1):
        clip = max(0, s.sat[e] - s.black[e]) * s.ratio[e] / 256.0 * (1 << s.f)
        merged = np.where(satf[:, e] & ~excluded[:, e], np.maximum(merged, clip), merged)
    return np.minimum(merged, MAX_OUT)


# SCENES
def exposure_codes(s, radiance):
    """Noise-free codes of each exposure for radiance in long-exposure codes above black."""
    x = np.zeros((radiance.size, 3), np.int64)
    for e in range(s.n):
        x[:, e] = np.clip(np.floor(radiance * 256.0 / s.ratio[e] + 0.5) + s.black[e], 0, 4095)
    return x


def top_radiance(s):
    return (4096 - min(s.black[:s.n])) * s.ratio[s.n - 1] / 256.0


def ramp(s):
    """Every distinct triple met by a noise-free ramp from black to full scale, in order."""
    edges = []
    top = top_radiance(s)
    for e in range(s.n):
        step = s.ratio[e] / 256.0
        edges.append((np.arange(0, 4096) + 0.5) * step)
    edges = np.unique(np.concatenate(edges))
    edges = edges[edges < top]
    points = np.concatenate([[0.0], (edges[:-1] + edges[1:]) / 2, [top]])
    x = exposure_codes(s, points)
    keep = np.concatenate([[True], np.any(x[1:] != x[:-1], axis=1)])
    return x[keep], points[keep]


def noisy(s, count, seed):
    """Poisson-Gaussian samples at log-uniform radiance, with the radiance as ground truth."""
    sampler = qmc.Sobol(d=1, scramble=True, seed=seed)
    low, high = np.log(4.0), np.log(top_radiance(s) * 1.05)
    truth = np.exp(low + (high - low) * sampler.random(count)[:, 0])
    rng = np.random.default_rng(seed)
    x = np.zeros((count, 3), np.int64)
    for e in range(s.n):
        gain = s.a[e] / 256.0
        mean = truth * 256.0 / s.ratio[e]
        signal = rng.poisson(mean / gain) * gain + rng.normal(0.0, np.sqrt(s.b[e]), count)
        x[:, e] = np.clip(np.floor(signal + 0.5) + s.black[e], 0, 4095)
    return x, truth


# HARNESS
def pixel_text(rows):
    """Four zero-padded decimal digits per value, much faster than savetxt."""
    count, columns = rows.shape
    text = np.empty((count, columns, 5), np.uint8)
    value = rows.astype(np.int64)
    for digit in range(3, -1, -1):
        text[:, :, digit] = ord("0") + value % 10
        value //= 10
    text[:, :, 4] = ord(" ")
    text[:, -1, 4] = ord("\n")
    return text.tobytes().decode("ascii")

def run_harness(harness, work, jobs, blocks):
    """blocks: list of (settings, x, unt). Returns the model's output per block."""
    os.makedirs(work, exist_ok=True)
    sizes = [len(x) for _, x, _ in blocks]
    order = np.argsort(sizes)[::-1]
    groups = [[] for _ in range(jobs)]
    loads = [0] * jobs
    for i in order:
        g = loads.index(min(loads))
        groups[g].append(i)
        loads[g] += sizes[i]

    processes = []
    for g, members in enumerate(groups):
        if not members:
            continue
        in_name = os.path.join(work, f"merge_in_{g}.txt")
        out_name = os.path.join(work, f"merge_out_{g}.txt")
        with open(in_name, "w") as handle:
            for i in members:
                s, x, unt = blocks[i]
                handle.write(s.cfg_line() + "\n")
                handle.write(pixel_text(np.column_stack([x, unt])))
        log = open(os.path.join(work, f"merge_{g}.log"), "w")
        command = [harness, f"+in={in_name}", f"+out={out_name}", "+verilator+rand+reset+2"]
        processes.append((members, out_name, log, subprocess.Popen(command, stdout=log, stderr=log)))

    results = [None] * len(blocks)
    for members, out_name, log, process in processes:
        status = process.wait()
        log.close()
        if status != 0:
            raise RuntimeError(f"harness failed with status {status}, see {log.name}")
        values = np.loadtxt(out_name, dtype=np.int64, ndmin=1)
        start = 0
        for i in members:
            results[i] = values[start:start + sizes[i]]
            start += sizes[i]
        if start != values.size:
            raise RuntimeError(f"{out_name} has {values.size} values, expected {start}")
    return results


# SWEEPS
RATIO_SETS = [
    (3, (0x0400, 0x1000)),
    (3, (0x0800, 0x4000)),
    (3, (0x1000, 0x4000)),
    (3, (0x0380, 0x1C40)),
    (3, (0x0200, 0x4000)),
    (2, (0x4000,)),
    (2, (0x0A80,)),
    (2, (0x1000,)),
]
KNEES_A = [(3072, 4032), (3776, 4032), (3968, 4032), (2048, 4000)]
NOISE = [(256, 4), (64, 16)]


def accuracy_settings(f):
    out = []
    for i, (black, (n, ratios), (knee, sat)) in enumerate(
            itertools.product([0, 64, 256], RATIO_SETS, KNEES_A)):
        a, b = NOISE[i % len(NOISE)]
        out.append(uniform(n, f, black, ratios, knee, sat, a, b))
    return out


def ramp_settings():
    out = []
    knees = [(1536, 4032), (2048, 4032), (3072, 4032), (3776, 4032), (3968, 4032),
             (4000, 4032), (3584, 4095), (2560, 3000)]
    ratio_sets = RATIO_SETS + [(3, (0x0300, 0x2400)), (2, (0x0200,)), (2, (0x0101,))]
    for i, (black, (n, ratios), (knee, sat)) in enumerate(
            itertools.product([0, 64, 200, 512], ratio_sets, knees)):
        a, b = NOISE[i % len(NOISE)]
        out.append(uniform(n, 2, black, ratios, knee, sat, a, b))
    # Exposures with their own black levels, knees and noise
    out.append(Settings(n=3, f=2, black=(60, 64, 70), ratio=(256, 0x0600, 0x2A00),
                        knee=(3000, 3500, 3900), sat=(4000, 4032, 4095), floor=256,
                        a=(256, 200, 150), b=(3, 5, 8)))
    out.append(Settings(n=3, f=2, black=(256, 128, 0), ratio=(256, 0x1000, 0x4000),
                        knee=(3800, 2500, 3200), sat=(4032, 4032, 4032), floor=1,
                        a=(400, 256, 64), b=(1, 2, 20)))
    return out


def relative_error(model, reference, f):
    scale = float(1 << f)
    codes = reference / scale
    error = np.abs(model / scale - codes) / np.maximum(codes, 1e-12)
    return codes, error


def drops(values):
    step = np.diff(values)
    bad = np.nonzero(step < 0)[0]
    return bad, step


def main():
    parser = argparse.ArgumentParser(description="Holds the model's merge to a float64 merge.")
    parser.add_argument("--harness", default="build/accuracy/obj/Vant_merge_harness")
    parser.add_argument("--work", default="build/accuracy/merge")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--samples", type=int, default=16384, help="noisy samples per setting")
    args = parser.parse_args()

    if not os.access(args.harness, os.X_OK):
        print(f"harness {args.harness} not found")
        print("0 passed, 1 failed")
        return 1

    results = []

    def check(name, ok, text):
        results.append(ok)
        print(f"{'PASS' if ok else 'FAIL'} {name}: {text}")

    # ACCURACY RUNS
    blocks = []
    meta = []
    for f in (2, 0):
        for i, s in enumerate(accuracy_settings(f)):
            x, _ = ramp(s)
            blocks.append((s, x, np.zeros(len(x), np.int64)))
            meta.append(("ramp", f, s))
            x, _ = noisy(s, args.samples, seed=1000 + i)
            blocks.append((s, x, np.zeros(len(x), np.int64)))
            meta.append(("noisy", f, s))

    # MONOTONIC RUNS
    mono = ramp_settings()
    mono_start = len(blocks)
    for s in mono:
        for gen in (0, 1):
            x, _ = ramp(s)
            blocks.append((replace(s, gen=gen), x, np.zeros(len(x), np.int64)))

    try:
        outputs = run_harness(args.harness, args.work, args.jobs, blocks)
    except (OSError, RuntimeError) as problem:
        print(f"harness run failed: {problem}")
        print("0 passed, 1 failed")
        return 1

    # (a) AND (c)
    worst = {}
    for (kind, f, s), (_, x, unt), model in zip(meta, blocks[:mono_start], outputs[:mono_start]):
        reference = float_merge(s, x, unt)
        codes, error = relative_error(model, reference, f)
        key = (kind, f)
        entry = worst.setdefault(key, {"max": 0.0, "where": None, "count": 0, "f0": [],
                                       "upper": 0.0, "sum": 0.0, "lsb": 0.0})
        above = codes >= LOW_CODES
        if above.any():
            entry["lsb"] = max(entry["lsb"], float(np.abs(model - reference)[above].max()))
        entry["count"] += int(above.sum())
        entry["sum"] += float(error[above].sum())
        if above.any():
            i = int(np.argmax(np.where(above, error, -1.0)))
            if error[i] > entry["max"]:
                entry["max"] = float(error[i])
                entry["where"] = (s, x[i], codes[i], model[i])
        if f == 0:
            failing = codes[(error > REL_LIMIT) & (codes > 0)]
            if failing.size:
                entry["upper"] = max(entry["upper"], float(failing.max()))
            low = (codes >= LOW_CODES) & (codes < F0_RANGE)
            entry["f0"].append(float(error[low].max()) if low.any() else 0.0)

    for kind in ("ramp", "noisy"):
        entry = worst[(kind, 2)]
        s, x, codes, model = entry["where"]
        mean = entry["sum"] / max(1, entry["count"])
        check(f"(a) F=2 {kind}", entry["max"] <= REL_LIMIT,
              f"worst relative error {entry['max'] * 100:.4f}% (limit 0.5%), mean {mean * 100:.5f}%, "
              f"over {entry['count']} pixels from {LOW_CODES:g} codes; worst at x={x.tolist()} "
              f"float {codes:.3f} codes, model {model} ({s.label()}); largest difference "
              f"{entry['lsb']:.3f} output LSB")

    for kind in ("ramp", "noisy"):
        entry = worst[(kind, 0)]
        print(f"(c) F=0 {kind}: worst relative error {max(entry['f0']) * 100:.3f}% between "
              f"{LOW_CODES:g} and {F0_RANGE:g} codes; {entry['max'] * 100:.3f}% from {LOW_CODES:g} codes up; "
              f"errors over 0.5% seen up to {entry['upper']:.2f} codes")

    # (b)
    for gen in (0, 1):
        bad_settings = []
        worst_drop = 0
        steps = 0
        for k, s in enumerate(mono):
            model = outputs[mono_start + 2 * k + gen]
            bad, step = drops(model)
            steps += step.size
            if bad.size:
                x = blocks[mono_start + 2 * k + gen][1]
                j = int(bad[np.argmin(step[bad])])
                worst_drop = min(worst_drop, int(step[j]))
                bad_settings.append((replace(s, gen=gen), bad.size, x[j], x[j + 1], int(model[j]), int(model[j + 1])))
        text = f"{len(mono)} ramps, {steps} steps, {len(bad_settings)} ramps with a falling step"
        if bad_settings:
            text += f", largest fall {-worst_drop} output codes"
        check(f"(b) monotonic ramps GEN={gen}", not bad_settings, text)
        for s, count, x0, x1, m0, m1 in bad_settings[:5]:
            print(f"    {s.label()}: {count} falls, e.g. x {x0.tolist()} -> {x1.tolist()} gives {m0} -> {m1}")

    same = all(np.array_equal(outputs[mono_start + 2 * k], outputs[mono_start + 2 * k + 1])
               for k in range(len(mono)))
    check("(b) ghost test idle on ramps", same,
          "GEN=1 output equals GEN=0 output on every ramp" if same else "GEN=1 changes a ramp output")

    passed = sum(results)
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
