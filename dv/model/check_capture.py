# ============================================================================
# check_capture.py : frame buffer contents against the capture model
# ============================================================================

import numpy as np

from capture import capture_bursts, layout_name, TILE_ROW_BYTES, TILE_WIDTH, TILE_HEIGHT
from checklib import run_checker
from runlog import STAMP_SYNC_MAX, RunError, Timeline, build_sessions, settled_spans
from shadow import FOLLOWED_REGISTERS, ShadowError, ShadowHistory

CAPTURE_SLACK = 256


def describe_mismatch(layout, kind, expected, observed):
    differ = np.flatnonzero(np.frombuffer(expected, np.uint8)
                            != np.frombuffer(observed.ljust(len(expected), b"\0")[:len(expected)],
                                             np.uint8))
    first = int(differ[0])
    if kind[0] == "tile":
        row, within = divmod(first, TILE_ROW_BYTES)
        x = kind[2] * TILE_WIDTH + (within * 8) // 20
        y = kind[3] * TILE_HEIGHT + row
        where = f"tile ({kind[2]}, {kind[3]}) byte {first}, near pixel ({x}, {y})"
    else:
        where = f"quarter line {kind[2]} sample {first}"
    return (f"{where}: {len(differ)} bytes differ, first "
            f"{observed[first] if first < len(observed) else None} "
            f"expected {expected[first]}")


def check_buffer_count(run, sessions, tally):
    """Capture takes a buffer below the NUM_BUF active at its start of frame.
    The take lies between the first beat and the first burst, so either
    value active then allows the buffer."""
    try:
        history = ShadowHistory.from_run(run)
    except ShadowError as error:
        raise RunError(str(error)) from error
    if history is None or not any(w.name == "NUM_BUF" for w in history.writes):
        return
    checked = 0
    for session in sessions:
        record = run.sources.get(session.source)
        if record is None:
            continue
        counts = [registers["NUM_BUF"] & 0x1F
                  for registers in (history.active_at(record.sof_core),
                                    history.active_at(session.first_cycle))
                  if registers is not None]
        if not counts:
            continue
        checked += 1
        tally.check(session.buffer < max(counts),
                    f"source frame {session.source} captured into buffer {session.buffer} "
                    f"at cycle {session.first_cycle}, NUM_BUF active then is {max(counts)}")
    tally.note(f"{checked} captures checked against the active NUM_BUF")


def check_capture_layouts(run, sessions, tally):
    """Capture writes a frame with the layout active when it takes the
    buffer, one core cycle after the start of frame is read. The window
    around the take holds at most one copy, so the values active at its
    two ends cover it."""
    layout = run.layout
    if layout.single:
        return
    try:
        history = ShadowHistory.from_run(run)
    except ShadowError as error:
        raise RunError(str(error)) from error
    if history is None:
        raise RunError("the layout registers take more than one value without a write")
    checked = 0
    for session in sessions:
        record = run.sources.get(session.source)
        if record is None or not session.complete(layout):
            continue
        allowed = set()
        for cycle in (record.sof_core - 2, record.sof_core + STAMP_SYNC_MAX + 4):
            registers = history.active_at(cycle) or history.starting.get(0, run.registers)
            allowed.add(layout.index_of(registers))
        checked += 1
        label = f"source frame {session.source} in buffer {session.buffer}"
        if not session.layouts:
            tally.fail(f"{label}: its bursts lie in no single layout")
            continue
        names = " or ".join(layout_name(layout.keys[index]) for index in sorted(allowed))
        tally.check(bool(session.layouts & allowed),
                    f"{label} written at {layout_name(layout.keys[min(session.layouts)])}, "
                    f"while its start of frame found {names} active")
    tally.note(f"{checked} captures checked against the layout active at their take")


def drop_windows(run):
    """Core cycles in which a start of frame may find no FREE buffer, from a
    source frame before each held span to the cycle by which the frames it
    held can have retired."""
    return [(begin - round(run.in_frame_cycles()), settled)
            for begin, _, settled in settled_spans(run)]


