#!/usr/bin/env python3
# ============================================================================
# check.py : compare the refined vectors of a run with the reference model
# ============================================================================
"""Checks every pixel that frc_refine_tb dumped against motion.refine(), the
completeness of every full frame, the read-error rule and its counter."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import motion  # noqa: E402

SEQ_FULL, SEQ_COPY, SEQ_ABORT, SEQ_RESET, SEQ_STILL = range(5)
UNMATCHED = 8191
MEASURE_FIELDS = ("cycles", "first", "requests_a", "requests_b", "stalls_a", "stalls_b", "answers_a",
                  "answers_b", "latency_a", "latency_b", "wait", "peak_a", "peak_b", "takes_a", "takes_b",
                  "misses_a", "misses_b", "pins_a", "pins_b")
TILE_W, TILE_H = 32, 8


def read_case(folder):
    case = {"err": [], "seq": []}
    with open(os.path.join(folder, "case.txt")) as src:
        for line in src:
            words = line.split()
            if not words:
                continue
            if words[0] == "err":
                case["err"].append(tuple(int(v) for v in words[1:4]))
            elif words[0] == "rate_target":
                case["rate_target"] = float(words[1])
            elif words[0] == "seq":
                case["seq"].append(tuple(int(v) for v in words[1:3]))
            else:
                case[words[0]] = int(words[1])
    return case


def read_dump(folder):
    frames = {}
    with open(os.path.join(folder, "out.txt")) as src:
        for line in src:
            words = line.split()
            if words[0] == "F":
                frames[int(words[1])] = {"kind": int(words[2]), "pixels": [], "events": None, "measure": None}
            elif words[0] == "P":
                frame, x, y = (int(v) for v in words[1:4])
                if frame not in frames:
                    raise SystemExit(f"FAIL output ({x}, {y}) outside every frame")
                lanes = [int(v) for v in words[4:]]
                for lane in range(4):
                    vx, vy, bme, rel = lanes[4 * lane:4 * lane + 4]
                    frames[frame]["pixels"].append((x, y + lane, vx, vy, bme, rel))
            elif words[0] == "E":
                frames[int(words[1])]["events"] = int(words[2])
            elif words[0] == "R":
                frames[int(words[1])]["measure"] = dict(zip(MEASURE_FIELDS, (int(v) for v in words[2:])))
    return frames


# ============================================================================
# Measurement
# ============================================================================
def measure(name, case, frames):
    """One line of figures over the full frames, and the rate check."""
    width, height = case["width"], case["height"]
    steps = (height // 4) * (width // 32)
    full = [frame["measure"] for frame in frames.values() if frame["kind"] == SEQ_FULL]
    errors = []
    if not full or any(figures is None for figures in full):
        if "rate_target" in case:
            errors.append("no rate measured")
        return errors
    total = {key: sum(figures[key] for figures in full) for key in MEASURE_FIELDS}
    rate = len(full) * width * height / total["cycles"]
    line = [f"case={name}", f"rate={rate:.3f}"]
    for side, port in enumerate("ab"):
        answers = total[f"answers_{port}"]
        latency = total[f"latency_{port}"] / answers if answers else 0.0
        line += [f"stall_{port}={total[f'stalls_{port}']}", f"latency_{port}={latency:.2f}",
                 f"lookups_{port}={total[f'requests_{port}']}",
                 f"lookups_per_step_{port}={total[f'requests_{port}'] / (len(full) * steps):.2f}",
                 f"takes_{port}={total[f'takes_{port}']}", f"misses_{port}={total[f'misses_{port}']}",
                 f"unanswered_max_{port}={max(figures[f'peak_{port}'] for figures in full)}",
                 f"pins_max_{port}={max(figures[f'pins_{port}'] for figures in full)}"]
    line += [f"refine_wait={total['wait']}", f"frames={len(full)}"]
    print("measure: " + " ".join(line))
    if "rate_target" in case:
        for index, figures in enumerate(full):
            frame_rate = width * height / figures["cycles"]
            if frame_rate < case["rate_target"]:
                errors.append(f"full frame {index} at {frame_rate:.3f} pixels per clock, "
                              f"below {case['rate_target']}")
    return errors


# ============================================================================
# Read-error rule
# ============================================================================
def error_blocks(case, field, width, height):
    """Per group and block, whether its reach in A or B, clamped into the
    picture, touches a tile answered with err."""
    k = case["k"]
    limit_x, limit_y = motion.full_range(case["search_x"], case["search_y"])
    bad = {(side, tx, ty) for side, tx, ty in case["err"]}
    groups, blocks_w = height // 4, width // 8
    unmatched = np.zeros((groups, blocks_w), dtype=bool)
    if not bad:
        return unmatched

    def f(u):
        return (k * u) >> 4

    for group in range(groups):
        y0, by = 4 * group, group // 2
        for bx in range(blocks_w):
            cx, cy = 2 * int(field[by, bx, 0]), 2 * int(field[by, bx, 1])
            # an empty box takes its upper end
            hi_x, hi_y = min(cx + 8, limit_x), min(cy + 8, limit_y)
            lo_x, lo_y = min(max(cx - 8, -limit_x), hi_x), min(max(cy - 8, -limit_y), hi_y)
            x0 = 8 * bx
            reach = [
                (x0 - f(hi_x) - 2, x0 + 9 - f(lo_x), y0 - f(hi_y) - 1, y0 + 4 - f(lo_y)),
                (x0 + lo_x - f(lo_x) - 2, x0 + 9 + hi_x - f(hi_x), y0 + lo_y - f(lo_y) - 1,
                 y0 + 4 + hi_y - f(hi_y)),
            ]
            for side, (col0, col1, line0, line1) in enumerate(reach):
                col0, col1 = (min(max(c, 0), width - 1) // TILE_W for c in (col0, col1))
                line0, line1 = (min(max(line, 0), height - 1) // TILE_H for line in (line0, line1))
                if any((side, tx, ty) in bad for tx in range(col0, col1 + 1) for ty in range(line0, line1 + 1)):
                    unmatched[group, bx] = True
    return unmatched


# ============================================================================
# Check
# ============================================================================
def check_frame(case, frame, vec, bme, rel, clamped_c, bad_blocks, notes):
    width, height = case["width"], case["height"]
    segment = width // 4
    errors = []
    got = {}
    for x, y, vx, vy, b, r in frame["pixels"]:
        if (x, y) in got:
            errors.append(f"pixel ({x}, {y}) delivered twice")
        got[(x, y)] = (vx, vy, b, r)
    if frame["kind"] == SEQ_FULL and len(got) != width * height:
        errors.append(f"{len(got)} of {width * height} pixels delivered")

    # a pixel after an unmatched one in its line and segment may differ
    excused = np.zeros((height, width), dtype=bool)
    for (x, y), (vx, vy, b, r) in got.items():
        if b == UNMATCHED:
            end = (x // segment + 1) * segment
            excused[y, x + 1:end] = True

    unmatched = 0
    for (x, y), (vx, vy, b, r) in sorted(got.items(), key=lambda item: (item[0][1], item[0][0])):
        group, bx = y // 4, x // 8
        model = (int(vec[y, x, 0]), int(vec[y, x, 1]), int(bme[y, x]), int(rel[y, x]))
        unmatched_value = (int(clamped_c[y, x, 0]), int(clamped_c[y, x, 1]), UNMATCHED, int(rel[y, x]))
        if b == UNMATCHED:
            unmatched += 1
            if not bad_blocks[group, bx]:
                errors.append(f"({x}, {y}) unmatched although its reach touches no bad tile")
            elif (vx, vy, b, r) != unmatched_value:
                errors.append(f"({x}, {y}) unmatched as {(vx, vy, b, r)}, expected {unmatched_value}")
        elif bad_blocks[group, bx]:
            errors.append(f"({x}, {y}) not unmatched although its reach touches a bad tile")
        elif (vx, vy, b, r) != model and not excused[y, x]:
            errors.append(f"({x}, {y}) got {(vx, vy, b, r)}, model {model}")
    if frame["events"] != unmatched:
        errors.append(f"REFINE_RRESP_ERR counted {frame['events']}, {unmatched} unmatched pixels delivered")
    if unmatched:
        notes.append(f"note: {unmatched} unmatched pixels, {int(excused.sum())} pixels after them excused")
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()

    case = read_case(args.dir)
    ya = np.load(os.path.join(args.dir, "ya.npy"))
    yb = np.load(os.path.join(args.dir, "yb.npy"))
    field = np.load(os.path.join(args.dir, "field.npy"))
    width, height = case["width"], case["height"]

    vec, bme, rel = motion.refine(ya, yb, case["k"], field, case["search_x"], case["search_y"],
                                  case["k_weight"], bool(case["center"]))
    limit_x, limit_y = motion.full_range(case["search_x"], case["search_y"])
    bx, by, _, _ = motion.block_neighbours(width, height)
    coarse = 2 * field[by, bx, :2]
    low = np.stack([np.maximum(coarse[..., 0] - 8, -limit_x), np.maximum(coarse[..., 1] - 8, -limit_y)], -1)
    high = np.stack([np.minimum(coarse[..., 0] + 8, limit_x), np.minimum(coarse[..., 1] + 8, limit_y)], -1)
    clamped_c = np.minimum(np.maximum(coarse, low), high)
    bad_blocks = error_blocks(case, field, width, height)

    frames = read_dump(args.dir)
    passed = failed = 0
    notes = []

    # The paper's scene with coarse vectors zero: a three-way tie at columns
    # 7 and 8 goes to zero and the pixels lock onto the white object at -2.
    if case.get("paper") == 1:
        line = 5
        expected = [0, 0, 0, 1, 2, 3, 2, 0, 0, -1, -2, -2, -2, -1, 0, 0, 0]
        got = {(x, y): vx for frame in frames.values() for x, y, vx, _, _, _ in frame["pixels"]}
        row = [got.get((x, line)) for x in range(17)]
        print(f"note: paper scene line {line}, columns 0 to 16: {row}")
        if row == expected:
            passed += 1
        else:
            print(f"FAIL paper scene vectors {row}, recorded outcome {expected}")
            failed += 1
    for index in sorted(frames):
        frame = frames[index]
        if frame["kind"] in (SEQ_COPY, SEQ_STILL):
            errors = [f"{len(frame['pixels'])} pixels in a frame that is not interpolated"] if frame["pixels"] else []
        else:
            errors = check_frame(case, frame, vec, bme, rel, clamped_c, bad_blocks, notes)
        for message in errors[:12]:
            print(f"FAIL frame {index}: {message}")
        if len(errors) > 12:
            print(f"FAIL frame {index}: {len(errors) - 12} more")
        print(f"frame {index} kind {frame['kind']}: {len(frame['pixels'])} pixels, {len(errors)} errors")
        if errors:
            failed += 1
        else:
            passed += 1
    for message in measure(os.path.basename(os.path.normpath(args.dir)), case, frames):
        print(f"FAIL rate: {message}")
        failed += 1
    for note in notes:
        print(note)
    if not frames:
        print("FAIL no frame in the dump")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
