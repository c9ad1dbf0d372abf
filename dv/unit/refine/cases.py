#!/usr/bin/env python3
# ============================================================================
# cases.py : stimulus of the refinement unit tests
# ============================================================================
"""Writes one test case (pictures, coarse field, settings and frame sequence)
into a folder for frc_refine_tb and check.py, or lists the cases."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import clamp_cases  # noqa: E402

SEQ_FULL, SEQ_COPY, SEQ_ABORT, SEQ_RESET, SEQ_STILL = range(5)
LEVEL = 4  # 8-bit levels scaled to 10 bits
HIT_LATENCY = 6

# Pixels per core clock that the refinement must deliver at the top level
RATE_TARGET = 3.2
RATE_CASES = ("perf_pan4k_mixed", "perf_jitter", "random_a", "random_b", "perf_small_k1", "perf_vary_k1",
              "perf_vary_k15", "miss_pan4k", "miss_pan4k_k15", "miss_tall_pan4k", "miss_tall_pan4k_k15")

# Touches that miss wait for a 250-cycle memory and the fill behind it. A
# port holds three tile rows of its frame at 3840 wide on the pictures of 32
# lines, and five, its share of the working set in the block plan, on those
# of 64 lines, which need eight.
MISS_LATENCY = 300
CACHE_TILES = 360
CACHE_TILES_TALL = 600


# ============================================================================
# Pictures
# ============================================================================
def texture(rng, height, width, smooth=2):
    noise = rng.integers(0, 1024, size=(height + 8, width + 8)).astype(np.float64)
    for _ in range(smooth):
        noise = (noise + np.roll(noise, 1, 0) + np.roll(noise, 1, 1) + np.roll(noise, (1, 1), (0, 1))) / 4
    picture = noise[4:4 + height, 4:4 + width]
    picture = (picture - picture.min()) / max(1.0, picture.max() - picture.min()) * 1000 + 10
    return np.clip(picture.astype(np.int64), 0, 1023)


def shifted(picture, vx, vy, rng=None, noise=0):
    """B(p) = A(p - v) with the edge replicated."""
    height, width = picture.shape
    y, x = np.mgrid[0:height, 0:width]
    out = picture[np.clip(y - vy, 0, height - 1), np.clip(x - vx, 0, width - 1)]
    if noise and rng is not None:
        out = np.clip(out + rng.integers(-noise, noise + 1, size=out.shape), 0, 1023)
    return out


def uniform_field(height, width, qx, qy, reliable=1):
    field = np.zeros((height // 8, width // 8, 3), dtype=np.int64)
    field[..., 0] = qx
    field[..., 1] = qy
    field[..., 2] = reliable
    return field


def random_field(rng, height, width, search_x, search_y):
    rx, ry = min(search_x, 128) >> 1, min(search_y, 64) >> 1
    field = np.zeros((height // 8, width // 8, 3), dtype=np.int64)
    field[..., 0] = rng.integers(-rx, rx + 1, size=field.shape[:2])
    field[..., 1] = rng.integers(-ry, ry + 1, size=field.shape[:2])
    field[..., 2] = rng.integers(0, 2, size=field.shape[:2])
    return field


# ============================================================================
# Cases
# ============================================================================
def base(width, height, k, **extra):
    case = dict(width=width, height=height, k=k, search_x=128, search_y=64, k_weight=0, center=0,
                ready_pct=100, stall_pct=0, cvec_lat_max=8, hit_latency=HIT_LATENCY, tile_extra_max=0,
                miss_latency=0, cache_tiles=0, seq=[(SEQ_FULL, 0)], err=[])
    case.update(extra)
    return case


def case_pan(name):
    rng = np.random.default_rng(11)
    if name == "pan_even":
        width, height, k, vx, vy = 128, 32, 8, 6, 2
    elif name == "pan_odd":
        width, height, k, vx, vy = 128, 32, 5, 3, -1
    else:
        width, height, k, vx, vy = 256, 16, 11, -7, 3
    ya = texture(rng, height, width)
    yb = shifted(ya, vx, vy)
    field = uniform_field(height, width, vx // 2, vy // 2)
    return base(width, height, k, k_weight=13), ya, yb, field


def case_thin_line(name):
    width, height = 128, 32
    ya = np.full((height, width), 100 * LEVEL, dtype=np.int64)
    yb = ya.copy()
    ya[:, 40] = 220 * LEVEL
    move = 0 if name == "thin_line_still" else 5
    yb[:, 40 + move] = 220 * LEVEL
    field = uniform_field(height, width, 0, 0)
    return base(width, height, 8, k_weight=13), ya, yb, field


def case_edges():
    rng = np.random.default_rng(3)
    width, height = 128, 32
    ya = texture(rng, height, width)
    yb = shifted(ya, 2, 1, rng, 4)
    sx, sy = 40, 24
    rx, ry = sx >> 1, sy >> 1
    field = random_field(rng, height, width, sx, sy)
    bh, bw = field.shape[:2]
    # every border block points out of the picture, corners both ways
    field[:, 0, 0] = -rx
    field[:, bw - 1, 0] = rx
    field[0, :, 1] = -ry
    field[bh - 1, :, 1] = ry
    return base(width, height, 3, search_x=sx, search_y=sy, k_weight=13), ya, yb, field


def case_random(name, seed):
    rng = np.random.default_rng(seed)
    width, height = {"random_wide": (256, 24), "min_size": (64, 16)}.get(name, (128, 32))
    ya = texture(rng, height, width, smooth=int(rng.integers(0, 3)))
    yb = shifted(ya, int(rng.integers(-9, 10)), int(rng.integers(-5, 6)), rng, 20)
    sx, sy = int(rng.integers(8, 140)), int(rng.integers(0, 70))
    if name == "search_y_zero":
        sy = 0
    field = random_field(rng, height, width, sx, sy)
    k = int(rng.integers(1, 16))
    case = base(width, height, k, search_x=sx, search_y=sy, k_weight=int(rng.integers(0, 65)),
                center=int(rng.integers(0, 2)))
    if name == "random_center":
        case.update(center=1, k_weight=13)
    elif name == "k_max":
        case.update(k_weight=64, center=0)
    elif name == "k_zero":
        case.update(k_weight=0)
    elif name == "k_phase_1":
        case.update(k=1)
    elif name == "k_phase_15":
        case.update(k=15)
    return case, ya, yb, field


def case_ties():
    """Two-level pictures and small coarse vectors, so that equal BME and
    equal lengths are common and the candidate index decides."""
    rng = np.random.default_rng(77)
    width, height = 128, 32
    ya = rng.integers(0, 2, size=(height, width)) * 4
    yb = shifted(ya, 1, 0)
    field = random_field(rng, height, width, 4, 4)
    return base(width, height, 8, search_x=16, search_y=8, k_weight=0), ya, yb, field


def case_read_error(name):
    rng = np.random.default_rng(41)
    if name == "rresp_err_far":
        # A full-range pan, so reaches run far from the block into bad tiles
        width, height = 512, 32
        ya = texture(rng, height, width, smooth=1)
        yb = shifted(ya, 128, 64)
        field = uniform_field(height, width, 64, 32)
        field[:, 1::2, 0] = rng.integers(-64, 65, size=field[:, 1::2, 0].shape)
        case = base(width, height, 9, k_weight=13, center=1, err=[(1, 15, 3), (0, 2, 0), (1, 9, 1)])
        return case, ya, yb, field
    case, ya, yb, field = case_random("random_b", 23)
    if name == "rresp_err_edges":
        # corner tiles, reached only after clamping into the picture
        case["err"] = [(0, 0, 0), (1, 3, 3), (0, 3, 0), (1, 0, 3)]
    else:
        case.update(ready_pct=60, stall_pct=25, tile_extra_max=30, cvec_lat_max=20)
        case["err"] = [(0, 1, 2), (1, 2, 1), (1, 1, 1)]
        case["seq"] = [(SEQ_FULL, 0), (SEQ_ABORT, 500), (SEQ_FULL, 0)]
    return case, ya, yb, field


def case_special(name):
    case, ya, yb, field = case_random("random_a", 21)
    if name == "rresp_err":
        case["err"] = [(0, 1, 1), (1, 3, 2), (0, 2, 3)]
        case["seq"] = [(SEQ_FULL, 0)]
    elif name == "abort":
        case["seq"] = [(SEQ_ABORT, 700), (SEQ_FULL, 0)]
    elif name == "reset":
        case["seq"] = [(SEQ_RESET, 900), (SEQ_FULL, 0)]
    elif name == "backpressure":
        case.update(ready_pct=35, stall_pct=30, tile_extra_max=24, cvec_lat_max=40)
        case["seq"] = [(SEQ_FULL, 0), (SEQ_FULL, 0)]
    elif name == "skip":
        case["seq"] = [(SEQ_COPY, 2000), (SEQ_STILL, 2000), (SEQ_FULL, 0)]
    elif name == "tile_slow":
        # misses of up to 200 cycles keep every tag of a port in use
        case.update(tile_extra_max=200)
        case["seq"] = [(SEQ_FULL, 0), (SEQ_FULL, 0)]
    elif name == "abort_slow":
        # answers of the aborted frame land well into the next one
        case.update(tile_extra_max=200)
        case["seq"] = [(SEQ_ABORT, 600), (SEQ_FULL, 0), (SEQ_ABORT, 300), (SEQ_FULL, 0)]
    return case, ya, yb, field


def case_paper(name):
    import motion
    scene = motion.paper_scene(1 if name == "paper_coarse" else 0)
    cfg = scene["cfg"]
    height, width = scene["ya"].shape
    case = base(width, height, scene["k"], search_x=cfg.search_x, search_y=cfg.search_y,
                k_weight=cfg.k_weight, center=int(cfg.center))
    case["paper"] = 0 if name == "paper_coarse" else 1
    return case, scene["ya"], scene["yb"], scene["field"]


def case_perf(name, height=None):
    rng = np.random.default_rng(5)
    if name == "perf_jitter":
        # An odd pan whose coarse vectors round either way from block to
        # block, so held chunks keep missing a line pair of the new reach.
        width, height, k, vx, vy = 256, 32, 8, 5, 3
        ya = texture(rng, height, width, smooth=1)
        yb = shifted(ya, vx, vy)
        field = uniform_field(height, width, 2, 1)
        field[..., 0] += rng.integers(0, 2, size=field.shape[:2])
        field[..., 1] += rng.integers(0, 2, size=field.shape[:2])
        return base(width, height, k, k_weight=13), ya, yb, field
    if name in ("perf_vary_k1", "perf_vary_k15"):
        # Every other block keeps the true vector and the blocks between take
        # small vectors, so no block shares its coarse vector with a neighbour.
        width, k, vx, vy = 3840, int(name[len("perf_vary_k"):]), 128, 64
        height = height or 32
        ya = texture(rng, height, width, smooth=1)
        yb = shifted(ya, vx, vy)
        field = uniform_field(height, width, vx // 2, vy // 2)
        shape = field[:, 1::2, 0].shape
        field[:, 1::2, 0] = rng.integers(-10, 8, size=shape)
        field[:, 1::2, 1] = rng.integers(-8, 8, size=shape)
        return base(width, height, k, k_weight=13), ya, yb, field
    if name == "perf_pan4k":
        width, k, vx, vy = 3840, 8, 128, 64
    elif name == "perf_pan4k_k15":
        width, k, vx, vy = 3840, 15, 128, 64
    elif name == "perf_pan4k_mixed":
        width, k, vx, vy = 3840, 7, 128, 64
    else:
        width, k, vx, vy = 3840, 1, 6, 2
    height = height or (16 if name == "perf_small_k1" else 32)
    ya = texture(rng, height, width, smooth=1)
    yb = shifted(ya, vx, vy)
    field = uniform_field(height, width, vx // 2, vy // 2)
    if name == "perf_pan4k_mixed":
        # The coarse field of the full-range pan at the top level keeps the
        # true vector on about 63% of the blocks and small vectors elsewhere.
        small = rng.random(field.shape[:2]) < 0.37
        field[..., 0] = np.where(small, rng.integers(-10, 8, size=field.shape[:2]), field[..., 0])
        field[..., 1] = np.where(small, rng.integers(-8, 8, size=field.shape[:2]), field[..., 1])
    return base(width, height, k, k_weight=13), ya, yb, field


def case_miss(name):
    """The full-range pan and the field that changes on every block, each
    behind a cache model in which a tile not touched before misses."""
    if name == "miss_abort":
        # frame starts while touches wait for their fills
        case, ya, yb, field = case_random("random_a", 21)
        case["seq"] = [(SEQ_ABORT, 400), (SEQ_FULL, 0), (SEQ_ABORT, 1500), (SEQ_FULL, 0)]
        case.update(stall_pct=20, tile_extra_max=10)
        case.update(miss_latency=MISS_LATENCY, cache_tiles=CACHE_TILES)
    elif name.startswith("miss_tall_"):
        case, ya, yb, field = case_perf(name.replace("miss_tall_", "perf_"), height=64)
        case.update(miss_latency=MISS_LATENCY, cache_tiles=CACHE_TILES_TALL)
    else:
        case, ya, yb, field = case_perf(name.replace("miss_", "perf_"))
        case.update(miss_latency=MISS_LATENCY, cache_tiles=CACHE_TILES)
    return case, ya, yb, field


CASES = ["paper", "paper_coarse", "pan_even", "pan_odd", "pan_wide", "thin_line_still", "thin_line_moving", "edges",
         "random_a", "random_b", "random_wide", "min_size", "random_center", "k_max", "k_zero", "search_y_zero",
         "k_phase_1", "k_phase_15", "ties", "rresp_err", "abort", "reset", "backpressure", "skip", "perf_pan4k",
         "perf_small_k1", "perf_jitter", "clip_pan", "clip_cross", "perf_pan4k_k15",
         "perf_pan4k_mixed", "perf_vary_k1", "perf_vary_k15", "rresp_err_edges", "rresp_err_far",
         "rresp_err_stall", "tile_slow", "abort_slow", "miss_pan4k", "miss_pan4k_k15", "miss_vary_k1",
         "miss_vary_k15", "miss_abort", "miss_tall_pan4k", "miss_tall_pan4k_k15", "miss_tall_vary_k1",
         "miss_tall_vary_k15"] + clamp_cases.CASES


def make(name):
    if name.startswith("paper"):
        return case_paper(name)
    if name.startswith("pan_"):
        return case_pan(name)
    if name.startswith("thin_line"):
        return case_thin_line(name)
    if name == "edges":
        return case_edges()
    if name in ("random_a", "random_b", "random_wide", "min_size", "random_center", "k_max", "k_zero",
                "search_y_zero", "k_phase_1", "k_phase_15"):
        return case_random(name, 100 + CASES.index(name))
    if name == "ties":
        return case_ties()
    if name in ("rresp_err", "abort", "reset", "backpressure", "skip", "tile_slow", "abort_slow"):
        return case_special(name)
    if name.startswith("rresp_err_"):
        return case_read_error(name)
    if name.startswith("perf_"):
        return case_perf(name)
    if name.startswith("miss_"):
        return case_miss(name)
    if name.startswith("clip_"):
        import clip_cases
        return clip_cases.case_clip(name, base)
    if name in clamp_cases.CASES:
        return clamp_cases.case_clamp(name, sys.modules[__name__])
    raise SystemExit(f"unknown case {name}")


# ============================================================================
# Files
# ============================================================================
def field_word(entry):
    x, y, reliable = (int(v) for v in entry)
    return (x & 0xFF) | (y & 0x7F) << 8 | (reliable & 1) << 15


def write(folder, case, ya, yb, field):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "case.txt"), "w") as out:
        for key in ("width", "height", "k", "search_x", "search_y", "k_weight", "center", "ready_pct",
                    "stall_pct", "cvec_lat_max", "hit_latency", "tile_extra_max", "miss_latency",
                    "cache_tiles"):
            out.write(f"{key} {case[key]}\n")
        for key in ("paper", "rate_target"):
            if key in case:
                out.write(f"{key} {case[key]}\n")
        for kind, arg in case["seq"]:
            out.write(f"seq {kind} {arg}\n")
        for side, tx, ty in case["err"]:
            out.write(f"err {side} {tx} {ty}\n")
    for name, picture in (("ya.hex", ya), ("yb.hex", yb)):
        np.savetxt(os.path.join(folder, name), picture.reshape(-1), fmt="%03x")
    words = [field_word(entry) for entry in field.reshape(-1, 3)]
    np.savetxt(os.path.join(folder, "field.hex"), np.array(words), fmt="%04x")
    np.save(os.path.join(folder, "ya.npy"), ya)
    np.save(os.path.join(folder, "yb.npy"), yb)
    np.save(os.path.join(folder, "field.npy"), field)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--make")
    parser.add_argument("--dir")
    args = parser.parse_args()
    if args.list:
        print("\n".join(CASES))
        return
    case, ya, yb, field = make(args.make)
    if args.make in RATE_CASES:
        case["rate_target"] = RATE_TARGET
    write(args.dir, case, ya, yb, field)


if __name__ == "__main__":
    main()
