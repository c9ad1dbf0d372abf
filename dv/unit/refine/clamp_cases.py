# ============================================================================
# clamp_cases.py : refinement cases where clamps move neighbours of L
# ============================================================================

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import motion  # noqa: E402


# ============================================================================
# Settings
# ============================================================================
# Boundary cases alternate two coarse vectors (quarter pixels) block by block
# under one pan. Limit cases pan the left half of the picture one way and the
# right half the other, with coarse vectors at and just inside the range
# limits.
BOUNDARY = {
    #  name                   k   K   center  pan       even block  odd block   checks
    "clamp_boundary_k8":    (8,  13, 0,      (-7, 0),  (0, 0),     (-8, 0),    ("outside_x", "edge_x",
                                                                                "example")),
    "clamp_boundary_k7":    (7,  3,  1,      (-7, 0),  (0, 0),     (-8, 0),    ("outside_x", "edge_x",
                                                                                "example")),
    "clamp_boundary_y":     (11, 20, 1,      (0, 7),   (0, 0),     (0, 8),     ("outside_y", "edge_y")),
    "clamp_boundary_xy":    (5,  40, 0,      (7, -7),  (0, 0),     (8, -8),    ("outside_xy", "edge_x",
                                                                                "edge_y")),
}

LIMIT = {
    #  name                   k   K   center  height  left pan     right pan      checks
    "clamp_limit_x":        (7,  13, 1,      32,     (128, 0),    (-128, 0),     ("limit_x",)),
    "clamp_limit_y":        (9,  13, 0,      96,     (0, 64),     (0, -64),      ("limit_y",)),
    "clamp_limit_xy":       (8,  64, 1,      96,     (128, 64),   (-128, -64),   ("limit_x", "limit_y")),
}

CASES = list(BOUNDARY) + list(LIMIT)


# ============================================================================
# Pictures
# ============================================================================
def split_pan(cases, ya, left, right):
    """B panned by left over the left half of the picture and by right over
    the right half."""
    width = ya.shape[1]
    yb = cases.shifted(ya, *left)
    yb[:, width // 2:] = cases.shifted(ya, *right)[:, width // 2:]
    return yb


# ============================================================================
# Situation checks
# ============================================================================
def situations(case, ya, yb, field):
    """Which of the situations of the case the model's answer contains."""
    width, height = case["width"], case["height"]
    vec, _, _ = motion.refine(ya, yb, case["k"], field, case["search_x"], case["search_y"],
                              case["k_weight"], bool(case["center"]))
    limit = motion.full_range(case["search_x"], case["search_y"])
    bx, by, _, _ = motion.block_neighbours(width, height)
    coarse = 2 * field[by, bx, :2]
    low = np.maximum(coarse - 8, -np.array(limit))
    high = np.minimum(coarse + 8, np.array(limit))

    # L of every pixel that takes it from its left neighbour
    x = np.arange(width)
    follows = (x % (width // 4)) != 0
    left = np.zeros_like(vec)
    left[:, 1:] = vec[:, :-1]
    boundary = follows & (x % 8 == 0)

    found = set()
    outside = (left < low) | (left > high)
    edge = (left == low) | (left == high)
    for axis, name in enumerate("xy"):
        if (outside[..., axis] & boundary).any():
            found.add(f"outside_{name}")
        if (edge[..., axis] & follows).any():
            found.add(f"edge_{name}")
        at_top = (left[..., axis] == limit[axis]) & (high[..., axis] == limit[axis]) & follows
        at_bottom = (left[..., axis] == -limit[axis]) & (low[..., axis] == -limit[axis]) & follows
        if at_top.any() and at_bottom.any():
            found.add(f"limit_{name}")
    if (outside[..., 0] & outside[..., 1] & boundary).any():
        found.add("outside_xy")

    # L = (-7, 0) entering a block whose box is [-24, -8] in x
    example = (left[..., 0] == -7) & (left[..., 1] == 0) & (low[..., 0] == -24) & (high[..., 0] == -8)
    if (example & boundary).any():
        found.add("example")
    return found


# ============================================================================
# Cases
# ============================================================================
def case_clamp(name, cases):
    rng = np.random.default_rng(300 + CASES.index(name))
    if name in BOUNDARY:
        k, weight, center, pan, even, odd, checks = BOUNDARY[name]
        width, height = 256, 32
        ya = cases.texture(rng, height, width, smooth=1)
        yb = cases.shifted(ya, *pan)
        field = cases.uniform_field(height, width, *even)
        field[:, 1::2, 0] = odd[0]
        field[:, 1::2, 1] = odd[1]
    else:
        k, weight, center, height, left, right, checks = LIMIT[name]
        width = 512
        ya = cases.texture(rng, height, width, smooth=1)
        yb = split_pan(cases, ya, left, right)
        # quarter vectors at the limit and four full pixels inside it, block by block
        field = cases.uniform_field(height, width, 0, 0)
        half = field.shape[1] // 2
        for axis in range(2):
            field[:, :half, axis] = left[axis] // 2
            field[:, half:, axis] = right[axis] // 2
            field[:, 1::2, axis] -= np.sign(field[:, 1::2, axis]) * 2
    case = cases.base(width, height, k, k_weight=weight, center=center)

    # The case is only worth running when the situation really occurs.
    missing = set(checks) - situations(case, ya, yb, field)
    if missing:
        raise SystemExit(f"{name}: the model's vectors never show {', '.join(sorted(missing))}")
    return case, ya, yb, field
