#!/usr/bin/env python3
# ============================================================================
# quality.py : true vectors and PSNR of the motion model
# ============================================================================

import argparse
import glob
import math
import multiprocessing
from concurrent.futures import ProcessPoolExecutor
import os
import subprocess
import sys
import time
import traceback

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, HERE)

from checklib import Tally  # noqa: E402
from interp import Motion, interpolate  # noqa: E402
from motion import (BLOCK, COARSE_PENALTY_RESET, REFINE_REACH, CoarseMatcher,  # noqa: E402
                    MotionConfig, a_shift, coarse_estimate, coarse_range, median, motion,
                    quarter, refine)
from scenes import PHASE_ONE, read_entry, renderer_for  # noqa: E402

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
TARGET_VECTORS = 0.97
TARGET_PSNR = 38.0
TARGET_MARGIN = 1.0

# ----------------------------------------------------------------------------
# Register values of every quality run
# ----------------------------------------------------------------------------
REGISTERS = {
    "SEARCH":         0x00400080,
    "COARSE_CTRL":    0x00100200,
    "COARSE_PENALTY": COARSE_PENALTY_RESET,
    "COARSE_SEED":    0x00000001,
    "REFINE_CTRL":    0x0000010D,
    "OCC_CTRL":       0x00040800,
    "FADE_CTRL":      0x00061000,
}

TEXTURE_GRADIENT = 8
LAYER_MARGIN = 4
END_MARGIN = 2
INPUT_RATE = 25

# diagnosis of the misses and of the truth
NEAR = 8
FIT_LOW = -2
FIT_HIGH = 3
EXACT_PSNR = 150
MATCH_CHUNK = 16

MINTERPOLATE = ("mi_mode=mci:mc_mode=aobmc:me_mode=bidir:me=epzs:mb_size=16:"
                "search_param=128:vsbmc=1:scd=none")

tally = Tally("quality")

# clips and targets met, for point-rendered (False) and camera-like (True) clips
SUMMARY = {camera: {"clips": 0, "vectors": 0, "psnr": 0, "minterpolate": 0}
           for camera in (False, True)}


# ============================================================================
# Pixel masks
# ============================================================================
def window_range(plane, radius_x, radius_y):
    padded = np.pad(plane, ((radius_y, radius_y), (radius_x, radius_x)), mode="edge")
    view = sliding_window_view(padded, (2 * radius_y + 1, 2 * radius_x + 1))
    return view.max(axis=(-2, -1)) - view.min(axis=(-2, -1))


def window_sum(plane, radius_x, radius_y):
    padded = np.pad(plane, ((radius_y, radius_y), (radius_x, radius_x)), mode="edge")
    return sliding_window_view(padded, (2 * radius_y + 1, 2 * radius_x + 1)).sum(axis=(-2, -1))


def weakest_gradient(luma):
    """RMS gradient along the weaker axis of the structure tensor over 5x3
    pixels. An edge has one strong axis only and its motion along the edge
    cannot be seen, so only pixels with detail both ways count as textured."""
    luma = luma.astype(np.float64)
    padded = np.pad(luma, 1, mode="edge")
    gx = (padded[1:-1, 2:] - padded[1:-1, :-2]) / 2
    gy = (padded[2:, 1:-1] - padded[:-2, 1:-1]) / 2
    count = 15
    xx = window_sum(gx * gx, 2, 1) / count
    yy = window_sum(gy * gy, 2, 1) / count
    xy = window_sum(gx * gy, 2, 1) / count
    weakest = (xx + yy) / 2 - np.sqrt(((xx - yy) / 2) ** 2 + xy * xy)
    return np.sqrt(np.maximum(weakest, 0))


def end_positions(vectors, k):
    """A and B ends of every pixel along per-pixel vectors (H, W, 2)."""
    height, width = vectors.shape[:2]
    y, x = np.mgrid[0:height, 0:width]
    ux, uy = vectors[..., 0], vectors[..., 1]
    fx, fy = a_shift(k, ux), a_shift(k, uy)
    return (x - fx, y - fy), (x + ux - fx, y + uy - fy)


