#!/usr/bin/env python3
# ============================================================================
# check.py : median and occlusion outputs against the motion model
# ============================================================================
# Usage: check.py CASE_DIR
# Reads case.npz and out.txt of a run and compares every delivered group with
# dv/model/motion.py. An aborted frame must deliver a prefix of its groups,
# every other interpolated frame all of them, and a frame without motion none.

import os
import sys

import numpy as np

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "..", "model"))

from checklib import Tally  # noqa: E402
import motion  # noqa: E402

MODE_CHAIN = 0
MODE_OCC = 1

# four pixels per cycle, to the resolution of the measurement
MIN_RATE = 3.99


def parse(path):
    """Segments of output lines, one per frame start; reset markers noted."""
    segments = []
    current = None
    notes = []
    events = np.zeros(3, dtype=np.int64)
    other_events = 0
    idle_ready = None
    timings = []
    with open(path) as handle:
        for raw in handle:
            fields = raw.split()
            if not fields:
                continue
            tag = fields[0]
            values = [int(v) for v in fields[1:]] if tag in "MOETFRI" else []
            if tag == "F":
                current = dict(median=[], motion=[], reset=False)
                segments.append(current)
            elif tag == "R":
                if current is not None:
                    current["reset"] = True
                current = dict(median=[], motion=[], reset=False, after_reset=True)
                notes.append("reset")
            elif tag == "M":
                (current if current is not None else notes.append("output before frame")
                 or {"median": []})["median"].append(values)
            elif tag == "O":
                (current if current is not None else notes.append("output before frame")
                 or {"motion": []})["motion"].append(values)
            elif tag == "E":
                events += values[:3]
                other_events += values[3]
            elif tag == "T":
                timings.append(values)
            elif tag == "I":
                idle_ready = values[0]
            elif tag == "W":
                notes.append(raw.strip())
    return segments, notes, events, other_events, idle_ready, timings


def expected(case, index, mode):
    params = case[f"params{index}"]
    width, height = int(params[0]), int(params[1])
    vec = case[f"vec{index}"]
    bme = case[f"bme{index}"]
    reliable = case[f"reliable{index}"]
    occ_bme, occ_div, fade_bme, fade_shift, fade_unreliable = (int(v) for v in params[6:11])
    filtered = motion.median(vec) if mode == MODE_CHAIN else vec
    fetch, fade = motion.occlusion(filtered, bme, reliable, occ_bme, occ_div, fade_bme,
                                   fade_shift, fade_unreliable)
    median_groups = []
    motion_groups = []
    for y in range(height):
        for x in range(0, width, 4):
            group = [y, x]
            out = []
            for p in range(4):
                group += [int(filtered[y, x + p, 0]), int(filtered[y, x + p, 1]),
                          int(bme[y, x + p]), int(reliable[y, x + p])]
                out += [int(filtered[y, x + p, 0]), int(filtered[y, x + p, 1]),
                        int(fetch[y, x + p]), int(fade[y, x + p])]
            median_groups.append(group)
            motion_groups.append(out)
    return median_groups, motion_groups, fetch, fade


def compare(tally, label, observed, wanted, complete):
    limit = len(observed) if not complete else max(len(observed), len(wanted))
    bad = 0
    for index in range(limit):
        if index >= len(wanted):
            tally.fail(f"{label}: extra group {index}: {observed[index]}")
            bad += 1
            break
        if index >= len(observed):
            tally.fail(f"{label}: missing groups from {index} of {len(wanted)}")
            bad += 1
            break
        if observed[index] != wanted[index]:
            bad += 1
            if bad <= 5:
                tally.fail(f"{label}: group {index} observed {observed[index]} expected {wanted[index]}")
    if bad == 0:
        tally.check(True, label)
    return bad == 0


