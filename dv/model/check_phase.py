# ============================================================================
# check_phase.py : frame schedule, pair choice and quantized phase
# ============================================================================

import itertools
import math
from dataclasses import replace

from cadence import detect, detector_active, film_time, source_differences
from checklib import run_checker
from runlog import RunError, Timeline, build_sessions, settled_spans, STAMP_SYNC_MAX
from schedule import (Source, at_or_before, descriptor_differences, expected_length,
                      schedule_frame, signed_time, source_instant, step_divisor, wrap_time)
from shadow import (CTRL_ENABLE, FOLLOWED_REGISTERS, SCHEDULE_REGISTERS, ShadowError,
                    ShadowHistory)

# Listing and scheduling delays cannot be seen at the ports. A frame counts as
# listed when its last write response came LIST_SLACK cycles before the
# earliest scheduling time and as unlisted when it came after the latest, and
# the schedule is tried both ways for anything in between.
LIST_SLACK = 256
SCHEDULE_LIMIT = 256 + 64
PERIOD_TOLERANCE = 3
# The first frame start of a raster that starts again after an output reset
# reaches the core through the reset and pulse synchronizers and the
# configuration handshake, well within this many core cycles.
RESTART_LIMIT = 256
UNKNOWN_LIMIT = 12


# ============================================================================
# Source frames as the sequencer saw them
# ============================================================================
class Candidate:
    known = False

    def __init__(self, source, buffer, completion, stamp_low, stamp_high, difference):
        self.source = source
        self.buffer = buffer
        self.completion = completion
        self.stamp_low = stamp_low
        self.stamp_high = stamp_high
        self.difference = difference


def candidates_of(run, sessions, timeline, epoch, differences, known_stamps):
    low, high = timeline.offset(epoch)
    found = []
    for session in sessions:
        if session.epoch != epoch or session.source is None or not session.complete(run.layout):
            continue
        record = run.sources[session.source]
        if not record.capturable:
            continue
        stamp = known_stamps.get((epoch, session.source))
        if stamp is not None:
            stamp_low = stamp_high = stamp
        else:
            stamp_low = wrap_time(record.sof_core - high - 1)
            stamp_high = wrap_time(record.sof_core - low + STAMP_SYNC_MAX + 1)
        found.append(Candidate(session.source, session.buffer, session.last_cycle,
                               stamp_low, stamp_high,
                               differences[(epoch, session.source)]))
        found[-1].known = stamp is not None
    return film_frames(run, sorted(found, key=lambda c: c.source))


def film_frames(run, found):
    """The frames that the cadence detector lists, with film times. Repeats
    are left out, and position 3 of 3:2 takes the midpoint time."""
    if not found:
        return found
    by_source = {c.source: c for c in found}
    order = range(found[0].source, found[-1].source + 1)
    handovers = detect(run.registers, [(source, by_source[source].difference
                                        if source in by_source else None)
                                       for source in order])
    if handovers is None:
        return found
    listed = []
    previous = None
    for source in order:
        candidate = by_source.get(source)
        handover = handovers[source]
        if candidate is not None and not handover.discard:
            if handover.midpoint and not candidate.known and previous is not None:
                candidate.stamp_low = film_time(candidate.stamp_low, previous.stamp_low)
                candidate.stamp_high = film_time(candidate.stamp_high, previous.stamp_high)
            listed.append(candidate)
        previous = candidate
    return listed


