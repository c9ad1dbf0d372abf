# ============================================================================
# check_pixels.py : output frames against the interpolation model
# ============================================================================

import numpy as np

from checklib import run_checker
from interp import expected_output
from runlog import Timeline, build_sessions
from schedule import signed_time
from video import BLACK_CHROMA, BLACK_LUMA, black_frame

MISMATCH_REPORT = 5
GROUP = 4


def is_black(frame):
    return bool(np.all(frame.luma == BLACK_LUMA) and np.all(frame.chroma == BLACK_CHROMA))


def group_matches(observed, reference):
    """True for every four-pixel group in which both planes match."""
    height, width = observed.luma.shape
    same = (observed.luma == reference.luma) & (observed.chroma == reference.chroma)
    return same.reshape(height, width // GROUP, GROUP).all(axis=2)


def mismatch_report(observed, expected):
    lines = []
    for plane in ("luma", "chroma"):
        got = getattr(observed, plane)
        want = getattr(expected, plane)
        rows, columns = np.nonzero(got != want)
        for y, x in list(zip(rows, columns))[:MISMATCH_REPORT]:
            lines.append(f"{plane} ({x}, {y}) {got[y, x]} expected {want[y, x]}")
        if len(rows):
            lines.append(f"{plane}: {len(rows)} samples differ")
    return "; ".join(lines)


def find_frame(run, timeline, cycle):
    """Epoch and output frame number shown at a testbench core cycle."""
    epoch = run.epoch_of(cycle)
    records = run.epochs().get(epoch)
    if not records:
        return epoch, None
    low, high = timeline.offset(epoch)
    instant = cycle - (low + high) // 2
    shown = None
    for seq in range(0, max(records) + 2):
        start = timeline.frame_start(epoch, seq)
        if start is not None and signed_time(instant - start) >= 0:
            shown = seq
    if shown is None:
        return epoch, None
    start = timeline.frame_start(epoch, shown)
    if signed_time(instant - start) > 1.5 * run.out_frame_cycles():
        return epoch, None
    return epoch, shown


def check(run, options, tally):
    run.require_fixed_registers()
    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    for problem in timeline.problems:
        tally.fail(problem)
    clip = run.clip
    width, height = run.width, run.height

    compared = {"black": 0, "copy": 0, "interpolated": 0}
    underflow_groups = 0
    for record, observed in run.outputs():
        label = f"raster frame {record.index}"
        if not record.complete:
            tally.note(f"{label}: incomplete, not compared")
            continue
        cycle = int(record.first_de_ps // run.clk_core_ps)
        epoch, seq = find_frame(run, timeline, cycle)
        records = run.epochs().get(epoch, {})
        if seq is None or seq not in records:
            if is_black(observed) and (seq is None or seq == 0):
                tally.passed += 1
                tally.note(f"{label}: black while no frame was scheduled")
            else:
                tally.fail(f"{label} at cycle {cycle}: no logged descriptor for output frame "
                           f"{seq} of epoch {epoch}")
            continue

        descriptor = records[seq].descriptor
        label += f" (seq {seq})"
        frames = []
        for present, number in ((descriptor.has_a, descriptor.frame_a),
                                (descriptor.has_b and not descriptor.copy, descriptor.frame_b)):
            source = timeline.source_of(epoch, number) if present else None
            if present and (source is None or source not in run.sources):
                tally.fail(f"{label}: frame {number} has no capture, so no picture")
                frames = None
                break
            frames.append(clip[run.sources[source].clip_frame % len(clip)]
                          if source is not None else None)
        if frames is None:
            continue
        expected = expected_output(descriptor, frames[0], frames[1], width, height)
        kind = ("black" if not descriptor.has_a
                else "copy" if descriptor.copy else f"interpolated k={descriptor.k}")
        compared[kind.split()[0]] += 1

        if expected == observed:
            tally.passed += 1
            continue
        if options.allow_underflow and descriptor.has_a:
            good = group_matches(observed, expected)
            cosited = group_matches(observed, frames[0])
            black = group_matches(observed, black_frame(width, height))
            rescued = ~good & (cosited | black)
            if np.all(good | rescued):
                tally.passed += 1
                underflow_groups += int(rescued.sum())
                tally.note(f"{label}: {int(rescued.sum())} groups co-sited or black")
                continue
        tally.fail(f"{label} {kind}: {mismatch_report(observed, expected)}")

    tally.note(f"compared {compared['black']} black, {compared['copy']} copy and "
               f"{compared['interpolated']} interpolated frames")
    if options.allow_underflow:
        tally.note(f"{underflow_groups} groups accepted as underflow")


def options(parser):
    parser.add_argument("--allow-underflow", action="store_true",
                        help="accept groups that carry the co-sited pixels of A or black")


if __name__ == "__main__":
    run_checker("check_pixels", check, options)
