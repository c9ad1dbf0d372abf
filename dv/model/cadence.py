# ============================================================================
# cadence.py : 3:2 and 2:2 pulldown detector
# ============================================================================

from dataclasses import dataclass

from capture import (NO_PREVIOUS_DIFFERENCE, frame_difference, quarter_copy,
                     tile_signatures)
from schedule import wrap_time

VIDEO = 0
CADENCE_32 = 1
CADENCE_22 = 2
WINDOW = 5

# windows of each cadence, oldest class first, by position
ROWS = {
    CADENCE_32: ("RRNRN", "RNRNR", "NRNRR", "RNRRN", "NRRNR"),
    CADENCE_22: ("NRNRN", "RNRNR"),
}
LOCK_RUN = {CADENCE_32: 5, CADENCE_22: 2}
# positions whose frame is passed on, and whether its time is the midpoint
UNIQUE = {CADENCE_32: {0: False, 3: True}, CADENCE_22: {0: False}}


def classify(difference, threshold):
    if difference == NO_PREVIOUS_DIFFERENCE:
        return "B"
    if difference <= threshold:
        return "R"
    if difference > 4 * threshold:
        return "N"
    return "B"


@dataclass
class Handover:
    """What the sequencer sees of one frame, and CAD_STATUS after it."""
    discard: bool
    midpoint: bool
    cadence: int
    locked: bool
    position: int


class Detector:
    def __init__(self, threshold, lock_periods):
        self.threshold = threshold
        self.periods = lock_periods or 1
        self.clear()
        self.locked = None

    def clear(self):
        self.window = ""
        self.runs = {CADENCE_32: 0, CADENCE_22: 0}

    def release(self):
        self.locked = None

    def position_in(self, cadence):
        rows = ROWS[cadence]
        return rows.index(self.window) if self.window in rows else None

    def discarded(self):
        """A frame that capture discards."""
        self.clear()
        self.release()
        return Handover(True, False, VIDEO, False, 0)

    def frame(self, difference):
        kind = classify(difference, self.threshold)
        if kind == "B":
            self.clear()
            self.release()
            return Handover(False, False, VIDEO, False, 0)
        self.window = (self.window + kind)[-WINDOW:]
        follows = {}
        for cadence in (CADENCE_32, CADENCE_22):
            position = self.position_in(cadence) if len(self.window) == WINDOW else None
            self.runs[cadence] = self.runs[cadence] + 1 if position is not None else 0
            follows[cadence] = position

        # release at the first frame off the locked cadence
        released = False
        if self.locked is not None and follows[self.locked] is None:
            self.release()
            released = True
        if self.locked is None and not released:
            for cadence in (CADENCE_32, CADENCE_22):
                if self.runs[cadence] >= LOCK_RUN[cadence] * self.periods:
                    self.locked = cadence
                    break

        if self.locked is not None:
            position = follows[self.locked]
            unique = UNIQUE[self.locked]
            return Handover(position not in unique, unique.get(position, False),
                            self.locked, True, position)
        if follows[CADENCE_32] is not None and (follows[CADENCE_22] is None or
                                                self.runs[CADENCE_32] >= self.runs[CADENCE_22]):
            return Handover(False, False, CADENCE_32, False, follows[CADENCE_32])
        if follows[CADENCE_22] is not None:
            return Handover(False, False, CADENCE_22, False, follows[CADENCE_22])
        return Handover(False, False, VIDEO, False, 0)


def film_time(stamp, previous_stamp):
    return wrap_time(previous_stamp + (wrap_time(stamp - previous_stamp) >> 1))


def status_word(handover):
    return handover.cadence | int(handover.locked) << 4 | handover.position << 8


def detector_active(registers):
    return bool(registers.get("CTRL", 1) >> 3 & 1)


def detect(registers, frames):
    """frames: (key, difference or None for a frame capture discarded) in
    hand-off order. Returns {key: Handover}, or None when CTRL.FILM is
    clear and every frame passes unchanged."""
    if not detector_active(registers):
        return None
    detector = Detector(registers.get("CAD_THRESH", 0) & 0xFFFFFFFF,
                        registers.get("CAD_CTRL", 4) & 0xF)
    result = {}
    for key, difference in frames:
        result[key] = (detector.discarded() if difference is None
                       else detector.frame(difference))
    return result


# ============================================================================
# Runs
# ============================================================================
def source_differences(run, sessions):
    """Frame difference of every complete capture, {(epoch, source): d}."""
    signatures = {}
    differences = {}
    complete = sorted((s for s in sessions if s.complete(run.layout) and s.source is not None),
                      key=lambda s: (s.epoch, s.source))
    for session in complete:
        record = run.sources[session.source]
        frame = run.clip[record.clip_frame % len(run.clip)]
        signatures[(session.epoch, session.source)] = tile_signatures(quarter_copy(frame))
    for (epoch, source), current in signatures.items():
        previous = signatures.get((epoch, source - 1))
        differences[(epoch, source)] = frame_difference(current, previous)
    return differences


def run_handovers(run, sessions):
    """{(epoch, source): Handover} over every epoch, or None with the
    detector inactive."""
    if not detector_active(run.registers):
        return None
    differences = source_differences(run, sessions)
    result = {}
    for epoch in sorted({epoch for epoch, _ in differences}):
        sources = sorted(source for e, source in differences if e == epoch)
        order = range(sources[0], sources[-1] + 1)
        handovers = detect(run.registers, [(source, differences.get((epoch, source)))
                                           for source in order])
        for source, handover in handovers.items():
            result[(epoch, source)] = handover
    return result