def worlds(candidates, instant, schedule_low, schedule_high, floor):
    """Every listed set the sequencer can have seen, as lists of Sources."""
    choices = []
    for candidate in candidates:
        if floor is not None and candidate.source < floor:
            continue
        if candidate.completion >= schedule_high:
            continue
        certain = candidate.completion + LIST_SLACK < schedule_low
        listed_options = [True] if certain else [True, False]
        low, high = candidate.stamp_low, candidate.stamp_high
        stamps = {low, high}
        if len(stamps) > 1 and at_or_before(low, instant) == at_or_before(high, instant):
            stamps = {wrap_time(low + signed_time(high - low) // 2)}
        options = []
        for listed in listed_options:
            if not listed:
                options.append(None)
                continue
            for stamp in sorted(stamps):
                options.append(Source(candidate.source, candidate.buffer, stamp,
                                      candidate.difference))
        choices.append(options)
    unknown = sum(len(options) > 1 for options in choices)
    if unknown > UNKNOWN_LIMIT:
        return None
    return [[source for source in world if source is not None]
            for world in itertools.product(*choices)]


def in_source_space(descriptor, epoch, timeline):
    """The descriptor with frame numbers replaced by source frame indexes,
    or None when a named frame cannot be mapped."""
    mapped = replace(descriptor)
    if descriptor.has_a:
        source = timeline.source_of(epoch, descriptor.frame_a)
        if source is None:
            return None
        mapped.frame_a = source
        mapped.source_a = Source(source, descriptor.buffer_a, descriptor.t_a)
    if descriptor.has_b:
        source = timeline.source_of(epoch, descriptor.frame_b)
        if source is None:
            return None
        mapped.frame_b = source
        mapped.source_b = Source(source, descriptor.buffer_b, descriptor.t_b)
    return mapped


def scheduled_interpolated(descriptor):
    return (descriptor.has_a and descriptor.has_b and not descriptor.copy
            and descriptor.k > 0)


def estimator_late(expected, kept, shown_with_phase):
    """The descriptor shown when the field of an interpolated frame was not
    ready at its frame start. kept is the pair of the kept field, if any."""
    late = replace(expected, estimator_late=True)
    if kept is not None and kept == (expected.frame_a, expected.frame_b):
        return late
    if expected.frame_a not in shown_with_phase:
        return replace(late, k=0, copy=True)
    b = expected.source_b
    return replace(late, k=0, copy=True, has_b=False, source_a=b, source_b=None,
                   buffer_a=b.buffer, frame_a=b.frame, t_a=b.stamp,
                   num=wrap_time(expected.t - b.stamp), buffer_b=0, frame_b=0, t_b=0, den=0)


def schedule_values(registers):
    """Latency, step divisor and scene-cut threshold of a register set."""
    return (registers["SEQ_LATENCY"] & 0xFFFFFFFF, step_divisor(registers["SEQ_CTRL"]),
            registers["CUT_THRESH"] & 0xFFFFFFFF)


def raster_of(registers, run, vary):
    """Vertical total, line period in core cycles and the lines by which the
    lock servo can move the total of a raster frame."""
    servo = registers.get("SERVO_CTRL", 0)
    if servo & 0x1 and registers.get("CTRL", CTRL_ENABLE) & CTRL_ENABLE:
        vary = max(vary, servo >> 16 & 0xFF)
    return (registers["V_TOTAL"] & 0xFFF,
            (registers["H_TOTAL"] & 0x1FFF) // 4 * run.clk_out_ps / run.clk_core_ps, vary)


class RasterFrames:
    """Total and line period of every raster frame. The raster and the
    servo take the values made active at S(n - 1) for frame n, and P64 at
    S(n) spans up to 128 lines before S(n), which can reach back over
    several short frames."""

    WINDOW_LINES = 128

    def __init__(self, run, history, vary):
        self.run = run
        self.history = history
        self.vary = vary
        self.fixed = raster_of(run.registers, run, vary)

    def frame(self, seq, epoch):
        if self.history is None:
            return self.fixed
        registers = self.history.raster_registers(seq, epoch)
        return None if registers is None else raster_of(registers, self.run, self.vary)

    def period(self, seq, epoch):
        """S(seq + 1) - S(seq) in core cycles and its tolerance, or None
        when not known."""
        frame = self.frame(seq, epoch)
        if frame is None:
            return None
        return frame[0] * frame[1], PERIOD_TOLERANCE + frame[2] * frame[1]

    def lengths(self, seq, epoch):
        """Every E(seq) that V(seq) and a P64 held at S(seq) can give, or
        None when not known."""
        frame = self.frame(seq, epoch)
        if frame is None:
            return None
        periods = []
        lines = 0
        earlier = seq - 1
        while lines < self.WINDOW_LINES:
            before = self.frame(max(earlier, 0), epoch)
            if before is None:
                return None
            periods.append(before[1])
            lines += before[0]
            if earlier <= 0:
                break
            earlier -= 1
        totals = range(frame[0] - frame[2], frame[0] + frame[2] + 1)
        return {expected_length(total, p) for total in totals
                for p in range(math.floor(64 * min(periods)) - 2,
                               math.ceil(64 * max(periods)) + 3)}


def describe(expected, observed, names):
    return ", ".join(f"{name} {getattr(observed, name)} expected {getattr(expected, name)}"
                     for name in names)


# ============================================================================
# Checks
# ============================================================================
def check(run, options, tally):
    run.require_fixed_registers(FOLLOWED_REGISTERS)
    registers = run.registers
    try:
        history = ShadowHistory.from_run(run)
    except ShadowError as error:
        raise RunError(str(error)) from error
    fixed = schedule_values(registers)
    slips = {"late": [0, 0], "early": [0, 0]}
    slip_minimum = options.slips
    boundary_minimum = options.boundary
    raster = RasterFrames(run, history, options.vary_vtotal)

    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    for problem in timeline.problems:
        tally.fail(problem)
    differences = source_differences(run, sessions)

    kinds = {"black": 0, "copy": 0, "interpolated": 0}
    for epoch, records in run.epochs().items():
        known_stamps = {}
        for record in records.values():
            mapped = in_source_space(record.descriptor, epoch, timeline)
            if mapped is not None and mapped.has_a:
                known_stamps[(epoch, mapped.frame_a)] = mapped.t_a
            if mapped is not None and mapped.has_b:
                known_stamps[(epoch, mapped.frame_b)] = mapped.t_b
        candidates = candidates_of(run, sessions, timeline, epoch, differences, known_stamps)
        offset_low, offset_high = timeline.offset(epoch)

        length_seen = False
        floor = None
        kept = None
        shown_with_phase = set()
        for seq in sorted(records):
            descriptor = records[seq].descriptor
            label = f"epoch {epoch} seq {seq}"
            kind = ("black" if not descriptor.has_a
                    else "copy" if descriptor.copy else "interpolated")
            kinds[kind] += 1
            if seq == 0:
                tally.check(not descriptor.has_a and not descriptor.has_b,
                            f"{label}: frame 0 must be black")
                continue

            # registers made active at S(n - 1)
            values = fixed
            if history is not None:
                active = history.schedule_registers(seq, epoch)
                if active is None:
                    tally.fail(f"{label}: S({seq - 1}) is not known, so its registers are not")
                    continue
                values = schedule_values(active)
            latency, divisor, cut_threshold = values

            # times
            instant = source_instant(descriptor.start, descriptor.length, latency)
            tally.check(descriptor.t == instant,
                        f"{label}: T {descriptor.t:#x}, S + E - L is {instant:#x}")
            if descriptor.length == 0:
                tally.check(not length_seen, f"{label}: E is zero after a nonzero E")
            else:
                length_seen = True
                lengths = raster.lengths(seq - 1, epoch)
                total, line_cycles, _ = raster.frame(seq - 1, epoch) or (0, 0.0, 0)
                tally.check(lengths is not None and descriptor.length in lengths,
                            f"{label}: E {descriptor.length} not V * P64 >> 6 for V {total} "
                            f"and P64 of the lines before S({seq - 1}), near "
                            f"{64 * line_cycles:.1f} in frame {seq - 1}")
            restart = timeline.restart_of(epoch, seq)
            if restart is not None:
                # Scheduled again from the first frame start of the restarted
                # raster
                delay = descriptor.start + (offset_low + offset_high) // 2 - restart[1]
                slack = (offset_high - offset_low) // 2 + 1
                tally.check(-slack <= delay <= RESTART_LIMIT + slack,
                            f"{label}: S is {delay} cycles after the output reset ends, the "
                            f"restarted raster's first frame start arrives within "
                            f"{RESTART_LIMIT}")
            elif seq - 1 in records and seq - 1 >= 1:
                step = signed_time(descriptor.start - records[seq - 1].descriptor.start)
                period, tolerance = raster.period(seq - 2, epoch) or (None, 0)
                tally.check(period is not None and abs(step - period) <= tolerance,
                            f"{label}: S(n-1) - S(n-2) is {step} cycles, the raster of frame "
                            f"{seq - 2} gives {period}")

            # fields that follow from the others
            identities = []
            if descriptor.has_a and descriptor.num != wrap_time(descriptor.t - descriptor.t_a):
                identities.append("num is not T - t_A")
            if descriptor.has_b and descriptor.den != wrap_time(descriptor.t_b - descriptor.t_a):
                identities.append("den is not t_B - t_A")
            if descriptor.copy != (descriptor.has_a and descriptor.k == 0):
                identities.append("copy flag disagrees with k")
            if descriptor.has_b and not descriptor.has_a:
                identities.append("B without A")
            tally.check(not identities, f"{label}: {', '.join(identities)}")

            # pair, phase and special cases
            observed = in_source_space(descriptor, epoch, timeline)
            previous_record = records.get(seq - 1)
            previous = (in_source_space(previous_record.descriptor, epoch, timeline)
                        if previous_record else None)
            if observed is None or previous is None:
                tally.fail(f"{label}: cannot check the schedule, "
                           + ("the frame before was not logged" if previous_record is None
                              else "a named frame has no capture"))
                floor = observed.frame_a if observed is not None and observed.has_a else floor
                continue
            schedule_low = descriptor.start + offset_low
            schedule_high = descriptor.start + offset_high + SCHEDULE_LIMIT
            options = worlds(candidates, descriptor.t, schedule_low, schedule_high, floor)
            if options is None:
                tally.fail(f"{label}: too many frames listed near the schedule time")
                continue
            def expect(listed, values):
                latency, divisor, cut_threshold = values
                instant = source_instant(descriptor.start, descriptor.length, latency)
                expected = schedule_frame(instant, listed, previous, divisor, cut_threshold)
                if observed.estimator_late and scheduled_interpolated(expected):
                    expected = estimator_late(expected, kept, shown_with_phase)
                names = descriptor_differences(expected, observed)
                if instant != descriptor.t:
                    names.append("t")
                return expected, names

            best = None
            for listed in options:
                expected, names = expect(listed, values)
                if best is None or len(names) < len(best[1]):
                    best = (expected, names, listed)
                if not names:
                    break
            expected, names, best_listed = best

            # The values active one copy earlier or later must give another
            # descriptor, or a copy made at the wrong frame start goes unseen.
            if history is not None:
                for kind, frame in (("late", seq - 1), ("early", seq + 1)):
                    other = history.schedule_registers(frame, epoch) if frame >= 1 else None
                    if other is None or schedule_values(other) == values:
                        continue
                    slips[kind][0] += 1
                    if expect(best_listed, schedule_values(other))[1]:
                        slips[kind][1] += 1
            if names:
                listed = [c.source for c in candidates if c.completion < schedule_high
                          and (floor is None or c.source >= floor)]
                tally.fail(f"{label}: {describe(expected, observed, names)} "
                           f"(T {descriptor.t:#x}, source frames that can be listed {listed})")
            else:
                tally.passed += 1
            if observed.has_a:
                floor = observed.frame_a
            if observed.has_a and observed.k > 0:
                shown_with_phase.add(observed.frame_a)
            if scheduled_interpolated(observed) or observed.estimator_late:
                kept = None if observed.estimator_late else (observed.frame_a, observed.frame_b)

    tally.note(f"{kinds['black']} black, {kinds['copy']} copy and "
               f"{kinds['interpolated']} interpolated frames")
    check_recovery(run, tally, sessions, timeline)
    schedule_written = history is not None and any(
        write.name in SCHEDULE_REGISTERS for write in history.writes)
    if schedule_written:
        for kind, (frames, seen) in slips.items():
            tally.note(f"{seen} of {frames} frames next to a register change would show a "
                       f"copy made one frame {kind}")
            tally.check(seen >= slip_minimum,
                        f"{seen} frames tell a copy made one frame {kind} from the right one, "
                        f"at least {slip_minimum} needed")

    if history is not None:
        # Writes in the copy cycle and in the cycle after it
        boundaries = ((0, "in the copy cycle"), (1, "one cycle after the copy"))
        for offset, when in boundaries if boundary_minimum else ():
            found = history.boundary_writes(offset)
            for kind, hold in (("shadowed register", False), ("CTRL.HOLD", True)):
                writes = [(frame, write) for frame, write in found
                          if (write.name == "CTRL") == hold]
                tally.note(f"{len(writes)} writes of {kind} {when}: "
                           + (", ".join(f"S({frame}) {write.name} {write.value:#x}"
                                        for frame, write in writes) or "none"))
                tally.check(len(writes) >= boundary_minimum,
                            f"{len(writes)} writes of {kind} {when}, at least "
                            f"{boundary_minimum} needed")


def check_recovery(run, tally, sessions, timeline):
    """Once the frames held by their reads can have retired, capture must take
    every intact source frame again, so the schedule must reach each one.
    A frame whose capture would be listed before the schedule and whose
    stamp is at or before T makes A that frame or a newer one, under every
    special case. The frames that capture did take give the capture time."""
    spans = settled_spans(run)
    if not spans:
        return
    if detector_active(run.registers):
        tally.note("CTRL.FILM is set, so the pictures after the held reads are not "
                   "followed to the source")
        return
    durations = [session.last_cycle - run.sources[session.source].sof_core
                 for session in sessions
                 if session.source in run.sources and session.complete(run.layout)]
    if not tally.check(bool(durations), "no complete capture gives the capture time"):
        return
    capture_cycles = max(durations)
    settled = max(end for _, _, end in spans)
    due = [record for record in run.sources.values()
           if record.capturable and record.sof_core > settled]
    checked = 0
    for epoch, records in run.epochs().items():
        low, _ = timeline.offset(epoch)
        for seq in sorted(records):
            descriptor = records[seq].descriptor
            schedule_low = descriptor.start + low
            listed = [record.index for record in due
                      if run.epoch_of(record.sof_core) == epoch
                      and record.sof_core + capture_cycles + LIST_SLACK < schedule_low
                      and at_or_before(wrap_time(record.sof_core - low + STAMP_SYNC_MAX + 1),
                                       descriptor.t)]
            if not listed:
                continue
            checked += 1
            newest = max(listed)
            source = (timeline.source_of(epoch, descriptor.frame_a)
                      if descriptor.has_a else None)
            tally.check(source is not None and source >= newest,
                        f"epoch {epoch} seq {seq}: A is source frame {source}, but source "
                        f"frame {newest} was due to be listed by core cycle "
                        f"{run.sources[newest].sof_core + capture_cycles + LIST_SLACK} "
                        f"after the held frames could retire at {settled}")
    tally.note(f"{checked} frames after the held reads followed to the source")


def options(parser):
    parser.add_argument("--vary-vtotal", type=int, default=0, metavar="LINES",
                        help="the raster may show frames up to LINES longer or shorter "
                             "than V_TOTAL")
    parser.add_argument("--boundary", type=int, default=0, metavar="WRITES",
                        help="writes of a shadowed register and of CTRL.HOLD that must have "
                             "completed in a copy cycle, and as many in the cycle after")
    parser.add_argument("--slips", type=int, default=1, metavar="FRAMES",
                        help="frames next to a change of a schedule register that must tell "
                             "a copy one frame late, and one frame early, from the right one")


if __name__ == "__main__":
    run_checker("check_phase", check, options)
