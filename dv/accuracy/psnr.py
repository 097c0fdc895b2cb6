import argparse
import os
import sys

import numpy as np

USAGE = """\
usage: psnr.py [options] SCENE_DIR

Measures the denoiser on a sequence written by make_scene.py. SCENE_DIR holds
scene.txt, truth_<n>.npy and, for a moving sequence, mask_<n>.npy. The
testbench writes, per frame n (three digits from 000), into SCENE_DIR or the
folder given by --results:

  merged_<n>.hex     merged frame as it enters the denoiser
  output_<n>.hex     denoised frame as it leaves m_axis

one 20-bit pixel per line in 5 hex digits, row by row from the top left, W*H
lines ($fdisplay with "%05x"). The same data may be given as decimal text
(.txt, one pixel per line) or as a .npy array of shape H x W instead.

PSNR is 10 log10(peak^2 / MSE) against truth * 2^F, with peak the largest
truth value of the sequence on that scale.

  static sequence   gain = PSNR(output) - PSNR(merged) at frame --frame,
                    target at least 4 dB
  moving sequence   PSNR over the mask, pooled over frames 1 and up,
                    target output at most 0.5 dB below merged

For a moving sequence the model's path maps are read as well, path_<n>.txt
with H lines of W characters, '1' where the pixel took the spatial path
(+PATH_DIR of the testbench). The number of moving-region pixels on the
spatial path is reported, and a sequence where none took it fails, because
then the occlusion fallback was never exercised.

A check listed in the known-miss file under this sequence's name is reported
as "KNOWN MISS" when it fails and counted neither as passed nor as failed. A
listed check that passes is reported as a stale listing and counted as failed,
so the entry has to be removed once the target is met. Every other check
counts as usual. The file has one line per sequence and check:

  SEQUENCE CHECK BEST REASON...

with CHECK one of static-gain, moving-region and spatial-path, BEST the best
figure reached (for example +3.33dB) and the rest of the line the reason.

The last lines read "K known misses" and "N passed, M failed"; the exit status
is 1 on any counted failure or missing file.

options:
  --results DIR      folder with the testbench's frames (default SCENE_DIR)
  --frame N          frame for the static gain (default 7, the eighth frame)
  --paths DIR        folder with the path maps (default the results folder)
  --known FILE       known-miss list (default none)
  --name NAME        sequence name in that list (default the last part of
                     SCENE_DIR)
"""

STATIC_GAIN_DB = 4.0
MOVING_LOSS_DB = 0.5
CHECKS = ("static-gain", "moving-region", "spatial-path")


def parse():
    parser = argparse.ArgumentParser(add_help=False)
    parser.add_argument("-h", "--help", action="store_true")
    parser.add_argument("scene", nargs="?")
    parser.add_argument("--results")
    parser.add_argument("--frame", type=int, default=7)
    parser.add_argument("--paths")
    parser.add_argument("--known")
    parser.add_argument("--name")
    args = parser.parse_args()
    if args.help or args.scene is None:
        print(USAGE, end="")
        sys.exit(0 if args.help else 2)
    return args


def read_settings(folder):
    settings = {}
    with open(os.path.join(folder, "scene.txt")) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2:
                settings[words[0]] = words[1]
    return settings


def read_known(name, sequence):
    known = {}
    with open(name) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if len(words) < 4 or words[1] not in CHECKS:
                raise ValueError(f"{name} line {number} is not SEQUENCE CHECK BEST REASON")
            if words[0] == sequence:
                known[words[1]] = (words[2], " ".join(words[3:]))
    return known


def read_frame(folder, stem, height, width):
    for suffix in (".hex", ".txt", ".npy"):
        name = os.path.join(folder, stem + suffix)
        if not os.path.exists(name):
            continue
        if suffix == ".npy":
            pixels = np.load(name)
        else:
            with open(name) as handle:
                base = 16 if suffix == ".hex" else 10
                pixels = np.array([int(word, base) for word in handle.read().split()], np.int64)
        if pixels.size != height * width:
            raise ValueError(f"{name} has {pixels.size} pixels, expected {height * width}")
        return pixels.reshape(height, width).astype(np.float64)
    raise FileNotFoundError(f"{os.path.join(folder, stem)}.hex (or .txt, .npy) is missing")


def read_path(folder, number, height, width):
    name = os.path.join(folder, f"path_{number}.txt")
    with open(name) as handle:
        lines = handle.read().split()
    if len(lines) != height or any(len(line) != width or set(line) - {"0", "1"} for line in lines):
        raise ValueError(f"{name} is not {height} lines of {width} characters 0 or 1")
    return np.array([[char == "1" for char in line] for line in lines], bool)