def inside(position, width, height, margin_x, margin_y):
    x, y = position
    return (x >= margin_x) & (x < width - margin_x) & (y >= margin_y) & (y < height - margin_y)


def lookup(plane, position):
    height, width = plane.shape
    x, y = position
    return plane[np.clip(y, 0, height - 1), np.clip(x, 0, width - 1)]


class Truth:
    """True vectors, layers and the scored pixels of one output frame."""

    def __init__(self, renderer, steps, n, k):
        self.k = k
        self.frame = renderer.frame(PHASE_ONE * n + k)
        self.layers = layers = renderer.layers(PHASE_ONE * n + k)
        height, width = layers.shape
        self.vectors = steps[layers]
        ends_a, ends_b = end_positions(self.vectors, k)

        # both ends of the true trajectory in the picture
        self.matched = (inside(ends_a, width, height, 0, 0)
                        & inside(ends_b, width, height, 0, 0))

        # textured, away from the borders and from layer edges at all three instants
        textured = weakest_gradient(self.frame.luma) >= TEXTURE_GRADIENT
        quincunx_inside = (inside(ends_a, width, height, END_MARGIN, 1)
                           & inside(ends_b, width, height, END_MARGIN, 1))
        settled = window_range(layers, LAYER_MARGIN, LAYER_MARGIN) == 0
        layers_a = renderer.layers(PHASE_ONE * n)
        layers_b = renderer.layers(PHASE_ONE * (n + 1))
        calm_a = window_range(layers_a, END_MARGIN, END_MARGIN) == 0
        calm_b = window_range(layers_b, END_MARGIN, END_MARGIN) == 0
        same = ((lookup(layers_a, ends_a) == layers) & (lookup(calm_a, ends_a))
                & (lookup(layers_b, ends_b) == layers) & (lookup(calm_b, ends_b)))
        self.scored = textured & quincunx_inside & settled & same


def squared_error(picture, truth, mask):
    difference = (picture.astype(np.float64) - truth)[mask]
    return float(np.sum(difference * difference)), int(difference.size)


def psnr(error, count, peak):
    if count == 0:
        return float("nan")
    if error == 0:
        return float("inf")
    return 10 * math.log10(peak * peak * count / error)


