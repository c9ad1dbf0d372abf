#!/usr/bin/env python3
# ============================================================================
# gen.py : coarse estimator stimulus, scenes and memory images
# ============================================================================

import argparse
import json
import os

import numpy as np

PAGE = 4096
QTR_LINE = 2048
QTR_BASE = 0x100
QTR_STRIDE = 0x80
FIELD_BASE = 0x1000
FIELD_SLOT_PAGES = 68

# Frame modes of the testbench
WAIT_READY = 0
WAIT_FIXED = 1
RESET_AFTER = 2
DISABLE_AFTER = 3
WITHDRAW_READY = 4
WITHDRAW_FIXED = 5
WITHDRAW_LAST_ROW = 6
START_SOON = 7


# ============================================================================
# Scenes at quarter resolution
# ============================================================================
def texture(rng, height, width, detail=0.35):
    """Smooth random luma with some fine detail, 8 bits."""
    coarse = rng.integers(0, 256, size=(height // 8 + 3, width // 8 + 3)).astype(float)
    ys = np.arange(height)[:, None] / 8.0
    xs = np.arange(width)[None, :] / 8.0
    y0, x0 = ys.astype(int), xs.astype(int)
    fy, fx = ys - y0, xs - x0
    smooth = ((1 - fy) * (1 - fx) * coarse[y0, x0] + (1 - fy) * fx * coarse[y0, x0 + 1]
              + fy * (1 - fx) * coarse[y0 + 1, x0] + fy * fx * coarse[y0 + 1, x0 + 1])
    fine = rng.integers(-64, 64, size=(height, width))
    return np.clip(smooth + detail * fine, 0, 255).astype(np.int64)


def pan(rng, qw, qh, frames, vx, vy, noise=0):
    margin_x = abs(vx) * frames + 8
    margin_y = abs(vy) * frames + 8
    canvas = texture(rng, qh + 2 * margin_y, qw + 2 * margin_x)
    pictures = []
    for t in range(frames):
        top = margin_y - vy * t
        left = margin_x - vx * t
        picture = canvas[top:top + qh, left:left + qw].copy()
        if noise:
            picture = np.clip(picture + rng.integers(-noise, noise + 1, picture.shape), 0, 255)
        pictures.append(picture)
    return pictures


def steps(rng, qw, qh, frames, vectors):
    """A pan whose vector changes from one pair of frames to the next."""
    moves = [vectors[t % len(vectors)] for t in range(frames - 1)]
    margin_x = sum(abs(vx) for vx, _ in moves) + 8
    margin_y = sum(abs(vy) for _, vy in moves) + 8
    canvas = texture(rng, qh + 2 * margin_y, qw + 2 * margin_x)
    top, left = margin_y, margin_x
    pictures = [canvas[top:top + qh, left:left + qw].copy()]
    for vx, vy in moves:
        top -= vy
        left -= vx
        pictures.append(canvas[top:top + qh, left:left + qw].copy())
    return pictures


def crossing(rng, qw, qh, frames, noise=4):
    """Two textured squares crossing over a slowly panning background."""
    background = pan(rng, qw, qh, frames, 1, 0)
    size = max(8, min(qw, qh) // 3)
    first = texture(rng, size, size, 0.6)
    second = texture(rng, size, size, 0.6)
    pictures = []
    for t in range(frames):
        picture = background[t].copy()
        x1 = 4 + 6 * t
        y1 = qh // 4 + 2 * t
        x2 = qw - size - 4 - 5 * t
        y2 = qh // 2 - 3 * t
        for block, x, y in ((first, x1, y1), (second, x2, y2)):
            x0, y0 = max(0, x), max(0, y)
            x1c, y1c = min(qw, x + size), min(qh, y + size)
            if x0 < x1c and y0 < y1c:
                picture[y0:y1c, x0:x1c] = block[y0 - y:y1c - y, x0 - x:x1c - x]
        picture = np.clip(picture + rng.integers(-noise, noise + 1, picture.shape), 0, 255)
        pictures.append(picture)
    return pictures


def noise_scene(rng, qw, qh, frames):
    return [rng.integers(0, 256, size=(qh, qw)).astype(np.int64) for _ in range(frames)]


def scene_cut(rng, qw, qh, frames, cut):
    first = pan(rng, qw, qh, frames, 3, 1)
    second = pan(rng, qw, qh, frames, -2, 2)
    return [first[t] if t < cut else second[t] for t in range(frames)]


def flicker(rng, qw, qh, frames):
    """A textured square panning over a field that is black in even frames
    and white in odd ones, where every candidate has SAD 4080 and the
    penalties decide alone, mostly saturated."""
    size = max(8, min(qw, qh) // 3)
    square = texture(rng, size, size, 0.6)
    pictures = []
    for t in range(frames):
        picture = np.full((qh, qw), 255 * (t % 2), dtype=np.int64)
        x, y = 4 + 5 * t, qh // 4 + t
        x1, y1 = min(qw, x + size), min(qh, y + size)
        picture[y:y1, x:x1] = square[:y1 - y, :x1 - x]
        pictures.append(picture)
    return pictures


# ============================================================================
# Cases
# ============================================================================
def frame(k, a, b, mode=WAIT_READY, cycles=4000000, has_a=1, has_b=1, copy=0):
    return dict(k=k, a=a, b=b, mode=mode, cycles=cycles, has_a=has_a, has_b=has_b, copy=copy)


def chain(ks, mode=WAIT_READY, cycles=4000000):
    return [frame(k, i, i + 1, mode, cycles) for i, k in enumerate(ks)]


FAST = dict(rd_lat=(4, 40), wr_lat=(4, 40), rd_ready=70, wr_ready=70, data_ready=70)
SLOW = dict(rd_lat=(200, 400), wr_lat=(200, 400), rd_ready=50, wr_ready=50, data_ready=50)
QUICK = dict(rd_lat=(2, 6), wr_lat=(2, 6), rd_ready=100, wr_ready=100, data_ready=100)
STEPS = [(6, 2), (-5, 3), (9, -2), (-3, -4), (4, 5), (-7, 1)]


def draw_penalty(rng):
    """Zero, the largest value or any value, a third of the time each."""
    choice = int(rng.integers(0, 3))
    if choice == 0:
        return 0
    if choice == 1:
        return 255
    return int(rng.integers(0, 256))


def draw_kinds(rng):
    """SPATIAL, TEMPORAL, ZERO and GLOBAL of COARSE_PENALTY."""
    return [draw_penalty(rng) for _ in range(4)]


def random_case(seed):
    """A case with its size, scene, settings and memory drawn from seed."""
    rng = np.random.default_rng(seed)
    width = 64 * int(rng.integers(1, 11))
    height = 8 * int(rng.integers(2, 35))
    kind = ["pan", "crossing", "noise", "cut"][int(rng.integers(0, 4))]
    if kind == "pan":
        scene = ("pan", int(rng.integers(-40, 41)), int(rng.integers(-20, 21)))
    elif kind == "cut":
        scene = ("cut", 1)
    else:
        scene = (kind,)
    ks = [int(k) for k in rng.integers(1, 16, size=3)]
    low = int(rng.integers(1, 100))
    mem = dict(rd_lat=(low, low + int(rng.integers(0, 200))),
               wr_lat=(low, low + int(rng.integers(0, 200))),
               rd_ready=int(rng.integers(20, 101)), wr_ready=int(rng.integers(20, 101)),
               data_ready=int(rng.integers(20, 101)))
    return dict(width=width, height=height, scene=scene, seed=seed, frames=chain(ks),
                mem=mem, search=(int(rng.integers(0, 256)), int(rng.integers(0, 128))),
                thresh=int(rng.integers(0, 4096)), penalty=draw_penalty(rng),
                rng_seed=int(rng.integers(0, 1 << 32)), vport=(20, 20), kinds=draw_kinds(rng))


def cases():
    c = {}
    c["pan_small"] = dict(width=256, height=128, scene=("pan", 5, 2), seed=11,
                          frames=chain([8, 3, 13]), mem=FAST)
    c["pan_odd"] = dict(width=320, height=200, scene=("pan", -7, 3), seed=12,
                        frames=chain([1, 15, 5, 9]), mem=FAST, thresh=300, penalty=40,
                        rng_seed=0x1234)
    c["pan_even"] = dict(width=384, height=144, scene=("pan", 12, -6), seed=13,
                         frames=chain([4, 8, 12]), mem=FAST, search=(64, 32))
    c["pan_full"] = dict(width=512, height=272, scene=("pan", 60, 28), seed=14,
                         frames=chain([6, 2, 14]), mem=FAST, thresh=100, penalty=16,
                         search=(255, 127))
    c["pan_range_y0"] = dict(width=256, height=64, scene=("pan", 9, 0), seed=15,
                             frames=chain([7, 7]), mem=FAST, search=(40, 0))
    c["crossing"] = dict(width=384, height=192, scene=("crossing",), seed=16,
                         frames=chain([5, 11, 3]), mem=FAST, thresh=200, penalty=24,
                         rng_seed=0)
    c["noise"] = dict(width=192, height=96, scene=("noise",), seed=17,
                      frames=chain([3, 10]), mem=FAST, thresh=1500, penalty=255,
                      rng_seed=0xFFFFFFFF)
    c["scene_cut"] = dict(width=256, height=160, scene=("cut", 2), seed=18,
                          frames=chain([8, 8, 8, 8]), mem=FAST, thresh=400)
    c["read_error"] = dict(width=256, height=160, scene=("pan", 4, -3), seed=19,
                           frames=chain([6, 10]), mem=FAST,
                           bad=dict(a=[0, 17, 40, 79], b=[3, 41, 66]))
    c["write_error"] = dict(width=256, height=128, scene=("pan", 3, 1), seed=20,
                            frames=chain([5, 9, 12, 7], WAIT_FIXED, 40000), mem=FAST,
                            wrerr=[dict(field=1, slot=2, row=5, count=1),
                                   dict(field=2, slot=0, row=2, count=1)])
    c["abandon"] = dict(width=256, height=144, scene=("pan", -5, 4), seed=21,
                        frames=[frame(7, 0, 1), frame(9, 1, 2, WAIT_FIXED, 9000),
                                frame(3, 1, 2, WAIT_FIXED, 22000), frame(12, 2, 3),
                                frame(4, 3, 3, copy=1, mode=WAIT_FIXED, cycles=3000),
                                frame(6, 3, 4)],
                        mem=FAST)
    c["abandon_early"] = dict(width=320, height=160, scene=("pan", 3, -4), seed=28,
                              frames=[frame(6, 0, 1, WAIT_FIXED, 500),
                                      frame(6, 0, 1, WAIT_FIXED, 600), frame(9, 1, 2)],
                              mem=SLOW)
    # Writes are accepted slowly, so a row burst lasts long enough for the
    # frame start of the second frame to meet it.
    c["abandon_write"] = dict(width=256, height=144, scene=("pan", -9, 5), seed=38,
                              frames=[frame(7, 0, 1), frame(9, 1, 2, WAIT_FIXED, 4800),
                                      frame(5, 2, 3)],
                              mem=dict(rd_lat=(4, 40), wr_lat=(4, 40), rd_ready=70,
                                       wr_ready=10, data_ready=5))
    c["late"] = dict(width=320, height=128, scene=("pan", 6, 2), seed=22,
                     frames=[frame(5, 0, 1), frame(8, 1, 2, WAIT_FIXED, 11000),
                             frame(8, 1, 2, WAIT_FIXED, 60000), frame(10, 2, 3)],
                     mem=SLOW)
    c["reset"] = dict(width=256, height=128, scene=("pan", 2, 2), seed=23,
                      frames=[frame(5, 0, 1), frame(9, 1, 2, RESET_AFTER, 7000),
                              frame(11, 2, 3), frame(4, 3, 4)],
                      mem=FAST)
    c["disable"] = dict(width=256, height=128, scene=("pan", 4, 0), seed=24,
                        frames=[frame(5, 0, 1), frame(9, 1, 2, DISABLE_AFTER, 5000),
                                frame(11, 2, 3)],
                        mem=FAST)
    # Withdrawn schedules, as the sequencer drops them after an output reset.
    # The vector changes from pair to pair, so a field estimated from the
    # wrong previous final field shows in its global candidate.
    c["withdraw_ready"] = dict(width=256, height=128, scene=("steps", STEPS), seed=39,
                               frames=[frame(8, 0, 1), frame(5, 1, 2, WITHDRAW_READY, 300),
                                       frame(11, 1, 2), frame(6, 2, 3),
                                       frame(9, 3, 4, WITHDRAW_READY, 900),
                                       frame(4, 4, 5), frame(7, 5, 6)],
                               mem=FAST, vport=(30, 30), withdrawn_ready=2)
    c["withdraw_twice"] = dict(width=64, height=24, scene=("steps", STEPS), seed=40,
                               frames=[frame(8, 0, 1), frame(5, 1, 2, WITHDRAW_READY, 200),
                                       frame(11, 1, 2, WITHDRAW_READY, 0),
                                       frame(3, 2, 3), frame(10, 3, 4)],
                               mem=FAST, vport=(40, 40), withdrawn_ready=2)
    c["withdraw_run"] = dict(width=192, height=96, scene=("steps", STEPS), seed=41,
                             frames=[frame(7, 0, 1), frame(9, 1, 2, WITHDRAW_FIXED, 2500),
                                     frame(9, 1, 2, WITHDRAW_LAST_ROW, 0),
                                     frame(4, 1, 2), frame(12, 2, 3),
                                     frame(6, 3, 3, WITHDRAW_FIXED, 400, copy=1),
                                     frame(6, 3, 4, WITHDRAW_READY, 100), frame(6, 3, 4),
                                     frame(2, 4, 5)],
                             mem=FAST, vport=(30, 30), withdrawn_ready=1)
    # Quick memory and a frame start right after field_ready, while the
    # median of the new current field is still being formed.
    c["median_late"] = dict(width=256, height=96, scene=("steps", STEPS), seed=42,
                            frames=[frame(8, 0, 1, START_SOON, 0), frame(5, 1, 2, START_SOON, 3),
                                    frame(11, 2, 3, START_SOON, 20), frame(6, 3, 4),
                                    frame(9, 4, 5)],
                            mem=QUICK, vport=(30, 30), late_starts=3)
    c["withdraw_gaming"] = dict(width=64, height=32, scene=("steps", STEPS), seed=43,
                                frames=[frame(8, 0, 1), frame(5, 1, 2, WITHDRAW_READY, 150),
                                        frame(5, 1, 2), frame(12, 2, 3),
                                        frame(3, 3, 4, WITHDRAW_READY, 40), frame(7, 4, 5),
                                        frame(9, 5, 6)],
                                mem=FAST, vport=(40, 40), withdrawn_ready=2)
    c["vports"] = dict(width=320, height=128, scene=("pan", 6, -2), seed=25,
                       frames=chain([7, 9, 3, 12], WAIT_FIXED, 60000), mem=FAST,
                       vport=(30, 30))
    c["vports_rows"] = dict(width=256, height=128, scene=("pan", -3, 5), seed=31,
                            frames=chain([5, 10, 2, 14, 6], WAIT_FIXED, 30000), mem=FAST,
                            vport=(40, 40), vport_rows=1)
    c["backpressure"] = dict(width=256, height=144, scene=("pan", -9, 5), seed=26,
                             frames=chain([2, 13]), vport=(20, 20),
                             mem=dict(rd_lat=(1, 120), wr_lat=(1, 120), rd_ready=15,
                                      wr_ready=15, data_ready=15))
    c["perf4k"] = dict(width=3840, height=128, scene=("pan", 11, 3), seed=27,
                       frames=chain([8, 5]), mem=dict(rd_lat=(250, 250), wr_lat=(250, 250),
                                                      rd_ready=100, wr_ready=100,
                                                      data_ready=100))
    c["tiny"] = dict(width=64, height=16, scene=("pan", 1, 1), seed=30,
                     frames=chain([3, 13, 8]), mem=FAST, vport=(40, 40))
    for index, seed in enumerate((101, 202, 303, 404, 505)):
        c[f"random_{index}"] = random_case(seed)

    # COARSE_PENALTY, given as SPATIAL, TEMPORAL, ZERO and GLOBAL
    c["kinds_off"] = dict(width=256, height=128, scene=("pan", 7, -3), seed=33,
                          frames=chain([8, 4, 12]), mem=FAST, penalty=12, kinds=[0, 0, 0, 0])
    c["kinds_max"] = dict(width=320, height=160, scene=("crossing",), seed=34,
                          frames=chain([6, 10, 3]), mem=FAST, thresh=2000, penalty=255,
                          kinds=[255, 255, 255, 255], kinds_matter=True)
    c["kinds_zero"] = dict(width=384, height=144, scene=("pan", -11, 5), seed=35,
                           frames=chain([8, 5, 11]), mem=FAST, thresh=600, penalty=30,
                           kinds=[2, 6, 90, 10], kinds_matter=True)
    # In the flicker scene every saturated cost ties at 4095, where the zero
    # candidate wins by its order, while TEMPORAL 15 and SPATIAL 16 would win
    # without saturation.
    c["saturate"] = dict(width=256, height=128, scene=("flicker",), seed=36,
                         frames=chain([8, 3, 13]), mem=FAST, thresh=4094, penalty=17,
                         kinds=[255, 15, 16, 200], kinds_matter=True)
    c["saturate_all"] = dict(width=256, height=128, scene=("flicker",), seed=37,
                             frames=chain([5, 9, 12]), mem=FAST, thresh=4094, penalty=17,
                             kinds=[16, 40, 255, 90], kinds_matter=True)

    # The memory port's default coarse limit of 4 reads, and 20 always-ready
    # bursts of other clients sharing the read data as in the top-level pan.
    c["perf4k_shared"] = dict(width=3840, height=256, scene=("pan", 11, 3), seed=32,
                              frames=chain([8, 5]), bus=(4, 20),
                              mem=dict(rd_lat=(250, 282), wr_lat=(20, 36), rd_ready=100,
                                       wr_ready=100, data_ready=100))
    c["perf_gaming"] = dict(width=2560, height=128, scene=("pan", -13, 5), seed=29,
                            frames=chain([4, 11]), mem=c["perf4k"]["mem"])
    return c


# ============================================================================
# Writing a case
# ============================================================================
def pictures_for(case, rng):
    qw, qh = case["width"] // 2, case["height"] // 2
    count = max(max(f["a"], f["b"]) for f in case["frames"]) + 1
    kind = case["scene"][0]
    if kind == "pan":
        return pan(rng, qw, qh, count, case["scene"][1], case["scene"][2])
    if kind == "crossing":
        return crossing(rng, qw, qh, count)
    if kind == "noise":
        return noise_scene(rng, qw, qh, count)
    if kind == "flicker":
        return flicker(rng, qw, qh, count)
    if kind == "steps":
        return steps(rng, qw, qh, count, case["scene"][1])
    return scene_cut(rng, qw, qh, count, case["scene"][1])


def qtr_address(buffer, line):
    return (QTR_BASE + buffer * QTR_STRIDE) * PAGE + QTR_LINE * line


def field_row_address(slot, row):
    return (FIELD_BASE + FIELD_SLOT_PAGES * slot) * PAGE + 1024 * row


def write_case(name, case, out):
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(case["seed"])
    pictures = pictures_for(case, rng)
    width, height = case["width"], case["height"]
    search = case.get("search", (128, 64))
    thresh = case.get("thresh", 0xFFF)
    penalty = case.get("penalty", 0)
    # Cases that do not name the kind penalties draw them from their seed.
    kinds = case.get("kinds") or draw_kinds(np.random.default_rng([case["seed"], 1]))
    rng_seed = case.get("rng_seed", 1)
    mem = case["mem"]

    with open(os.path.join(out, "mem.hex"), "w") as handle:
        for buffer, picture in enumerate(pictures):
            for line in range(picture.shape[0]):
                row = picture[line].astype(np.uint8).tobytes()
                for beat in range(len(row) // 32):
                    chunk = row[32 * beat:32 * beat + 32]
                    address = qtr_address(buffer, line) + 32 * beat
                    handle.write(f"{address >> 5:x} {chunk[::-1].hex()}\n")
    np.save(os.path.join(out, "pictures.npy"), np.stack(pictures))

    lines = [f"cfg {width} {height} {search[0]} {search[1]} {thresh} {penalty} {rng_seed} "
             f"{QTR_BASE} {QTR_STRIDE} {FIELD_BASE}",
             f"mem {mem['rd_lat'][0]} {mem['rd_lat'][1]} {mem['wr_lat'][0]} {mem['wr_lat'][1]} "
             f"{mem['rd_ready']} {mem['wr_ready']} {mem['data_ready']}",
             "kinds " + " ".join(str(value) for value in kinds)]
    if "bus" in case:
        lines.append(f"bus {case['bus'][0]} {case['bus'][1]}")
    vport = case.get("vport", (0, 0))
    rows = case.get("vport_rows", case["height"] // 8)
    lines.append(f"vport {vport[0]} {vport[1]} {rows}")
    bad = case.get("bad", dict(a=[], b=[]))
    for side, key in ((0, "a"), (1, "b")):
        for line in bad[key]:
            buffers = {f["a"] if side == 0 else f["b"] for f in case["frames"]}
            for buffer in buffers:
                address = qtr_address(buffer, line)
                lines.append(f"rderr {address} {address + QTR_LINE - 1}")
    for entry in case.get("wrerr", []):
        address = field_row_address(entry["slot"], entry["row"])
        lines.append(f"wrerr {entry['field']} {address} {entry['count']}")
    for f in case["frames"]:
        lines.append(f"frame {f['mode']} {f['cycles']} {f['k']} {f['a']} {f['b']} "
                     f"{f['has_a']} {f['has_b']} {f['copy']}")
    lines.append("end")
    with open(os.path.join(out, "stim.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    description = dict(case)
    description["name"] = name
    description["search"] = list(search)
    description["thresh"] = thresh
    description["penalty"] = penalty
    description["kinds"] = list(kinds)
    description["rng_seed"] = rng_seed
    with open(os.path.join(out, "case.json"), "w") as handle:
        json.dump(description, handle, indent=1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    table = cases()
    for name in args.names or sorted(table):
        write_case(name, table[name], os.path.join(args.out, name))


if __name__ == "__main__":
    main()
