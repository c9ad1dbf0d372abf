#!/usr/bin/env python3
# ============================================================================
# gen_cases.py : refined and filtered fields for the median unit tests
# ============================================================================
# Usage: gen_cases.py CASE OUT_DIR
# Writes stim.txt for the testbench and case.npz for the checker.

import sys

import numpy as np

MODE_CHAIN = 0
MODE_OCC = 1

INTERP = dict(has_a=1, has_b=1, copy=0, k=8)
COPY = dict(has_a=1, has_b=1, copy=1, k=8)
PHASE_ZERO = dict(has_a=1, has_b=1, copy=0, k=0)
NO_B = dict(has_a=1, has_b=0, copy=0, k=8)
BLACK = dict(has_a=0, has_b=0, copy=0, k=8)

OCC_DEFAULT = dict(occ_bme=0x1FFF, occ_div=0, fade_bme=0x1FFF, fade_shift=0, fade_unreliable=0)


# ============================================================================
# Fields
# ============================================================================
def random_field(rng, width, height, range_x=128, range_y=64):
    vec = np.stack([rng.integers(-range_x, range_x + 1, (height, width)),
                    rng.integers(-range_y, range_y + 1, (height, width))], axis=-1)
    bme = rng.integers(0, 1 << 13, (height, width))
    reliable = block_reliable(rng, width, height, 50)
    return vec, bme, reliable


def wide_field(rng, width, height):
    """Every value the vector and residual fields can hold."""
    vec = np.stack([rng.integers(-256, 256, (height, width)),
                    rng.integers(-128, 128, (height, width))], axis=-1)
    extremes = rng.random((height, width)) < 0.3
    vec[..., 0] = np.where(extremes, rng.choice([-256, 255], (height, width)), vec[..., 0])
    vec[..., 1] = np.where(extremes, rng.choice([-128, 127], (height, width)), vec[..., 1])
    bme = rng.choice([0, 1, 8190, 8191, 4096], (height, width))
    bme = np.where(rng.random((height, width)) < 0.5, rng.integers(0, 8192, (height, width)), bme)
    reliable = rng.integers(0, 2, (height, width))
    return vec, bme, reliable


