# ============================================================================
# check_fill_errors.py : interpolator holes after fill read errors
# ============================================================================

import numpy as np

from check_pixels import find_frame, group_matches
from checklib import run_checker
from estimation import interpolated
from runlog import RunError, Timeline, build_sessions
from video import black_frame

GROUP = 4
TILE_WIDTH = 32
TILE_HEIGHT = 8
TILE_BYTES = 640
TILES_PER_PAGE = 6
PAGE_BYTES = 4096
CACHE_CLIENT = 0b0
RESCUE_CLIENT = 0b11
REFILL_MARGIN = 100


# ============================================================================
# Read bursts
# ============================================================================
class ReadBurst:
    def __init__(self, ident, address):
        self.ident = ident
        self.address = address
        self.beats = 0
        self.error = False
        self.last_cycle = None


def read_bursts(run):
    """Every read burst of the log, put together from its beats. Beats of
    one ID arrive in request order, so a burst ends at its last beat."""
    open_bursts = {}
    bursts = []
    for beat in run.reads:
        burst = open_bursts.get(beat.ident)
        if burst is None:
            burst = ReadBurst(beat.ident, beat.address)
            open_bursts[beat.ident] = burst
        burst.beats += 1
        burst.error |= beat.response != 0
        if beat.last:
            burst.last_cycle = beat.cycle
            bursts.append(burst)
            del open_bursts[beat.ident]
    return bursts


