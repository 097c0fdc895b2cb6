import argparse
import os
import sys

import numpy as np
from scipy import ndimage

USAGE = """\
usage: make_scene.py [options] OUTDIR

Writes synthetic three-exposure Bayer sequences with Poisson-Gaussian noise
and their ground truth, one folder each:

  OUTDIR/static/         still textured scene
  OUTDIR/static_smooth/  still scene of smooth gradients
  OUTDIR/moving/         the textured scene with a textured block moving
                         across it at --speed
  OUTDIR/moving_fast/    the same block entering through the top and left
                         frame edges at --fast-speed, across tile borders

Files in each folder (n is the frame number, three digits from 000):

  scene.txt          settings, one "name value" pair per line:
                       kind       static or moving
                       content    textured or smooth
                       width      W, a multiple of 16
                       height     H, a multiple of 16
                       frames     number of frames
                       expn       enabled exposures (CTRL.EXPN)
                       frac       output fraction bits F (CTRL.FRAC)
                       black      black level of every exposure (BLACK0..2)
                       ratio1     RATIO1, Q8.8
                       ratio2     RATIO2, Q8.8
                       knee, sat  KNEE0..2 fields of every exposure
                       floor      FLOOR
                       noise_a    noise entry a of every exposure, Q8.8
                       noise_b    noise entry b of every exposure
                       seed       generator seed
  exp<e>_<n>.hex     exposure e (0 long, 1 medium, 2 short) of frame n as it
                     leaves the sensor: one 12-bit pixel per line in 3 hex
                     digits, row by row from the top left, W*H lines. Ready for
                     $readmemh.
  truth_<n>.npy      ground truth, float64 H x W, in long-exposure codes above
                     black level (multiply by 2^F for the merged output scale)
  mask_<n>.npy       moving folder only: uint8 H x W, 1 where the block covers
                     the pixel in frame n or frame n-1

The testbench writes its own results next to these (see psnr.py --help).

options:
  --width W          frame width (default 128)
  --height H         frame height (default 64)
  --frames N         frames per sequence (default 8)
  --ratios R1 R2     exposure ratios to the long exposure (default 8 64)
  --black B          black level (default 64)
  --gain A           shot-noise slope in codes per code, noise_a / 256 (default 1.0)
  --read V           read-noise variance in codes squared, noise_b (default 4)
  --speed DX DY      block motion in pixels per frame, even (default 4 2)
  --fast-speed DX DY motion of the edge-crossing block, even, at most 16
                     (default 16 6)
  --seed S           generator seed (default 1)
"""

FULL_SCALE = 4095
CFA_RESPONSE = np.array([[0.55, 1.0], [1.0, 0.42]])  # R G / G B


def parse():
    parser = argparse.ArgumentParser(add_help=False)
    parser.add_argument("-h", "--help", action="store_true")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--width", type=int, default=128)
    parser.add_argument("--height", type=int, default=64)
    parser.add_argument("--frames", type=int, default=8)
    parser.add_argument("--ratios", type=float, nargs=2, default=[8.0, 64.0])
    parser.add_argument("--black", type=int, default=64)
    parser.add_argument("--gain", type=float, default=1.0)
    parser.add_argument("--read", type=int, default=4)
    parser.add_argument("--speed", type=int, nargs=2, default=[4, 2])
    parser.add_argument("--fast-speed", type=int, nargs=2, default=[16, 6])
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.help or args.outdir is None:
        print(USAGE, end="")
        sys.exit(0 if args.help else 2)
    if args.width % 16 or args.height % 16 or args.width < 16 or args.height < 16:
        sys.exit("width and height must be multiples of 16")
    for dx, dy in (args.speed, args.fast_speed):
        if dx % 2 or dy % 2:
            sys.exit("motion must be even to keep the Bayer phase")
        if abs(dx) > 16 or abs(dy) > 16:
            sys.exit("motion must stay within the search range of 16 pixels")
    return args


