#!/usr/bin/env python3
# ============================================================================
# check.py : coarse estimator fields against the reference model
# ============================================================================

import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from motion import coarse_estimate, field_from_words, field_words  # noqa: E402

QTR_LINE = 2048
PAGE = 4096
FULL_HEIGHT = {"tv": 2160, "gaming": 1440}

# Frame modes that need the field ready
WAIT_READY = 0
WITHDRAW_READY = 4
START_SOON = 7


class Tally:
    def __init__(self, name):
        self.name = name
        self.passed = 0
        self.failed = 0

    def check(self, condition, message):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"{self.name}: FAIL {message}")
        return condition


def read_result(path):
    records = []
    rows = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "row":
                index, slot, row = (int(v) for v in parts[1:4])
                rows[(index, slot, row)] = np.array([int(v, 16) for v in parts[4:]],
                                                    dtype=np.int64)
            else:
                records.append(parts)
    return records, rows


def bad_lines(stim_path, buffer, qtr_base, qtr_stride):
    """Quarter lines of a buffer that the memory model answers with an error."""
    lines = set()
    start = (qtr_base + buffer * qtr_stride) * PAGE
    with open(stim_path) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "rderr":
                low, high = int(parts[1]), int(parts[2])
                if start <= low < start + 2048 * QTR_LINE:
                    first = (low - start) // QTR_LINE
                    last = (high - start) // QTR_LINE
                    lines.update(range(first, last + 1))
    return sorted(lines)


def describe(expected, observed):
    rows = [r for r in range(expected.shape[0]) if not np.array_equal(expected[r], observed[r])]
    if not rows:
        return ""
    row = rows[0]
    col = int(np.nonzero(expected[row] != observed[row])[0][0])
    want = field_from_words(expected[row, col:col + 1])[0]
    got = field_from_words(observed[row, col:col + 1])[0]
    return (f"{len(rows)} rows differ, first row {row} block {col}: got "
            f"({got[0]}, {got[1]}, {got[2]}) expected ({want[0]}, {want[1]}, {want[2]})")


