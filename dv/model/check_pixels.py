# ============================================================================
# check_pixels.py : output frames against the interpolation model
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from checklib import run_checker
from estimation import Estimation, interpolated, period_bounds, with_reset_value
from interp import expected_output
from runlog import (COUNT_GAP, COUNT_RATE, RunError, Timeline, build_sessions,
                    last_capture, read_active_stats, settled_spans)
from schedule import signed_time
from shadow import FOLLOWED_REGISTERS
from video import BLACK_CHROMA, BLACK_LUMA, Frame, black_frame

MISMATCH_REPORT = 5
GROUP = 4
COUNT_MARGIN = 100
# A counter shows an event within a few core cycles of the push that it
# counts, so a flag this close to the read or the restart is ambiguous.
EVENT_MARGIN = 8

# how the drain sent a group
COSITED = 1
BLACK = 2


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
    last = max(records)
    for seq in range(0, last + 2):
        start = timeline.frame_start(epoch, seq)
        if seq == last + 1 and start is not None:
            # The length of the last logged frame is not known, and under
            # variable refresh it can be up to V_MAX lines.
            start = timeline.frame_start(epoch, last) + round(run.longest_frame_cycles())
        if start is not None and signed_time(instant - start) >= 0:
            shown = seq
    if shown is None:
        return epoch, None
    start = timeline.frame_start(epoch, shown)
    following = timeline.starts.get(epoch, {}).get(shown + 1)
    if following is not None:
        # Frame lengths vary under the servo and variable refresh.
        return (epoch, shown) if signed_time(following - instant) > 0 else (epoch, None)
    if signed_time(instant - start) > 1.5 * run.longest_frame_cycles():
        return epoch, None
    return epoch, shown


