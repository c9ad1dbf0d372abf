# ============================================================================
# check_status.py : status registers against the model and the targets
# ============================================================================

import os

from cadence import run_handovers, status_word
from checklib import run_checker
from estimation import Estimation, interpolated
from runlog import RunError, Timeline, build_sessions
from shadow import FOLLOWED_REGISTERS, LOCK_REGISTERS, RASTER_REGISTERS

STATUS_NAMES = ("GLOBAL_VEC", "CAD_STATUS", "LOCK_STATUS", "LOCK_ERROR", "FRAME_UNREL",
                "FRAME_PREV", "FRAME_NEXT", "FRAME_FADE")
CADENCES = {"video": 0, "32": 1, "22": 2}
HANDOFF_LIMIT = 64 + 8
LOCK_WANDER = 1
STAMP_LATENCY_CORE_CYCLES = -3
READ_SLACK = 40


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def read_status(run):
    path = run.path("status.log")
    if not os.path.exists(path):
        raise RunError("status.log is missing")
    lines = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) != 2 + len(STATUS_NAMES):
                raise RunError(f"status.log line {number} has {len(words)} fields")
            values = dict(zip(STATUS_NAMES, (int(word, 16) for word in words[2:])))
            lines.append((int(words[0]), int(words[1]), values))
    if not lines:
        raise RunError("status.log holds no line")
    return lines


# ============================================================================
# Estimator and occlusion statistics
# ============================================================================
def check_motion(run, tally, lines):
    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    for problem in timeline.problems:
        tally.fail(problem)
    estimation = Estimation(run, sessions, timeline)
    estimation.run_chain()
    for problem in estimation.problems:
        tally.fail(problem)
    records = run.epochs()
    checked = 0
    for cycle, seq, values in lines:
        epoch = run.epoch_of(cycle)
        frames = records.get(epoch, {})
        label = f"epoch {epoch} seq {seq}"
        if seq < 1 or seq not in frames or seq - 1 not in frames:
            continue

        # frame before: occlusion counts over its period
        before = frames[seq - 1].descriptor
        estimate = estimation.frames.get((epoch, seq - 1))
        if interpolated(before) and estimate is not None and estimate.counts is not None:
            expected = (estimate.counts["prev"], estimate.counts["next"],
                        estimate.counts["fade"])
        elif interpolated(before):
            continue
        else:
            expected = (0, 0, 0)
        observed = (values["FRAME_PREV"], values["FRAME_NEXT"], values["FRAME_FADE"])
        tally.check(observed == expected, f"{label}: FRAME_PREV, NEXT, FADE {observed} for "
                                          f"seq {seq - 1}, model {expected}")

        # this frame: unreliable blocks of its field
        current = frames[seq].descriptor
        estimate = estimation.frames.get((epoch, seq))
        if estimate is not None and estimate.estimated is not None:
            unreliable = int((estimate.estimated["final"][..., 2] == 0).sum())
            tally.check(values["FRAME_UNREL"] == unreliable,
                        f"{label}: FRAME_UNREL {values['FRAME_UNREL']}, model {unreliable}")
        elif not current.estimator_late and not before.estimator_late:
            tally.check(values["FRAME_UNREL"] == 0,
                        f"{label}: FRAME_UNREL {values['FRAME_UNREL']} without a field")

        # G of the last field started, doubled
        started = None
        for later in range(seq + 1, 0, -1):
            d = frames.get(later)
            if d is None:
                break
            if interpolated(d.descriptor) or d.descriptor.estimator_late:
                started = estimation.frames.get((epoch, later))
                break
        if started is not None and seq + 1 in frames:
            gx, gy = started.global_vec
            observed = (signed(values["GLOBAL_VEC"], 9), signed(values["GLOBAL_VEC"] >> 16, 8))
            tally.check(observed == (2 * gx, 2 * gy),
                        f"{label}: GLOBAL_VEC {observed}, model {(2 * gx, 2 * gy)}")
        checked += 1
    tally.check(checked > 0, "no status line could be compared with the model")


# ============================================================================
# Lock and cadence
# ============================================================================
def check_lock(run, tally, lines, within):
    starts = sorted(record.sof_core for record in run.sources.values())
    locked_at = next((cycle for cycle, _, values in lines if values["LOCK_STATUS"] & 1), None)
    if not tally.check(locked_at is not None, "LOCK_STATUS.LOCKED never set"):
        return
    frames = sum(1 for start in starts if start < locked_at)
    tally.check(frames <= within, f"locked after {frames} input frames, at most {within} "
                                  f"allowed")
    after = [values["LOCK_STATUS"] & 1 for cycle, _, values in lines if cycle >= locked_at]
    tally.check(all(after), f"lock lost {after.count(0)} times after it was gained")
    errors = [signed(values["LOCK_ERROR"], 32) for cycle, _, values in lines
              if cycle >= locked_at]
    tally.note(f"locked at core cycle {locked_at} after {frames} input frames, "
               f"servo error after lock {min(errors)} to {max(errors)} core cycles")

    check_ideal_starts(run, tally, locked_at)


