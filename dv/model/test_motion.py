#!/usr/bin/env python3
# ============================================================================
# test_motion.py : motion model against hand values and plain loops
# ============================================================================

import sys

import numpy as np

from checklib import Tally
from interp import Motion, interpolate
from motion import (COARSE_PENALTY_RESET, CoarseMatcher, MotionConfig, a_shift,
                    block_neighbours, coarse_estimate, divergence, field_from_words,
                    field_words, global_vector, median, motion, occlusion, paper_scene,
                    quarter, random_states, random_updates, refine, FETCH_BIDIRECTIONAL,
                    FETCH_NEXT, FETCH_PREVIOUS, PAPER_HEIGHT, PAPER_SCALE, PAPER_WIDTH)
from video import Frame

tally = Tally("test_motion")


def equal(name, result, expected):
    result = np.asarray(result).tolist()
    expected = np.asarray(expected).tolist()
    return tally.check(result == expected, f"{name} is {result}, expected {expected}")


# ============================================================================
# Plain per-block and per-pixel loops
# ============================================================================
def sample(picture, x, y):
    height, width = picture.shape
    return int(picture[min(max(y, 0), height - 1), min(max(x, 0), width - 1)])


def clamp(value, low, high):
    return min(max(value, low), high)


def loop_sad(qa, qb, k, bx, by, ux, uy, bad_a, bad_b):
    height = qa.shape[0]
    fx, fy = (k * ux) >> 4, (k * uy) >> 4
    for j in range(4):
        if clamp(4 * by + j - fy, 0, height - 1) in bad_a:
            return 4095
        if clamp(4 * by + j + uy - fy, 0, height - 1) in bad_b:
            return 4095
    total = 0
    for j in range(4):
        for i in range(4):
            total += abs(sample(qa, 4 * bx + i - fx, 4 * by + j - fy)
                         - sample(qb, 4 * bx + i + ux - fx, 4 * by + j + uy - fy))
    return total


def loop_coarse(qa, qb, k, search_x, search_y, thresh, penalty, seed, prev, bad_a, bad_b,
                kinds):
    table = (-3, -2, -1, 0, 0, 1, 2, 3)
    kind_of = ("zero", "global", "temporal", "temporal", "spatial", None, None, "spatial")
    blocks_h, blocks_w = qa.shape[0] // 4, qa.shape[1] // 4
    rx, ry = min(search_x, 128) >> 1, min(search_y, 64) >> 1
    state = seed & 0xFFFFFFFF or 1
    if prev is not None:
        xs = sorted(int(v) for v in prev[..., 0].ravel())
        ys = sorted(int(v) for v in prev[..., 1].ravel())
        rank = (blocks_w * blocks_h - 1) // 2
        g = (xs[rank], ys[rank])
    else:
        g = (0, 0)

    def get(field, bx, by):
        if field is None or not (0 <= bx < blocks_w and 0 <= by < blocks_h):
            return (0, 0)
        return (int(field[by, bx, 0]), int(field[by, bx, 1]))

    fields = []
    for second in (False, True):
        out = np.zeros((blocks_h, blocks_w, 3), dtype=np.int64)
        rows = range(blocks_h - 1, -1, -1) if second else range(blocks_h)
        for by in rows:
            columns = range(blocks_w - 1, -1, -1) if second else range(blocks_w)
            for bx in columns:
                state ^= (state << 13) & 0xFFFFFFFF
                state ^= state >> 17
                state ^= (state << 5) & 0xFFFFFFFF
                d1 = (table[state & 7], table[(state >> 3) & 7])
                d2 = (table[(state >> 6) & 7], table[(state >> 9) & 7])
                if second:
                    pass1 = fields[0]
                    t1, t2 = get(pass1, bx, by), get(pass1, bx - 1, by - 1)
                    s2, s1 = get(out, bx - 1, by + 1), get(out, bx + 1, by)
                else:
                    t1, t2 = get(prev, bx, by), get(prev, bx + 1, by + 1)
                    s2, s1 = get(out, bx + 1, by - 1), get(out, bx - 1, by)
                candidates = [(0, 0), g, t1, t2, s2, (s1[0] + d1[0], s1[1] + d1[1]),
                              (s1[0] + d2[0], s1[1] + d2[1]), s1]
                best = None
                for order, (ux, uy) in enumerate(candidates):
                    ux, uy = clamp(ux, -rx, rx), clamp(uy, -ry, ry)
                    cost = loop_sad(qa, qb, k, bx, by, ux, uy, bad_a, bad_b)
                    extra = penalty if kind_of[order] is None else kinds[kind_of[order]]
                    cost = min(cost + extra, 4095)
                    if best is None or cost < best[0]:
                        best = (cost, ux, uy)
                out[by, bx] = (best[1], best[2], int(best[0] <= thresh))
        fields.append(out)
    return fields