def tile_of(run, address):
    """(buffer, column, row) of the tile holding a byte address, or None."""
    within = address % PAGE_BYTES
    if within >= TILES_PER_PAGE * TILE_BYTES:
        return None
    found = run.layout.burst_of(address - within + within // TILE_BYTES * TILE_BYTES)
    if found is None or found[0] != "tile":
        return None
    return found[1:]


# ============================================================================
# Hole bounds
# ============================================================================
def hole_masks(run, positions):
    """Groups that must be holes (their own pixels lie in a bad tile) and
    groups that may be (their window may reach one line or one group
    further). The specification does not give the window of a group."""
    rows, columns = run.height, run.width // GROUP
    must = np.zeros((rows, columns), dtype=bool)
    may = np.zeros((rows, columns), dtype=bool)
    groups_per_tile = TILE_WIDTH // GROUP
    for column, row in positions:
        top, left = TILE_HEIGHT * row, groups_per_tile * column
        must[top:top + TILE_HEIGHT, left:left + groups_per_tile] = True
        may[max(0, top - 1):top + TILE_HEIGHT + 1,
            max(0, left - 1):left + groups_per_tile + 1] = True
    return must, may


class FrameHoles:
    def __init__(self, record, must=0, may=0, black=0, groups=0):
        self.record = record
        self.must = must
        self.may = may
        self.black = black
        self.groups = groups


def count(run, name):
    entry = run.info.get(f"count_{name}")
    if entry is None:
        raise RunError(f"run_info.txt has no count_{name}")
    cycle, value = (int(word) for word in entry.split())
    return cycle, value


# ============================================================================
# Checks
# ============================================================================
def check_reads(run, tally, bursts):
    """Bad tile positions from the cache fills with an error. Every fill of
    such a position must have had an error, so the line is bad whenever a
    window reads it."""
    fills = []
    for burst in bursts:
        if burst.ident >> 5 != CACHE_CLIENT:
            continue
        tile = tile_of(run, burst.address)
        if tile is not None:
            fills.append((tile, burst))
    positions = sorted({tile[1:] for tile, burst in fills if burst.error})
    if not tally.check(bool(positions), "no cache fill had an error response"):
        return positions, []
    clean = [(tile, burst) for tile, burst in fills if tile[1:] in positions and not burst.error]
    tally.check(not clean, f"{len(clean)} fills of a bad tile position had no error, first "
                           f"tile {clean[0][0] if clean else None}")
    errors = [burst for tile, burst in fills if burst.error]
    tally.note(f"bad tile positions (column, row) {positions}, {len(errors)} fills with an "
               f"error among {len(fills)} tile fills")

    rescue = [burst for burst in bursts if burst.ident >> 4 == RESCUE_CLIENT]
    tally.check(not any(burst.error for burst in rescue), "a rescue read had an error response")
    covered = [burst for burst in rescue
               if (tile_of(run, burst.address) or (None,))[1:] in positions]
    tally.check(bool(covered), "no rescue read covered a row of a bad tile")
    tally.note(f"{len(rescue)} rescue reads, {len(covered)} of them in bad tiles")
    return positions, errors


def check_frames(run, tally, positions):
    sessions, _ = build_sessions(run)
    timeline = Timeline(run, sessions)
    for problem in timeline.problems:
        tally.fail(problem)
    must, may = hole_masks(run, positions)
    width, height = run.width, run.height
    groups = width // GROUP * height
    black = black_frame(width, height)
    accounts = []
    for record, observed in run.outputs():
        label = f"raster frame {record.index}"
        if not record.complete:
            accounts.append(FrameHoles(record, may=groups, black=groups, groups=groups))
            continue
        cycle = int(record.first_de_ps // run.clk_core_ps)
        epoch, seq = find_frame(run, timeline, cycle)
        records = run.epochs().get(epoch, {})
        if seq is None or seq not in records:
            tally.check(seq in (None, 0) and group_matches(observed, black).all(),
                        f"{label}: no descriptor, and the frame is not black")
            accounts.append(FrameHoles(record))
            continue
        descriptor = records[seq].descriptor
        label += f" (seq {seq})"
        if not descriptor.has_a:
            tally.check(group_matches(observed, black).all(), f"{label}: black frame shows "
                                                              f"a picture")
            accounts.append(FrameHoles(record))
            continue
        if interpolated(descriptor):
            tally.fail(f"{label}: interpolated, but the case needs copies so that only the "
                       f"interpolator reads the bad tiles")
            accounts.append(FrameHoles(record, may=groups, black=groups, groups=groups))
            continue
        source = timeline.source_of(epoch, descriptor.frame_a)
        if source is None or source not in run.sources:
            tally.fail(f"{label}: frame {descriptor.frame_a} has no capture")
            accounts.append(FrameHoles(record, may=groups, black=groups, groups=groups))
            continue
        expected = run.clip[run.sources[source].clip_frame % len(run.clip)]
        good = group_matches(observed, expected)
        dark = group_matches(observed, black) & ~good
        outside = ~good & ~may
        tally.check(not outside.any(), f"{label}: {int(outside.sum())} groups away from the "
                                       f"bad tiles differ from A, first at "
                                       f"{first_group(outside)}")
        wrong = ~good & ~dark & may
        tally.check(not wrong.any(), f"{label}: {int(wrong.sum())} groups near the bad tiles "
                                     f"are neither A nor black, first at {first_group(wrong)}")
        accounts.append(FrameHoles(record, int(must.sum()), int(may.sum()),
                                   int((dark & may).sum()), groups))
    return accounts


def first_group(mask):
    rows, columns = np.nonzero(mask)
    if not len(rows):
        return None
    return f"group {columns[0]} of line {rows[0]}"


def check_counts(run, tally, accounts, errors):
    """The counters are read once, late in the run. Frames shown before the
    read bound them from below and frames that may have drained by then
    bound them from above."""
    if run.resets:
        raise RunError("a core reset restarted the counters")
    line_cycles = (run.registers["H_TOTAL"] // GROUP) * run.clk_out_ps / run.clk_core_ps
    frame_cycles = run.out_frame_cycles()
    cycle, underflow = count(run, "UNDERFLOW")
    _, hard = count(run, "HARD_UNDERFLOW")
    holes_low = holes_high = black_low = black_high = 0
    for account in accounts:
        first = account.record.first_de_ps / run.clk_core_ps
        if first > cycle + frame_cycles:
            continue
        if first + run.height * line_cycles < cycle - REFILL_MARGIN:
            holes_low += account.must
            black_low += account.black
        holes_high += account.may
        black_high += account.black
    tally.check(holes_low <= underflow + hard <= holes_high,
                f"UNDERFLOW {underflow} and HARD_UNDERFLOW {hard} count "
                f"{underflow + hard} holes, the bad tiles give {holes_low} to {holes_high}")
    tally.check(black_low <= hard <= black_high,
                f"HARD_UNDERFLOW {hard}, the raster showed {black_low} to {black_high} black "
                f"holes")
    tally.check(underflow > 0, "no hole was drained co-sited")
    tally.note(f"UNDERFLOW {underflow}, HARD_UNDERFLOW {hard} at core cycle {cycle}, holes "
               f"{holes_low} to {holes_high}, black {black_low} to {black_high}")

    cycle, fill_errors = count(run, "CACHE_RRESP_ERR")
    low = sum(1 for burst in errors if burst.last_cycle < cycle - REFILL_MARGIN)
    high = sum(1 for burst in errors if burst.last_cycle <= cycle)
    tally.check(low <= fill_errors <= high, f"CACHE_RRESP_ERR {fill_errors}, the memory "
                                            f"answered {low} to {high} fills with an error")
    for name in ("RESCUE_RRESP_ERR", "REFINE_RRESP_ERR"):
        _, value = count(run, name)
        tally.check(value == 0, f"{name} {value}, expected 0")
    _, rescue_reads = count(run, "RESCUE_READ")
    tally.check(rescue_reads > 0, "RESCUE_READ did not count the hole reads")


def check(run, options, tally):
    run.require_fixed_registers()
    bursts = read_bursts(run)
    positions, errors = check_reads(run, tally, bursts)
    if not positions:
        return
    accounts = check_frames(run, tally, positions)
    shown = sum(1 for account in accounts if account.must)
    tally.check(shown > 0, "no copy frame with bad tiles was shown")
    tally.note(f"{shown} raster frames compared with holes, "
               f"{sum(account.black for account in accounts if account.must)} black holes")
    check_counts(run, tally, accounts, errors)


if __name__ == "__main__":
    run_checker("check_fill_errors", check)