def block_reliable(rng, width, height, percent):
    blocks = rng.random((height // 8, width // 8)) * 100 >= percent
    return np.repeat(np.repeat(blocks, 8, axis=0), 8, axis=1).astype(np.int64)


def noisy(rng, vec, percent, spread):
    """Isolated outliers, which the median removes."""
    hit = rng.random(vec.shape[:2]) * 100 < percent
    noise = rng.integers(-spread, spread + 1, vec.shape)
    out = vec + np.where(hit[..., None], noise, 0)
    out[..., 0] = np.clip(out[..., 0], -128, 128)
    out[..., 1] = np.clip(out[..., 1], -64, 64)
    return out


def crossing_field(rng, width, height, shift):
    """Two objects crossing over a slowly panning background. Object 1 moves
    right and object 2 left, so each covers background at its leading edge
    (converging field) and uncovers it at its trailing edge (diverging)."""
    y, x = np.mgrid[0:height, 0:width]
    vec = np.zeros((height, width, 2), dtype=np.int64)
    vec[..., 0] = 2
    third = height // 3
    left = width // 4 + shift
    right = 3 * width // 4 - shift
    one = (y >= third // 2) & (y < third // 2 + third) & (x >= left - width // 8) & (x < left + width // 8)
    two = (y >= third) & (y < 2 * third + third // 2) & (x >= right - width // 8) & (x < right + width // 8)
    vec[one] = (24, 4)
    vec[two] = (-20, -6)
    # residual is high where the match breaks, near every object edge
    edge = np.zeros((height, width), dtype=bool)
    for mask in (one, two):
        grown = mask.copy()
        for dy in (-2, -1, 0, 1, 2):
            for dx in (-3, -2, -1, 0, 1, 2, 3):
                grown |= np.roll(np.roll(mask, dy, axis=0), dx, axis=1)
        edge |= grown & ~mask | mask & ~np.roll(mask, 2, axis=1) | mask & ~np.roll(mask, -2, axis=1)
    bme = np.where(edge, rng.integers(600, 2400, (height, width)), rng.integers(0, 200, (height, width)))
    vec = noisy(rng, vec, 3, 12)
    reliable = block_reliable(rng, width, height, 20)
    return vec, bme, reliable


def edge_field(rng, width, height):
    """Distinct values along every picture edge and corner."""
    vec, bme, reliable = random_field(rng, width, height, 8, 4)
    vec[0, :, :] = (100, -60)
    vec[-1, :, :] = (-100, 60)
    vec[:, 0, :] = (120, 50)
    vec[:, -1, :] = (-120, -50)
    vec[0, 0] = (-128, -64)
    vec[0, -1] = (128, 64)
    vec[-1, 0] = (128, -64)
    vec[-1, -1] = (-128, 64)
    vec[1, :, 0] = 90
    vec[:, 1, 1] = -40
    vec[:, -2, 0] = 70
    bme[0, :] = 8191
    bme[:, -1] = 4000
    return vec, bme, reliable


def threshold_field(rng, width, height, values):
    vec, _, reliable = random_field(rng, width, height, 40, 20)
    bme = rng.choice(np.asarray(values), (height, width))
    return vec, bme, reliable


# ============================================================================
# Frames
# ============================================================================
def frame(width, height, kind=INTERP, field=None, occ=None, abort_in=-1, abort_out=-1,
          reset_in=-1, scramble=0, k=None):
    entry = dict(width=width, height=height, **kind)
    if k is not None:
        entry["k"] = k
    entry.update(OCC_DEFAULT if occ is None else occ)
    entry.update(abort_in=abort_in, abort_out=abort_out, reset_in=reset_in, scramble=scramble)
    entry["field"] = field
    return entry


def occ(occ_bme, occ_div, fade_bme, fade_shift, fade_unreliable):
    return dict(occ_bme=occ_bme, occ_div=occ_div, fade_bme=fade_bme, fade_shift=fade_shift,
                fade_unreliable=fade_unreliable)


def random_occ(rng):
    return occ(int(rng.integers(0, 3000)), int(rng.integers(0, 400)), int(rng.integers(0, 3000)),
               int(rng.integers(0, 16)), int(rng.integers(0, 32)))


def build(name):
    """Returns (settings, frames). settings: mode, gaps in percent, flags."""
    rng = np.random.default_rng(sum(map(ord, name)) * 7919)
    settings = dict(mode=MODE_CHAIN, in_gap=30, mid_gap=30, stall=30, throughput=0, lead=4)
    frames = []

    if name == "random":
        for width, height in ((128, 32), (256, 24), (64, 40)):
            frames.append(frame(width, height, field=random_field(rng, width, height),
                                occ=random_occ(rng)))
    elif name == "wide_range":
        for width, height in ((128, 32), (192, 16)):
            frames.append(frame(width, height, field=wide_field(rng, width, height),
                                occ=occ(int(rng.integers(0, 8192)), int(rng.integers(0, 2048)),
                                        int(rng.integers(0, 8192)), int(rng.integers(0, 16)), 31)))
        frames.append(frame(128, 16, field=wide_field(rng, 128, 16), occ=occ(0, 0, 0, 0, 0)))
    elif name == "crossing":
        settings.update(in_gap=10, mid_gap=10, stall=10)
        for shift in (0, 24):
            frames.append(frame(256, 64, field=crossing_field(rng, 256, 64, shift),
                                occ=occ(500, 4, 800, 6, 0)))
        frames.append(frame(256, 64, field=crossing_field(rng, 256, 64, 40), occ=occ(500, 30, 800, 3, 0)))
    elif name == "thresholds":
        values = [0, 1, 2, 255, 256, 257, 1000, 1001, 1023, 1024, 1025, 4095, 4096, 8190, 8191]
        limits = (occ(0, 0, 0, 0, 0), occ(8191, 2047, 8191, 15, 31), occ(1000, 0, 1000, 0, 16),
                  occ(1024, 2047, 1024, 15, 17), occ(0, 1, 256, 4, 15), occ(8190, 0, 8190, 1, 1))
        for setting in limits:
            frames.append(frame(64, 16, field=threshold_field(rng, 64, 16, values), occ=setting))
        # largest divergence against the largest DIV
        vec = np.zeros((16, 64, 2), dtype=np.int64)
        vec[:, 32:, 0] = -256
        vec[:, :32, 0] = 255
        vec[8:, :, 1] = -128
        vec[:8, :, 1] = 127
        bme = np.full((16, 64), 8191)
        frames.append(frame(64, 16, field=(vec, bme, np.ones((16, 64), dtype=np.int64)),
                            occ=occ(0, 2047, 0, 0, 0)))
        flipped = np.zeros((16, 64, 2), dtype=np.int64)
        flipped[:, :32, 0] = -256
        flipped[:, 32:, 0] = 255
        flipped[:8, :, 1] = -128
        flipped[8:, :, 1] = 127
        frames.append(frame(64, 16, field=(flipped, bme, np.ones((16, 64), dtype=np.int64)),
                            occ=occ(8190, 2047, 0, 15, 0)))
    elif name == "fade_unreliable":
        for setting in (occ(8191, 0, 8191, 0, 9), occ(8191, 0, 300, 5, 31), occ(8191, 0, 300, 2, 0),
                        occ(8191, 0, 0, 9, 16)):
            vec, bme, _ = random_field(rng, 128, 32, 30, 15)
            reliable = block_reliable(rng, 128, 32, 40)
            frames.append(frame(128, 32, field=(vec, bme, reliable), occ=setting))
    elif name == "edges":
        for width, height in ((64, 16), (128, 24), (320, 16)):
            frames.append(frame(width, height, field=edge_field(rng, width, height),
                                occ=occ(100, 10, 2000, 8, 5)))
    elif name == "minimum":
        settings.update(in_gap=0, mid_gap=0, stall=0)
        for _ in range(2):
            frames.append(frame(64, 16, field=random_field(rng, 64, 16), occ=random_occ(rng)))
        frames.append(frame(64, 16, field=edge_field(rng, 64, 16), occ=random_occ(rng)))
    elif name == "abort":
        field = random_field(rng, 128, 32)
        frames.append(frame(128, 32, field=field, occ=random_occ(rng), abort_in=0))
        frames.append(frame(128, 32, field=random_field(rng, 128, 32), occ=random_occ(rng),
                            abort_in=200))
        frames.append(frame(192, 24, field=random_field(rng, 192, 24), occ=random_occ(rng),
                            abort_in=192 * 24 // 4 - 1))
        frames.append(frame(64, 16, field=random_field(rng, 64, 16), occ=random_occ(rng), abort_out=100))
        frames.append(frame(128, 32, field=random_field(rng, 128, 32), occ=random_occ(rng),
                            abort_out=128 * 32 // 4 - 1))
        frames.append(frame(128, 32, kind=COPY))
        frames.append(frame(256, 16, field=random_field(rng, 256, 16), occ=random_occ(rng)))
        frames.append(frame(128, 32, field=random_field(rng, 128, 32), occ=random_occ(rng), abort_in=37))
        frames.append(frame(128, 32, field=random_field(rng, 128, 32), occ=random_occ(rng)))
    elif name == "reset":
        frames.append(frame(128, 32, field=random_field(rng, 128, 32), occ=random_occ(rng), reset_in=300))
        frames.append(frame(128, 32, field=random_field(rng, 128, 32), occ=random_occ(rng)))
        frames.append(frame(64, 16, field=random_field(rng, 64, 16), occ=random_occ(rng), reset_in=5))
        frames.append(frame(64, 24, field=random_field(rng, 64, 24), occ=random_occ(rng)))
    elif name == "not_interpolated":
        for kind in (COPY, PHASE_ZERO, NO_B, BLACK):
            frames.append(frame(128, 16, kind=kind))
        frames.append(frame(128, 16, field=random_field(rng, 128, 16), occ=random_occ(rng)))
        frames.append(frame(128, 16, kind=COPY))
        frames.append(frame(128, 16, field=random_field(rng, 128, 16), occ=random_occ(rng), k=15))
        frames.append(frame(128, 16, field=random_field(rng, 128, 16), occ=random_occ(rng), k=1))
    elif name == "config_held":
        for _ in range(2):
            frames.append(frame(128, 24, field=random_field(rng, 128, 24), occ=random_occ(rng), scramble=1))
    elif name == "throughput":
        settings.update(in_gap=0, mid_gap=0, stall=0, throughput=1, lead=0)
        frames.append(frame(3840, 24, field=random_field(rng, 3840, 24), occ=random_occ(rng)))
        frames.append(frame(640, 64, field=random_field(rng, 640, 64), occ=random_occ(rng)))
        frames.append(frame(64, 16, field=random_field(rng, 64, 16), occ=random_occ(rng)))
    elif name == "occ_random":
        settings.update(mode=MODE_OCC, in_gap=35, stall=35)
        for width, height in ((128, 32), (64, 16), (256, 24)):
            frames.append(frame(width, height, field=random_field(rng, width, height), occ=random_occ(rng)))
        frames.append(frame(128, 16, field=wide_field(rng, 128, 16), occ=occ(0, 0, 0, 0, 0)))
    elif name == "occ_crossing":
        settings.update(mode=MODE_OCC, in_gap=20, stall=20)
        from_model = crossing_field(rng, 256, 64, 12)
        frames.append(frame(256, 64, field=from_model, occ=occ(500, 2, 800, 6, 3)))
        frames.append(frame(256, 64, field=from_model, occ=occ(500, 2, 800, 6, 3), abort_in=500))
        frames.append(frame(64, 16, field=edge_field(rng, 64, 16), occ=occ(100, 10, 2000, 8, 5)))
        frames.append(frame(64, 16, field=edge_field(rng, 64, 16), occ=occ(100, 10, 2000, 8, 5),
                            reset_in=100))
        frames.append(frame(64, 16, field=random_field(rng, 64, 16), occ=random_occ(rng)))
    elif name == "occ_throughput":
        settings.update(mode=MODE_OCC, in_gap=0, stall=0, throughput=1, lead=0)
        frames.append(frame(3840, 16, field=random_field(rng, 3840, 16), occ=random_occ(rng)))
        frames.append(frame(64, 16, field=random_field(rng, 64, 16), occ=random_occ(rng)))
    elif name.startswith("clip_"):
        from clip_fields import clip_frames
        frames.extend(clip_frames(name, frame))
    else:
        raise SystemExit(f"unknown case {name}")
    return settings, frames


# ============================================================================
# Output
# ============================================================================
def write(name, out_dir):
    settings, frames = build(name)
    lines = [f"{settings['mode']} {settings['in_gap']} {settings['mid_gap']} {settings['stall']} "
             f"{settings['throughput']} {settings['lead']} {len(frames)}"]
    arrays = {}
    for index, entry in enumerate(frames):
        fed = entry["field"] is not None
        lines.append(" ".join(str(int(entry[key])) for key in (
            "width", "height", "has_a", "has_b", "copy", "k", "occ_bme", "occ_div", "fade_bme",
            "fade_shift", "fade_unreliable", "abort_in", "abort_out", "reset_in", "scramble"))
            + f" {int(fed)}")
        if fed:
            vec, bme, reliable = (np.asarray(part, dtype=np.int64) for part in entry["field"])
            flat = np.concatenate([vec.reshape(-1, 2), bme.reshape(-1, 1), reliable.reshape(-1, 1)], axis=1)
            lines.extend(f"{a} {b} {c} {d}" for a, b, c, d in flat)
            arrays[f"vec{index}"] = vec
            arrays[f"bme{index}"] = bme
            arrays[f"reliable{index}"] = reliable
        arrays[f"params{index}"] = np.array([int(entry[key]) for key in (
            "width", "height", "has_a", "has_b", "copy", "k", "occ_bme", "occ_div", "fade_bme",
            "fade_shift", "fade_unreliable", "abort_in", "abort_out", "reset_in", "scramble")] + [int(fed)])
    arrays["settings"] = np.array([settings[key] for key in
                                   ("mode", "in_gap", "mid_gap", "stall", "throughput", "lead")])
    arrays["frames"] = np.array(len(frames))
    with open(f"{out_dir}/stim.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    np.savez(f"{out_dir}/case.npz", **arrays)


if __name__ == "__main__":
    write(sys.argv[1], sys.argv[2])
