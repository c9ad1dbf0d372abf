# ============================================================================
# clip_cases.py : refinement cases from the quality clips
# ============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "quality"))

import motion  # noqa: E402
from scenes import PHASE_ONE, quality_clip, read_entry, entry_path  # noqa: E402

# Register values of the quality measurement
QUALITY_REGISTERS = {
    "SEARCH":      0x00400080,
    "COARSE_CTRL": 0x00100200,
    "COARSE_SEED": 0x00000001,
    "REFINE_CTRL": 0x0000010D,
    "OCC_CTRL":    0x00040800,
    "FADE_CTRL":   0x00061000,
}

# Entry and input pair of every case, the pair after the measurement's warm-up
CLIP_CASES = {
    "clip_pan":   ("quality_short_pan_7_m3", 4),
    "clip_cross": ("quality_short_cross", 4),
}


def texture_folder():
    build = os.environ.get("BUILD_ROOT", os.path.join(HERE, "..", "..", "..", "build"))
    return os.path.join(build, "unit_clip_textures")


def clip_pair(name):
    """Luma of A and B, the final coarse field and the phase of one case.
    The coarse fields are chained from the first pair at the entry's first
    phase, as the quality measurement chains them."""
    entry, pair = CLIP_CASES[name]
    scene = read_entry(entry_path(entry))
    frames = quality_clip(entry, texture_folder())
    config = motion.MotionConfig.from_registers(QUALITY_REGISTERS)
    k = scene.phases[0]
    if not 0 < k < PHASE_ONE:
        raise ValueError(f"{entry}: phase {k} is not interpolated")

    previous = None
    for index in range(pair + 1):
        estimate = motion.coarse_estimate(
            motion.quarter(frames[index].luma), motion.quarter(frames[index + 1].luma), k,
            config.search_x, config.search_y, config.thresh, config.penalty, config.seed,
            prev_final=previous)
        previous = estimate["final"]
    ya = np.asarray(frames[pair].luma, dtype=np.int64)
    yb = np.asarray(frames[pair + 1].luma, dtype=np.int64)
    return ya, yb, previous, k, config


def case_clip(name, base):
    ya, yb, field, k, config = clip_pair(name)
    height, width = ya.shape
    case = base(width, height, k, search_x=config.search_x, search_y=config.search_y,
                k_weight=config.k_weight, center=int(config.center))
    return case, ya, yb, field
