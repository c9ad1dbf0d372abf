# ============================================================================
# check_throughput.py : interpolator rate and memory traffic of a window
# ============================================================================


from checklib import run_checker
from estimation import COARSE_READ_CLIENT, COARSE_WRITE_CLIENT, interpolated
from runlog import RunError, Timeline, build_sessions, read_active_stats

FULL_WIDTH = 3840
FULL_HEIGHT = 2160
OUTPUT_RATE = 120
BEAT_BYTES = 32
BEAT_COUNTERS = ("RD_BEATS_CACHE", "RD_BEATS_RESCUE", "RD_BEATS_COARSE",
                 "WR_BEATS_CAPTURE", "WR_BEATS_COARSE")
# Coarse read tags 14 and 15 answer the coarse-vector ports for the frame
# being shown, so they take no part in the field being estimated.
COARSE_PORT_TAGS = (14, 15)
COUNTER_WRAP = 1 << 32
TRAFFIC = (("cache", "RD_BEATS_CACHE"), ("rescue", "RD_BEATS_RESCUE"),
           ("coarse rd", "RD_BEATS_COARSE"), ("capture", "WR_BEATS_CAPTURE"),
           ("coarse wr", "WR_BEATS_COARSE"))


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


# ============================================================================
# Active lines of each frame
# ============================================================================
class ActiveFrame:
    """Counter increments from the first active beat of a raster frame to
    its last one."""

    def __init__(self, seq, begin, end, names):
        self.seq = seq
        self.first_cycle = begin[0]
        self.last_cycle = end[1]
        self.counts = {name: (after - before) % COUNTER_WRAP
                       for name, before, after in zip(names, begin[2], end[2])}

    def __getitem__(self, name):
        return self.counts[name]

    def rate(self):
        cycles = self["INTERP_CYCLES"]
        return 4 * self["INTERP_GROUPS"] / cycles if cycles else 0.0


def read_snapshots(run):
    stats = read_active_stats(run)
    if stats is None:
        raise RunError("active_stats.log is missing; run the case with +ACTIVE_STATS=1")
    return stats


def read_active(run):
    names, snapshots = read_snapshots(run)
    frames = []
    for seq, phases in sorted(snapshots.items()):
        if "begin" in phases and "end" in phases and phases["begin"][1] < phases["end"][0]:
            frames.append(ActiveFrame(seq, phases["begin"], phases["end"], names))
    return frames


def ratio(part, whole):
    return part / whole if whole else float("nan")


def report_frame(tally, frame, descriptor, timeline):
    kind = ("black" if not descriptor.has_a else "copy" if descriptor.copy
            else f"k={descriptor.k}")
    pair = f"A {descriptor.frame_a}"
    if descriptor.has_b:
        pair += f", B {descriptor.frame_b}"
        sources = [timeline.source_of(0, number)
                   for number in (descriptor.frame_a, descriptor.frame_b)]
        if None not in sources:
            pair += f", source frames {sources[0]} and {sources[1]}"
    tally.note(f"seq {frame.seq} ({kind}, {pair}), active lines of "
               f"{frame.last_cycle - frame.first_cycle} cycles: "
               f"{frame['INTERP_GROUPS']} groups in {frame['INTERP_CYCLES']} cycles, "
               f"{frame.rate():.3f} pixels per clock")
    tally.note(f"  beats " + ", ".join(f"{label} {frame[name]}" for label, name in TRAFFIC))
    window_hits, window_misses = frame["CACHE_HIT"], frame["CACHE_MISS"]
    tile_hits, tile_misses = frame["TILE_HIT"], frame["TILE_MISS"]
    tally.note(f"  window port hit rate {ratio(window_hits, window_hits + window_misses):.4f} "
               f"({window_hits} hits, {window_misses} misses), tile port hit rate "
               f"{ratio(tile_hits, tile_hits + tile_misses):.4f} ({tile_hits} hits, "
               f"{tile_misses} misses)")
    tally.note(f"  {frame['CACHE_REFETCH']} refetches, {frame['CACHE_STALL']} CACHE_STALL "
               f"cycles, {frame['REFINE_WAIT']} REFINE_WAIT cycles, {frame['CACHE_FILL']} fills "
               f"({frame['CACHE_PREFETCH']} prefetched), {frame['RESCUE_READ']} rescue reads, "
               f"underflow {frame['UNDERFLOW']}, hard {frame['HARD_UNDERFLOW']}, late "
               f"{frame['LATE_WRITE']}")


