#!/usr/bin/env python3
# ============================================================================
# tune.py : COARSE_PENALTY sweep on the tuning clips
# ============================================================================

import argparse
import glob
import itertools
import multiprocessing
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, HERE)

from motion import MotionConfig, coarse_estimate, motion, quarter  # noqa: E402
from quality import REGISTERS, Truth  # noqa: E402
from scenes import PHASE_ONE, Renderer, read_entry  # noqa: E402

FIELDS = ("spatial", "temporal", "zero", "global")
FIELD_SHIFT = {"spatial": 0, "temporal": 8, "zero": 16, "global": 24}


# ============================================================================
# Clips
# ============================================================================
class Clip:
    """Frames, quarter copies and the scored truth of every output frame."""

    def __init__(self, path, work):
        scene = read_entry(path)
        renderer = Renderer(scene, work)
        steps = renderer.steps()
        self.name = scene.name
        self.phases = scene.phases
        self.frames = [renderer.frame(PHASE_ONE * n).luma for n in range(scene.frames)]
        self.quarters = [quarter(luma) for luma in self.frames]
        self.truth = {}
        for n in range(scene.warmup, scene.frames - 1):
            for k in scene.phases:
                truth = Truth(renderer, steps, n, k)
                self.truth[(n, k)] = (truth.vectors, truth.scored)

    def hits(self, config):
        """True vectors after the median, and scored pixels, over the clip."""
        hits = scored = 0
        previous = None
        for n in range(len(self.frames) - 1):
            for k in self.phases:
                estimate = coarse_estimate(self.quarters[n], self.quarters[n + 1], k,
                                           config.search_x, config.search_y, config.thresh,
                                           config.penalty, config.seed, prev_final=previous,
                                           kind_penalties=config.kind_penalties())
                previous = estimate["final"]
                if (n, k) not in self.truth:
                    continue
                vectors = motion(self.frames[n], self.frames[n + 1], k, previous, config)[0]
                true_vectors, mask = self.truth[(n, k)]
                hits += int((np.all(vectors == true_vectors, axis=-1) & mask).sum())
                scored += int(mask.sum())
        return hits, scored


# Each worker loads every clip once, after the parent has rendered the
# textures, so that no two processes write one texture file.
CLIPS = {}


def load(paths, work):
    for path in paths:
        clip = Clip(path, work)
        CLIPS[clip.name] = clip


def measure(task):
    name, word, registers = task
    config = MotionConfig.from_registers({**registers, "COARSE_PENALTY": word})
    return name, word, CLIPS[name].hits(config)


# ============================================================================
# Sweep
# ============================================================================
def values(text):
    result = [int(value, 0) for value in text.split(",")]
    if any(not 0 <= value <= 255 for value in result):
        raise argparse.ArgumentTypeError(f"{text}: every penalty is 0 to 255")
    return result


def penalty_word(spatial, temporal, zero, glob):
    return (spatial << FIELD_SHIFT["spatial"] | temporal << FIELD_SHIFT["temporal"]
            | zero << FIELD_SHIFT["zero"] | glob << FIELD_SHIFT["global"])


def main():
    parser = argparse.ArgumentParser(description="Sweep COARSE_PENALTY on the tuning clips "
                                     "and print the true-vector share of each setting.")
    for name in FIELDS:
        parser.add_argument(f"--{name}", type=values, default=[0],
                            help=f"comma-separated {name.upper()} values")
    parser.add_argument("--set", action="append", default=[], metavar="NAME=VALUE",
                        help="register value instead of the quality run's")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--work", default=os.path.join(os.environ.get("BUILD_ROOT", "build"),
                                                        "tune"))
    parser.add_argument("entries", nargs="*", help="clip entries, all tuning clips if none")
    options = parser.parse_args()

    registers = dict(REGISTERS)
    for setting in options.set:
        name, _, value = setting.partition("=")
        if name not in registers:
            parser.error(f"{name} is not a motion register")
        registers[name] = int(value, 0)
    entries = options.entries or sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases",
                                                                "tune_*.clip")))
    if not entries:
        parser.error("no tuning clip found")
    if any(os.path.basename(path).startswith("quality_") for path in entries):
        parser.error("the measured quality clips are not used for tuning")

    os.makedirs(options.work, exist_ok=True)
    start = time.time()
    load(entries, options.work)
    names = list(CLIPS)
    words = [penalty_word(*setting) for setting in itertools.product(
        options.spatial, options.temporal, options.zero, getattr(options, "global"))]
    tasks = [(name, word, registers) for word in words for name in names]
    with multiprocessing.Pool(options.jobs, initializer=load,
                              initargs=(entries, options.work)) as pool:
        results = pool.map(measure, tasks, chunksize=1)

    # one line per setting, worst clip first in the ranking
    counts = {(name, word): hits for name, word, hits in results}
    print(" ".join(f"{name}={value:#010x}" for name, value in registers.items()
                   if name != "COARSE_PENALTY"))
    print(f"{'SPATIAL':>7} {'TEMPORAL':>8} {'ZERO':>4} {'GLOBAL':>6}  {'lowest':>7} "
          f"{'mean':>7}  " + " ".join(f"{name[5:]:>12}" for name in names))
    rows = []
    for word in words:
        shares = [counts[(name, word)][0] / counts[(name, word)][1] for name in names]
        rows.append((min(shares), float(np.mean(shares)), word, shares))
    for lowest, mean, word, shares in sorted(rows, key=lambda row: (-row[0], -row[1])):
        fields = [word >> FIELD_SHIFT[name] & 0xFF for name in FIELDS]
        print(f"{fields[0]:7d} {fields[1]:8d} {fields[2]:4d} {fields[3]:6d}  "
              f"{100 * lowest:6.2f}% {100 * mean:6.2f}%  "
              + " ".join(f"{100 * share:11.2f}%" for share in shares))
    print(f"{len(words)} settings on {len(names)} clips in {time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
