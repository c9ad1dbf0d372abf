# ============================================================================
# holds.py : frames kept in flight behind held reads
# ============================================================================

from check_pixels import find_frame, group_matches
from video import black_frame

GROUP = 4
# The drain decides a group at most the output FIFO and its crossing ahead of
# the beat that shows it.
DECISION_LEAD = 64
RETIRE_MARGIN = 64
COUNT_RATE = 7
COUNT_GAP = 8


def held_spans(run):
    """Core cycles in which reads were held, by the memory (read_hold) or by
    CTRL.STOP (stop_set to stop_cleared)."""
    spans = []
    if "read_hold" in run.info:
        start, cycles = (int(word) for word in run.info["read_hold"].split()[:2])
        spans.append((start, start + cycles))
    if "stop_set" in run.info:
        end = run.info.get("stop_cleared")
        spans.append((int(run.info["stop_set"]), int(end) if end else 1 << 62))
    return sorted(spans)


def read_slack(run):
    """Longest wait from a grant to the last beat of a read."""
    return (4 * int(float(run.info.get("dram_latency", 250))) + 1024
            + int(run.info.get("dram_coarse_slow", 0)))


class HeldFrames:
    """Earliest retire of every output frame, as testbench core cycles.

    A frame retires at or after the next frame start, and after the frame
    before it. A frame with A that shows a black group decided inside a held
    span still waits for a held read, or sits behind a frame that does, so it
    retires no earlier than the end of that span. Every frame started
    before then retires later still."""

    def __init__(self, run, timeline):
        self.run = run
        self.timeline = timeline
        self.spans = held_spans(run)
        self.held = {}
        self.retire = {}
        if self.spans:
            self._find_held()
        self._chain()

    def _find_held(self):
        run = self.run
        black = black_frame(run.width, run.height)
        group_cycles = run.clk_out_ps / run.clk_core_ps
        for record, observed in run.outputs():
            if not record.complete:
                continue
            first = record.first_de_ps / run.clk_core_ps
            epoch, seq = find_frame(run, self.timeline, int(first))
            descriptor = run.epochs().get(epoch, {}).get(seq)
            if seq is None or descriptor is None or not descriptor.descriptor.has_a:
                continue
            rows, columns = group_matches(observed, black).nonzero()
            if not len(rows):
                continue
            shown = first + rows[0] * run.line_cycles_at(first) + columns[0] * group_cycles
            ends = [end for begin, end in self.spans
                    if begin + DECISION_LEAD <= shown <= end]
            if ends:
                self.held[(epoch, seq)] = min(ends)

    def _chain(self):
        run = self.run
        earliest = -(1 << 62)
        last_reset = None
        for epoch, records in sorted(run.epochs().items()):
            low, _ = self.timeline.offset(epoch)
            for seq in sorted(records):
                reset = max((r for r in run.resets if r <= records[seq].cycle), default=None)
                if reset != last_reset:
                    earliest, last_reset = -(1 << 62), reset
                following = self.timeline.frame_start(epoch, seq + 1)
                if following is not None:
                    earliest = max(earliest, following + low - RETIRE_MARGIN)
                earliest = max(earliest, self.held.get((epoch, seq), earliest))
                self.retire[(epoch, seq)] = earliest

    def settled(self):
        """(begin, end) of each held span with the core cycle by which every
        frame it held can have retired and freed its buffers: the held reads
        are answered, each waiting frame counts its groups, and two frame
        starts trim the list and return the buffers to FREE."""
        run = self.run
        groups = run.width // GROUP * run.height
        count_cycles = -(-groups // COUNT_RATE) + COUNT_GAP
        starts = sorted(record.cycle for record in run.descriptors)
        found = []
        for begin, end in self.spans:
            answered = end + read_slack(run)
            waiting = sum(1 for cycle in starts if begin <= cycle <= answered)
            found.append((begin, end, answered + waiting * count_cycles
                          + 2 * round(run.longest_frame_cycles())))
        return found
