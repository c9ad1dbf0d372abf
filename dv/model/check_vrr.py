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

QUEUE_DEPTH = 16
# A frame start close to the read of VRR_INSERT may be counted or not.
READ_SLACK = 64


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
    run.require_fixed_registers(("SEQ_LATENCY", "VRR_LIMITS", "SERVO_CTRL", "H_TOTAL"))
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
    inserts_low = inserts_high = 0
    inserted_interpolated = 0
    checked = 0
    evaluated = []
    entry = run.info.get("count_VRR_INSERT")
    if not tally.check(entry is not None, "VRR_INSERT was not logged"):
        return
    read_cycle, counted = (int(word) for word in entry.split())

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
        queue = queue[:QUEUE_DEPTH]
        maybe = [t for t in waiting if signed_time(t.listed - (start + LIST_SLACK)) <= 0]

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
        evaluated.append(seq)
        insert_options = {outcome[1] for outcome in matches}
        decided = start + offset
        if decided + READ_SLACK < read_cycle:
            inserts_low += min(insert_options)
        if decided - READ_SLACK < read_cycle:
            inserts_high += max(insert_options)
        # The frame that starts after an inserted one lies between two
        # sources and takes the interpolated phase of its own T.
        if True in insert_options and seq + 1 in records \
                and interpolated(records[seq + 1].descriptor):
            inserted_interpolated += 1

        # Queue after the frame, taking the first outcome that matches
        chosen = min(matches, key=lambda outcome: (outcome[1], len(outcome[2])))
        extra = chosen[3] if len(chosen) > 3 else 0
        queue = [t for t in queue + maybe[:extra] if t.source not in chosen[2]]
        waiting = [t for t in waiting if t not in maybe[:extra]]

    # Frames decided before the read whose length or prediction is not
    # logged can each have been counted.
    height_cycles = run.height * line_cycles
    starts_before = 0
    for record, _ in run.outputs():
        first = record.first_de_ps / run.clk_core_ps
        starts_before += first < read_cycle
        last_end = first + height_cycles
    if starts_before and last_end < read_cycle:
        starts_before += 1
    unknown = max(starts_before - (max(evaluated) + 1 if evaluated else 0), 0)
    inserts_high += unknown

    tally.check(checked > 0, "no frame length could be checked")
    tally.check(inserts_low <= counted <= inserts_high,
                f"VRR_INSERT {counted} at core cycle {read_cycle}, the rules give "
                f"{inserts_low} to {inserts_high}")
    tally.note(f"{checked} frame lengths follow the rules, VRR_INSERT {counted} "
               f"(rules {inserts_low} to {inserts_high}, {unknown} frames decided before the "
               f"read without a logged length), {inserted_interpolated} frames after an "
               f"inserted one interpolated")
    if options.require_inserted:
        tally.check(inserted_interpolated > 0,
                    "no frame after one inserted at V_MAX was interpolated")


def options(parser):
    parser.add_argument("--require-inserted", action="store_true",
                        help="at least one frame that follows a frame inserted at V_MAX must be "
                             "interpolated")


if __name__ == "__main__":
    run_checker("check_vrr", check, options)
