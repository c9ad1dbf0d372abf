# ============================================================================
# check_start_window.py : first block rows of a frame after a copy
# ============================================================================

from check_throughput import read_snapshots
from checklib import run_checker
from estimation import interpolated
from runlog import RunError

COUNTER_WRAP = 1 << 32
CACHE_CLIENT_LIMIT = 32
REPORTED = ("TILE_MISS", "TILE_HIT", "CACHE_MISS", "CACHE_FILL", "CACHE_PREFETCH",
            "REFINE_WAIT", "UNDERFLOW")


def read_counters(run):
    """Counters at the first and after the last active beat of each raster
    frame, as {seq: {"begin": (cycle, {name: value}), "end": ...}}."""
    names, snapshots = read_snapshots(run)
    return {seq: {phase: (cycle, dict(zip(names, values)))
                  for phase, (cycle, _, values) in phases.items()}
            for seq, phases in snapshots.items()}


def tile_fills(run):
    """Cache fills as (estimated issue cycle, buffer, column, row), taken
    from the first beat of each tile burst less the memory latency."""
    latency = int(run.info.get("dram_latency", 0))
    fills = []
    for beat in run.reads:
        if beat.ident >= CACHE_CLIENT_LIMIT:
            continue
        burst = run.layout.burst_of(beat.address)
        if burst is None or burst[0] != "tile":
            continue
        fills.append((beat.cycle - latency, burst[1], burst[2], burst[3]))
    return fills


def check(run, options, tally):
    records = run.epochs().get(0, {})
    if not records:
        raise RunError("no descriptor was logged")
    snapshots = read_counters(run)
    fills = tile_fills(run)
    measured = 0

    for seq in sorted(records):
        descriptor = records[seq].descriptor
        before = records.get(seq - 1)
        if not interpolated(descriptor) or before is None:
            continue
        previous = before.descriptor
        if not (previous.has_a and previous.copy):
            continue
        if "begin" not in snapshots.get(seq - 1, {}) or "end" not in snapshots.get(seq - 1, {}) \
                or "begin" not in snapshots.get(seq, {}):
            tally.note(f"seq {seq}: its raster frame or the copy before it was not measured")
            continue

        # The copy's active lines, then the blanking up to the first active
        # beat of the interpolated frame, which starts at its frame start.
        copy_begin = snapshots[seq - 1]["begin"][0]
        frame_start, at_start = snapshots[seq - 1]["end"]
        first_active, at_active = snapshots[seq]["begin"]
        counts = {name: (at_active[name] - at_start[name]) % COUNTER_WRAP for name in REPORTED}
        tally.note(f"seq {seq} (k={descriptor.k}) after copy seq {seq - 1}, "
                   f"{first_active - frame_start} cycles from its frame start to its first "
                   f"active beat: " + ", ".join(f"{name} {counts[name]}" for name in REPORTED))

        # Tiles of B walked during the copy are present at the frame start,
        # so the frame reads none of them again before its first active beat.
        walked = {(column, row) for cycle, buffer, column, row in fills
                  if buffer == descriptor.buffer_b and copy_begin <= cycle < frame_start}
        after = [(column, row) for cycle, buffer, column, row in fills
                 if buffer == descriptor.buffer_b and frame_start <= cycle < first_active]
        again = sorted(set(after) & walked)
        rows = sorted({row for _, row in walked | set(after)})
        tally.note(f"  B (buffer {descriptor.buffer_b}): {len(walked)} tiles filled during the "
                   f"copy, {len(after)} after the frame start, tile rows {rows}")
        tally.check(not again, f"seq {seq}: {len(again)} tiles of B walked during the copy were "
                               f"filled again after the frame start, first {again[:3]}")
        measured += 1

    tally.check(measured > 0, "no interpolated frame after a copy frame was measured")


if __name__ == "__main__":
    run_checker("check_start_window", check)
