# ============================================================================
# check_fields.py : vector fields in memory against the coarse estimate
# ============================================================================

import numpy as np

from checklib import run_checker
from estimation import (FIELD_SLOT_PAGES, PAGE_BYTES, Estimation, FieldLayout,
                        coarse_writes_by_period, estimate_bounds, field_geometry,
                        interpolated, with_reset_value)
from motion import field_from_words, field_words
from runlog import Timeline, build_sessions
from shadow import FOLLOWED_REGISTERS

MISMATCH_REPORT = 4
READY_MARGIN = 64


def describe_rows(expected, observed, rows):
    lines = []
    for row in rows[:MISMATCH_REPORT]:
        columns = np.nonzero(expected[row] != observed[row])[0]
        column = int(columns[0])
        want = field_from_words(expected[row][column:column + 1])[0]
        got = field_from_words(observed[row][column:column + 1])[0]
        lines.append(f"row {row} block {column}: ({got[0]}, {got[1]}, reliable {got[2]}) "
                     f"expected ({want[0]}, {want[1]}, reliable {want[2]}), "
                     f"{len(columns)} blocks differ")
    return "; ".join(lines)


def compare_pass(tally, label, writes, slot, expected, geometry):
    words = field_words(expected)
    missing = [row for row in range(geometry.blocks_h) if (slot, row) not in writes.rows]
    if missing:
        tally.fail(f"{label}: slot {slot} rows {missing[:8]} not written in the frame period")
        return
    observed = np.stack([writes.rows[(slot, row)] for row in range(geometry.blocks_h)])
    wrong = [row for row in range(geometry.blocks_h) if not np.array_equal(observed[row],
                                                                          words[row])]
    tally.check(not wrong, f"{label}: slot {slot} differs from the model, "
                           f"{describe_rows(words, observed, wrong)}")


