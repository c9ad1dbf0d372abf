# ============================================================================
# check_ownership.py : no buffer written while a frame names it
# ============================================================================

from capture import layout_name
from checklib import run_checker
from estimation import COARSE_READ_CLIENT, field_bases
from holds import HeldFrames
from runlog import Timeline, build_sessions, held_spans, last_capture, read_slack
from shadow import FOLLOWED_REGISTERS

# A frame is certainly in flight from its scheduling deadline after S(n-1)
# to a little before S(n+1), when its last group can already be drained, and
# until the end of a held span when a held read keeps it from retiring.
SCHEDULE_LIMIT = 256 + 64
RETIRE_MARGIN = 64


def read_bursts(run):
    pending = {}
    bursts = []
    for beat in run.reads:
        first = pending.setdefault(beat.ident, beat)
        if beat.last:
            bursts.append(first)
            del pending[beat.ident]
    return bursts


def check(run, options, tally):
    run.require_fixed_registers(FOLLOWED_REGISTERS)
    layout = run.layout
    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    for problem in timeline.problems:
        tally.fail(problem)

    writes = {}
    for burst in run.writes:
        region = layout.region_of(burst.address)
        if region is not None and burst.response == 0:
            writes.setdefault(region[0], []).append(burst.cycle)

    slack = read_slack(run)
    held = held_spans(run)
    held_frames = HeldFrames(run, timeline)
    read_windows = {}
    for epoch, records in run.epochs().items():
        low, high = timeline.offset(epoch)
        epoch_end = min((r for r in run.resets if run.epoch_of(r) > epoch), default=None)
        for seq in sorted(records):
            descriptor = records[seq].descriptor
            if seq == 0 or not descriptor.has_a:
                continue
            label = f"epoch {epoch} seq {seq}"
            buffers = [descriptor.buffer_a] + ([descriptor.buffer_b] if descriptor.has_b else [])
            # A copy of B made by the estimator-late rule keeps the reference
            # on the A it was scheduled with, the A of the frame before.
            before = records.get(seq - 1)
            if (descriptor.estimator_late and not descriptor.has_b and before is not None
                    and before.descriptor.has_a):
                buffers.append(before.descriptor.buffer_a)
            scheduled = descriptor.start + high + SCHEDULE_LIMIT
            next_start = timeline.frame_start(epoch, seq + 1)
            # A frame scheduled again after an output reset replaces the
            # schedule formed at the frame start before the reset. Its field
            # may have been read from then on, and the dropped schedule's
            # buffers are taken to be those of the new one. S(0) is not
            # logged, so frame 1 is taken to be read from the enable on.
            first_read = descriptor.start + low
            if timeline.restart_of(epoch, seq) is not None:
                first_read = (timeline.frame_start(epoch, seq - 1) if seq >= 2 else 0) + low
            # A frame held by a read, or started behind one, keeps its
            # references past the next frame start.
            retired = max(next_start + low - RETIRE_MARGIN,
                          held_frames.retire.get((epoch, seq), next_start + low - RETIRE_MARGIN))
            if epoch_end is not None:
                retired = min(retired, epoch_end)

            # writes while in flight
            hits = [(buffer, cycle) for buffer in buffers for cycle in writes.get(buffer, [])
                    if scheduled < cycle < retired]
            tally.check(not hits, f"{label}: buffer {hits[0][0] if hits else ''} written at "
                                  f"cycle {hits[0][1] if hits else ''} while the frame names it "
                                  f"(in flight {scheduled} to {retired}, {len(hits)} bursts)")

            # named buffers listed before the frame was scheduled
            for buffer in buffers:
                session = last_capture(sessions, layout, buffer, records[seq].cycle)
                tally.check(session is not None and session.last_cycle <= scheduled,
                            f"{label}: buffer {buffer} was still being written at the "
                            f"scheduling deadline {scheduled}")
                # a frame is read where it was written
                where = session.layouts if session is not None else None
                last_read = next_start + high + slack
                # A frame retires only once its reads are answered, so reads
                # held past its end keep it in flight until they are let go.
                for begin, end in held:
                    if first_read <= end and begin <= last_read:
                        last_read = max(last_read, end + slack)
                read_windows.setdefault(buffer, []).append((first_read, last_read, where))

    # reads only from buffers that a frame in flight names
    # Reads after the last logged frame start may be for a frame whose
    # descriptor the run ended before logging.
    unlogged = {}
    for epoch, records in run.epochs().items():
        low, _ = timeline.offset(epoch)
        last = timeline.frame_start(epoch, max(records))
        if last is not None:
            unlogged[epoch] = last + low
    fields = field_bases(run)
    wrong = 0
    late = 0
    for burst in read_bursts(run):
        if burst.cycle >= unlogged.get(run.epoch_of(burst.cycle), 1 << 62):
            late += 1
            continue
        region = layout.region_of(burst.address)
        if region is None and burst.ident >> 4 == COARSE_READ_CLIENT:
            if all(layout.locate(burst.address) is None for layout in fields):
                wrong += 1
                tally.fail(f"coarse read at cycle {burst.cycle} from {burst.address:#x} is "
                           f"neither a quarter line nor a field row")
        elif region is None:
            wrong += 1
            tally.fail(f"read at cycle {burst.cycle} from {burst.address:#x} outside every buffer")
        else:
            windows = [where for start, end, where in read_windows.get(region[0], [])
                       if start <= burst.cycle <= end]
            found = layout.layouts_of(burst.address)
            if not windows:
                wrong += 1
                tally.fail(f"read at cycle {burst.cycle} from buffer {region[0]} that no frame "
                           f"in flight names")
            elif not any(where is None or where & found for where in windows):
                wrong += 1
                tally.fail(f"read at cycle {burst.cycle} from {burst.address:#x}, buffer "
                           f"{region[0]} at {layout_name(layout.keys[min(found)])}, which no "
                           f"frame in flight naming the buffer was captured with")
    if not wrong:
        tally.passed += 1
    if late:
        tally.note(f"{late} reads after the last logged frame start not checked")


if __name__ == "__main__":
    run_checker("check_ownership", check)