def loop_refine(ya, yb, k, field, search_x, search_y, K, center):
    height, width = ya.shape
    sx, sy = min(search_x, 128), min(search_y, 64)
    quincunx = [(-1, 0), (1, 0), (-2, -1), (0, -1), (2, -1), (-2, 1), (0, 1), (2, 1)]
    blocks_h, blocks_w = field.shape[:2]
    vec = np.zeros((height, width, 2), dtype=np.int64)
    bme = np.zeros((height, width), dtype=np.int64)
    segment = width // 4
    for y in range(height):
        for x in range(width):
            bx, by = x // 8, y // 8
            hx = bx - 1 if x % 8 < 4 else bx + 1
            vy = by - 1 if y % 8 < 4 else by + 1
            hx = hx if 0 <= hx < blocks_w else bx
            vy = vy if 0 <= vy < blocks_h else by
            c = (2 * int(field[by, bx, 0]), 2 * int(field[by, bx, 1]))
            h = (2 * int(field[by, hx, 0]), 2 * int(field[by, hx, 1]))
            v = (2 * int(field[vy, bx, 0]), 2 * int(field[vy, bx, 1]))
            left = c if x % segment == 0 else tuple(vec[y, x - 1])
            candidates = [(left[0] + i % 3 - 1, left[1] + i // 3 - 1) for i in range(9)]
            candidates += [c, h, v]
            best = None
            for index, (ux, uy) in enumerate(candidates):
                ux = clamp(ux, max(c[0] - 8, -sx), min(c[0] + 8, sx))
                uy = clamp(uy, max(c[1] - 8, -sy), min(c[1] + 8, sy))
                fx, fy = (k * ux) >> 4, (k * uy) >> 4
                error = sum(abs(sample(ya, x - fx + dx, y - fy + dy)
                                - sample(yb, x + ux - fx + dx, y + uy - fy + dy))
                            for dx, dy in quincunx)
                px, py = c if center else (0, 0)
                weighted = error * (256 + K * ((ux - px) ** 2 + (uy - py) ** 2))
                key = (weighted, ux * ux + uy * uy, index)
                if best is None or key < best[0]:
                    best = (key, ux, uy, error)
            vec[y, x] = best[1:3]
            bme[y, x] = best[3]
    return vec, bme


# ============================================================================
# Arithmetic, quarter copy and field words
# ============================================================================
def test_shift():
    for k, u, expected in [(5, -3, -1), (5, 3, 0), (16, -7, -7), (8, -1, -1), (8, 7, 3),
                           (0, -64, 0), (15, 64, 60), (1, -1, -1)]:
        equal(f"f({u}) at k = {k}", int(a_shift(k, u)), expected)


def test_quarter():
    luma = np.array([[1023, 1023, 100, 101, 0, 0],
                     [1023, 1023, 102, 103, 0, 7]])
    equal("quarter of 2x6", quarter(luma), [[255, 25, 0]])
    luma[1, 5] = 8
    equal("quarter rounding", quarter(luma)[0, 2], 1)


def test_field_words():
    field = np.array([[[-1, -1, 1], [64, -32, 0], [-64, 32, 1], [0, 0, 0]]])
    words = field_words(field)
    equal("field words", words, [[0xFFFF, 0x6040, 0xA0C0, 0x0000]])
    tally.check(words.dtype == np.uint16, f"field words are {words.dtype}")
    equal("words round trip", field_from_words(words), field)
    generator = np.random.default_rng(5)
    words = generator.integers(0, 1 << 16, (6, 9)).astype(np.uint16)
    equal("random words round trip", field_words(field_from_words(words)), words)


# ============================================================================
# Coarse rules
# ============================================================================
def test_random_sequence():
    equal("xorshift from 1", random_states(1, 3), [270369, 67634689, 2647435461])
    equal("seed 0 is taken as 1", random_states(0, 2), [270369, 67634689])
    d1, d2 = random_updates(random_states(1, 1))
    equal("D1 of 0x42021", d1[0], [-2, 0])
    equal("D2 of 0x42021", d2[0], [-3, -3])


def test_global_median():
    field = np.array([[[5, 0, 1], [-1, 7, 0]], [[3, -2, 1], [2, 1, 1]]])
    equal("lower median of four", global_vector(field), (2, 0))
    equal("no previous field", global_vector(None), (0, 0))
    odd = np.array([[[4, 1, 0], [9, -3, 0], [-6, 2, 0]]])
    equal("median of three", global_vector(odd), (4, 1))


def test_edge_replication():
    ramp = np.tile(np.arange(16), (8, 1))
    matcher = CoarseMatcher(ramp, ramp, 0, 8, 4, (), ())
    sad = matcher.sad(np.array([0, 3]), np.array([0, 1]),
                      np.array([[[-4, 0], [4, 0], [0, 3]], [[-4, 0], [4, 0], [0, -4]]]))
    # left edge reads column 0, right edge reads column 15
    equal("SAD at the picture edges", sad, [[24, 64, 0], [64, 24, 0]])


def stripe_pictures(height, width, step_y):
    """Horizontal stripes moving down by step_y quarter lines, equal along x."""
    generator = np.random.default_rng(11)
    rows = generator.integers(0, 256, height + 16)
    # flat bottom block row, so a downward match also holds where B is clamped
    rows[height + 4:] = rows[height + 4]
    qa = np.repeat(rows[8:8 + height, None], width, axis=1)
    qb = np.repeat(rows[8 - step_y:8 - step_y + height, None], width, axis=1)
    return qa, qb


def test_candidate_order():
    qa, qb = stripe_pictures(16, 16, 2)
    prev = np.zeros((4, 4, 3), dtype=np.int64)
    prev[..., 1] = 2
    prev[..., 0] = np.where(np.arange(16).reshape(4, 4) % 2 == 0, 4, -6)

    # every vector with y = 2 ties, G comes first and is the lower median
    result = coarse_estimate(qa, qb, 0, 32, 16, 0, 0, 1, prev_final=prev)
    equal("global vector", result["global_vec"], (-6, 2))
    equal("pass 1 takes G on ties", np.unique(result["pass1"][..., 0]), [-6])
    equal("pass 2 takes G on ties", np.unique(result["final"][..., 0]), [-6])
    equal("zero cost is reliable at THRESH 0", np.unique(result["final"][..., 2]), [1])

    result = coarse_estimate(qa, qb, 0, 32, 16, 4095, 0, 1)
    equal("no previous field, global vector", result["global_vec"], (0, 0))


def test_clamping():
    qa, qb = stripe_pictures(16, 16, 3)
    prev = np.zeros((4, 4, 3), dtype=np.int64)
    prev[..., 0] = 20
    prev[..., 1] = 9

    # G of (20, 9) is clamped to (rx, ry) = (2, 3), which matches
    result = coarse_estimate(qa, qb, 0, 4, 6, 0, 0, 1, prev_final=prev)
    equal("clamped G wins", np.unique(result["final"][..., 1]), [3])
    tally.check(np.all(np.abs(result["final"][..., 0]) <= 2), "x within the range")
    equal("G itself is not clamped", result["global_vec"], (20, 9))

    # odd SEARCH values are halved down
    result = coarse_estimate(qa, qb, 0, 5, 7, 0, 0, 1, prev_final=prev)
    equal("SEARCH 5 x 7 gives (2, 3)", result["final"][1, 1, :2], [2, 3])

    # over-range SEARCH is taken as 128 x 64, columns moved right by 64
    generator = np.random.default_rng(12)
    columns = generator.integers(0, 256, 400)
    qa = np.tile(columns[100:260], (8, 1))
    qb = np.tile(columns[36:196], (8, 1))
    prev = np.zeros((2, 40, 3), dtype=np.int64)
    prev[..., 0], prev[..., 1] = 180, 81
    result = coarse_estimate(qa, qb, 0, 255, 127, 0, 0, 1, prev_final=prev)
    equal("SEARCH 255 x 127 gives (64, 32)", result["pass1"][0, 2, :2], [64, 32])


def test_penalty_and_threshold():
    # flat pictures, every candidate costs zero, so the zero vector wins
    flat = np.full((8, 8), 50)
    result = coarse_estimate(flat, flat, 8, 128, 64, 0, 255, 9)
    equal("flat picture", result["final"], np.tile([0, 0, 1], (2, 2, 1)))

    # one bad A line makes every candidate 4095 in block row 0
    result = coarse_estimate(flat, flat, 8, 128, 0, 4094, 255, 9, bad_a={2})
    equal("unmatched row, vectors", result["final"][..., :2], np.zeros((2, 2, 2)))
    equal("unmatched row, reliable", result["final"][..., 2], [[0, 0], [1, 1]])
    result = coarse_estimate(flat, flat, 8, 128, 0, 4095, 255, 9, bad_b={7})
    equal("4095 is reliable at THRESH 4095", result["final"][..., 2], [[1, 1], [1, 1]])

    # lines are clamped into the picture before they are tested
    flat = np.full((8, 16), 50)
    matcher = CoarseMatcher(flat, flat, 16, 8, 32, {0}, ())
    sad = matcher.sad(np.array([1]), np.array([1]), np.array([[[0, 3], [0, 4], [0, 20]]]))
    equal("A lines at k = 16", sad, [[0, 4095, 4095]])
    matcher = CoarseMatcher(flat, flat, 0, 8, 32, (), {7})
    sad = matcher.sad(np.array([1]), np.array([0]), np.array([[[0, 3], [0, 4], [0, 30]]]))
    equal("B lines at k = 0", sad, [[0, 4095, 4095]])

    # SAD equal to THRESH is reliable, one above is not
    qa = np.zeros((4, 4), dtype=np.int64)
    qb = qa.copy()
    qb[0, 0] = 10
    result = coarse_estimate(qa, qb, 8, 0, 0, 10, 0, 1)
    equal("SAD 10 at THRESH 10", result["final"][0, 0, 2], 1)
    result = coarse_estimate(qa, qb, 8, 0, 0, 9, 0, 1)
    equal("SAD 10 at THRESH 9", result["final"][0, 0, 2], 0)


def test_random_candidate():
    # one block moving left by 2, so S1 is zero and D1 of seed 1 is (-2, 0).
    # Columns 8 to 10 are equal so that the clamped left edge matches too.
    generator = np.random.default_rng(4)
    columns = generator.integers(0, 20, 16)
    columns[9] = columns[10] = columns[8]
    qa = np.tile(columns[8:12], (4, 1))
    qb = np.tile(columns[10:14], (4, 1))
    result = coarse_estimate(qa, qb, 0, 8, 0, 4095, 0, 1)
    equal("random update D1 reaches (-2, 0)", result["pass1"][0, 0, :2], [-2, 0])
    sad = int(np.abs(qa - qb).sum())
    tally.check(0 < sad <= 255, f"zero SAD {sad} is outside 1 to 255")
    result = coarse_estimate(qa, qb, 0, 8, 0, 4095, sad, 1)
    equal("penalty equal to the zero SAD loses the tie", result["pass1"][0, 0, :2], [0, 0])
    result = coarse_estimate(qa, qb, 0, 8, 0, 4095, sad - 1, 1)
    equal("penalty below the zero SAD wins", result["pass1"][0, 0, :2], [-2, 0])


def draw_penalty(generator):
    choice = int(generator.integers(0, 4))
    if choice == 0:
        return 0
    if choice == 1:
        return 255
    return int(generator.integers(0, 256))


def test_coarse_against_loops():
    generator = np.random.default_rng(21)
    for trial in range(16):
        blocks_w, blocks_h = generator.integers(1, 7), generator.integers(1, 6)
        height, width = 4 * blocks_h, 4 * blocks_w
        smooth = generator.integers(0, 256, (height + 20, width + 20))
        step = generator.integers(-5, 6, 2)
        qa = smooth[10:10 + height, 10:10 + width]
        qb = smooth[10 - step[1]:10 - step[1] + height, 10 - step[0]:10 - step[0] + width]
        k = int(generator.integers(0, 17))
        search_x, search_y = int(generator.integers(0, 40)), int(generator.integers(0, 20))
        thresh = int(generator.integers(0, 4096))
        penalty = int(generator.integers(0, 256))
        seed = int(generator.integers(0, 1 << 32))
        prev = None
        if trial % 3:
            prev = generator.integers(-12, 13, (blocks_h, blocks_w, 3))
            prev[..., 2] &= 1
        bad_a = set(generator.integers(0, height, 1).tolist()) if trial % 4 == 1 else set()
        bad_b = set(generator.integers(0, height, 2).tolist()) if trial % 4 == 2 else set()
        kinds = {name: draw_penalty(generator)
                 for name in ("zero", "global", "temporal", "spatial")}

        # Sparse white dots on black against their inverse put most SADs at
        # 3570 to 4080, where the penalties saturate.
        if trial >= 12:
            dots = np.where(generator.random((height + 20, width + 20)) < 0.05, 255, 0)
            qa = dots[10:10 + height, 10:10 + width]
            qb = 255 - dots[10 - step[1]:10 - step[1] + height,
                            10 - step[0]:10 - step[0] + width]
            thresh = int(generator.integers(4000, 4096))

        expected = loop_coarse(qa, qb, k, search_x, search_y, thresh, penalty, seed, prev,
                               bad_a, bad_b, kinds)
        result = coarse_estimate(qa, qb, k, search_x, search_y, thresh, penalty, seed,
                                 prev_final=prev, bad_a=bad_a, bad_b=bad_b,
                                 kind_penalties=kinds)
        tally.check(np.array_equal(result["pass1"], expected[0])
                    and np.array_equal(result["final"], expected[1]),
                    f"coarse trial {trial} differs from the per-block loop")


def test_kind_penalties():
    # A black A and a white B give every candidate SAD 4080, so only the
    # penalties and the order choose.
    dark = np.zeros((8, 8), dtype=np.int64)
    bright = np.full((8, 8), 255)
    prev = np.zeros((2, 2, 3), dtype=np.int64)
    prev[..., :2] = (5, -2)
    prev[0, 0, :2] = (3, 1)

    def first_block(zero, glob, temporal, spatial, random, thresh=4095):
        kinds = {"zero": zero, "global": glob, "temporal": temporal, "spatial": spatial}
        result = coarse_estimate(dark, bright, 0, 128, 64, thresh, random, 1, prev_final=prev,
                                 kind_penalties=kinds)
        return result["pass1"][0, 0].tolist()

    # block (0, 0) of pass 1: G (5, -2), Vt (3, 1), S1 and S2 zero, D1 (-2, 0)
    equal("no penalty, zero", first_block(0, 0, 0, 0, 0), [0, 0, 1])
    equal("ZERO 1, global", first_block(1, 0, 0, 0, 0), [5, -2, 1])
    equal("ZERO and GLOBAL 1, temporal", first_block(1, 1, 0, 0, 0), [3, 1, 1])
    equal("random below all", first_block(3, 3, 3, 3, 2), [-2, 0, 1])
    equal("spatial cost 4080 at THRESH 4080", first_block(10, 10, 10, 0, 10, 4080), [0, 0, 1])
    equal("zero cost 4090 at THRESH 4080", first_block(10, 11, 11, 11, 11, 4080), [0, 0, 0])
    equal("random 4094 below saturation", first_block(16, 16, 16, 16, 14), [-2, 0, 1])
    equal("all saturated, zero first", first_block(16, 16, 255, 16, 15), [0, 0, 1])
    equal("saturated at THRESH 4094", first_block(16, 16, 255, 16, 15, 4094), [0, 0, 0])
    equal("ZERO 255, GLOBAL 15 ties zero", first_block(255, 15, 16, 16, 16), [0, 0, 1])
    equal("GLOBAL 14 under saturation", first_block(255, 14, 16, 16, 16), [5, -2, 1])

# ============================================================================
# Refinement rules
# ============================================================================
def test_neighbours():
    bx, by, hx, vy = block_neighbours(24, 16)
    equal("H block along line 0", hx[0, [0, 3, 4, 11, 12, 19, 20, 23]], [0, 0, 1, 0, 2, 1, 2, 2])
    equal("V block down column 0", vy[[0, 3, 4, 8, 11, 12, 15], 0], [0, 0, 1, 0, 0, 1, 1])


def test_quincunx():
    ya = np.zeros((16, 16), dtype=np.int64)
    ya[5, 10] = 100
    ya[0, 0] = 100
    yb = np.zeros_like(ya)
    field = np.zeros((2, 2, 3), dtype=np.int64)
    _, bme, _ = refine(ya, yb, 8, field, 0, 0, 0, False)
    # the quincunx holds (+-1, 0), (+-2, +-1), (0, +-1) and not the centre
    for (x, y), expected in [((11, 5), 100), ((9, 5), 100), ((10, 5), 0), ((12, 6), 100),
                             ((8, 4), 100), ((10, 6), 100), ((10, 4), 100), ((11, 6), 0),
                             ((12, 5), 0), ((10, 7), 0)]:
        equal(f"BME at ({x}, {y})", bme[y, x], expected)
    # (-1, 0), (-2, -1) and (0, -1) of pixel (0, 0) all read sample (0, 0)
    equal("BME at the corner", bme[0, 0], 300)


def diagonal_pictures(height, width, shift):
    generator = np.random.default_rng(8)
    values = generator.integers(0, 1024, height + width + 40)
    y, x = np.mgrid[0:height, 0:width]
    return values[x + y + 20], values[x + y + 20 - shift]


def test_refine_ties():
    # flat pictures: every WCI is zero, the shortest vector wins step by step
    flat = np.full((8, 32), 300)
    field = np.zeros((1, 4, 3), dtype=np.int64)
    field[..., 0], field[..., 1] = 2, 1
    vec, _, _ = refine(flat, flat, 8, field, 128, 64, 13, False)
    equal("walk toward zero", vec[0, 0:5], [[3, 1], [2, 0], [1, 0], [0, 0], [0, 0]])
    equal("segment starts at C", vec[3, 8:10], [[3, 1], [2, 0]])

    # only ux + uy = 3 matches, (2, 1) and (1, 2) tie on length, index 1 wins
    ya, yb = diagonal_pictures(8, 32, 3)
    field[..., 0], field[..., 1] = 1, 1
    vec, bme, _ = refine(ya, yb, 5, field, 128, 64, 0, False)
    equal("equal length, lower index", vec[2, 8], [2, 1])
    equal("BME of the match", bme[2, 8], 0)

    # equal BME everywhere: the penalty centre decides
    brighter = flat + 10
    vec, bme, _ = refine(flat, brighter, 8, field, 128, 64, 13, True)
    equal("CENTER keeps C", vec[0, [0, 5]], [[2, 2], [2, 2]])
    equal("BME of a level step", bme[0, 0], 80)
    vec, _, _ = refine(flat, brighter, 8, field, 128, 64, 13, False)
    equal("zero centre walks to zero", vec[0, [0, 1]], [[1, 1], [0, 0]])


def test_refine_clamp():
    flat = np.full((8, 32), 300)
    field = np.zeros((1, 4, 3), dtype=np.int64)
    field[..., 0], field[..., 1] = 16, -10
    vec, _, _ = refine(flat, flat, 8, field, 40, 64, 0, False)
    # x clamped to [max(32 - 8, -40), min(32 + 8, 40)], y to [-28, -12]
    equal("clamped toward zero", vec[0, 7], [24, -12])
    vec, _, _ = refine(flat, flat, 8, field, 30, 15, 0, False)
    equal("range below C + 8", vec[0, 0], [30, -15])


def test_refine_empty_box():
    # C = (0, -40) with SEARCH.Y = 16 leaves an empty y box, so y takes its upper end
    ya = np.random.default_rng(1).integers(0, 1024, (16, 64))
    yb = np.random.default_rng(2).integers(0, 1024, (16, 64))
    field = np.zeros((2, 8, 3), dtype=np.int64)
    field[..., 2] = 1
    field[0, 0] = (0, -20, 1)
    vec, bme, _ = refine(ya, yb, 8, field, 16, 16, 0, False)
    equal("empty box takes the upper end", np.unique(vec[0:8, 0:8, 1]), [-32])
    expected = loop_refine(ya, yb, 8, field, 16, 16, 0, False)
    tally.check(np.array_equal(vec, expected[0]) and np.array_equal(bme, expected[1]),
                "empty box differs from the per-pixel loop")
    vec, bme, _ = refine(ya, yb, 8, field, 16, 0, 0, False)
    equal("empty box with SEARCH.Y = 0", np.unique(vec[0:8, 0:8, 1]), [-32])
    expected = loop_refine(ya, yb, 8, field, 16, 0, 0, False)
    tally.check(np.array_equal(vec, expected[0]) and np.array_equal(bme, expected[1]),
                "empty box with SEARCH.Y = 0 differs from the per-pixel loop")


def test_refine_against_loops():
    generator = np.random.default_rng(33)
    for trial in range(6):
        height, width = 8 * int(generator.integers(1, 3)), 8 * int(generator.integers(2, 5))
        ya = generator.integers(0, 1024, (height, width))
        yb = np.roll(ya, tuple(generator.integers(-3, 4, 2)), axis=(0, 1))
        yb = yb + generator.integers(-20, 21, (height, width))
        field = generator.integers(-6, 7, (height // 8, width // 8, 3))
        field[..., 2] &= 1
        k = int(generator.integers(0, 17))
        search_x, search_y = int(generator.integers(0, 20)), int(generator.integers(0, 12))
        K = int(generator.integers(0, 65))
        center = bool(trial % 2)
        field[..., 0] = np.clip(field[..., 0], -(search_x >> 1), search_x >> 1)
        field[..., 1] = np.clip(field[..., 1], -(search_y >> 1), search_y >> 1)
        expected = loop_refine(ya, yb, k, field, search_x, search_y, K, center)
        vec, bme, reliable = refine(ya, yb, k, field, search_x, search_y, K, center)
        tally.check(np.array_equal(vec, expected[0]) and np.array_equal(bme, expected[1]),
                    f"refine trial {trial} differs from the per-pixel loop")
        equal(f"refine trial {trial} reliable", reliable,
              np.repeat(np.repeat(field[..., 2], 8, 0), 8, 1))


# ============================================================================
# Median, divergence, occlusion and fade
# ============================================================================
def test_median():
    vec = np.zeros((3, 3, 2), dtype=np.int64)
    vec[..., 0] = [[7, 1, 9], [3, 5, 2], [8, 4, 6]]
    vec[..., 1] = -vec[..., 0]
    out = median(vec)
    equal("median of 1 to 9", out[1, 1], [5, -5])
    corner = np.zeros((3, 3, 2), dtype=np.int64)
    corner[0, 0, 0] = 9
    equal("four copies of the corner", median(corner)[0, 0, 0], 0)
    corner[0, 1, 0] = 9
    equal("six copies along the edge", median(corner)[0, 0, 0], 9)
    corner = np.zeros((3, 3, 2), dtype=np.int64)
    corner[1, 1, 1] = 4
    equal("an isolated vector is removed", median(corner)[1, 1], [0, 0])


def test_divergence():
    y, x = np.mgrid[0:4, 0:5]
    field = np.stack([x, np.zeros_like(x)], axis=-1)
    equal("divergence of x ramp", divergence(field)[1], [3, 6, 6, 6, 3])
    field = np.stack([np.zeros_like(x), -3 * y], axis=-1)
    equal("divergence of y ramp", divergence(field)[:, 2], [-9, -18, -18, -9])


def test_occlusion():
    y, x = np.mgrid[0:3, 0:5]
    converging = np.stack([-x, np.zeros_like(x)], axis=-1)
    bme = np.full((3, 5), 200)
    reliable = np.ones((3, 5), dtype=bool)
    fetch, _ = occlusion(converging, bme, reliable, 199, 5, 0x1FFF, 0, 0)
    equal("converging is previous only", fetch[1, 2], FETCH_PREVIOUS)
    fetch, _ = occlusion(converging, bme, reliable, 199, 6, 0x1FFF, 0, 0)
    equal("D equal to -DIV is bidirectional", fetch[1, 2], FETCH_BIDIRECTIONAL)
    fetch, _ = occlusion(converging, bme, reliable, 200, 0, 0x1FFF, 0, 0)
    equal("R equal to OCC BME is bidirectional", fetch[1, 2], FETCH_BIDIRECTIONAL)
    fetch, _ = occlusion(-converging, bme, reliable, 199, 5, 0x1FFF, 0, 0)
    equal("diverging is next only", fetch[1, 2], FETCH_NEXT)


def test_fade():
    vec = np.zeros((1, 6, 2), dtype=np.int64)
    bme = np.array([[100, 200, 40, 41, 100, 0]])
    reliable = np.array([[1, 1, 1, 1, 0, 0]], dtype=bool)
    _, fade = occlusion(vec, bme, reliable, 0x1FFF, 0, 40, 2, 3)
    equal("fade", fade, [[15, 16, 0, 0, 15, 3]])
    _, fade = occlusion(vec, bme, reliable, 0x1FFF, 0, 40, 2, 20)
    equal("unreliable floor capped at 16", fade, [[15, 16, 0, 0, 16, 16]])


# ============================================================================
# Properties
# ============================================================================
def texture(height, width, seed):
    generator = np.random.default_rng(seed)
    noise = generator.integers(64, 941, (height, width))
    smooth = (noise + np.roll(noise, 1, 0) + np.roll(noise, 1, 1) + np.roll(noise, (1, 1), (0, 1)))
    return smooth // 4


def test_even_pan():
    width, height, step = 128, 64, (6, -4)
    big = texture(height + 64, width + 64, 3)
    ya = big[32:32 + height, 32:32 + width]
    yb = big[32 - step[1]:32 - step[1] + height, 32 - step[0]:32 - step[0] + width]
    config = MotionConfig(k_weight=13, thresh=400, occ_bme=2000, fade_bme=2000)
    field = None
    for _ in range(2):
        field = coarse_estimate(quarter(ya), quarter(yb), 8, 128, 64, config.thresh,
                                config.penalty, config.seed, prev_final=field)["final"]
    inner_blocks = field[1:-1, 1:-1, :2].reshape(-1, 2)
    equal("coarse pan vector", np.unique(inner_blocks, axis=0), [[3, -2]])
    vec, fetch, fade = motion(ya, yb, 8, field, config)
    inner = np.s_[8:-8, 8:-8]
    tally.check(np.all(vec[inner] == step), "pan vector away from the borders")
    tally.check(np.all(fetch[inner] == FETCH_BIDIRECTIONAL) and np.all(fade[inner] == 0),
                "pan is bidirectional without fade")

    # at k = 8 the interpolated luma is the texture moved half way
    flat = np.full((height, width), 512)
    frame = interpolate(Frame(ya, flat), Frame(yb, flat), 8,
                        Motion(width, height, vec[..., 0], vec[..., 1], fetch, fade))
    half = big[32 - step[1] // 2:32 - step[1] // 2 + height,
               32 - step[0] // 2:32 - step[0] // 2 + width]
    tally.check(np.array_equal(frame.luma[inner], half[inner]),
                "interpolated luma equals the half-way texture")


def loop_bme(ya, yb, k, x, y, ux, uy):
    quincunx = [(-1, 0), (1, 0), (-2, -1), (0, -1), (2, -1), (-2, 1), (0, 1), (2, 1)]
    fx, fy = (k * ux) >> 4, (k * uy) >> 4
    return sum(abs(sample(ya, x - fx + dx, y - fy + dy) - sample(yb, x + ux - fx + dx, y + uy - fy + dy))
               for dx, dy in quincunx)


def test_paper_example():
    line = 5
    for coarse_x, ties, lock in ((0, {7: 0, 8: 0}, [-1, -2, -2, -2]),
                                 (1, {7: 1, 8: 0}, [-1, -2, -2, -2])):
        scene = paper_scene(coarse_x)
        ya, yb, k, field, cfg = (scene[name] for name in ("ya", "yb", "k", "field", "cfg"))
        vec, bme, _ = refine(ya, yb, k, field, cfg.search_x, cfg.search_y, cfg.k_weight,
                             cfg.center)
        label = f"paper scene, C = ({2 * coarse_x}, 0)"
        tally.check(np.all(vec[..., 1] == 0) and np.all(vec == vec[line]),
                    f"{label}: every line the same, no vertical motion")

        # positions where the three neighbours of L match equally badly
        found = {}
        for x in range(1, 17):
            left = int(vec[line, x - 1, 0])
            errors = {loop_bme(ya, yb, k, x, line, left + dx, 0) for dx in (-1, 0, 1)}
            if len(errors) == 1 and errors != {0}:
                found[x] = int(vec[line, x, 0])
        equal(f"{label}: equal-BME positions and picks", found, ties)
        equal(f"{label}: BME 60 at position 8", bme[line, 8], 60 * PAPER_SCALE)
        equal(f"{label}: lock on the white object", vec[line, 9:13, 0], lock)
        equal(f"{label}: matched at position 10", bme[line, 10], 0)
        moving = [x for x in range(17, PAPER_WIDTH) if vec[line, x, 0] or bme[line, x]]
        equal(f"{label}: columns 17 on", moving, [32, 64, 96] if coarse_x else [])
        unweighted, _, _ = refine(ya, yb, k, field, cfg.search_x, cfg.search_y, 0, False)
        tally.check(np.array_equal(unweighted, vec), f"{label}: K = 0 changes the vectors")

    # the edge of the black object, interpolated along the refined vectors
    scene = paper_scene(0)
    vec, _, _ = refine(scene["ya"], scene["yb"], 8, scene["field"], 8, 0, 13, False)
    equal("paper scene vectors", vec[line, :17, 0],
          [0, 0, 0, 1, 2, 3, 2, 0, 0, -1, -2, -2, -2, -1, 0, 0, 0])
    flat = np.full(scene["ya"].shape, 512)
    frame = interpolate(Frame(scene["ya"], flat), Frame(scene["yb"], flat), 8,
                        Motion(PAPER_WIDTH, PAPER_HEIGHT, vec[..., 0], vec[..., 1]))
    equal("paper levels 17.5, 15, 5, 0 at positions 3 to 6", frame.luma[line, 3:7],
          [17.5 * PAPER_SCALE, 15 * PAPER_SCALE, 5 * PAPER_SCALE, 0])


def test_config():
    config = MotionConfig.from_registers({"SEARCH": 0x200030, "COARSE_CTRL": 0x400123,
                                          "COARSE_PENALTY": 0xC3B2A190,
                                          "REFINE_CTRL": 0x10D, "OCC_CTRL": 0x00070100,
                                          "FADE_CTRL": 0x05020040})
    equal("register fields", [config.search_x, config.search_y, config.thresh, config.penalty,
                              config.k_weight, int(config.center), config.occ_bme,
                              config.occ_div, config.fade_bme, config.fade_shift,
                              config.fade_unreliable],
          [48, 32, 0x123, 0x40, 13, 1, 0x100, 7, 0x40, 2, 5])
    equal("COARSE_PENALTY fields", config.kind_penalties(),
          {"zero": 0xB2, "global": 0xC3, "temporal": 0xA1, "spatial": 0x90})
    equal("registers round trip", MotionConfig.from_registers(config.registers()), config)

    reset = MotionConfig.from_registers({})
    equal("COARSE_PENALTY at reset", reset.registers()["COARSE_PENALTY"], COARSE_PENALTY_RESET)


def main():
    tests = [test_shift, test_quarter, test_field_words, test_random_sequence,
             test_global_median, test_edge_replication, test_candidate_order, test_clamping,
             test_penalty_and_threshold, test_random_candidate, test_coarse_against_loops,
             test_kind_penalties,
             test_neighbours, test_quincunx, test_refine_ties, test_refine_clamp,
             test_refine_empty_box, test_refine_against_loops, test_median, test_divergence, test_occlusion,
             test_fade, test_even_pan, test_paper_example, test_config]
    for test in tests:
        try:
            test()
        except Exception as error:
            tally.fail(f"{test.__name__} stopped: {type(error).__name__}: {error}")
    sys.exit(tally.finish())


if __name__ == "__main__":
    main()
