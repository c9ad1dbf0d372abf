# ============================================================================
# check_vrr.py : commanded frame lengths and VRR_INSERT
# ============================================================================

import math

from cadence import source_differences
from check_phase import LIST_SLACK, candidates_of
from checklib import run_checker
from estimation import interpolated
from runlog import RunError, Timeline, build_sessions
from schedule import signed_time
from shadow import FOLLOWED_REGISTERS

QUEUE_DEPTH = 16
INPUT_LOSS_STARTS = 8
RULE_REGISTERS = ("SEQ_LATENCY", "VRR_LIMITS", "SERVO_CTRL", "H_TOTAL")


class Target:
    def __init__(self, source, listed, low, high):
        self.source = source
        self.listed = listed
        self.low = low
        self.high = high


def commanded(queue, predicted, p64, v_min, v_max):
    """Outcomes (V, insert, removed sources) of the rules for one frame,
    over the range of each target's stamp."""
    if not queue:
        return {(v_max, True, frozenset())}
    e_min = (v_min * p64) >> 6
    e_max = (v_max * p64) >> 6
    outcomes = set()
    oldest = queue[0]
    for target in (oldest.low, oldest.high):
        distance = signed_time(target - predicted)
        if distance <= e_min:
            removed = frozenset(t.source for t in queue
                                if signed_time(t.high - predicted) <= e_min)
            outcomes.add((v_min, False, removed))
            # A later target near Emin may be removed or kept.
            removed_low = frozenset(t.source for t in queue
                                    if signed_time(t.low - predicted) <= e_min)
            outcomes.add((v_min, False, removed_low))
        elif distance <= e_max:
            lines = math.floor((128 * distance + p64) / (2 * p64))
            outcomes.add((min(max(lines, v_min), v_max), False, frozenset({oldest.source})))
        else:
            outcomes.add((v_max, True, frozenset()))
    return outcomes