def check(run, options, tally):
    run.require_fixed_registers(FOLLOWED_REGISTERS)
    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    for problem in timeline.problems:
        tally.fail(problem)
    geometry = FieldLayout(run.registers, run.width, run.height)
    geometry_of = field_geometry(run)
    periods = coarse_writes_by_period(run, timeline, geometry_of)
    estimation = Estimation(run, sessions, timeline, with_motion=False)
    estimation.run_chain()
    for problem in estimation.problems:
        tally.fail(problem)

    for (epoch, seq), writes in periods.items():
        for problem in writes.problems[:MISMATCH_REPORT]:
            tally.fail(f"epoch {epoch} period {seq}: {problem}")
        if seq is None:
            tally.fail(f"epoch {epoch}: {writes.bursts} coarse writes outside every logged "
                       f"frame period")

    compared = 0
    late = 0
    for (epoch, seq), frame in sorted(estimation.frames.items()):
        record = run.epochs()[epoch][seq]
        d = record.descriptor
        label = f"epoch {epoch} field of seq {seq}"
        writes = periods.get((epoch, seq - 1))
        if d.estimator_late:
            late += 1
            span = estimate_bounds(run, timeline, epoch, seq - 1)
            if writes is not None and span is not None and not writes.errors:
                rows = [(slot, row) for slot in (0, frame.slot)
                        for row in range(geometry.blocks_h)]
                early = (all(row in writes.rows for row in rows)
                         and writes.last_cycle < span[1] - READY_MARGIN)
                tally.check(not early, f"{label}: every row was answered by cycle "
                                       f"{writes.last_cycle}, before the frame start near "
                                       f"{span[1]}, yet the frame is estimator-late")
            continue
        if frame.estimated is None:
            continue
        if writes is None:
            tally.fail(f"{label}: interpolated without the estimator-late flag, and no field "
                       f"was written in the period before it")
            continue
        tally.check(writes.errors == 0,
                    f"{label}: ready with {writes.errors} write error responses")
        compare_pass(tally, f"{label} pass 1", writes, 0, frame.estimated["pass1"], geometry)
        compare_pass(tally, f"{label} final", writes, frame.slot, frame.estimated["final"],
                     geometry)
        compared += 1

    # The frame shown reads the current field until it ends, also when it is
    # replayed, so no field may be written over it. The slot is the one that
    # field was written to, which the model's choice of slot need not be.
    def written_slot(epoch, owner):
        layout = geometry_of(epoch, owner - 1)
        writes = periods.get((epoch, owner - 1))
        slots = [] if writes is None else [layout.locate(address)
                                           for _, address in sorted(writes.addresses)]
        slots = [place[0] for place in slots if place is not None and place[0] != 0]
        return slots[-1] if slots else estimation.frames[(epoch, owner)].slot

    for epoch, seq in sorted(key for key in periods if key[1] is not None):
        writes = periods[(epoch, seq)]
        shown = [(seq, writes, "")]
        if writes.withdrawn is not None:
            shown.append((seq, writes.withdrawn, f" for the withdrawn schedule of seq "
                                                 f"{seq + 1}"))
        for frame_seq, frame_writes, note in shown:
            frame = estimation.frames.get((epoch, frame_seq))
            if frame is None or frame.field_owner is None:
                continue
            owner = frame.field_owner
            slot = written_slot(epoch, owner)
            begin = geometry_of(epoch, owner - 1).slot_base(slot)
            end = begin + FIELD_SLOT_PAGES * PAGE_BYTES
            hits = [cycle for cycle, address in frame_writes.addresses if begin <= address < end]
            replayed = (" replayed" if frame_writes is writes
                        and timeline.restart_of(epoch, frame_seq + 1) is not None else "")
            tally.check(not hits, f"epoch {epoch} period {seq}: {len(hits)} field rows written"
                                  f"{note} from cycle {hits[0] if hits else 0} into slot "
                                  f"{slot}, which holds the field of seq {owner} that seq "
                                  f"{frame_seq}{replayed} reads while it is shown")

    # Periods before copies and black frames write nothing. The rows of a
    # withdrawn schedule are kept apart, so only those after the restart count.
    for (epoch, seq), writes in periods.items():
        if seq is None:
            continue
        # Writes of a field abandoned at a frame start may still complete.
        records = run.epochs().get(epoch, {})
        following = records.get(seq + 1)
        if following is None or (seq in records and records[seq].descriptor.estimator_late):
            continue
        d = following.descriptor
        if not interpolated(d) and not d.estimator_late:
            tally.check(writes.bursts == 0,
                        f"epoch {epoch} period {seq}: {writes.bursts} field writes for "
                        f"seq {seq + 1}, which is not interpolated")

    # The case must be one in which each named register changes a field.
    for name in options.registers_matter or ():
        other = Estimation(run, sessions, timeline, with_motion=False,
                           registers=with_reset_value(run, name))
        other.run_chain()
        changed = any(
            frame.estimated is not None and key in other.frames
            and other.frames[key].estimated is not None
            and not all(np.array_equal(frame.estimated[part], other.frames[key].estimated[part])
                        for part in ("pass1", "final"))
            for key, frame in estimation.frames.items())
        tally.check(changed, f"{name} at its reset value gives the same fields, so the case "
                             f"does not show its effect")

    tally.check(compared > 0 or options.allow_none, "no field was compared")
    if options.none_late:
        tally.check(late == 0, f"{late} frames with the estimator-late flag, on a raster whose "
                               f"fields fit in a frame")
    tally.note(f"{compared} fields compared, {late} frames with the estimator-late flag")


def options(parser):
    parser.add_argument("--allow-none", action="store_true",
                        help="a run without any interpolated frame passes")
    parser.add_argument("--none-late", action="store_true",
                        help="fail on any frame with the estimator-late flag")
    parser.add_argument("--registers-matter", nargs="+", metavar="NAME",
                        help="registers whose programmed value must change a field")


if __name__ == "__main__":
    run_checker("check_fields", check, options)