def check(run, options, tally):
    run.require_fixed_registers(FOLLOWED_REGISTERS)
    layout = run.layout
    sessions, stray = build_sessions(run)
    if not run.writes:
        tally.fail("axi_wr.log holds no write")
        return

    # bursts outside the buffers or malformed
    for burst in stray:
        tally.fail(f"write at cycle {burst.cycle} to {burst.address:#x} is not the start "
                   f"of a tile or quarter line of any buffer")
    malformed = 0
    for burst in run.writes:
        kind = layout.burst_of(burst.address)
        if burst.response or kind is None:
            continue
        size = layout.burst_beats(kind[0]) * 32
        if burst.problems or len(burst.data) != size:
            malformed += 1
            tally.fail(f"burst at {burst.address:#x} cycle {burst.cycle}: {len(burst.data)} "
                       f"bytes, {size} expected {' '.join(burst.problems)}")
    if not stray and not malformed:
        tally.passed += 1

    # buffers taken below the active NUM_BUF, written at the active layout
    check_buffer_count(run, sessions, tally)
    check_capture_layouts(run, sessions, tally)

    # every complete capture against the model of its source frame
    clip = run.clip
    sources = run.sources
    end_cycle = max(burst.cycle for burst in run.writes)
    captured = {}
    for session in sessions:
        label = f"buffer {session.buffer} source {session.source}"
        record = sources.get(session.source)
        if session.complete(layout):
            if record is None:
                tally.fail(f"{label}: complete capture at cycle {session.last_cycle} "
                           f"matches no source frame")
                continue
            if not tally.check(record.capturable,
                               f"{label}: frame with error {record.error} and "
                               f"{record.lost_beats} lost beats was captured whole"):
                continue
            written = session.layout(layout)
            if written is None:
                continue
            expected = capture_bursts(clip[record.clip_frame % len(clip)], written,
                                      session.buffer)
            wrong = [address for address, data in expected.items()
                     if session.bursts[address].data != data]
            if wrong:
                first = wrong[0]
                detail = describe_mismatch(layout, layout.burst_of(first), expected[first],
                                           session.bursts[first].data)
                tally.fail(f"{label} (clip frame {record.clip_frame}): {len(wrong)} bursts "
                           f"differ; {detail}")
            else:
                tally.passed += 1
            if session.repeats:
                tally.note(f"{label}: {session.repeats} bursts written twice")
            captured.setdefault(session.epoch, set()).add(session.source)
        else:
            ended = session.last_cycle + 2 * run.out_frame_cycles() > end_cycle
            reason = (f"{len(session.bursts)} good bursts, {session.errors} error responses, "
                      f"cycles {session.first_cycle} to {session.last_cycle}")
            expected_drop = (session.errors or ended or record is None
                             or not record.capturable
                             or any(session.first_cycle <= r <= session.last_cycle + 4096
                                    for r in run.resets))
            if expected_drop or options.allow_drops:
                tally.note(f"{label}: partial capture, {reason}")
            else:
                tally.fail(f"{label}: partial capture of an intact frame, {reason}")

    # descriptors name the frames their buffers hold
    timeline = Timeline(run, sessions)
    for problem in timeline.problems:
        tally.fail(problem)

    # intact frames between the first and last capture of an epoch, and
    # after it once held reads are let go
    if not options.allow_drops:
        held = bool(settled_spans(run))
        windows = drop_windows(run) if options.allow_held_drops else []
        if options.allow_held_drops:
            tally.check(held, "--allow-held-drops given, but no read was held")
        for epoch, indexes in captured.items():
            last = max(indexes)
            if held:
                last_cycle = max([record.cycle for record in run.descriptors]
                                 + [int(record.first_de_ps // run.clk_core_ps)
                                    for record, _ in run.outputs()])
                capture_cycles = max(session.last_cycle - sources[session.source].sof_core
                                     for session in sessions if session.complete(layout)
                                     and session.source in sources)
                later = [index for index, record in sources.items() if index > last
                         and run.epoch_of(record.sof_core) == epoch
                         and record.sof_core + capture_cycles + CAPTURE_SLACK < last_cycle]
                last = max(later, default=last)
            for index in range(min(indexes), last + 1):
                record = sources.get(index)
                if record is None or index in indexes or not record.capturable:
                    continue
                window = next((w for w in windows if w[0] <= record.sof_core <= w[1]), None)
                if window is not None:
                    tally.note(f"intact source frame {index} not captured while held frames "
                               f"could be in flight (core cycles {window[0]} to {window[1]})")
                else:
                    tally.fail(f"intact source frame {index} was not captured")
    named = len(timeline.frame_source)
    tally.check(named > 0, "no descriptor names a captured frame")
    tally.note(f"{sum(len(v) for v in captured.values())} captures compared, "
               f"{named} named frames mapped to source frames")


def options(parser):
    parser.add_argument("--allow-drops", action="store_true",
                        help="an intact source frame may be dropped")
    parser.add_argument("--allow-held-drops", action="store_true",
                        help="an intact source frame may be dropped while frames held "
                             "by their reads can still be in flight, and no later")


if __name__ == "__main__":
    run_checker("check_capture", check, options)