# ============================================================================
# Diagnosis
# ============================================================================
class Diagnosis:
    """Where the scored pixels lose the true vector, and how closely a linear
    filter on A reaches the truth."""

    def __init__(self):
        self.scored = 0
        self.reach = 0
        self.refined = 0
        self.filtered = 0
        self.lost = {"coarse": 0, "refinement": 0, "median": 0}
        self.near_layer = 0
        self.near_border = 0
        self.fit_error = [0.0, 0]
        self.fit_offset = 0.0
        self.blocks = 0
        self.zero_blocks = 0
        self.sad = {"chosen": [], "true": [], "best": []}

    def add_vectors(self, truth, field, raw, filtered, layers, width, height):
        scored = truth.scored
        y, x = np.mgrid[0:height, 0:width]
        coarse = 2 * field[y // BLOCK, x // BLOCK, :2]
        reach = np.all(np.abs(coarse - truth.vectors) <= REFINE_REACH, axis=-1)
        refined = np.all(raw == truth.vectors, axis=-1)
        hit = np.all(filtered == truth.vectors, axis=-1)
        miss = scored & ~hit
        self.scored += int(scored.sum())
        self.reach += int((scored & reach).sum())
        self.refined += int((scored & refined).sum())
        self.filtered += int((scored & hit).sum())
        self.lost["coarse"] += int((miss & ~reach).sum())
        self.lost["refinement"] += int((miss & reach & ~refined).sum())
        self.lost["median"] += int((miss & reach & refined).sum())
        self.near_layer += int((miss & (window_range(layers, NEAR, NEAR) != 0)).sum())
        ends_a, ends_b = end_positions(truth.vectors, truth.k)
        deep = inside(ends_a, width, height, NEAR, NEAR) & inside(ends_b, width, height, NEAR, NEAR)
        self.near_border += int((miss & ~deep).sum())

    def add_blocks(self, quarter_a, quarter_b, truth, field, config):
        """SAD of the blocks whose scored centre pixel lies out of the
        refinement's reach, for the chosen vector, the best quarter vector
        within one quarter sample of the true motion, and the best vector of
        the whole range."""
        centre = BLOCK // 2
        true = truth.vectors[centre::BLOCK, centre::BLOCK]
        scored = truth.scored[centre::BLOCK, centre::BLOCK]
        chosen = field[..., :2]
        lost = scored & np.any(np.abs(2 * chosen - true) > REFINE_REACH, axis=-1)
        block_y, block_x = np.nonzero(lost)
        if block_x.size == 0:
            return
        self.blocks += int(block_x.size)
        self.zero_blocks += int(np.all(chosen[lost] == 0, axis=-1).sum())

        range_x, range_y = coarse_range(config.search_x, config.search_y)
        matcher = CoarseMatcher(quarter_a, quarter_b, truth.k, range_x, range_y, (), ())
        grid = np.stack(np.meshgrid(np.arange(-range_x, range_x + 1),
                                    np.arange(-range_y, range_y + 1)), axis=-1).reshape(-1, 2)
        for first in range(0, block_x.size, MATCH_CHUNK):
            part = np.s_[first:first + MATCH_CHUNK]
            bx, by = block_x[part], block_y[part]
            count = bx.size
            self.sad["chosen"] += list(matcher.sad(bx, by, chosen[by, bx][:, None, :])[:, 0])
            cost = matcher.sad(bx, by, np.broadcast_to(grid, (count,) + grid.shape))
            self.sad["best"] += list(cost.min(axis=1))
            near = np.all(np.abs(2 * grid[None] - true[by, bx][:, None, :]) <= 2, axis=-1)
            self.sad["true"] += list(np.where(near, cost, np.iinfo(np.int64).max).min(axis=1))

    def add_fit(self, luma_a, truth):
        """Fits one filter of 6x6 samples of A around the A end of the true
        trajectory for each sub-pixel offset, on the even lines of the scored
        pixels, and applies it to the odd lines."""
        height, width = luma_a.shape
        y, x = np.mgrid[0:height, 0:width]
        end_x = PHASE_ONE * x - truth.k * truth.vectors[..., 0]
        end_y = PHASE_ONE * y - truth.k * truth.vectors[..., 1]
        offsets = np.arange(FIT_LOW, FIT_HIGH + 1)
        tap_y, tap_x = (axis.ravel() for axis in np.meshgrid(offsets, offsets, indexing="ij"))
        target = truth.frame.luma.astype(np.float64)
        fractions = np.stack([end_x % PHASE_ONE, end_y % PHASE_ONE], axis=-1)
        for fraction in np.unique(fractions[truth.scored], axis=0):
            chosen = truth.scored & np.all(fractions == fraction, axis=-1)
            rows = np.clip((end_y[chosen] // PHASE_ONE)[:, None] + tap_y, 0, height - 1)
            columns = np.clip((end_x[chosen] // PHASE_ONE)[:, None] + tap_x, 0, width - 1)
            samples = luma_a[rows, columns].astype(np.float64)
            train = y[chosen] % 2 == 0
            if train.sum() < 4 * tap_x.size or (~train).sum() == 0:
                continue
            weights = np.linalg.lstsq(samples[train], target[chosen][train], rcond=None)[0]
            error = samples[~train] @ weights - target[chosen][~train]
            self.fit_error[0] += float(np.sum(error * error))
            self.fit_error[1] += int(error.size)

            # the filter's centre of mass must sit at the sub-pixel offset
            centre = np.array([weights @ tap_x, weights @ tap_y]) / weights.sum()
            self.fit_offset = max(self.fit_offset,
                                  float(np.abs(centre - fraction / PHASE_ONE).max()))


# ============================================================================
# minterpolate
# ============================================================================
def luma8(luma):
    return np.clip((luma + 2) >> 2, 0, 255)


def run_minterpolate(frames, factor, work, name):
    """8-bit luma of the output frames of minterpolate at factor times the
    input rate, up to the last input frame but one. Output frame factor * n
    is input frame n."""
    height, width = frames[0].luma.shape
    source = b"".join(luma8(f.luma).astype(np.uint8).tobytes() for f in frames)
    command = ["ffmpeg", "-nostdin", "-v", "error", "-f", "rawvideo", "-pix_fmt", "gray",
               "-s", f"{width}x{height}", "-r", str(INPUT_RATE), "-i", "-",
               "-vf", f"minterpolate=fps={INPUT_RATE * factor}:{MINTERPOLATE}",
               "-f", "rawvideo", "-pix_fmt", "gray", "-"]
    with open(os.path.join(work, f"{name}_minterpolate.txt"), "w") as handle:
        handle.write(" ".join(command) + "\n")
    result = subprocess.run(command, input=source, capture_output=True)
    if result.returncode:
        raise RuntimeError(f"minterpolate failed: {result.stderr.decode().strip()}")
    outputs = np.frombuffer(result.stdout, dtype=np.uint8)
    outputs = outputs.reshape(-1, height, width).astype(np.int64)
    needed = factor * (len(frames) - 2) + 1
    if outputs.shape[0] < needed:
        raise RuntimeError(f"minterpolate gave {outputs.shape[0]} frames, {needed} needed")
    for n, frame in enumerate(frames[:-1]):
        if factor * n >= outputs.shape[0]:
            break
        if not np.array_equal(outputs[factor * n], luma8(frame.luma)):
            raise RuntimeError(f"minterpolate output {factor * n} is not input {n}")
    return outputs


# ============================================================================
# One clip
# ============================================================================
class ClipResult:
    def __init__(self, name, camera):
        self.name = name
        self.camera = camera
        self.hits = 0
        self.scored = 0
        self.frame_psnr = []
        self.model_error = [0.0, 0]
        self.mi_error = [0.0, 0]
        self.mi_frame_psnr = []
        self.true_error = [0.0, 0]
        self.true_frame_psnr = []
        self.diagnosis = None
        self.problems = []
        self.log = []
        self.seconds = 0.0


def measure_clip(path, config, work, diagnose=False):
    scene = read_entry(path)
    renderer = renderer_for(scene, work)
    steps = renderer.steps()
    frames = [renderer.frame(PHASE_ONE * n) for n in range(scene.frames)]
    factor = PHASE_ONE // math.gcd(PHASE_ONE, *scene.phases)
    # minterpolate stops before the last input frame, so it is given the
    # next frame of the scene as well
    following = renderer.frame(PHASE_ONE * scene.frames)
    mi_out = run_minterpolate(frames + [following], factor, work, scene.name)
    result = ClipResult(scene.name, scene.supersample > 0)
    if diagnose:
        result.diagnosis = Diagnosis()

    previous = None
    for n in range(scene.frames - 1):
        frame_a, frame_b = frames[n], frames[n + 1]
        quarter_a, quarter_b = quarter(frame_a.luma), quarter(frame_b.luma)
        for k in scene.phases:
            estimate = coarse_estimate(quarter_a, quarter_b, k, config.search_x,
                                       config.search_y, config.thresh, config.penalty,
                                       config.seed, prev_final=previous,
                                       kind_penalties=config.kind_penalties())
            previous = estimate["final"]
            vectors, fetch, fade = motion(frame_a.luma, frame_b.luma, k, previous, config)
            output = interpolate(frame_a, frame_b, k,
                                 Motion(scene.width, scene.height, vectors[..., 0],
                                        vectors[..., 1], fetch, fade))
            if n < scene.warmup:
                continue

            truth = Truth(renderer, steps, n, k)
            hit = np.all(vectors == truth.vectors, axis=-1) & truth.scored
            result.hits += int(hit.sum())
            result.scored += int(truth.scored.sum())

            error, count = squared_error(output.luma, truth.frame.luma, truth.matched)
            result.model_error[0] += error
            result.model_error[1] += count
            result.frame_psnr.append(psnr(error, count, 1023))

            # true vectors through the same arithmetic, for reference
            ideal = interpolate(frame_a, frame_b, k,
                                Motion(scene.width, scene.height, truth.vectors[..., 0],
                                       truth.vectors[..., 1]))
            error, count = squared_error(ideal.luma, truth.frame.luma, truth.matched)
            result.true_error[0] += error
            result.true_error[1] += count
            result.true_frame_psnr.append(psnr(error, count, 1023))

            if diagnose:
                raw = refine(frame_a.luma, frame_b.luma, k, previous, config.search_x,
                             config.search_y, config.k_weight, config.center)[0]
                if not np.array_equal(median(raw), vectors):
                    result.problems.append(f"{scene.name} n {n} k {k}: median of the "
                                           "refinement differs from the motion path")
                result.diagnosis.add_vectors(truth, previous, raw, vectors, truth.layers,
                                             scene.width, scene.height)
                result.diagnosis.add_fit(frame_a.luma, truth)
                result.diagnosis.add_blocks(quarter_a, quarter_b, truth, previous, config)

            mi_frame = mi_out[factor * n + k * factor // PHASE_ONE]
            error, count = squared_error(mi_frame, luma8(truth.frame.luma), truth.matched)
            result.mi_error[0] += error
            result.mi_error[1] += count
            result.mi_frame_psnr.append(psnr(error, count, 255))
            result.log.append(f"{scene.name} n {n} k {k:2d} G {estimate['global_vec']} "
                              f"vectors {hit.sum()}/{truth.scored.sum()} "
                              f"psnr {result.frame_psnr[-1]:.2f} minterpolate "
                              f"{result.mi_frame_psnr[-1]:.2f}\n")
    return result


def report(result):
    name = result.name
    for problem in result.problems:
        tally.fail(problem)
    if result.scored == 0:
        tally.fail(f"{name}: no scored pixel")
        return
    outcome = SUMMARY[result.camera]
    outcome["clips"] += 1
    share = result.hits / result.scored
    tally.note(f"{name}: true vectors {100 * share:.2f}% of {result.scored} pixels, "
               f"target {100 * TARGET_VECTORS:.0f}%")
    outcome["vectors"] += tally.check(
        share >= TARGET_VECTORS,
        f"{name}: true vectors {100 * share:.2f}% below {100 * TARGET_VECTORS:.0f}%")

    worst = min(result.frame_psnr)
    tally.note(f"{name}: PSNR worst frame {worst:.2f} dB, target {TARGET_PSNR:.0f} dB")
    outcome["psnr"] += tally.check(
        worst >= TARGET_PSNR, f"{name}: worst frame {worst:.2f} dB below {TARGET_PSNR:.0f} dB")

    model = psnr(*result.model_error, 1023)
    reference = psnr(*result.mi_error, 255)
    tally.note(f"{name}: PSNR with true vectors {psnr(*result.true_error, 1023):.2f} dB, "
               f"worst frame {min(result.true_frame_psnr):.2f} dB (reference, not a target)")
    tally.note(f"{name}: PSNR {model:.2f} dB, minterpolate {reference:.2f} dB, "
               f"target at least {reference - TARGET_MARGIN:.2f} dB")
    outcome["minterpolate"] += tally.check(
        model >= reference - TARGET_MARGIN,
        f"{name}: {model:.2f} dB more than {TARGET_MARGIN:.0f} dB below "
        f"minterpolate {reference:.2f} dB")
    if result.diagnosis:
        report_diagnosis(name, result.diagnosis)


def report_diagnosis(name, diagnosis):
    def share(count):
        return f"{100 * count / diagnosis.scored:.2f}%"

    tally.note(f"{name}: coarse vector within {REFINE_REACH} of the true vector "
               f"{share(diagnosis.reach)}, refinement true {share(diagnosis.refined)}, "
               f"median true {share(diagnosis.filtered)}")
    lost = diagnosis.lost
    tally.note(f"{name}: misses {diagnosis.scored - diagnosis.filtered}, coarse out of reach "
               f"{lost['coarse']}, refinement {lost['refinement']}, median {lost['median']}, "
               f"within {NEAR} pixels of a layer edge {diagnosis.near_layer}, "
               f"an end within {NEAR} pixels of the border {diagnosis.near_border}")
    if diagnosis.blocks:
        medians = {key: int(np.median(values)) for key, values in diagnosis.sad.items()}
        tally.note(f"{name}: {diagnosis.blocks} blocks out of reach, {diagnosis.zero_blocks} "
                   f"of them zero, median SAD {medians['chosen']} chosen, {medians['true']} "
                   f"near the true motion, {medians['best']} best in the range")
    fit = psnr(*diagnosis.fit_error, 1023)
    fit_text = "exact" if fit > EXACT_PSNR else f"{fit:.2f} dB"
    tally.note(f"{name}: truth from A by a fitted 6x6 filter {fit_text}, centre off the true "
               f"end by at most {diagnosis.fit_offset:.3f} pixels")


def measure_entry(task):
    """Runs in a worker. A clip that cannot run comes back as its error text."""
    path, config, work, diagnose = task
    start = time.time()
    try:
        result = measure_clip(path, config, work, diagnose)
    except Exception:
        return path, None, traceback.format_exc()
    result.seconds = time.time() - start
    return path, result, None


def main():
    parser = argparse.ArgumentParser(description="Picture quality of the motion model.")
    parser.add_argument("--short", action="store_true", help="only the clips marked short")
    parser.add_argument("--work", default=os.path.join(os.environ.get("BUILD_ROOT", "build"),
                                                        "quality"))
    parser.add_argument("--diagnose", action="store_true",
                        help="also split the misses by stage and fit the truth from A")
    parser.add_argument("--jobs", type=int, default=None,
                        help="clips measured at once, 2 by default and 1 with --short")
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="register value instead of the listed one")
    parser.add_argument("entries", nargs="*", help="clip entries, all quality clips if none")
    options = parser.parse_args()

    registers = dict(REGISTERS)
    for setting in options.set:
        name, _, value = setting.partition("=")
        if name not in registers:
            parser.error(f"{name} is not a motion register")
        registers[name] = int(value, 0)

    entries = options.entries or sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases",
                                                                "quality_*.clip")))
    config = MotionConfig.from_registers(registers)
    os.makedirs(options.work, exist_ok=True)
    tally.note("registers " + " ".join(f"{name}={value:#010x}"
                                       for name, value in registers.items()))

    tasks = []
    for path in entries:
        try:
            if options.short and not read_entry(path).short:
                continue
        except Exception as error:
            tally.fail(f"{os.path.basename(path)} cannot run: {error}")
            continue
        tasks.append((path, config, options.work, options.diagnose))
    if not tasks and not tally.failed:
        tally.fail("no clip entry found")

    # The short test keeps to one process, because make test already runs
    # its tests side by side.
    jobs = options.jobs or (1 if options.short else 2)
    pool = None
    if jobs > 1 and len(tasks) > 1:
        pool = ProcessPoolExecutor(min(jobs, len(tasks)),
                                   mp_context=multiprocessing.get_context("fork"))
        outcomes = pool.map(measure_entry, tasks)
    else:
        outcomes = map(measure_entry, tasks)
    done = 0
    with open(os.path.join(options.work, "frames.log"), "w") as log:
        try:
            for path, result, error in outcomes:
                if result is None:
                    print(error)
                    tally.fail(f"{os.path.basename(path)} cannot run: "
                               f"{error.strip().splitlines()[-1]}")
                else:
                    log.writelines(result.log)
                    tally.note(f"{result.name}: measured in {result.seconds:.0f} s")
                    report(result)
                done += 1
        except Exception as error:
            traceback.print_exc(file=sys.stdout)
            for path, *_ in tasks[done:]:
                tally.fail(f"{os.path.basename(path)} cannot run: {error}")
        finally:
            if pool:
                pool.shutdown(cancel_futures=True)

    for camera, label in ((False, "point-rendered"), (True, "camera-like")):
        outcome = SUMMARY[camera]
        if outcome["clips"] and not options.short:
            tally.note(f"{label} clips: {outcome['clips']}, true vectors met on "
                       f"{outcome['vectors']}, {TARGET_PSNR:.0f} dB on {outcome['psnr']}, "
                       f"minterpolate less {TARGET_MARGIN:.0f} dB on "
                       f"{outcome['minterpolate']}")
    sys.exit(tally.finish())


if __name__ == "__main__":
    main()