def check_active(run, tally, first_seq, end_seq, target):
    """Reports every whole frame from first_seq up to end_seq over its active
    lines, and checks the interpolator's rate of each interpolated one."""
    records = run.epochs().get(0, {})
    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    frames = [frame for frame in read_active(run)
              if first_seq <= frame.seq < (end_seq if end_seq is not None else frame.seq + 1)]
    measured = 0
    for frame in frames:
        if frame.seq not in records:
            tally.fail(f"seq {frame.seq}: measured over its active lines but no descriptor "
                       f"was logged")
            continue
        descriptor = records[frame.seq].descriptor
        report_frame(tally, frame, descriptor, timeline)
        if not interpolated(descriptor):
            continue
        measured += 1
        tally.check(frame["OUT_FRAME"] == 0, f"seq {frame.seq}: a frame start fell between the "
                                            f"snapshots of its active lines")
        tally.check(frame["INTERP_CYCLES"] > 0, f"seq {frame.seq}: INTERP_CYCLES did not move "
                                               f"on the active lines of an interpolated frame")
        if target is not None:
            tally.check(frame.rate() >= target, f"seq {frame.seq}: interpolator rate "
                                                f"{frame.rate():.3f} pixels per clock over "
                                                f"active lines is below {target}")
    if end_seq is not None:
        tally.check(len(frames) == end_seq - first_seq,
                    f"{len(frames)} of the {end_seq - first_seq} frames of the window were "
                    f"measured over their active lines")
    tally.check(measured > 0, "no interpolated frame was measured over its active lines")
    if not measured:
        return
    shown = [f for f in frames if f.seq in records and interpolated(records[f.seq].descriptor)]
    summarize(tally, f"{measured} interpolated frames", shown)

    # Pairs of source frames that are not neighbours, as in film cadences
    apart = []
    for frame in shown:
        descriptor = records[frame.seq].descriptor
        sources = [timeline.source_of(0, number)
                   for number in (descriptor.frame_a, descriptor.frame_b)]
        if None not in sources and sources[1] - sources[0] > 1:
            apart.append(frame)
    if apart:
        summarize(tally, f"{len(apart)} of them with source frames that are not neighbours",
                  apart)


def summarize(tally, label, frames):
    groups = sum(frame["INTERP_GROUPS"] for frame in frames)
    cycles = sum(frame["INTERP_CYCLES"] for frame in frames)
    tally.note(f"{label}, over active lines: {groups} groups in {cycles} cycles, "
               f"{4 * groups / max(1, cycles):.3f} pixels per clock")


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
    target = None if options.no_target else options.target
    if options.frames_only:
        check_active(run, tally, 0, None, target)
        return
    start_cycle, start_seq, end_cycle, end_seq = window(run)
    check_active(run, tally, start_seq, end_seq, target)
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
    tally.note(f"interpolator over the whole window {groups} groups in {cycles} cycles, "
               f"{rate:.3f} pixels per clock")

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
                        help="interpolator pixels per clock that every interpolated frame "
                             "must reach over its active lines")
    parser.add_argument("--no-target", action="store_true",
                        help="report the rate of each frame without a target")
    parser.add_argument("--frames-only", action="store_true",
                        help="report every frame measured over its active lines, without "
                             "the window of the throughput scenario")
    parser.add_argument("--budget", type=float, default=7.3,
                        help="memory traffic budget in GB/s")
    parser.add_argument("--coarse-limit", type=float, default=3.0e6,
                        help="core cycles of both coarse passes at full size")


if __name__ == "__main__":
    run_checker("check_throughput", check, options)
