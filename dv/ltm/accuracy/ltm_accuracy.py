import argparse
import os
import subprocess
import sys

import numpy as np

import ltm_fixed
import ltm_float
import ltm_scenes as sc

L_BOUND = 1.0 / 256.0
OUT_REL = 0.02
HALO_REL = 0.05


# SCENES
def hdr_scenes(rng):
    scenes = []

    s = sc.Settings(width=512, height=128, s_sel=1, bw_sel=2)
    scene = sc.Scene("hdr_s64")
    scene.cfg(s)
    for t in range(4):
        scene.frame(sc.hdr_frame(s, rng, t))
    scenes.append(scene)

    s = sc.Settings(width=384, height=96, s_sel=0, bw_sel=1, lfloor=512, k=96, rate=64, cfa=1,
                    bank=1, cr=77, cg=150, cb=29)
    scene = sc.Scene("hdr_s32_curve")
    scene.curve(1, sc.s_curve())
    scene.cfg(s)
    for t in range(4):
        scene.frame(sc.hdr_frame(s, rng, t))
    scenes.append(scene)

    s = sc.Settings(width=640, height=256, s_sel=2, bw_sel=3, k=256, rate=256, cfa=3)
    scene = sc.Scene("hdr_s128_detail")
    scene.cfg(s)
    for t in range(3):
        scene.frame(sc.hdr_frame(s, rng, t))
    scenes.append(scene)

    s = sc.Settings(width=256, height=64, s_sel=0, bw_sel=0, k=40, cfa=2)
    scene = sc.Scene("dark_random")
    scene.cfg(s)
    scene.frame(sc.dark_frame(s, rng))
    scene.frame(sc.dark_frame(s, rng))
    scene.frame(sc.random_frame(s, rng))
    scene.frame(sc.random_frame(s, rng))
    scenes.append(scene)

    s = sc.Settings(width=256, height=64, local=0, s_sel=1)
    scene = sc.Scene("global_hdr")
    scene.cfg(s)
    scene.frame(sc.hdr_frame(s, rng, 0))
    scene.frame(sc.random_frame(s, rng))
    scenes.append(scene)
    return scenes