def main():
    case_dir = sys.argv[1]
    with open(os.path.join(case_dir, "case.json")) as handle:
        case = json.load(handle)
    tally = Tally(case["name"])
    result_path = os.path.join(case_dir, "result.txt")
    if not os.path.exists(result_path):
        print(f"{case['name']}: FAIL no result file")
        print("0 passed, 1 failed")
        return 1
    records, rows = read_result(result_path)
    pictures = np.load(os.path.join(case_dir, "pictures.npy"))
    stim = os.path.join(case_dir, "stim.txt")
    width, height = case["width"], case["height"]
    blocks_w, blocks_h = width // 8, height // 8
    search_x, search_y = case["search"]
    wrerr_fields = {entry["field"] for entry in case.get("wrerr", [])}
    spatial, temporal, zero, glob = case["kinds"]
    kind_penalties = {"zero": zero, "global": glob, "temporal": temporal, "spatial": spatial}

    ready = {}
    resets = set()
    first = {}
    withdrawn = {}
    late = {}
    for parts in records:
        if parts[0] == "ready":
            ready[int(parts[1])] = dict(cycles=int(parts[2]), gx=int(parts[3]),
                                       gy=int(parts[4]), slot=int(parts[5]))
        elif parts[0] == "first":
            first.setdefault(int(parts[1]), int(parts[2]))
        elif parts[0] in ("reset", "disable"):
            resets.add(int(parts[1]))
        elif parts[0] == "withdraw":
            withdrawn[int(parts[1])] = int(parts[2])
        elif parts[0] == "late":
            late[int(parts[1])] = int(parts[2])
    events = next(parts for parts in records if parts[0] == "events")
    tb = next((parts for parts in records if parts[0] == "tb"), None)
    tally.check(tb is not None, "testbench finished")
    tally.check(first.get(0) == 5, f"first read {first.get(0)} cycles after the schedule, "
                                   f"5 expected")

    prev_final = None
    prev_slot = None
    kinds_shown = False
    fields = 0
    unreliable = 0
    exact_unreliable = True
    for index, frame in enumerate(case["frames"]):
        estimated = (frame["has_a"] and frame["has_b"] and not frame["copy"]
                     and frame["k"] > 0)
        if not estimated:
            tally.check(index not in ready, f"frame {index} is a copy and has no field")
            continue
        if index in resets:
            tally.check(index not in ready, f"field {index} cut by a reset or disable")
            prev_final, prev_slot = None, None
            exact_unreliable = False
            continue
        if index in wrerr_fields:
            tally.check(index not in ready, f"field {index} with a write error is not ready")
            exact_unreliable = False
            continue
        if index not in ready:
            tally.check(frame["mode"] not in (WAIT_READY, WITHDRAW_READY, START_SOON),
                        f"field {index} never became ready")
            exact_unreliable = False
            continue

        bad_a = bad_lines(stim, frame["a"], 0x100, 0x80)
        bad_b = bad_lines(stim, frame["b"], 0x100, 0x80)
        model = coarse_estimate(pictures[frame["a"]], pictures[frame["b"]], frame["k"],
                                search_x, search_y, case["thresh"], case["penalty"],
                                case["rng_seed"], prev_final=prev_final, bad_a=bad_a,
                                bad_b=bad_b, kind_penalties=kind_penalties)
        if case.get("kinds_matter") and not kinds_shown:
            plain = coarse_estimate(pictures[frame["a"]], pictures[frame["b"]], frame["k"],
                                    search_x, search_y, case["thresh"], case["penalty"],
                                    case["rng_seed"], prev_final=prev_final, bad_a=bad_a,
                                    bad_b=bad_b)
            kinds_shown = not all(np.array_equal(model[part], plain[part])
                                  for part in ("pass1", "final"))
        final_slot = 2 if prev_slot == 1 else 1
        info = ready[index]
        tally.check(info["slot"] == final_slot, f"field {index} final slot {info['slot']} "
                                                f"expected {final_slot}")
        for label, slot, expected in (("pass 1", 0, model["pass1"]),
                                      ("final", final_slot, model["final"])):
            observed = np.stack([rows[(index, slot, r)] for r in range(blocks_h)])
            tally.check(not observed[:, blocks_w:].any(),
                        f"field {index} {label}: bytes after the last block are zero")
            words = field_words(expected).astype(np.int64)
            tally.check(np.array_equal(observed[:, :blocks_w], words),
                        f"field {index} {label}: {describe(words, observed[:, :blocks_w])}")
        gx, gy = model["global_vec"]
        tally.check((info["gx"], info["gy"]) == (2 * gx, 2 * gy),
                    f"field {index} GLOBAL_VEC ({info['gx']}, {info['gy']}) expected "
                    f"({2 * gx}, {2 * gy})")
        full = FULL_HEIGHT["gaming" if case["name"].endswith("_gaming") else "tv"]
        scaled = info["cycles"] * full // height
        print(f"cycles: field {index} {width}x{height} {info['cycles']} cycles, "
              f"{scaled} scaled to {width}x{full}")
        reliable = model["final"][..., 2]
        unreliable += int((reliable == 0).sum())
        fields += 1
        # A field whose schedule is withdrawn never becomes current, so the
        # current field stays the previous final field of the next estimate.
        if index not in withdrawn:
            prev_final, prev_slot = model["final"], final_slot

    tally.check(int(events[3]) == fields, f"COARSE_FIELD {events[3]} for {fields} fields")
    tally.check(int(events[2]) == len(wrerr_fields & set(range(len(case["frames"])))),
                f"COARSE_WRESP_ERR {events[2]} for {len(wrerr_fields)} fields with errors")
    if exact_unreliable:
        tally.check(int(events[4]) == unreliable,
                    f"COARSE_UNRELIABLE {events[4]} for {unreliable} unreliable blocks")
    tally.check(fields > 0 or case["name"] == "none", "some field was compared")
    if "withdrawn_ready" in case:
        count = sum(withdrawn.values())
        tally.check(count >= case["withdrawn_ready"],
                    f"{count} schedules withdrawn with field_ready high, "
                    f"{case['withdrawn_ready']} wanted")
    if "late_starts" in case:
        tally.check(len(late) >= case["late_starts"],
                    f"{len(late)} frame starts within 130 cycles of field_ready, "
                    f"{case['late_starts']} wanted")
    if case.get("kinds_matter"):
        tally.check(kinds_shown, "COARSE_PENALTY at zero gives the same fields, so the case "
                                 "does not show the kind penalties")
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