def psnr(peak, error_sum, count):
    mse = error_sum / max(1, count)
    return float("inf") if mse == 0 else 10.0 * np.log10(peak * peak / mse)


class Tally:
    def __init__(self, known):
        self.known = known
        self.passed = 0
        self.failed = 0
        self.misses = 0

    def report(self, check, ok, text):
        if check in self.known:
            best, reason = self.known[check]
            if ok:
                print(f"FAIL stale known miss, the listed check now passes: {text}")
                self.failed += 1
            else:
                print(f"KNOWN MISS {text} (best {best}, {reason})")
                self.misses += 1
            return
        print(f"{'PASS' if ok else 'FAIL'} {text}")
        self.passed += ok
        self.failed += not ok


def main():
    args = parse()
    results_dir = args.results or args.scene
    sequence = args.name or os.path.basename(os.path.normpath(args.scene))

    try:
        known = read_known(args.known, sequence) if args.known else {}
        settings = read_settings(args.scene)
        kind = settings["kind"]
        width = int(settings["width"])
        height = int(settings["height"])
        frames = int(settings["frames"])
        scale = float(1 << int(settings["frac"]))
        truth = [np.load(os.path.join(args.scene, f"truth_{n:03d}.npy")) * scale for n in range(frames)]
        merged = [read_frame(results_dir, f"merged_{n:03d}", height, width) for n in range(frames)]
        output = [read_frame(results_dir, f"output_{n:03d}", height, width) for n in range(frames)]
        masks = None
        paths = None
        if kind == "moving":
            masks = [np.load(os.path.join(args.scene, f"mask_{n:03d}.npy")).astype(bool) for n in range(frames)]
            path_dir = args.paths or results_dir
            paths = [read_path(path_dir, n, height, width) for n in range(frames)]
    except (OSError, EOFError, KeyError, ValueError) as problem:
        print(f"cannot read the sequence: {problem}")
        print("0 passed, 1 failed")
        return 1

    tally = Tally(known)
    peak = max(float(t.max()) for t in truth)
    print(f"{kind} sequence, {width}x{height}, {frames} frames, peak {peak:.0f}")
    print("frame  merged dB  output dB  gain dB")
    for n in range(frames):
        size = truth[n].size
        before = psnr(peak, float(((merged[n] - truth[n]) ** 2).sum()), size)
        after = psnr(peak, float(((output[n] - truth[n]) ** 2).sum()), size)
        print(f"{n:5d}  {before:9.2f}  {after:9.2f}  {after - before:7.2f}")

    # STATIC GAIN
    if kind == "static":
        n = args.frame
        if n >= frames:
            tally.report("static-gain", False, f"static gain: frame {n} is not in the sequence")
        else:
            size = truth[n].size
            before = psnr(peak, float(((merged[n] - truth[n]) ** 2).sum()), size)
            after = psnr(peak, float(((output[n] - truth[n]) ** 2).sum()), size)
            gain = after - before
            tally.report("static-gain", gain >= STATIC_GAIN_DB,
                         f"static gain at frame {n}: {gain:.2f} dB (merged {before:.2f} dB, "
                         f"output {after:.2f} dB, target {STATIC_GAIN_DB:g} dB)")

    # MOVING REGION
    if kind == "moving":
        error_merged = 0.0
        error_output = 0.0
        count = 0
        for n in range(1, frames):
            region = masks[n]
            error_merged += float(((merged[n] - truth[n])[region] ** 2).sum())
            error_output += float(((output[n] - truth[n])[region] ** 2).sum())
            count += int(region.sum())
        if count == 0:
            tally.report("moving-region", False, "moving region: the mask is empty")
        else:
            before = psnr(peak, error_merged, count)
            after = psnr(peak, error_output, count)
            tally.report("moving-region", after - before >= -MOVING_LOSS_DB,
                         f"moving region: output {after:.2f} dB, merged {before:.2f} dB, difference "
                         f"{after - before:+.2f} dB over {count} pixels (limit -{MOVING_LOSS_DB:g} dB)")

        # SPATIAL PATH IN THE MOVING REGION
        spatial = sum(int((paths[n] & masks[n]).sum()) for n in range(1, frames))
        tally.report("spatial-path", spatial > 0,
                     f"spatial path: {spatial} of {count} moving-region pixels "
                     f"in frames 1 to {frames - 1}")

    if kind not in ("static", "moving"):
        print(f"FAIL unknown sequence kind {kind}")
        tally.failed += 1

    print(f"{tally.misses} known misses")
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