# SCENE CONTENT
def background(width, height, top, rng):
    """Radiance in long-exposure codes from deep shadow to near the short exposure's clip."""
    yy, xx = np.mgrid[0:height, 0:width].astype(np.float64)
    ramp = np.exp(np.log(20.0) + (np.log(top) - np.log(20.0)) * xx / (width - 1))
    texture = ndimage.gaussian_filter(rng.standard_normal((height, width)), sigma=3.0)
    texture /= np.abs(texture).max()
    stripes = 0.15 * np.sin(2 * np.pi * yy / 12.0)
    scene = ramp * (1.0 + 0.3 * texture + stripes)

    # Flat patches at fixed levels
    for i, level in enumerate([40.0, 400.0, 4000.0, top * 0.5]):
        x0 = (width * (2 * i + 1)) // 9
        y0 = height // 4
        scene[y0:y0 + height // 6, x0:x0 + max(4, width // 12)] = level
    return np.clip(scene, 1.0, top)


def smooth_background(width, height, top, rng):
    """Gentle gradients only: a ramp with broad swells and no fine detail."""
    yy, xx = np.mgrid[0:height, 0:width].astype(np.float64)
    ramp = np.exp(np.log(20.0) + (np.log(top) - np.log(20.0)) * xx / (width - 1))
    swell = ndimage.gaussian_filter(rng.standard_normal((height, width)), sigma=12.0)
    swell /= np.abs(swell).max()
    tilt = 0.1 * (yy / (height - 1) - 0.5)
    return np.clip(ramp * (1.0 + 0.2 * swell + tilt), 1.0, top)


def block(width, height, top, rng):
    size = (max(8, height // 4), max(8, width // 8))
    pattern = ndimage.gaussian_filter(rng.standard_normal(size), sigma=1.0)
    pattern = (pattern - pattern.min()) / (pattern.max() - pattern.min())
    return np.exp(np.log(60.0) + (np.log(top * 0.3) - np.log(60.0)) * pattern)


def place(scene, patch, y0, x0):
    out = scene.copy()
    mask = np.zeros(scene.shape, np.uint8)
    height, width = scene.shape
    ys = slice(max(0, y0), min(height, y0 + patch.shape[0]))
    xs = slice(max(0, x0), min(width, x0 + patch.shape[1]))
    if ys.start < ys.stop and xs.start < xs.stop:
        out[ys, xs] = patch[ys.start - y0:ys.stop - y0, xs.start - x0:xs.stop - x0]
        mask[ys, xs] = 1
    return out, mask


def moving(scene, patch, count, y0, x0, speed):
    """Frames with the patch moved by speed per frame, and masks of frame n or n-1."""
    frames = []
    masks = []
    previous = None
    for n in range(count):
        moved, mask = place(scene, patch, y0 + n * speed[1], x0 + n * speed[0])
        frames.append(mosaic(moved))
        masks.append(mask if previous is None else (mask | previous))
        previous = mask
    return frames, masks


def mosaic(radiance):
    height, width = radiance.shape
    response = np.tile(CFA_RESPONSE, (height // 2, width // 2))
    return radiance * response


# SENSOR
def expose(truth, ratio, black, gain, read, rng):
    mean = truth / ratio
    signal = rng.poisson(mean / gain) * gain + rng.normal(0.0, np.sqrt(read), truth.shape)
    return np.clip(np.floor(signal + 0.5) + black, 0, FULL_SCALE).astype(np.int64)


def write_hex(name, pixels):
    with open(name, "w") as handle:
        handle.write("\n".join(f"{v:03x}" for v in pixels.ravel()) + "\n")


def write_sequence(folder, kind, content, args, settings, frames_truth, masks, rng):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "scene.txt"), "w") as handle:
        handle.write(f"kind {kind}\n")
        handle.write(f"content {content}\n")
        for name, value in settings:
            handle.write(f"{name} {value}\n")
    ratios = [1.0] + list(args.ratios)
    for n, truth in enumerate(frames_truth):
        for e in range(3):
            pixels = expose(truth, ratios[e], args.black, args.gain, args.read, rng)
            write_hex(os.path.join(folder, f"exp{e}_{n:03d}.hex"), pixels)
        np.save(os.path.join(folder, f"truth_{n:03d}.npy"), truth)
        if masks is not None:
            np.save(os.path.join(folder, f"mask_{n:03d}.npy"), masks[n])


def main():
    args = parse()
    rng = np.random.default_rng(args.seed)
    ratio_q = [int(round(r * 256)) for r in args.ratios]
    if not 256 <= ratio_q[0] <= ratio_q[1] <= 0xFFFF:
        sys.exit("ratios must rise from 1 and fit Q8.8")
    sat = 4032
    top = (sat - args.black) * args.ratios[1] * 0.9
    settings = [
        ("width", args.width), ("height", args.height), ("frames", args.frames), ("expn", 3),
        ("frac", 2), ("black", args.black), ("ratio1", ratio_q[0]), ("ratio2", ratio_q[1]),
        ("knee", 3072), ("sat", sat), ("floor", 256), ("noise_a", int(round(args.gain * 256))),
        ("noise_b", args.read), ("seed", args.seed),
    ]

    scene = background(args.width, args.height, top, rng)
    smooth = smooth_background(args.width, args.height, top, rng)
    patch = block(args.width, args.height, top, rng)

    # STATIC
    still = mosaic(scene)
    write_sequence(os.path.join(args.outdir, "static"), "static", "textured", args, settings,
                   [still] * args.frames, None, rng)
    still = mosaic(smooth)
    write_sequence(os.path.join(args.outdir, "static_smooth"), "static", "smooth", args, settings,
                   [still] * args.frames, None, rng)

    # MOVING
    y0 = (args.height - patch.shape[0]) // 2 - args.frames
    frames, masks = moving(scene, patch, args.frames, y0, 2, args.speed)
    write_sequence(os.path.join(args.outdir, "moving"), "moving", "textured", args, settings,
                   frames, masks, rng)
    y0 = -patch.shape[0] // 2
    x0 = -patch.shape[1] // 2
    frames, masks = moving(scene, patch, args.frames, y0, x0, args.fast_speed)
    write_sequence(os.path.join(args.outdir, "moving_fast"), "moving", "textured", args, settings,
                   frames, masks, rng)
    print(f"wrote four sequences of {args.frames} frames of {args.width}x{args.height} "
          f"to {args.outdir}")


if __name__ == "__main__":
    main()