def check(run, options, tally):
    run.require_fixed_registers(FOLLOWED_REGISTERS)
    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    for problem in timeline.problems:
        tally.fail(problem)
    clip = run.clip
    width, height = run.width, run.height
    estimation = Estimation(run, sessions, timeline)
    estimation.run_chain()
    for problem in estimation.problems:
        tally.fail(problem)
    shifted = 0
    skipped = 0

    for cycle, underflow, hard, sent in run.drain.strays:
        tally.fail(f"drain counter pulse at core cycle {cycle} that no word explains "
                   f"(underflow {underflow}, hard underflow {hard}, word sent {sent})")
    compared = {"black": 0, "copy": 0, "interpolated": 0}
    underflow_groups = 0
    black_groups = 0
    moved = 0
    verdicts = {}
    panel = PanelBlack() if options.black_from_panel else None
    outputs = run.outputs()
    for position, (record, observed) in enumerate(outputs):
        label = f"raster frame {record.index}"
        cycle = int(record.first_de_ps // run.clk_core_ps)
        if not record.complete:
            tally.note(f"{label}: incomplete, not compared")
            if panel:
                panel.unjudged.append(cycle)
            continue
        begin, end = drain_span(run, record)
        if any(begin <= reset <= end for reset in run.resets):
            tally.note(f"{label}: cut by a core reset, not compared")
            if panel:
                panel.unjudged.append(cycle)
            continue
        epoch, seq = find_frame(run, timeline, cycle)
        if epoch < options.from_epoch:
            tally.note(f"{label}: before core reset {options.from_epoch}, not compared")
            if panel:
                panel.unjudged.append(cycle)
            continue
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
        if options.skip_read_errors and read_error_in_frame(run, sessions, timeline, epoch,
                                                            seq, descriptor):
            skipped += 1
            tally.note(f"{label}: a fill read had an error response, not compared")
            if panel:
                panel.unjudged.append(cycle)
            continue
        frames = []
        clip_indexes = []
        for present, number in ((descriptor.has_a, descriptor.frame_a),
                                (descriptor.has_b and not descriptor.copy, descriptor.frame_b)):
            source = timeline.source_of(epoch, number) if present else None
            if present and (source is None or source not in run.sources):
                tally.fail(f"{label}: frame {number} has no capture, so no picture")
                frames = None
                break
            frames.append(clip[run.sources[source].clip_frame % len(clip)]
                          if source is not None else None)
            clip_indexes.append(run.sources[source].clip_frame % len(clip)
                                if source is not None else None)
        if frames is None:
            continue
        motion = None
        if interpolated(descriptor):
            estimate = estimation.frames.get((epoch, seq))
            if estimate is None or estimate.motion is None:
                tally.fail(f"{label}: no motion was modelled for this frame")
                continue
            motion = estimate.motion
            if (options.shift is not None and descriptor.k == 8
                    and clip_indexes[1] == clip_indexes[0] + 1):
                shifted += check_shift(tally, label, observed, frames[0], options)
        expected = expected_output(descriptor, frames[0], frames[1], width, height, motion)
        kind = ("black" if not descriptor.has_a
                else "copy" if descriptor.copy else f"interpolated k={descriptor.k}")
        compared[kind.split()[0]] += 1
        verdicts[record.index] = (epoch, seq, False)
        drain = shown_drain_frame(run, outputs, position)
        black = group_matches(observed, black_frame(width, height))

        # Black groups of a frame with A, counted at the panel
        if panel and descriptor.has_a:
            if tally.check(not group_matches(expected, black_frame(width, height)).any(),
                           f"{label} {kind}: the model shows a black group, so the black "
                           f"groups at the panel cannot be counted"):
                panel.shown.append((cycle, int(black.sum()), drain is not None))
            else:
                panel.unjudged.append(cycle)

        # A frame that retires without starting sends no word and is black.
        if drain is None and panel and descriptor.has_a and is_black(observed):
            tally.passed += 1
            tally.note(f"{label} {kind}: black, and the drain began no frame for it")
            verdicts[record.index] = (epoch, seq, True)
            continue

        # Every group is judged by the way the drain sent it.
        if drain is None:
            tally.fail(f"{label} {kind}: the drain began no frame since the raster frame "
                       f"before")
            continue
        flags = drain_flags(run, drain)
        if flags is None:
            sent = (f"{drain.given_up_groups} groups given up" if drain.given_up
                    else "no end" if drain.words is None else f"{drain.words} words")
            tally.fail(f"{label} {kind}: drain frame {drain.index} was not sent whole "
                       f"({sent}) or flags a word outside the frame")
            continue
        flagged_cosited = flags == COSITED
        flagged_black = flags == BLACK
        if not descriptor.has_a:
            if tally.check(not flags.any(), f"{label} {kind}: drain frame {drain.index} "
                                            f"flagged {int(flags.astype(bool).sum())} groups"):
                if tally.check(expected == observed,
                               f"{label} {kind}: {mismatch_report(observed, expected)}"):
                    verdicts[record.index] = (epoch, seq, True)
            continue

        good = group_matches(observed, expected)
        cosited = group_matches(observed, frames[0])
        moved += int((good & ~group_matches(expected, frames[0])).sum())
        wrong = (
            ("sent co-sited and not the co-sited pixels of A", flagged_cosited & ~cosited, ""),
            ("sent black and not black", flagged_black & ~black, ""),
            ("sent unflagged and not the model's", ~flags.astype(bool) & ~good,
             f": {mismatch_report(unflagged(observed, expected, flags), expected)}"),
        )
        faults = 0
        for what, where, detail in wrong:
            faults += int(where.sum())
            tally.check(not where.any(), f"{label} {kind}: {int(where.sum())} groups {what}, "
                                         f"first at {first_group(where)}{detail}")
        if not options.allow_black:
            faults += int(flagged_black.sum())
            tally.check(not flagged_black.any(), f"{label} {kind}: {int(flagged_black.sum())} "
                                                 f"groups sent black, which this case does not "
                                                 f"allow")
        if faults:
            continue
        verdicts[record.index] = (epoch, seq, True)
        underflow_groups += int(flagged_cosited.sum())
        black_groups += int(flagged_black.sum())
        if flags.any():
            tally.note(f"{label}: {int(flagged_cosited.sum())} groups co-sited, "
                       f"{int(flagged_black.sum())} black (drain frame {drain.index})")

    tally.note(f"compared {compared['black']} black, {compared['copy']} copy and "
               f"{compared['interpolated']} interpolated frames")
    tally.note(f"{underflow_groups} groups co-sited and {black_groups} black in the frames "
               f"compared")
    if options.shift is not None:
        tally.check(shifted > 0, "no interpolated frame at k = 8 for the shift check")
    if options.skip_read_errors:
        tally.check(skipped > 0, "no frame met a fill read error")
    tally.note(f"{moved} groups that differ from co-sited A match the model")
    check_underflow_counts(run, tally, run.drain, panel)
    check_replay(run, tally, verdicts)

    # The case must be one in which each named register changes the motion.
    for name in options.registers_matter or ():
        other = Estimation(run, sessions, timeline, registers=with_reset_value(run, name))
        other.run_chain()
        changed = False
        for key, frame in estimation.frames.items():
            twin = other.frames.get(key)
            if frame.motion is None or twin is None or twin.motion is None:
                continue
            changed |= not all(np.array_equal(getattr(frame.motion, part),
                                              getattr(twin.motion, part))
                               for part in ("vector_x", "vector_y", "fetch", "fade"))
        tally.check(changed, f"{name} at its reset value gives the same motion, so the case "
                             f"does not show its effect")


def read_error_in_frame(run, sessions, timeline, epoch, seq, descriptor):
    """True when a buffer of the frame had a fill with an error response
    since it was captured, up to the end of the frame. A bad line stays in
    the cache, and the refinement leaves the pixels that reach it unmatched,
    which the model does not follow."""
    span = period_bounds(run, timeline, epoch, seq)
    if span is None:
        return True
    buffers = [descriptor.buffer_a] + ([descriptor.buffer_b] if descriptor.has_b else [])
    for buffer in buffers:
        capture = last_capture(sessions, run.layout, buffer, span[0])
        since = capture.last_cycle if capture is not None else 0
        for beat in run.reads:
            if not beat.response or beat.ident >> 5 or not since <= beat.cycle < span[1]:
                continue
            region = run.layout.region_of(beat.address)
            if region is not None and region[0] == buffer:
                return True
    return False


# ============================================================================
# Drained groups and underflow counters
# ============================================================================
def shown_drain_frame(run, outputs, position):
    """The drain frame shown in a raster frame, the last one that began
    before its first active beat and after that of the raster frame before.
    A replay after an output reset begins well ahead of the beat."""
    first = outputs[position][0].first_de_ps / run.clk_core_ps
    earliest = outputs[position - 1][0].first_de_ps / run.clk_core_ps if position else -1
    begun = [frame for frame in run.drain.frames if earliest < frame.cycle < first]
    return begun[-1] if begun else None


def drain_flags(run, frame):
    """Per group, how the drain sent it, or None for a frame that was not
    sent whole or a flag outside it."""
    columns = run.width // GROUP
    total = columns * run.height
    flags = np.zeros(total, dtype=np.int8)
    if frame.given_up:
        if frame.given_up_groups != total:
            return None
        flags[:] = BLACK
        return flags.reshape(run.height, columns)
    if frame.words != total:
        return None
    for value, groups in ((COSITED, frame.cosited), (BLACK, frame.black)):
        words = np.array(sorted(groups), dtype=np.int64)
        if words.size and (words.min() < 0 or words.max() >= total):
            return None
        flags[words] = value
    return flags.reshape(run.height, columns)


def unflagged(observed, expected, flags):
    """The observed frame with every flagged group taken from the model."""
    keep = np.repeat(flags.astype(bool), GROUP, axis=1)
    return Frame(np.where(keep, expected.luma, observed.luma),
                 np.where(keep, expected.chroma, observed.chroma))


def first_group(where):
    rows, columns = np.nonzero(where)
    return f"line {rows[0]} group {columns[0]}" if len(rows) else "-"


def drain_span(run, record):
    """Core cycles within which the drain can count groups of a raster
    frame: from active_soon, one line before the first active line, to the
    last active beat. The drain runs ahead of the raster, so it has sent the
    last group before the end of the span."""
    first = record.first_de_ps / run.clk_core_ps
    line_cycles = run.line_cycles_at(first)
    last = first + (run.height - 1) * line_cycles + (
        run.width // GROUP) * run.clk_out_ps / run.clk_core_ps
    return first - line_cycles, last


@dataclass
class PanelBlack:
    """Black groups of every frame with A as the panel showed them, as
    (first active cycle, black groups, begun by the drain), and the first
    active cycles of the frames that could not be counted."""
    shown: list = field(default_factory=list)
    unjudged: list = field(default_factory=list)


def flagged_groups(drain):
    """(cycle, groups) of every counted group, by counter. A flagged word
    that was withdrawn before the output took it was counted all the same."""
    events = {"UNDERFLOW": [], "HARD_UNDERFLOW": []}
    for cycle, underflow, hard in drain.withdrawn:
        events["UNDERFLOW"].append((cycle, underflow))
        events["HARD_UNDERFLOW"].append((cycle, hard))
    for frame in drain.frames:
        events["UNDERFLOW"] += [(cycle, 1) for cycle in frame.cosited.values()]
        events["HARD_UNDERFLOW"] += [(cycle, 1) for cycle in frame.black.values()]
        if frame.given_up:
            events["HARD_UNDERFLOW"].append((frame.cycle, frame.given_up_groups))
    return events


def check_underflow_counts(run, tally, drain, panel=None):
    """UNDERFLOW must equal the groups that the drain sent co-sited and
    HARD_UNDERFLOW those that it sent black or gave up, between the last
    restart of the counters (a core reset or STAT_CLEAR) and their read. The
    read and the restart must fall in a vertical blanking, away from every
    flagged group. With panel given, HARD_UNDERFLOW must instead equal the
    black groups shown in the frames with A, which also covers a frame that
    retires without starting and flags nothing."""
    records = [record for record, _ in run.outputs()]
    frames = drain.frames
    events = flagged_groups(drain)
    for name in ("UNDERFLOW", "HARD_UNDERFLOW"):
        entry = run.info.get(f"count_{name}")
        if not tally.check(entry is not None, f"{name} was not logged, so the drained groups "
                                              f"cannot be counted"):
            continue
        cycle, value = (int(word) for word in entry.split())

        # Restart of the counters before the read
        restart, cleared = 0, False
        for reset in run.resets:
            if reset < cycle:
                restart = max(restart, reset)
        if "stat_clear" in run.info:
            clear = int(run.info["stat_clear"])
            if restart < clear < cycle:
                restart, cleared = clear, True

        # The read and a STAT_CLEAR must fall between the drains of frames
        inside = [record.index for record in records
                  if drain_span(run, record)[0] - COUNT_MARGIN < cycle
                  < drain_span(run, record)[1]]
        tally.check(not inside, f"{name} was read at core cycle {cycle}, while raster frame "
                                f"{inside[:1]} could still drain")
        if cleared:
            inside = [record.index for record in records
                      if drain_span(run, record)[0] - COUNT_MARGIN < restart
                      < drain_span(run, record)[1]]
            tally.check(not inside, f"STAT_CLEAR at core cycle {restart} fell in the drain of "
                                    f"raster frame {inside[:1]}")

        # A given-up frame counts over many cycles, so it must lie on one side.
        for frame in (frame for frame in frames if frame.given_up):
            for edge in (restart, cycle):
                tally.check(not frame.cycle <= edge <= frame.last_cycle,
                            f"{name}: core cycle {edge} falls in the count of given-up drain "
                            f"frame {frame.index}")

        near = [at for at, groups in events[name]
                if groups and (abs(at - cycle) < EVENT_MARGIN
                               or (restart and abs(at - restart) < EVENT_MARGIN))]
        tally.check(not near, f"{name}: a group was flagged at core cycle {near[:1]}, within "
                              f"{EVENT_MARGIN} cycles of the read or the restart")
        counted = sum(groups for at, groups in events[name] if restart < at < cycle)
        frames_counted = len({frame.index for frame in frames if restart < frame.cycle < cycle})
        if name == "HARD_UNDERFLOW" and panel is not None:
            check_panel_black(tally, panel, restart, cycle, value, counted)
            check_black_deltas(run, tally, panel, restart, cycle)
            continue
        tally.check(value == counted, f"{name} counted {value} groups, the drain flagged "
                                      f"{counted} between core cycles {restart} and {cycle}")
        tally.note(f"{name} {value} at core cycle {cycle}, {counted} groups flagged in "
                   f"{frames_counted} drain frames from core cycle {restart}")
        later = sum(groups for at, groups in events[name] if at > cycle)
        if later:
            tally.note(f"{later} groups flagged after the read are not counted")


def check_panel_black(tally, panel, restart, cycle, value, flagged):
    """HARD_UNDERFLOW against the black groups shown in the frames with A
    whose first active beat lies between the restart and the read. A frame
    that the drain never began may be counted as late as the next frame
    start, so the frame before the read must have been begun."""
    shown = [(at, groups, begun) for at, groups, begun in panel.shown if restart < at < cycle]
    unjudged = [at for at in panel.unjudged if restart < at < cycle]
    tally.check(not unjudged, f"HARD_UNDERFLOW: the frames shown from core cycle "
                              f"{unjudged[:1]} on could not be counted at the panel")
    if shown:
        tally.check(max(shown)[2], f"HARD_UNDERFLOW was read after a frame that the drain "
                                   f"did not begin, which may still be counting")
    black = sum(groups for _, groups, _ in shown)
    tally.check(value == black, f"HARD_UNDERFLOW counted {value} groups, {black} black groups "
                                f"were shown in {len(shown)} frames with A between core cycles "
                                f"{restart} and {cycle}")
    tally.note(f"HARD_UNDERFLOW {value} at core cycle {cycle}, {black} black groups shown in "
               f"{len(shown)} frames with A, {flagged} flagged by the drain, from core cycle "
               f"{restart}")


def read_black_counts(run):
    """HARD_UNDERFLOW after the last active beat of every raster frame, as
    (first read cycle, last read cycle, value), or None without
    active_stats.log."""
    stats = read_active_stats(run)
    if stats is None:
        return None
    names, snapshots = stats
    if "HARD_UNDERFLOW" not in names:
        raise RunError("active_stats.log has no HARD_UNDERFLOW column")
    column = names.index("HARD_UNDERFLOW")
    return [(phases["end"][0], phases["end"][1], phases["end"][2][column])
            for _, phases in sorted(snapshots.items()) if "end" in phases]


def check_black_deltas(run, tally, panel, restart, cycle):
    """HARD_UNDERFLOW after every raster frame against the black groups shown
    in the frames with A. The count holds at most the groups of the frames
    shown by the read, and one line more for a frame given up at its
    active_soon. It holds at least those of the frames that the drain sent
    before the read, and of the frames it never began once they can have
    retired. Such a frame retires at the latest two frames after it is
    shown, or once the frames held by a held read can have retired."""
    counts = read_black_counts(run)
    if counts is None:
        return
    groups = run.width // GROUP * run.height
    line = run.longest_line_cycles()
    frame = run.longest_frame_cycles()
    count_cycles = -(-groups // COUNT_RATE) + COUNT_GAP
    settled = settled_spans(run)

    def retired_by(at):
        latest = at + 2 * frame + count_cycles
        for begin, _, end in settled:
            if begin - frame <= at <= end:
                latest = max(latest, end)
        return latest

    checked = 0
    for first, last, value in counts:
        if not restart < first or last >= cycle:
            continue
        reach = last + line + EVENT_MARGIN
        most = sum(black for at, black, _ in panel.shown if restart < at < reach)
        most += groups * sum(1 for at in panel.unjudged if restart < at < reach)
        least = sum(black for at, black, begun in panel.shown if restart < at
                    and (at + run.height * line < first if begun else retired_by(at) < first))
        checked += 1
        tally.check(least <= value <= most,
                    f"HARD_UNDERFLOW read {value} at core cycle {first}, while the frames "
                    f"with A shown by then give {least} to {most} black groups")
    tally.check(checked > 0, "active_stats.log holds no HARD_UNDERFLOW read between the "
                             "restart of the counters and their last read")


# ============================================================================
# Replay after an output reset
# ============================================================================
def frame_start_ps(run, record):
    """Port time of the clk_out edge that sends the frame start after a
    raster frame, the edge that begins line 0 when its last active line ends.
    A first DE is logged one clk_out period after the edge that shows it."""
    line_ps = run.line_cycles_at(record.first_de_cycle) * run.clk_core_ps
    return record.first_de_ps - run.clk_out_ps + run.height * line_ps


def check_replay(run, tally, verdicts):
    """The raster frame that starts after each output reset shows whole the
    frame that the core held at the reset. A frame start that the raster
    made after the last descriptor read before the reset may still reach the
    core (section "Reset of one domain"), and the core then holds the frame
    that it begins."""
    records = [record for record, _ in run.outputs()]
    for begin, end in run.output_resets():
        held = [record for record in run.descriptors if record.cycle < begin]
        if not held:
            tally.fail(f"no descriptor was read before the output reset at core cycle {begin}")
            continue
        held = held[-1]
        following = [record for record in records if record.first_de_ps > end * run.clk_core_ps]
        if not tally.check(bool(following), f"no raster frame after the output reset at core "
                                            f"cycle {begin}"):
            continue
        first = following[0]

        # Frame starts made by the raster at the end of each last active line
        made = [frame_start_ps(run, record) for record in records
                if frame_start_ps(run, record) < begin * run.clk_core_ps]
        if made and max(made) > held.read_ps:
            arrived = [record for record in run.descriptors
                       if record.cycle >= begin and record.read_ps < first.first_de_ps]
            if (arrived and arrived[-1].epoch == held.epoch
                    and arrived[-1].descriptor.seq == held.descriptor.seq + 1):
                held = arrived[-1]

        label = (f"raster frame {first.index}, the first after the output reset at core cycle "
                 f"{begin},")
        if not tally.check(first.complete, f"{label} is not complete"):
            continue
        verdict = verdicts.get(first.index)
        if not tally.check(verdict is not None, f"{label} was not compared"):
            continue
        epoch, seq, matched = verdict
        tally.check((epoch, seq) == (held.epoch, held.descriptor.seq),
                    f"{label} shows output frame {seq} of epoch {epoch}, the core held frame "
                    f"{held.descriptor.seq} of epoch {held.epoch}")
        tally.check(matched, f"{label} does not match the model")


# ============================================================================
# Shifted original
# ============================================================================
def check_shift(tally, label, observed, frame_a, options):
    """An even pan by (sx, sy) per frame shows A moved by half the step at
    k = 8, in luma, and in chroma when sx is a multiple of 4. The model is
    not used."""
    step_x, step_y = options.shift
    margin = options.shift_margin
    height, width = frame_a.luma.shape
    half_x, half_y = step_x // 2, step_y // 2
    rows = slice(margin, height - margin)
    columns = slice(margin, width - margin)
    source_rows = slice(margin - half_y, height - margin - half_y)
    source_columns = slice(margin - half_x, width - margin - half_x)
    planes = ["luma"] + (["chroma"] if step_x % 4 == 0 else [])
    for plane in planes:
        got = getattr(observed, plane)[rows, columns]
        want = getattr(frame_a, plane)[source_rows, source_columns]
        differ = int((got != want).sum())
        tally.check(differ == 0, f"{label}: {plane} is not A moved by ({half_x}, {half_y}) "
                                 f"inside a margin of {margin}, {differ} samples differ")
    return 1


def options(parser):
    parser.add_argument("--allow-black", action="store_true",
                        help="accept black groups in copy and interpolated frames, each "
                             "counted in HARD_UNDERFLOW")
    parser.add_argument("--black-from-panel", action="store_true",
                        help="hold HARD_UNDERFLOW to the black groups shown in the frames "
                             "with A, and accept such a frame shown black that the drain "
                             "never began")
    parser.add_argument("--shift", type=int, nargs=2, metavar=("X", "Y"),
                        help="even pan step per source frame, checked at k = 8 without "
                             "the model")
    parser.add_argument("--registers-matter", nargs="+", metavar="NAME",
                        help="registers whose programmed value must change the motion")
    parser.add_argument("--skip-read-errors", action="store_true",
                        help="leave out frames that met a fill read error")
    parser.add_argument("--from-epoch", type=int, default=0,
                        help="compare only the frames after this many core resets")
    parser.add_argument("--shift-margin", type=int, default=16,
                        help="pixels at each border left out of the shift check")


if __name__ == "__main__":
    run_checker("check_pixels", check, options)