def output_starts_ps(run):
    """Output frame starts S(n) in ps, from the first DE of each frame less
    the blanking in front of it and the register stage the panel samples
    behind. A frame's logged total runs from its first DE to the next one,
    so the blanking in front of a frame is that of the total logged before
    it."""
    line_ps = (run.registers["H_TOTAL"] // 4) * run.clk_out_ps
    starts = []
    total_before = None
    with open(run.path("out_frames.log")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 4 or fields[0].startswith("#"):
                continue
            if total_before is not None:
                starts.append(float(fields[2]) - run.clk_out_ps
                              - (total_before - run.height) * line_ps)
            total_before = int(fields[3])
    return starts


def check_ideal_starts(run, tally, locked_at):
    """After lock every output frame start lies within one output line of its
    ideal instant, and consecutive starts take consecutive instants. The
    instants run from the undisplaced start of frame of the first source
    frame listed first plus SERVO_OFFSET plus the stamp latency, every N / M
    input periods. Nothing measured in the run is taken out."""
    listed = sorted((record for record in run.sources.values() if record.capturable),
                    key=lambda record: record.index)
    if not listed:
        raise RunError("no source frame was listed")
    first = listed[0].ideal_ps(run.clk_in_ps)
    if first is None:
        raise RunError("src_frames.log does not give the displacement of each start of frame")
    servo = run.registers.get("SERVO_CTRL", 0)
    inputs = max(1, servo >> 4 & 0xF)
    outputs = max(1, servo >> 8 & 0xF)
    in_period_ps = int(run.info["in_htotal"]) * int(run.info["in_vtotal"]) * run.clk_in_ps
    step_ps = in_period_ps * inputs / outputs
    offset_ps = signed(run.registers.get("SERVO_OFFSET", 0), 32) * run.clk_core_ps
    # The stamp latency is one clk_in period less three core cycles.
    latency_ps = run.clk_in_ps + STAMP_LATENCY_CORE_CYCLES * run.clk_core_ps
    origin_ps = first + offset_ps + latency_ps
    line_ps = (run.registers["H_TOTAL"] // 4) * run.clk_out_ps

    locked_ps = locked_at * run.clk_core_ps
    after = [start for start in output_starts_ps(run) if start >= locked_ps]
    if len(after) < 4:
        tally.fail(f"only {len(after)} output frame starts after lock")
        return
    worst = 0.0
    slips = 0
    instant_before = None
    for start in after:
        instant = round((start - origin_ps) / step_ps)
        error = (start - origin_ps - instant * step_ps) / line_ps
        worst = max(worst, abs(error))
        tally.check(abs(error) <= LOCK_WANDER,
                    f"output frame start at {start:.0f} ps lies {error:+.2f} output lines "
                    f"from its ideal instant, at most {LOCK_WANDER} allowed")
        if instant_before is not None and instant != instant_before + 1:
            slips += 1
        instant_before = instant
    tally.check(slips == 0, f"{slips} output frame starts after lock slipped")
    tally.note(f"{len(after)} output frame starts after lock, within {worst:.2f} output lines "
               f"of their ideal instants, {slips} slips")


def check_cadence(run, tally, lines, cadence):
    sessions, _ = build_sessions(run)
    handovers = run_handovers(run, sessions)
    if handovers is None:
        tally.fail("CTRL.FILM is clear, so the case cannot show a cadence")
        return
    handoffs = sorted((session.last_cycle, status_word(handovers[(session.epoch,
                                                                  session.source)]))
                      for session in sessions
                      if (session.epoch, session.source) in handovers)

    # every read of CAD_STATUS shows the last frame classified
    for cycle, seq, values in lines:
        sure = [word for done, word in handoffs if done + HANDOFF_LIMIT < cycle]
        allowed = {sure[-1] if sure else 0}
        allowed |= {word for done, word in handoffs
                    if cycle - HANDOFF_LIMIT <= done <= cycle + READ_SLACK}
        tally.check(values["CAD_STATUS"] in allowed,
                    f"seq {seq}: CAD_STATUS {values['CAD_STATUS']:#x}, model "
                    f"{' or '.join(f'{word:#x}' for word in sorted(allowed))}")

    # the case itself must lock, or must not
    words = [word for _, word in handoffs]
    locks = [word for word in words if word >> 4 & 1]
    if cadence == "video":
        tally.check(not locks, f"the model locks {len(locks)} frames of a video case")
    else:
        tally.check(bool(words) and words[-1] & 0x13 == 0x10 | CADENCES[cadence],
                    f"the model does not end locked to {cadence}")
    tally.note(f"{len(handoffs)} frames classified, {len(locks)} of them locked")


def check(run, options, tally):
    run.require_fixed_registers(FOLLOWED_REGISTERS)
    lines = read_status(run)
    if not options.no_motion:
        check_motion(run, tally, lines)
    if options.lock_within is not None:
        # The lock is judged against one raster and one servo setting
        run.require_fixed_registers(tuple(name for name in FOLLOWED_REGISTERS
                                          if name not in RASTER_REGISTERS + LOCK_REGISTERS))
        check_lock(run, tally, lines, options.lock_within)
    if options.cadence is not None:
        check_cadence(run, tally, lines, options.cadence)


def options(parser):
    parser.add_argument("--no-motion", action="store_true",
                        help="leave out the estimator and occlusion statistics")
    parser.add_argument("--lock-within", type=int,
                        help="input frames within which LOCK_STATUS must be set")
    parser.add_argument("--cadence", choices=sorted(CADENCES),
                        help="cadence that CAD_STATUS must show locked at the end")


if __name__ == "__main__":
    run_checker("check_status", check, options)
