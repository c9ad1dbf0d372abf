# ============================================================================
# clip_fields.py : median and occlusion frames from the quality clips
# ============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "refine"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import motion  # noqa: E402
from clip_cases import clip_pair  # noqa: E402

# Median case and the refinement cases whose pairs it carries
MEDIAN_CASES = {
    "clip_pan": ["clip_pan"],
    "clip_cross": ["clip_cross"],
}


def clip_frames(name, frame):
    """One frame per pair, with the refined field of the model and the
    occlusion and fade settings of the quality measurement."""
    frames = []
    for pair in MEDIAN_CASES[name]:
        ya, yb, field, k, config = clip_pair(pair)
        height, width = ya.shape
        vec, bme, reliable = motion.refine(ya, yb, k, field, config.search_x, config.search_y,
                                           config.k_weight, config.center)
        settings = dict(occ_bme=config.occ_bme, occ_div=config.occ_div,
                        fade_bme=config.fade_bme, fade_shift=config.fade_shift,
                        fade_unreliable=config.fade_unreliable)
        frames.append(frame(width, height, field=(vec, bme, np.asarray(reliable)),
                            occ=settings, k=k))
    return frames