def check(run, options, tally):
    # The rules are followed with the values at the enable only
    run.require_fixed_registers(tuple(name for name in FOLLOWED_REGISTERS
                                      if name not in RULE_REGISTERS))
    registers = run.registers
    if not registers.get("SERVO_CTRL", 0) & 0x2:
        raise RunError("SERVO_CTRL.VRR is clear, so the run has no variable refresh")
    if run.resets:
        raise RunError("a core reset restarts the queue of targets, which is not followed")
    v_min = registers["VRR_LIMITS"] & 0xFFF
    v_max = registers["VRR_LIMITS"] >> 16 & 0xFFF
    latency = registers["SEQ_LATENCY"]
    line_cycles = (registers["H_TOTAL"] // 4) * run.clk_out_ps / run.clk_core_ps
    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    for problem in timeline.problems:
        tally.fail(problem)
    records = run.epochs().get(0, {})
    low, high = timeline.offset(0)
    offset = (low + high) // 2

    # Frame starts and expected lengths, S(n) and E(n) from descriptor n + 1
    starts = {seq - 1: record.descriptor.start for seq, record in records.items() if seq >= 1}
    lengths = {seq - 1: record.descriptor.length for seq, record in records.items()
               if seq >= 1}

    # Targets of every listed source frame, in listing order
    known = {}
    for record in records.values():
        d = record.descriptor
        for present, frame, stamp in ((d.has_a, d.frame_a, d.t_a), (d.has_b, d.frame_b, d.t_b)):
            source = timeline.source_of(0, frame) if present else None
            if source is not None:
                known[(0, source)] = stamp
    candidates = candidates_of(run, sessions, timeline, 0, source_differences(run, sessions),
                               known)
    targets = [Target(c.source, c.completion - offset, c.stamp_low + latency,
                      c.stamp_high + latency) for c in candidates]

    p64_nominal = round(64 * line_cycles)
    queue = []
    waiting = list(targets)
    inserted_interpolated = 0
    phase_copies = 0
    held = 0
    checked = 0
    inserts = {}
    entry = run.info.get("vrr_insert")
    if not tally.check(entry is not None and len(entry.split()) == 3,
                       "VRR_INSERT was not read between two frame starts with DESC_SEQ"):
        return
    read_cycle, shown, counted = (int(word) for word in entry.split())
    unlisted = 0

    for seq in sorted(starts):
        if seq + 1 not in starts:
            break
        start = starts[seq]
        observed = round(signed_time(starts[seq + 1] - start) / line_cycles)
        tally.check(v_min <= observed <= v_max,
                    f"seq {seq}: {observed} lines, outside V_MIN {v_min} to V_MAX {v_max}")

        # Targets listed well before S(n) join the queue, and one listed
        # near it may be considered or wait for the next frame.
        while waiting and signed_time(waiting[0].listed - (start - LIST_SLACK)) < 0:
            queue.append(waiting.pop(0))
            unlisted = 0
        queue = queue[:QUEUE_DEPTH]
        maybe = [t for t in waiting if signed_time(t.listed - (start + LIST_SLACK)) <= 0]

        # Frame starts without a listed source frame. The eighth counts
        # INPUT_LOSS, and the specification leaves open whether its own
        # frame still counts VRR_INSERT.
        unlisted = 0 if maybe else unlisted + (seq > 0)
        lost = {unlisted > INPUT_LOSS_STARTS}
        if unlisted == INPUT_LOSS_STARTS:
            lost = {False, True}

        if seq == 0 or seq - 1 not in lengths or lengths[seq - 1] == 0:
            outcomes = {(v_max, False, frozenset())}
        else:
            predicted = starts[seq - 1] + lengths[seq - 1]
            outcomes = set()
            for extra in range(len(maybe) + 1):
                for p64 in range(p64_nominal - 2, p64_nominal + 3):
                    for outcome in commanded(queue + maybe[:extra], predicted, p64, v_min,
                                             v_max):
                        outcomes.add(outcome + (extra,))
            outcomes = {outcome for outcome in outcomes}
        matches = [outcome for outcome in outcomes if outcome[0] == observed]
        if not tally.check(bool(matches), f"seq {seq}: {observed} lines, the rules give "
                                          f"{sorted({o[0] for o in outcomes})}"):
            continue
        checked += 1
        insert_options = {outcome[1] and not gone for outcome in matches for gone in lost}
        inserts[seq] = insert_options

        # The frame that starts after an inserted one lies between two
        # sources and takes the interpolated phase of its own T. Its field
        # is estimated during the V_MAX frame, so it must not be late.
        following = records.get(seq + 1)
        if True in insert_options and following is not None:
            d = following.descriptor
            if d.estimator_late:
                tally.check(insert_options != {True},
                            f"seq {seq + 1}: follows a frame inserted at V_MAX and is "
                            f"estimator-late (A {d.frame_a}, k {d.k}, copy {int(d.copy)})")
            elif interpolated(d):
                inserted_interpolated += 1
            elif not d.has_b or d.source_late:
                held += 1
            elif d.copy:
                phase_copies += 1
            else:
                tally.check(insert_options != {True},
                            f"seq {seq + 1}: follows a frame inserted at V_MAX and is not "
                            f"interpolated (A {d.frame_a}, B {d.frame_b}, k {d.k})")

        # Queue after the frame, taking the first outcome that matches
        chosen = min(matches, key=lambda outcome: (outcome[1], len(outcome[2])))
        extra = chosen[3] if len(chosen) > 3 else 0
        queue = [t for t in queue + maybe[:extra] if t.source not in chosen[2]]
        waiting = [t for t in waiting if t not in maybe[:extra]]

    # The read lies between S(shown) and S(shown + 1), more than the
    # release's 8 cycles after the first, so it counts the frames up to
    # and including the one shown.
    tally.check(checked > 0, "no frame length could be checked")
    missing = [seq for seq in range(1, shown + 1) if seq not in inserts]
    if not tally.check(not missing, f"VRR_INSERT read while frame {shown} was shown, and the "
                                    f"length of frames {missing[:4]} is not known"):
        return
    start_shown = starts.get(shown)
    start_next = starts.get(shown + 1)
    tally.check(start_shown is not None and start_next is not None
                and start_shown + offset + 8 < read_cycle < start_next + offset,
                f"VRR_INSERT read at core cycle {read_cycle}, not between S({shown}) and "
                f"S({shown + 1})")
    low = sum(min(inserts[seq]) for seq in range(1, shown + 1))
    high = sum(max(inserts[seq]) for seq in range(1, shown + 1))
    tally.check(low <= counted <= high,
                f"VRR_INSERT {counted} while frame {shown} was shown, the rules give "
                + (f"{low}" if low == high else f"{low} to {high}"))
    tally.note(f"{checked} frame lengths follow the rules, VRR_INSERT {counted} while frame "
               f"{shown} was shown (rules {low}" + (f" to {high}" if high != low else "")
               + f"), {inserted_interpolated} frames after an inserted one interpolated, "
               f"{phase_copies} copies by their phase or a scene cut, {held} without a later "
               f"source")
    if options.require_inserted:
        tally.check(inserted_interpolated > 0,
                    "no frame after one inserted at V_MAX was interpolated")


def options(parser):
    parser.add_argument("--require-inserted", action="store_true",
                        help="at least one frame that follows a frame inserted at V_MAX must be "
                             "interpolated")


if __name__ == "__main__":
    run_checker("check_vrr", check, options)
