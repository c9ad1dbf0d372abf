# ============================================================================
# check_throughput.py : interpolator rate and memory traffic of a window
# ============================================================================

from checklib import run_checker
from estimation import COARSE_READ_CLIENT, COARSE_WRITE_CLIENT, interpolated
from runlog import RunError, Timeline, build_sessions

FULL_WIDTH = 3840
FULL_HEIGHT = 2160
OUTPUT_RATE = 120
BEAT_BYTES = 32
BEAT_COUNTERS = ("RD_BEATS_CACHE", "RD_BEATS_RESCUE", "RD_BEATS_COARSE",
                 "WR_BEATS_CAPTURE", "WR_BEATS_COARSE")
# Coarse read tags 14 and 15 answer the coarse-vector ports for the frame
# being shown, so they take no part in the field being estimated.
COARSE_PORT_TAGS = (14, 15)


def stat(run, name):
    key = f"stat_FRC_EV_{name}"
    if key not in run.info:
        raise RunError(f"run_info.txt has no {key}; was the throughput scenario run?")
    return int(run.info[key])


def window(run):
    for key in ("window_start", "window_end"):
        if key not in run.info:
            raise RunError(f"run_info.txt has no {key}")
    start_cycle, start_seq = (int(v) for v in run.info["window_start"].split())
    end_cycle, end_seq = (int(v) for v in run.info["window_end"].split())
    return start_cycle, start_seq, end_cycle, end_seq


def coarse_field_cycles(run, timeline):
    """Cycles from the first read beat of a field (quarter lines and field
    rows) to its last write response in every frame period that estimated
    a field."""
    spans = {}
    for beat in run.reads:
        if beat.ident >> 4 == COARSE_READ_CLIENT and beat.ident & 0xF not in COARSE_PORT_TAGS:
            spans.setdefault(period_of(run, timeline, beat.cycle), []).append(beat.cycle)
    for burst in run.writes:
        if burst.ident >> 4 == COARSE_WRITE_CLIENT:
            spans.setdefault(period_of(run, timeline, burst.cycle), []).append(burst.cycle)
    return [max(cycles) - min(cycles) for key, cycles in spans.items() if key is not None]


def period_of(run, timeline, cycle):
    epoch = run.epoch_of(cycle)
    records = run.epochs().get(epoch)
    if not records:
        return None
    low, high = timeline.offset(epoch)
    found = None
    for seq in range(max(records) + 2):
        start = timeline.frame_start(epoch, seq)
        if start is not None and start + (low + high) // 2 <= cycle:
            found = (epoch, seq)
    return found


def check(run, options, tally):
    start_cycle, start_seq, end_cycle, end_seq = window(run)
    records = run.epochs().get(0, {})
    shown = [records[seq].descriptor for seq in range(start_seq, end_seq) if seq in records]
    frames = end_seq - start_seq
    tally.check(frames > 0 and len(shown) == frames,
                f"{len(shown)} of {frames} descriptors of the window were logged")
    interpolated_frames = sum(1 for d in shown if interpolated(d))
    tally.check(interpolated_frames > 0, "no interpolated frame in the window")
    if not frames or not interpolated_frames:
        return
    scale = (FULL_WIDTH / run.width) * (FULL_HEIGHT / run.height)

    # interpolator rate
    groups, cycles = stat(run, "INTERP_GROUPS"), stat(run, "INTERP_CYCLES")
    rate = 4 * groups / cycles if cycles else 0.0
    tally.note(f"window of {frames} output frames ({interpolated_frames} interpolated), "
               f"{end_cycle - start_cycle} core cycles")
    tally.note(f"interpolator {groups} groups in {cycles} cycles, {rate:.3f} pixels per clock")
    tally.check(rate >= options.target, f"interpolator rate {rate:.3f} pixels per clock is "
                                        f"below the target {options.target}")

    # memory traffic per output frame at full size
    total = 0.0
    for name in BEAT_COUNTERS:
        beats = stat(run, name)
        per_frame = beats / frames * scale
        total += per_frame
        tally.note(f"{name}: {beats} beats, {beats / interpolated_frames:.0f} per interpolated "
                   f"frame, {per_frame:.0f} per output frame at {FULL_WIDTH}x{FULL_HEIGHT}, "
                   f"{per_frame * BEAT_BYTES * OUTPUT_RATE / 1e9:.2f} GB/s")
    bandwidth = total * BEAT_BYTES * OUTPUT_RATE / 1e9
    tally.note(f"memory traffic {bandwidth:.2f} GB/s at {OUTPUT_RATE} Hz, "
               f"budget {options.budget} GB/s")
    tally.check(bandwidth <= options.budget, f"memory traffic {bandwidth:.2f} GB/s is above "
                                             f"the budget of {options.budget} GB/s")

    # cache
    hits, misses = stat(run, "CACHE_HIT"), stat(run, "CACHE_MISS")
    tally.note(f"cache hit rate {hits / max(1, hits + misses):.4f} ({hits} hits, {misses} "
               f"misses), {stat(run, 'CACHE_REFETCH')} refetches, {stat(run, 'CACHE_STALL')} "
               f"stall cycles, {stat(run, 'CACHE_FILL')} fills, "
               f"{stat(run, 'CACHE_PREFETCH')} prefetches")
    shortfall = (stat(run, "UNDERFLOW"), stat(run, "HARD_UNDERFLOW"), stat(run, "LATE_WRITE"))
    tally.check(shortfall == (0, 0, 0), f"underflow {shortfall[0]}, hard underflow "
                                        f"{shortfall[1]}, late writes {shortfall[2]} in the "
                                        f"window")

    # coarse estimator
    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    spans = coarse_field_cycles(run, timeline)
    if spans:
        longest = max(spans) * FULL_HEIGHT / run.height
        tally.note(f"coarse estimator: {len(spans)} fields, longest {max(spans)} cycles from "
                   f"the first read beat to the last write response, {longest:.0f} scaled to "
                   f"{FULL_HEIGHT} lines, limit {options.coarse_limit}")
        if run.width == FULL_WIDTH:
            tally.check(longest <= options.coarse_limit,
                        f"coarse field takes {longest:.0f} cycles scaled to full height")
    else:
        tally.fail("no coarse estimator traffic in the run")


def options(parser):
    parser.add_argument("--target", type=float, default=3.2,
                        help="interpolator pixels per clock that must be reached")
    parser.add_argument("--budget", type=float, default=7.3,
                        help="memory traffic budget in GB/s")
    parser.add_argument("--coarse-limit", type=float, default=3.0e6,
                        help="core cycles of both coarse passes at full size")


if __name__ == "__main__":
    run_checker("check_throughput", check, options)
