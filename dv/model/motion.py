# ============================================================================
# motion.py : coarse estimate, refinement, median and occlusion
# ============================================================================

from dataclasses import dataclass

import numpy as np

BLOCK = 8
COARSE_BLOCK = 4
SEARCH_LIMIT_X = 128
SEARCH_LIMIT_Y = 64
COST_MAX = 4095
REFINE_REACH = 8
SEGMENTS = 4
FADE_ONE = 16

# COARSE_PENALTY at reset, [7:0] SPATIAL, [15:8] TEMPORAL, [23:16] ZERO, [31:24] GLOBAL
COARSE_PENALTY_RESET = 0x00C01804

FETCH_BIDIRECTIONAL = 0
FETCH_PREVIOUS = 1
FETCH_NEXT = 2

RANDOM_STEPS = np.array([-3, -2, -1, 0, 0, 1, 2, 3], dtype=np.int64)

QUINCUNX = ((-1, 0), (1, 0), (-2, -1), (0, -1), (2, -1), (-2, 1), (0, 1), (2, 1))
QUINCUNX_X = np.array([dx for dx, _ in QUINCUNX], dtype=np.int64)
QUINCUNX_Y = np.array([dy for _, dy in QUINCUNX], dtype=np.int64)

# refinement candidates 0 to 8 around L
NEIGHBOUR_X = np.array([i % 3 - 1 for i in range(9)], dtype=np.int64)
NEIGHBOUR_Y = np.array([i // 3 - 1 for i in range(9)], dtype=np.int64)


# ============================================================================
# Register values
# ============================================================================
@dataclass
class MotionConfig:
    search_x: int = 128
    search_y: int = 64
    thresh: int = 0xFFF
    penalty: int = 0
    penalty_spatial: int = COARSE_PENALTY_RESET & 0xFF
    penalty_temporal: int = COARSE_PENALTY_RESET >> 8 & 0xFF
    penalty_zero: int = COARSE_PENALTY_RESET >> 16 & 0xFF
    penalty_global: int = COARSE_PENALTY_RESET >> 24 & 0xFF
    seed: int = 1
    k_weight: int = 0
    center: bool = False
    occ_bme: int = 0x1FFF
    occ_div: int = 0
    fade_bme: int = 0x1FFF
    fade_shift: int = 0
    fade_unreliable: int = 0

    @classmethod
    def from_registers(cls, registers):
        """Fields of SEARCH, COARSE_CTRL, COARSE_PENALTY, COARSE_SEED,
        REFINE_CTRL, OCC_CTRL and FADE_CTRL from a dict of register words,
        reset values if absent."""
        search = registers.get("SEARCH", 0x400080)
        coarse = registers.get("COARSE_CTRL", 0xFFF)
        kinds = registers.get("COARSE_PENALTY", COARSE_PENALTY_RESET)
        refine_ctrl = registers.get("REFINE_CTRL", 0)
        occ = registers.get("OCC_CTRL", 0x1FFF)
        fade = registers.get("FADE_CTRL", 0x1FFF)
        return cls(search_x=search & 0xFF, search_y=search >> 16 & 0x7F,
                   thresh=coarse & 0xFFF, penalty=coarse >> 16 & 0xFF,
                   penalty_spatial=kinds & 0xFF, penalty_temporal=kinds >> 8 & 0xFF,
                   penalty_zero=kinds >> 16 & 0xFF, penalty_global=kinds >> 24 & 0xFF,
                   seed=registers.get("COARSE_SEED", 1) & 0xFFFFFFFF,
                   k_weight=refine_ctrl & 0x7F, center=bool(refine_ctrl >> 8 & 1),
                   occ_bme=occ & 0x1FFF, occ_div=occ >> 16 & 0x7FF,
                   fade_bme=fade & 0x1FFF, fade_shift=fade >> 16 & 0xF,
                   fade_unreliable=fade >> 24 & 0x1F)

    def registers(self):
        return {"SEARCH": self.search_x | self.search_y << 16,
                "COARSE_CTRL": self.thresh | self.penalty << 16,
                "COARSE_PENALTY": (self.penalty_spatial | self.penalty_temporal << 8
                                   | self.penalty_zero << 16 | self.penalty_global << 24),
                "COARSE_SEED": self.seed,
                "REFINE_CTRL": self.k_weight | int(self.center) << 8,
                "OCC_CTRL": self.occ_bme | self.occ_div << 16,
                "FADE_CTRL": (self.fade_bme | self.fade_shift << 16
                              | self.fade_unreliable << 24)}

    def kind_penalties(self):
        return {"zero": self.penalty_zero, "global": self.penalty_global,
                "temporal": self.penalty_temporal, "spatial": self.penalty_spatial}


def config_value(cfg, name):
    return cfg[name] if isinstance(cfg, dict) else getattr(cfg, name)


def full_range(search_x, search_y):
    return min(int(search_x), SEARCH_LIMIT_X), min(int(search_y), SEARCH_LIMIT_Y)


def coarse_range(search_x, search_y):
    full_x, full_y = full_range(search_x, search_y)
    return full_x >> 1, full_y >> 1


def a_shift(k, u):
    """f(u), the displacement of the A end, floor of k * u / 16."""
    return (k * np.asarray(u, dtype=np.int64)) >> 4


# ============================================================================
# Quarter copy
# ============================================================================
def quarter(y):
    y = np.asarray(y, dtype=np.int64)
    total = y[0::2, 0::2] + y[0::2, 1::2] + y[1::2, 0::2] + y[1::2, 1::2]
    return np.minimum(255, (total + 8) >> 4)


# ============================================================================
# Field words
# ============================================================================
def field_words(field):
    field = np.asarray(field, dtype=np.int64)
    words = (field[..., 0] & 0xFF) | (field[..., 1] & 0x7F) << 8 | (field[..., 2] & 1) << 15
    return words.astype(np.uint16)


def field_from_words(words):
    words = np.asarray(words, dtype=np.int64)
    x = words & 0xFF
    y = words >> 8 & 0x7F
    x = np.where(x >= 0x80, x - 0x100, x)
    y = np.where(y >= 0x40, y - 0x80, y)
    return np.stack([x, y, words >> 15 & 1], axis=-1)


# ============================================================================
# Random updates
# ============================================================================
def xorshift_step(state):
    state ^= state << 13 & 0xFFFFFFFF
    state ^= state >> 17
    state ^= state << 5 & 0xFFFFFFFF
    return state


def random_states(seed, count):
    """States after each of count steps from the loaded seed."""
    state = int(seed) & 0xFFFFFFFF or 1
    states = np.empty(count, dtype=np.int64)
    for index in range(count):
        state = xorshift_step(state)
        states[index] = state
    return states


def random_updates(states):
    d1 = np.stack([RANDOM_STEPS[states & 7], RANDOM_STEPS[states >> 3 & 7]], axis=-1)
    d2 = np.stack([RANDOM_STEPS[states >> 6 & 7], RANDOM_STEPS[states >> 9 & 7]], axis=-1)
    return d1, d2


def global_vector(prev_final):
    if prev_final is None:
        return 0, 0
    prev_final = np.asarray(prev_final, dtype=np.int64)
    rank = (prev_final.shape[0] * prev_final.shape[1] - 1) // 2
    gx = np.sort(prev_final[..., 0], axis=None)[rank]
    gy = np.sort(prev_final[..., 1], axis=None)[rank]
    return int(gx), int(gy)


# ============================================================================
# Coarse search
# ============================================================================
class CoarseMatcher:
    """SAD of 4x4 quarter blocks for many blocks and candidates at once.
    Both pictures are padded by the search range so that padded reads equal
    reads at the nearest edge sample."""

    def __init__(self, qa, qb, k, range_x, range_y, bad_a, bad_b):
        self.k = k
        self.height, self.width = qa.shape
        self.margin_x, self.margin_y = range_x + 1, range_y + 1
        pad = ((self.margin_y, self.margin_y), (self.margin_x, self.margin_x))
        self.qa = np.pad(np.asarray(qa, dtype=np.int64), pad, mode="edge")
        self.qb = np.pad(np.asarray(qb, dtype=np.int64), pad, mode="edge")
        self.bad_a = self.line_mask(bad_a)
        self.bad_b = self.line_mask(bad_b)
        self.offsets = np.arange(COARSE_BLOCK, dtype=np.int64)

    def line_mask(self, lines):
        mask = np.zeros(self.height, dtype=bool)
        for line in lines:
            if 0 <= line < self.height:
                mask[line] = True
        return mask

    def sad(self, block_x, block_y, vectors):
        """block_x, block_y of shape (N,), vectors (N, C, 2) -> SAD (N, C),
        COST_MAX where a block touches an unmatched line."""
        ux, uy = vectors[..., 0], vectors[..., 1]
        fx, fy = a_shift(self.k, ux), a_shift(self.k, uy)
        left = (COARSE_BLOCK * block_x)[:, None]
        top = (COARSE_BLOCK * block_y)[:, None]
        ax, ay = left - fx, top - fy
        bx, by = left + ux - fx, top + uy - fy
        i = self.offsets
        rows_a = (ay + self.margin_y)[..., :, None, None] + i[:, None]
        cols_a = (ax + self.margin_x)[..., :, None, None] + i[None, :]
        rows_b = (by + self.margin_y)[..., :, None, None] + i[:, None]
        cols_b = (bx + self.margin_x)[..., :, None, None] + i[None, :]
        sad = np.abs(self.qa[rows_a, cols_a] - self.qb[rows_b, cols_b]).sum(axis=(-2, -1))
        if self.bad_a.any() or self.bad_b.any():
            lines_a = np.clip(ay[..., None] + i, 0, self.height - 1)
            lines_b = np.clip(by[..., None] + i, 0, self.height - 1)
            unmatched = self.bad_a[lines_a].any(axis=-1) | self.bad_b[lines_b].any(axis=-1)
            sad = np.where(unmatched, COST_MAX, sad)
        return sad


def wavefronts(blocks_w, blocks_h, reverse):
    """Blocks of one pass grouped so that a group needs only earlier groups.
    A block depends on its row neighbour and a diagonal one in the row before,
    both one wave earlier with wave = column + 2 * row in scan order. Both
    passes of a 3840x2160 field take about 4 s this way."""
    by, bx = np.mgrid[0:blocks_h, 0:blocks_w]
    if reverse:
        wave = (blocks_w - 1 - bx) + 2 * (blocks_h - 1 - by)
    else:
        wave = bx + 2 * by
    order = np.argsort(wave, axis=None, kind="stable")
    counts = np.bincount(wave.ravel())
    groups = np.split(order, np.cumsum(counts)[:-1])
    return [(bx.ravel()[g], by.ravel()[g]) for g in groups]


def take(field, bx, by):
    """Vectors (N, 2) of a field at blocks (bx, by), zero outside the grid
    or when the field is absent."""
    n = bx.shape[0]
    if field is None:
        return np.zeros((n, 2), dtype=np.int64)
    blocks_h, blocks_w = field.shape[:2]
    inside = (bx >= 0) & (bx < blocks_w) & (by >= 0) & (by < blocks_h)
    values = field[np.clip(by, 0, blocks_h - 1), np.clip(bx, 0, blocks_w - 1), :2]
    return np.where(inside[:, None], values, 0)


def candidate_penalties(penalty, kind_penalties):
    """Penalty of each candidate in search order: zero, G, two temporal,
    spatial 2, two random updates, spatial 1."""
    kinds = {"zero": 0, "global": 0, "temporal": 0, "spatial": 0}
    kinds.update(kind_penalties or {})
    return np.array([kinds["zero"], kinds["global"], kinds["temporal"], kinds["temporal"],
                     kinds["spatial"], penalty, penalty, kinds["spatial"]], dtype=np.int64)


def coarse_pass(matcher, second, fields, global_vec, updates, cfg_pass):
    range_x, range_y, thresh, penalties = cfg_pass
    blocks_h, blocks_w = fields["out"].shape[:2]
    result = fields["out"]
    d1, d2 = updates
    for bx, by in wavefronts(blocks_w, blocks_h, second):
        n = bx.shape[0]
        candidates = np.zeros((n, 8, 2), dtype=np.int64)
        candidates[:, 1] = global_vec
        # Without a previous field only the Vt candidates of pass 1 are zeroed,
        # because the temporal candidates of pass 2 come from pass 1 (Coarse search).
        if second:
            candidates[:, 2] = take(fields["pass1"], bx, by)
            candidates[:, 3] = take(fields["pass1"], bx - 1, by - 1)
            candidates[:, 4] = take(result, bx - 1, by + 1)
            spatial = take(result, bx + 1, by)
        else:
            candidates[:, 2] = take(fields["prev"], bx, by)
            candidates[:, 3] = take(fields["prev"], bx + 1, by + 1)
            candidates[:, 4] = take(result, bx + 1, by - 1)
            spatial = take(result, bx - 1, by)
        candidates[:, 5] = spatial + d1[by, bx]
        candidates[:, 6] = spatial + d2[by, bx]
        candidates[:, 7] = spatial
        candidates[..., 0] = np.clip(candidates[..., 0], -range_x, range_x)
        candidates[..., 1] = np.clip(candidates[..., 1], -range_y, range_y)

        # the block keeps the clamped candidate
        cost = matcher.sad(bx, by, candidates)
        cost = np.minimum(cost + penalties, COST_MAX)
        best = np.argmin(cost, axis=1)
        chosen = np.arange(n)
        result[by, bx, :2] = candidates[chosen, best]
        result[by, bx, 2] = cost[chosen, best] <= thresh
    return result


def coarse_estimate(qa, qb, k, search_x, search_y, thresh, penalty, seed,
                    prev_final=None, bad_a=(), bad_b=(), kind_penalties=None):
    """penalty is COARSE_CTRL.PENALTY of the random updates. kind_penalties
    maps zero, global, temporal and spatial to the COARSE_PENALTY fields and
    is all zero when absent."""
    qa = np.asarray(qa, dtype=np.int64)
    qb = np.asarray(qb, dtype=np.int64)
    quarter_h, quarter_w = qa.shape
    blocks_h, blocks_w = quarter_h // COARSE_BLOCK, quarter_w // COARSE_BLOCK
    range_x, range_y = coarse_range(search_x, search_y)
    count = blocks_w * blocks_h

    prev = None if prev_final is None else np.asarray(prev_final, dtype=np.int64)
    global_vec = global_vector(prev)
    # Every read of a listed line is taken to fail, so the line is unmatched
    # in both passes (Coarse search).
    matcher = CoarseMatcher(qa, qb, int(k), range_x, range_y, bad_a, bad_b)

    # one generator step before every block, pass 2 continuing pass 1
    states = random_states(seed, 2 * count)
    first = states[:count].reshape(blocks_h, blocks_w)
    second = states[count:][::-1].reshape(blocks_h, blocks_w)

    penalties = candidate_penalties(int(penalty), kind_penalties)
    cfg_pass = (range_x, range_y, int(thresh), penalties)
    pass1 = np.zeros((blocks_h, blocks_w, 3), dtype=np.int64)
    coarse_pass(matcher, False, {"out": pass1, "prev": prev, "pass1": None},
                global_vec, random_updates(first), cfg_pass)
    final = np.zeros((blocks_h, blocks_w, 3), dtype=np.int64)
    coarse_pass(matcher, True, {"out": final, "prev": prev, "pass1": pass1},
                global_vec, random_updates(second), cfg_pass)
    return dict(pass1=pass1, final=final, global_vec=global_vec)


# ============================================================================
# Refinement
# ============================================================================
def block_neighbours(width, height):
    """Block coordinates of C, H and V for every pixel, [y, x]."""
    blocks_w, blocks_h = width // BLOCK, height // BLOCK
    y, x = np.mgrid[0:height, 0:width]
    bx, by = x >> 3, y >> 3
    hx = np.where(x % BLOCK < 4, bx - 1, bx + 1)
    vy = np.where(y % BLOCK < 4, by - 1, by + 1)
    hx = np.where((hx < 0) | (hx >= blocks_w), bx, hx)
    vy = np.where((vy < 0) | (vy >= blocks_h), by, vy)
    return bx, by, hx, vy


def refine(ya, yb, k, field, search_x, search_y, K, center_coarse):
    ya = np.asarray(ya, dtype=np.int64)
    yb = np.asarray(yb, dtype=np.int64)
    field = np.asarray(field, dtype=np.int64)
    height, width = ya.shape
    limit_x, limit_y = full_range(search_x, search_y)
    k, K = int(k), int(K)

    # coarse vectors at full resolution
    bx, by, hx, vy = block_neighbours(width, height)
    coarse = 2 * field[..., :2]
    c_vec = coarse[by, bx]
    h_vec = coarse[by, hx]
    v_vec = coarse[vy, bx]
    reliable = field[by, bx, 2].astype(bool)
    low = np.stack([np.maximum(c_vec[..., 0] - REFINE_REACH, -limit_x),
                    np.maximum(c_vec[..., 1] - REFINE_REACH, -limit_y)], axis=-1)
    high = np.stack([np.minimum(c_vec[..., 0] + REFINE_REACH, limit_x),
                     np.minimum(c_vec[..., 1] + REFINE_REACH, limit_y)], axis=-1)
    centre = c_vec if center_coarse else np.zeros_like(c_vec)

    # Pad by the longest clamped candidate, not by the search range, because
    # a field from a wider range can put the box outside the range.
    reach = np.maximum(np.abs(low), np.abs(high)).max(axis=(0, 1))
    margin_x, margin_y = int(reach[0]) + 3, int(reach[1]) + 2
    pad = ((margin_y, margin_y), (margin_x, margin_x))
    flat_a = np.pad(ya, pad, mode="edge").ravel()
    flat_b = np.pad(yb, pad, mode="edge").ravel()
    stride = width + 2 * margin_x
    quincunx = QUINCUNX_Y * stride + QUINCUNX_X

    vec = np.zeros((height, width, 2), dtype=np.int64)
    bme = np.zeros((height, width), dtype=np.int64)
    segment = width // SEGMENTS
    rows = np.arange(height)[:, None]
    index = np.arange(12, dtype=np.int64)

    for step in range(segment):
        cols = step + segment * np.arange(SEGMENTS)
        if step == 0:
            left = c_vec[:, cols]
        else:
            left = vec[:, cols - 1]

        # candidates (H, 4, 12, 2)
        candidates = np.empty((height, SEGMENTS, 12, 2), dtype=np.int64)
        candidates[..., :9, 0] = left[..., None, 0] + NEIGHBOUR_X
        candidates[..., :9, 1] = left[..., None, 1] + NEIGHBOUR_Y
        candidates[..., 9, :] = c_vec[:, cols]
        candidates[..., 10, :] = h_vec[:, cols]
        candidates[..., 11, :] = v_vec[:, cols]
        # The upper bound wins when a field from a wider range makes the bounds
        # cross (Refinement). It cannot happen with an unchanged SEARCH.
        candidates = np.minimum(np.maximum(candidates, low[:, cols, None, :]),
                                high[:, cols, None, :])

        ux, uy = candidates[..., 0], candidates[..., 1]
        fx, fy = a_shift(k, ux), a_shift(k, uy)
        origin = (rows + margin_y)[..., None] * stride + (cols + margin_x)[None, :, None]
        at_a = origin - fy * stride - fx
        at_b = origin + (uy - fy) * stride + (ux - fx)
        error = np.abs(flat_a[at_a[..., None] + quincunx]
                       - flat_b[at_b[..., None] + quincunx]).sum(axis=-1)

        # smallest WCI, then smallest length, then lowest index
        offset = candidates - centre[:, cols, None, :]
        distance = offset[..., 0] ** 2 + offset[..., 1] ** 2
        weighted = error * (256 + K * distance)
        length = ux * ux + uy * uy
        key = (weighted << 20) | (length << 4) | index
        best = np.argmin(key, axis=-1)[..., None]
        vec[:, cols, 0] = np.take_along_axis(ux, best, -1)[..., 0]
        vec[:, cols, 1] = np.take_along_axis(uy, best, -1)[..., 0]
        bme[:, cols] = np.take_along_axis(error, best, -1)[..., 0]
    return vec, bme, reliable


# ============================================================================
# Vector median
# ============================================================================
def neighbourhood(plane):
    """The nine 3x3 neighbours of every pixel, edge replicated, (9, H, W)."""
    height, width = plane.shape
    padded = np.pad(plane, 1, mode="edge")
    return np.stack([padded[1 + j:1 + j + height, 1 + i:1 + i + width]
                     for j in (-1, 0, 1) for i in (-1, 0, 1)])


def median(vec):
    vec = np.asarray(vec, dtype=np.int64)
    out = np.empty_like(vec)
    for component in range(2):
        out[..., component] = np.sort(neighbourhood(vec[..., component]), axis=0)[4]
    return out


# ============================================================================
# Occlusion and fade
# ============================================================================
def divergence(fvec):
    fvec = np.asarray(fvec, dtype=np.int64)
    height, width = fvec.shape[:2]
    fx = np.pad(fvec[..., 0], 1, mode="edge")
    fy = np.pad(fvec[..., 1], 1, mode="edge")
    total = np.zeros((height, width), dtype=np.int64)
    for j in range(3):
        total += fx[j:j + height, 2:2 + width] - fx[j:j + height, 0:width]
    for i in range(3):
        total += fy[2:2 + height, i:i + width] - fy[0:height, i:i + width]
    return total


def occlusion(fvec, bme, reliable, occ_bme, occ_div, fade_bme, fade_shift, fade_unreliable):
    bme = np.asarray(bme, dtype=np.int64)
    spread = divergence(fvec)
    covered = bme > occ_bme
    fetch = np.full(bme.shape, FETCH_BIDIRECTIONAL, dtype=np.int64)
    fetch[covered & (spread < -occ_div)] = FETCH_PREVIOUS
    fetch[covered & (spread > occ_div)] = FETCH_NEXT

    fade = np.where(bme > fade_bme,
                    np.minimum(FADE_ONE, np.maximum(bme - fade_bme, 0) >> fade_shift), 0)
    floor = min(FADE_ONE, int(fade_unreliable))
    fade = np.where(np.asarray(reliable, dtype=bool), fade, np.maximum(fade, floor))
    return fetch, fade


# ============================================================================
# Motion of one frame
# ============================================================================
def motion(ya, yb, k, field, cfg):
    def value(name):
        return config_value(cfg, name)

    vec, bme, reliable = refine(ya, yb, k, field, value("search_x"), value("search_y"),
                                value("k_weight"), value("center"))
    filtered = median(vec)
    fetch, fade = occlusion(filtered, bme, reliable, value("occ_bme"), value("occ_div"),
                            value("fade_bme"), value("fade_shift"), value("fade_unreliable"))
    return filtered, fetch, fade


# ============================================================================
# Two-object example of the reference paper
# ============================================================================
PAPER_WIDTH = 128
PAPER_HEIGHT = 16
PAPER_SCALE = 50


def paper_lines():
    """One line of A and B of the example in section 3.1 of "A Method for
    Motion Adaptive Frame Rate Up-Conversion" (Castagno, Haavisto, Ramponi),
    in its levels (0 black, 10 shade, 20 white). The black object moves 3
    pixels right with its shade on the trailing edge, and the white object,
    in front of it and as bright as the background, moves 2 pixels left."""
    lines = []
    for black, white in ((4, 12), (7, 10)):
        line = np.full(PAPER_WIDTH, 20, dtype=np.int64)
        line[black - 1] = 10
        line[black:black + 12] = 0
        line[white:] = 20
        lines.append(line)
    return lines


def paper_scene(coarse_x=0):
    """Luma of A and B (level times 50 in 10 bits, equal on every line), the
    phase, a uniform reliable coarse field of (coarse_x, 0) and the register
    values of the example. Paper position p is column p of every line."""
    line_a, line_b = paper_lines()
    ya = np.tile(PAPER_SCALE * line_a, (PAPER_HEIGHT, 1))
    yb = np.tile(PAPER_SCALE * line_b, (PAPER_HEIGHT, 1))
    field = np.zeros((PAPER_HEIGHT // BLOCK, PAPER_WIDTH // BLOCK, 3), dtype=np.int64)
    field[..., 0] = coarse_x
    field[..., 2] = 1
    cfg = MotionConfig(search_x=8, search_y=0, k_weight=13)
    return dict(ya=ya, yb=yb, k=8, field=field, cfg=cfg)
