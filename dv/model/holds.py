# ============================================================================
# holds.py : frames kept in flight behind held reads
# ============================================================================

from check_pixels import find_frame, group_matches
from runlog import held_spans
from video import black_frame

# The drain decides a group at most the output FIFO and its crossing ahead of
# the beat that shows it.
DECISION_LEAD = 64
RETIRE_MARGIN = 64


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
            shown_record = run.epochs().get(epoch, {}).get(seq)
            if seq is None or shown_record is None or not shown_record.descriptor.has_a:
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