def ramp_scene(rng):
    s = sc.Settings(width=3840, height=64, local=0, s_sel=1)
    scene = sc.Scene("ramp_global")
    curves = [("reset", 0, sc.reset_curve()), ("half_slope", 1, sc.half_slope_curve()),
              ("random", 1, sc.random_rising_curve(rng)), ("s_curve", 0, sc.s_curve())]
    levels = sc.ramp_levels(s.width // 2 * s.height // 2, rng)
    names = []
    for name, bank, curve in curves:
        scene.curve(bank, curve)
        scene.cfg(s.copy(bank=bank))
        scene.frame(sc.flat_quads(s.width, s.height, levels))
        names.append(name)
    return scene, names


def halo_scenes():
    scenes = []
    for s_sel in range(3):
        spacing = 32 << s_sel
        for vertical in (True, False):
            if vertical:
                s = sc.Settings(width=max(256, 10 * spacing), height=64 if s_sel == 0 else 2 * spacing,
                                s_sel=s_sel, bw_sel=2, cfa=s_sel)
                edge = (s.width // 2 + spacing // 3) & ~1
            else:
                s = sc.Settings(width=256 if s_sel < 2 else 512, height=10 * spacing, s_sel=s_sel,
                                bw_sel=2, cfa=s_sel)
                edge = (s.height // 2 + spacing // 3) & ~1
            scene = sc.Scene("halo_s%d_%s" % (spacing, "vertical" if vertical else "horizontal"))
            scene.cfg(s)
            pixels = sc.two_regions(s, 10.0, 18.0, edge, vertical, (0.9, 1.0, 0.7))
            for _ in range(3):
                scene.frame(pixels)
            scene.halo = (edge, vertical, spacing)
            scenes.append(scene)
    return scenes


# HARNESS
def run_harness(harness, scene, work):
    path = os.path.join(work, scene.name + ".scene")
    out = os.path.join(work, scene.name + ".model")
    scene.write(path)
    if os.path.exists(out):
        os.remove(out)
    result = subprocess.run([harness, "+in=" + path, "+out=" + out], capture_output=True,
                            text=True, timeout=1200)
    if result.returncode != 0 or "harness:" not in result.stdout:
        raise RuntimeError("harness failed on %s: %s" % (scene.name,
                                                          (result.stdout + result.stderr)[-400:]))
    return path, parse_model(out, len(scene.frames()))


def parse_model(path, frames):
    result = []
    current = None
    with open(path) as f:
        for text in f:
            words = text.split()
            if not words:
                continue
            if words[0] == "frame":
                n, w, h, valid = (int(v) for v in words[1:5])
                current = {"width": w, "height": h, "valid": valid,
                           "l": np.zeros((h // 2, w // 2), dtype=np.int64),
                           "b": np.zeros((h // 2, w // 2), dtype=np.int64),
                           "out": np.zeros((h, w), dtype=np.int64), "lines": 0, "pairs": 0}
                result.append(current)
            elif words[0] in ("L", "B"):
                values = np.array(words[2:], dtype=np.int64)
                if values.size != current["width"] // 2:
                    raise RuntimeError("%s: %s line of %d values" % (path, words[0], values.size))
                current[words[0].lower()][int(words[1])] = values
                current["pairs"] += words[0] == "L"
            elif words[0] == "out":
                values = np.array(words[2:], dtype=np.int64)
                if values.size != current["width"]:
                    raise RuntimeError("%s: output line of %d values" % (path, values.size))
                current["out"][int(words[1])] = values
                current["lines"] += 1
            else:
                raise RuntimeError("%s: unparsed line %s" % (path, text[:40]))
    if len(result) != frames:
        raise RuntimeError("%s: %d frames, expected %d" % (path, len(result), frames))
    for r in result:
        if r["lines"] != r["height"] or r["pairs"] != r["height"] // 2:
            raise RuntimeError("%s: frame incomplete" % path)
    return result


def float_run(scene, reference=None):
    """Float64 (or, given a fixed-point reference, exact) L, B and outputs of every frame."""
    if reference is None:
        reference = ltm_float.FloatLtm()
    curves = {0: sc.reset_curve(), 1: sc.reset_curve()}
    settings = None
    results = []
    for kind, value in scene.items:
        if kind == "cfg":
            settings = value
        elif kind == "curve":
            curves[value[0]] = value[1]
        else:
            results.append(reference.run(value, settings, curves[settings.bank]))
    return results


# CHECKS
class Tally:
    def __init__(self, name):
        self.name = name
        self.passed = 0
        self.failed = 0
        self.notes = []

    def add(self, ok_count, bad_count):
        self.passed += int(ok_count)
        self.failed += int(bad_count)

    def line(self):
        return "%-22s %d passed, %d failed" % (self.name + ":", self.passed, self.failed)


def check_accuracy(scene, model, floats, l_tally, out_tally, figures):
    for n, (m, (l, b, out, valid)) in enumerate(zip(model, floats)):
        if m["valid"] != int(valid):
            out_tally.add(0, 1)
            out_tally.notes.append("%s frame %d: grid valid %d in the model, %d in float64"
                                   % (scene.name, n, m["valid"], valid))
        l_err = np.abs(m["l"] / 256.0 - l)
        l_bad = l_err > L_BOUND
        l_tally.add(np.count_nonzero(~l_bad), np.count_nonzero(l_bad))
        figures["l_worst"] = max(figures["l_worst"], float(l_err.max()))
        figures["b_worst"] = max(figures["b_worst"], float(np.abs(m["b"] / 1024.0 - b).max()))

        diff = np.abs(m["out"] - out)
        allowed = np.maximum(OUT_REL * out, 1.0)
        bad = diff > allowed
        out_tally.add(np.count_nonzero(~bad), np.count_nonzero(bad))
        rel = np.where(out >= 50, diff / np.maximum(out, 1), 0.0)
        figures["out_worst_rel"] = max(figures["out_worst_rel"], float(rel.max()))
        figures["out_worst_codes"] = max(figures["out_worst_codes"], float(diff.max()))
        ratio = float((diff / allowed).max())
        if ratio > figures["out_worst_ratio"]:
            figures["out_worst_ratio"] = ratio
            idx = np.unravel_index(np.argmax(diff / allowed), diff.shape)
            quad = (idx[0] // 2, idx[1] // 2)
            figures["out_worst_at"] = ("%s frame %d pixel (%d, %d): model %d, float64 %.2f, "
                                       "L %.4f / %.4f, B %.4f / %.4f" % (
                                           scene.name, n, idx[1], idx[0], m["out"][idx], out[idx],
                                           m["l"][quad] / 256, l[quad], m["b"][quad] / 1024,
                                           b[quad]))
        if np.any(bad):
            idx = np.argwhere(bad)[0]
            out_tally.notes.append("%s frame %d pixel (%d, %d): model %d, float64 %.2f" % (
                scene.name, n, idx[1], idx[0], m["out"][tuple(idx)], out[tuple(idx)]))


def check_exact(scene, model, tally):
    """The model against the independent fixed-point reading of the specification."""
    for n, (m, (l, b, out, valid)) in enumerate(zip(model, float_run(scene, ltm_fixed.FixedLtm()))):
        for name, got, want in (("L", m["l"], l), ("B", m["b"], b), ("output", m["out"], out)):
            bad = got != want
            tally.add(np.count_nonzero(~bad), np.count_nonzero(bad))
            if np.any(bad):
                idx = tuple(np.argwhere(bad)[0])
                tally.notes.append("%s frame %d %s at %s: model %d, fixed-point %d (%d differ)"
                                   % (scene.name, n, name, tuple(int(v) for v in idx[::-1]), got[idx], want[idx],
                                      np.count_nonzero(bad)))
        if m["valid"] != int(valid):
            tally.add(0, 1)
            tally.notes.append("%s frame %d: grid valid %d, fixed-point %d"
                               % (scene.name, n, m["valid"], valid))


def check_ramp(model, names, tally, figures):
    for m, name in zip(model, names):
        # Scan order of the quads, which is the order of the ramp
        q = ltm_float.quads(m["out"])
        if not np.all(q == q[..., :1]):
            tally.add(0, 1)
            tally.notes.append("ramp %s: a flat quad has unequal outputs" % name)
        seq = q[..., 0].ravel()
        steps = np.diff(seq)
        down = steps < 0
        tally.add(np.count_nonzero(~down), np.count_nonzero(down))
        figures["ramp_steps"] += steps.size
        figures["ramp_rises"] += int(np.count_nonzero(steps > 0))
        figures["ramp_down"] += int(np.count_nonzero(down))
        if np.any(down):
            i = int(np.argmax(down))
            tally.notes.append("ramp %s: output falls from %d to %d at quad %d"
                               % (name, seq[i], seq[i + 1], i + 1))


def check_halo(scene, model, tally, figures):
    edge, vertical, spacing = scene.halo
    m = model[-1]
    if not m["valid"]:
        tally.add(0, 1)
        tally.notes.append("%s: last frame has no valid grid" % scene.name)
        return
    out = m["out"].astype(float)
    h, w = out.shape
    y, x = np.mgrid[0:h, 0:w]
    pos = x if vertical else y
    # Distance of a pixel centre from the boundary between pos = edge - 1 and pos = edge
    dist = np.abs(pos + 0.5 - edge)
    position = (y % 2) * 2 + (x % 2)
    worst = 0.0
    for region in (pos < edge, pos >= edge):
        for p in range(4):
            sel = region & (position == p)
            far = sel & (dist > 3 * spacing)
            if not np.any(far):
                tally.add(0, 1)
                tally.notes.append("%s: no pixel far from the edge" % scene.name)
                return
            reference = float(np.median(out[far]))
            check = sel & (dist > spacing)
            deviation = np.abs(out[check] - reference) / reference
            bad = deviation > HALO_REL
            tally.add(np.count_nonzero(~bad), np.count_nonzero(bad))
            worst = max(worst, float(deviation.max()))
            if np.any(bad):
                tally.notes.append("%s: position %d deviates %.1f %% from %g"
                                   % (scene.name, p, 100 * deviation.max(), reference))
    figures["halo_worst"] = max(figures["halo_worst"], worst)
    figures["halo_near"] = max(figures["halo_near"], halo_near(out, pos, edge, position))


def halo_near(out, pos, edge, position):
    """Largest deviation within S of the edge, for information."""
    worst = 0.0
    for region in (pos < edge, pos >= edge):
        for p in range(4):
            sel = region & (position == p)
            reference = float(np.median(out[sel]))
            worst = max(worst, float((np.abs(out[sel] - reference) / reference).max()))
    return worst


def run_rtl(sim, scene_path, name, work, tally):
    log = os.path.join(work, name + ".rtl.log")
    cmd = [sim, "+TEST=ltm_scene_file", "+SEED=1", "+SCENE=" + scene_path,
           "+verilator+seed+1", "+verilator+rand+reset+2"]
    try:
        with open(log, "w") as f:
            result = subprocess.run(cmd, stdout=f, stderr=subprocess.STDOUT, timeout=1500)
        text = open(log).read()
        ok = result.returncode == 0 and "TEST PASSED" in text and "%Error" not in text
    except subprocess.TimeoutExpired:
        ok = False
    tally.add(ok, not ok)
    if not ok:
        first = [line.strip() for line in open(log) if "Error" in line or "FAILED" in line]
        tally.notes.append("%s: %s (%s)" % (name, first[0][:110] if first else "no verdict", log))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--sim", help="RTL testbench binary; every scene also runs bit-exactly")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    l_tally = Tally("L within 1/256 stop")
    out_tally = Tally("output within 2%/1")
    ramp_tally = Tally("global ramp")
    halo_tally = Tally("halo")
    exact_tally = Tally("model = fixed-point")
    rtl_tally = Tally("RTL bit-exact")
    figures = {"l_worst": 0.0, "out_worst_rel": 0.0, "out_worst_codes": 0.0,
               "out_worst_ratio": 0.0, "out_worst_at": "", "b_worst": 0.0, "ramp_steps": 0, "ramp_rises": 0,
               "ramp_down": 0, "halo_worst": 0.0, "halo_near": 0.0}
    scene_files = []
    broken = []

    def guarded(what, action):
        try:
            action()
        except Exception as error:  # a check that cannot run fails
            broken.append("%s: %s" % (what, error))

    for scene in hdr_scenes(rng):
        def accuracy(scene=scene):
            path, model = run_harness(args.harness, scene, args.work)
            scene_files.append((path, scene.name))
            check_accuracy(scene, model, float_run(scene), l_tally, out_tally, figures)
            check_exact(scene, model, exact_tally)
        guarded(scene.name, accuracy)

    ramp, names = ramp_scene(rng)

    def ramp_check():
        path, model = run_harness(args.harness, ramp, args.work)
        scene_files.append((path, ramp.name))
        check_ramp(model, names, ramp_tally, figures)
        check_accuracy(ramp, model, float_run(ramp), l_tally, out_tally, figures)
        check_exact(ramp, model, exact_tally)
    guarded(ramp.name, ramp_check)

    for scene in halo_scenes():
        def halo(scene=scene):
            path, model = run_harness(args.harness, scene, args.work)
            scene_files.append((path, scene.name))
            check_halo(scene, model, halo_tally, figures)
            check_accuracy(scene, model, float_run(scene), l_tally, out_tally, figures)
            check_exact(scene, model, exact_tally)
        guarded(scene.name, halo)

    # Both levels above the top bin share bin 15, where the blur mixes them. Printed, not a check.
    def halo_out_of_range():
        s = sc.Settings(width=640, height=128, s_sel=1, bw_sel=0, lfloor=0)
        scene = sc.Scene("halo_out_of_range")
        scene.cfg(s)
        edge = 340
        pixels = sc.two_regions(s, 10.0, 18.0, edge, True, (0.9, 1.0, 0.7))
        for _ in range(3):
            scene.frame(pixels)
        scene.halo = (edge, True, s.spacing)
        path, model = run_harness(args.harness, scene, args.work)
        probe = {"halo_worst": 0.0, "halo_near": 0.0}
        check_halo(scene, model, Tally("probe"), probe)
        figures["halo_out_of_range"] = probe["halo_worst"]
    figures["halo_out_of_range"] = None
    guarded("halo_out_of_range", halo_out_of_range)

    tallies = [l_tally, out_tally, ramp_tally, halo_tally, exact_tally]
    if args.sim:
        for path, name in scene_files:
            run_rtl(args.sim, path, name, args.work, rtl_tally)
        tallies.append(rtl_tally)

    for t in tallies:
        print(t.line())
        for note in t.notes[:10]:
            print("  " + note)
    print("worst L error: %.4f/256 stop (bound 1/256)" % (256 * figures["l_worst"]))
    print("worst B error: %.4f/256 stop" % (256 * figures["b_worst"]))
    print("worst output error: %.0f codes, %.3f %% at 50 codes and above, %.2f of the allowed "
          "error" % (figures["out_worst_codes"], 100 * figures["out_worst_rel"],
                     figures["out_worst_ratio"]))
    print("  at %s" % figures["out_worst_at"])
    print("ramp: %d steps, %d rises, %d falls" % (figures["ramp_steps"], figures["ramp_rises"],
                                                figures["ramp_down"]))
    print("halo: worst deviation %.3f %% beyond S from the edge (bound 5 %%), %.1f %% within S"
          % (100 * figures["halo_worst"], 100 * figures["halo_near"]))
    if figures["halo_out_of_range"] is not None:
        print("halo with both levels above the grid range (Bw 1/4 stop, Lfloor 0, S 64): worst "
              "deviation %.1f %% beyond S, not a check" % (100 * figures["halo_out_of_range"]))
    for b in broken:
        print("could not run: " + b)
    failed = sum(t.failed for t in tallies) + len(broken)
    empty = [t.name for t in tallies if t.passed + t.failed == 0]
    for name in empty:
        print("could not run: no %s check was made" % name)
    if failed or empty:
        print("ltm-accuracy FAILED")
        return 1
    print("ltm-accuracy PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