def main():
    case_dir = sys.argv[1]
    tally = Tally(os.path.basename(case_dir.rstrip("/")))
    case = np.load(os.path.join(case_dir, "case.npz"))
    settings = case["settings"]
    mode = int(settings[0])
    throughput = int(settings[4])
    frames = int(case["frames"])
    segments, notes, events, other_events, idle_ready, timings = parse(os.path.join(case_dir, "out.txt"))

    for note in notes:
        if note != "reset":
            tally.fail(note)
    tally.check(idle_ready is not None, "simulation finished")
    tally.check(idle_ready == 0, f"input ready in frames without motion: {idle_ready} cycles")
    framed = [s for s in segments if not s.get("after_reset")]
    tally.check(len(framed) == frames, f"frame starts seen {len(framed)} of {frames}")

    delivered_prev = delivered_next = delivered_fade = 0
    frame_index = 0
    counts = dict(prev=0, next=0)
    for segment in segments:
        if segment.get("after_reset"):
            tally.check(not segment["median"] and not segment["motion"], "no output after reset")
            continue
        index = frame_index
        frame_index += 1
        if index >= frames:
            break
        params = case[f"params{index}"]
        fed = bool(params[15])
        interp = params[2] and params[3] and not params[4] and params[5] > 0
        label = f"frame {index}"
        for out in segment["motion"]:
            delivered_prev += sum(1 for p in range(4) if out[4 * p + 2] == 1)
            delivered_next += sum(1 for p in range(4) if out[4 * p + 2] == 2)
            delivered_fade += sum(1 for p in range(4) if out[4 * p + 3] > 0)
        if not (interp and fed):
            tally.check(not segment["median"] and not segment["motion"], f"{label}: no motion")
            continue
        cut = params[11] >= 0 or params[12] >= 0 or params[13] >= 0 or segment["reset"]
        median_groups, motion_groups, fetch, _ = expected(case, index, mode)
        counts["prev"] += int((fetch == 1).sum())
        counts["next"] += int((fetch == 2).sum())
        if mode == MODE_CHAIN:
            compare(tally, f"{label} median", segment["median"], median_groups, not cut)
        else:
            tally.check(not segment["median"], f"{label}: median idle")
        compare(tally, f"{label} motion", segment["motion"], motion_groups, not cut)
        tally.note(f"{label}: {len(segment['motion'])} of {len(motion_groups)} groups delivered"
                   + (" (cut)" if cut else ""))

    tally.check(events[0] == delivered_prev, f"OCC_PREV events {events[0]}, delivered {delivered_prev}")
    tally.check(events[1] == delivered_next, f"OCC_NEXT events {events[1]}, delivered {delivered_next}")
    tally.check(events[2] == delivered_fade, f"FADE events {events[2]}, delivered {delivered_fade}")
    tally.check(other_events == 0, "no other event")
    tally.note(f"model decisions over the frames: {counts['prev']} previous-only, "
               f"{counts['next']} next-only pixels")
    name = os.path.basename(case_dir.rstrip("/"))
    if "crossing" in name:
        tally.check(counts["prev"] > 0 and counts["next"] > 0,
                    "stimulus covers both covering and uncovering")

    # Sustained rates run from the first group of line 4 to the first group of
    # line HEIGHT - 4, so the fill and drain of the line buffers are left out.
    for (width, height, first_in, last_in, first_mid, last_mid, first_out, last_out,
         mid_from, mid_to, out_from, out_to) in timings:
        pixels = width * height
        steady = (height - 8) * width
        in_rate = pixels / (last_in - first_in + 1)
        out_rate = steady / (out_to - out_from)
        span = last_out - first_in + 1
        line = (f"throughput {width}x{height}: input {in_rate:.3f} pixels per cycle, "
                f"motion {out_rate:.3f} sustained")
        if mode == MODE_CHAIN:
            mid_rate = steady / (mid_to - mid_from)
            line += f", median {mid_rate:.3f} sustained"
            tally.check(mid_rate >= MIN_RATE, f"median rate {mid_rate:.3f} at {width}x{height}")
        line += f", first input to last motion {span} cycles for {pixels // 4} groups"
        print(line)
        tally.check(in_rate >= MIN_RATE, f"input rate {in_rate:.3f} at {width}x{height}")
        tally.check(out_rate >= MIN_RATE, f"motion rate {out_rate:.3f} at {width}x{height}")
    sys.exit(tally.finish())


if __name__ == "__main__":
    main()
