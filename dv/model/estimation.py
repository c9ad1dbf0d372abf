# ============================================================================
# estimation.py : vector fields and motion of a testbench run
# ============================================================================

from dataclasses import dataclass, field

import numpy as np

from capture import QUARTER_LINE_BYTES
from interp import Motion
from motion import COARSE_PENALTY_RESET, MotionConfig, coarse_estimate, global_vector, motion
from runlog import RunError, last_capture
from shadow import ShadowError, ShadowHistory

FIELD_SLOT_PAGES = 68
FIELD_ROW_BYTES = 1024
PAGE_BYTES = 4096
BLOCK = 8
COARSE_WRITE_CLIENT = 0b01
COARSE_READ_CLIENT = 0b10


RESET_VALUES = {"SEARCH": 0x400080, "COARSE_CTRL": 0xFFF, "COARSE_PENALTY": COARSE_PENALTY_RESET,
                "COARSE_SEED": 1, "REFINE_CTRL": 0, "OCC_CTRL": 0x1FFF, "FADE_CTRL": 0x1FFF}


def with_reset_value(run, name):
    """The run's registers with one of them back at its reset value."""
    registers = dict(run.registers)
    registers[name] = RESET_VALUES[name]
    return registers


def interpolated(descriptor):
    return (descriptor.has_a and descriptor.has_b and not descriptor.copy
            and descriptor.k > 0)


# ============================================================================
# Field slots in memory
# ============================================================================
class FieldLayout:
    def __init__(self, registers, width, height):
        self.base = (registers.get("FIELD_BASE", 0) & 0xFFFFFFF) * PAGE_BYTES
        self.blocks_w = width // BLOCK
        self.blocks_h = height // BLOCK
        self.row_beats = -(-self.blocks_w // 16)
        self.row_bytes = 32 * self.row_beats

    def slot_base(self, slot):
        return self.base + slot * FIELD_SLOT_PAGES * PAGE_BYTES

    def locate(self, address):
        """(slot, row) of a row burst address, or None."""
        offset = address - self.base
        if offset < 0 or offset >= 3 * FIELD_SLOT_PAGES * PAGE_BYTES:
            return None
        slot, within = divmod(offset, FIELD_SLOT_PAGES * PAGE_BYTES)
        row, rest = divmod(within, FIELD_ROW_BYTES)
        if rest or row >= self.blocks_h:
            return None
        return slot, row

    def decode(self, data):
        words = np.frombuffer(data[:2 * self.blocks_w], dtype="<u2")
        return words.astype(np.uint16)


@dataclass
class FieldWrites:
    """Row bursts of the coarse estimator in one output frame period."""
    rows: dict = field(default_factory=dict)
    errors: int = 0
    bursts: int = 0
    problems: list = field(default_factory=list)
    last_cycle: int = 0
    addresses: list = field(default_factory=list)
    withdrawn: "FieldWrites" = None


# ============================================================================
# Frame periods in testbench cycles
# ============================================================================
def period_bounds(run, timeline, epoch, seq):
    """Testbench cycles of S(seq) and S(seq + 1), or None."""
    start = timeline.frame_start(epoch, seq)
    end = timeline.frame_start(epoch, seq + 1)
    if start is None or end is None:
        return None
    low, high = timeline.offset(epoch)
    middle = (low + high) // 2
    return start + middle, end + middle


def withdrawn_bounds(run, timeline, epoch, seq):
    """Testbench cycles of S(seq) and of the restart from which frame seq
    + 1 was scheduled again, or None. An output reset in frame seq
    withdraws the schedule of frame seq + 1 made at S(seq), and frame seq
    is replayed from the restart."""
    restart = timeline.restart_start(epoch, seq + 1)
    span = period_bounds(run, timeline, epoch, seq)
    if restart is None or span is None:
        return None
    low, high = timeline.offset(epoch)
    cut = restart + (low + high) // 2
    return (span[0], cut) if span[0] < cut < span[1] else None


def estimate_bounds(run, timeline, epoch, seq):
    """Testbench cycles in which the field of frame seq + 1 was estimated,
    the period of frame seq from any restart on, or None."""
    span = period_bounds(run, timeline, epoch, seq)
    withdrawn = withdrawn_bounds(run, timeline, epoch, seq)
    if span is None or withdrawn is None:
        return span
    return withdrawn[1], span[1]


def field_geometry(run):
    """The slots of the field estimated in the period of frame seq, at the
    FIELD_BASE made active at S(seq), as a function of (epoch, seq)."""
    fixed = FieldLayout(run.registers, run.width, run.height)
    try:
        history = ShadowHistory.from_run(run)
    except ShadowError as error:
        raise RunError(str(error)) from error
    if history is None:
        return lambda epoch, seq: fixed

    def geometry(epoch, seq):
        active = None if seq is None else history.active_after(seq, epoch)
        return fixed if active is None else FieldLayout(active, run.width, run.height)
    return geometry


def field_bases(run):
    """Every field layout that the run can have used."""
    return [FieldLayout({"FIELD_BASE": base}, run.width, run.height)
            for base in sorted(set(run.values_of("FIELD_BASE")))]


def coarse_writes_by_period(run, timeline, geometry):
    """{(epoch, seq): FieldWrites} for the writes whose B response came in
    the period of frame seq, which estimate the field of frame seq + 1.
    Writes of a schedule withdrawn by an output reset are kept apart in
    the withdrawn entry of the period. geometry gives the slots of each
    period."""
    periods = {}
    bounds = []
    for epoch, records in run.epochs().items():
        last = max(records)
        for seq in range(0, last + 1):
            span = period_bounds(run, timeline, epoch, seq)
            if span is None:
                continue
            # The period of the last logged frame runs to the end of the
            # run, and its writes are for a frame that was not logged.
            end = span[1] if seq < last else 1 << 62
            begin = span[0]
            withdrawn = withdrawn_bounds(run, timeline, epoch, seq)
            if withdrawn is not None:
                bounds.append((begin, withdrawn[1], epoch, seq, True))
                begin = withdrawn[1]
            bounds.append((begin, end, epoch, seq, False))
    for burst in run.writes:
        if burst.ident >> 4 != COARSE_WRITE_CLIENT:
            continue
        epoch = run.epoch_of(burst.cycle)
        owner = [(e, s, w) for start, end, e, s, w in bounds
                 if e == epoch and start <= burst.cycle < end]
        key = owner[0][:2] if owner else (epoch, None)
        writes = periods.setdefault(key, FieldWrites())
        if owner and owner[0][2]:
            if writes.withdrawn is None:
                writes.withdrawn = FieldWrites()
            writes = writes.withdrawn
        writes.bursts += 1
        writes.last_cycle = max(writes.last_cycle, burst.cycle)
        writes.addresses.append((burst.cycle, burst.address))
        place = geometry(*key).locate(burst.address)
        if place is None:
            writes.problems.append(f"write at cycle {burst.cycle} to {burst.address:#x} is "
                                   f"not a field row")
            continue
        if burst.response:
            writes.errors += 1
            continue
        if burst.problems or len(burst.data) != geometry(*key).row_bytes:
            writes.problems.append(f"row {place} at cycle {burst.cycle}: {len(burst.data)} "
                                   f"bytes, {geometry(*key).row_bytes} expected "
                                   f"{' '.join(burst.problems)}")
            continue
        tail = burst.data[2 * geometry(*key).blocks_w:]
        if any(tail):
            writes.problems.append(f"row {place} at cycle {burst.cycle}: bytes after the "
                                   f"last block are not zero")
        writes.rows[place] = geometry(*key).decode(burst.data)
    return periods


def coarse_read_errors(run, timeline, epoch, seq, buffers):
    """Quarter lines of each named buffer whose coarse read had an error
    response while the field of frame seq + 1 was estimated."""
    span = estimate_bounds(run, timeline, epoch, seq)
    bad = {buffer: set() for buffer in buffers}
    if span is None:
        return bad
    layout = run.layout
    for beat in run.reads:
        if beat.ident >> 4 != COARSE_READ_CLIENT or not beat.response:
            continue
        if not span[0] <= beat.cycle < span[1]:
            continue
        region = layout.region_of(beat.address)
        if region is None or region[1] != "quarter" or region[0] not in bad:
            continue
        start = beat.address - beat.address % QUARTER_LINE_BYTES
        bad[region[0]].add(layout.burst_of(start)[2])
    return bad


# ============================================================================
# Model chain over the output frames
# ============================================================================
@dataclass
class FrameEstimate:
    seq: int
    epoch: int
    estimated: dict = None
    slot: int = None
    ready: bool = False
    field_used: np.ndarray = None
    field_owner: int = None
    global_vec: tuple = (0, 0)
    motion: Motion = None
    counts: dict = None


class Estimation:
    """Follows the coarse fields, the kept field and the motion of every
    logged output frame. Interpolated frames without the estimator-late
    flag had their field ready at their frame start. A field abandoned by
    a frame start is taken as no final field, and so is a field completed
    for a schedule that an output reset withdrew, which no frame started."""

    def __init__(self, run, sessions, timeline, with_motion=True, registers=None):
        self.run = run
        self.sessions = sessions
        self.timeline = timeline
        self.with_motion = with_motion
        self.config = MotionConfig.from_registers(registers or run.registers)
        self.problems = []
        self.frames = {}
        self._quarters = {}

        # Registers written during the run apply frame by frame, unless the
        # caller fixes them.
        self.history = None
        if registers is None:
            try:
                self.history = ShadowHistory.from_run(run)
            except ShadowError as error:
                raise RunError(str(error)) from error

    def config_of(self, epoch, frame):
        """Motion settings made active at S(frame), or None when that frame
        start is not known."""
        if self.history is None:
            return self.config
        active = self.history.active_after(frame, epoch)
        return None if active is None else MotionConfig.from_registers(active)

    def quarter_of(self, epoch, buffer, frame, cycle):
        key = (epoch, buffer, frame)
        if key in self._quarters:
            return self._quarters[key]
        run = self.run
        layout = run.layout
        session = last_capture(self.sessions, layout, buffer, cycle)
        if session is None:
            raise RunError(f"buffer {buffer} holds no complete capture for frame {frame}")
        written = session.layout(layout)
        if written is None:
            raise RunError(f"the capture of frame {frame} in buffer {buffer} lies in no "
                           f"single layout")
        lines = []
        for line in range(layout.quarter_lines):
            burst = session.bursts.get(written.quarter_address(buffer, line))
            if burst is None:
                raise RunError(f"quarter line {line} of buffer {buffer} was not captured")
            lines.append(np.frombuffer(burst.data[:run.width // 2], dtype=np.uint8))
        picture = np.stack(lines).astype(np.int64)
        self._quarters[key] = picture
        return picture

    def luma_of(self, epoch, frame):
        source = self.timeline.source_of(epoch, frame)
        if source is None or source not in self.run.sources:
            raise RunError(f"frame {frame} of epoch {epoch} has no capture")
        clip = self.run.clip
        return clip[self.run.sources[source].clip_frame % len(clip)].luma

    def disabled_at(self, epoch, frame):
        """True when the copy at S(frame) cleared the active CTRL.ENABLE."""
        if self.history is None:
            return False
        active = self.history.active_after(frame, epoch)
        return active is not None and not active.get("CTRL", 1) & 1

    def estimate(self, epoch, record, bad, cfg):
        d = record.descriptor
        qa = self.quarter_of(epoch, d.buffer_a, d.frame_a, record.cycle)
        qb = self.quarter_of(epoch, d.buffer_b, d.frame_b, record.cycle)
        return coarse_estimate(qa, qb, d.k, cfg.search_x, cfg.search_y, cfg.thresh,
                               cfg.penalty, cfg.seed, self.prev_final,
                               sorted(bad.get(d.buffer_a, ())),
                               sorted(bad.get(d.buffer_b, ())),
                               kind_penalties=cfg.kind_penalties())

    def run_chain(self):
        for epoch, records in sorted(self.run.epochs().items()):
            self.prev_final = None
            self.prev_slot = None
            current = None
            owner = None
            for seq in range(0, max(records) + 1):
                record = records.get(seq)
                if record is None:
                    if seq:
                        self.problems.append(f"epoch {epoch} seq {seq}: descriptor not "
                                             f"logged, the field chain stops here")
                    break
                d = record.descriptor
                frame = FrameEstimate(seq, epoch)
                frame.global_vec = global_vector(self.prev_final)
                if d.estimator_late:
                    frame.slot = 1 if self.prev_slot in (None, 2) else 2
                if interpolated(d) and not d.estimator_late:
                    bad = coarse_read_errors(self.run, self.timeline, epoch, seq - 1,
                                             (d.buffer_a, d.buffer_b))
                    cfg = self.config_of(epoch, seq - 1)
                    if cfg is None:
                        self.problems.append(f"epoch {epoch} seq {seq}: S({seq - 1}) is not "
                                             f"known, so the field's registers are not")
                        break
                    frame.estimated = self.estimate(epoch, record, bad, cfg)
                    frame.slot = 1 if self.prev_slot in (None, 2) else 2
                    frame.ready = True
                    self.prev_final = frame.estimated["final"]
                    self.prev_slot = frame.slot
                    current = frame.estimated["final"]
                    owner = seq
                if interpolated(d) and self.disabled_at(epoch, seq):
                    # The estimator forgets the current field once the
                    # active CTRL.ENABLE is low, so this frame is refined
                    # around the zero vector.
                    current = None
                    owner = None
                if interpolated(d):
                    frame.field_owner = owner
                    if current is None:
                        current = np.zeros((self.run.height // BLOCK,
                                            self.run.width // BLOCK, 3), dtype=np.int64)
                        current[..., 2] = 1
                    frame.field_used = current
                    if self.with_motion:
                        self.add_motion(epoch, frame, d)
                self.frames[(epoch, seq)] = frame

    def add_motion(self, epoch, frame, d):
        width, height = self.run.width, self.run.height
        cfg = self.config_of(epoch, frame.seq)
        if cfg is None:
            self.problems.append(f"epoch {epoch} seq {frame.seq}: S({frame.seq}) is not known, "
                                 f"so the registers of its motion are not")
            return
        luma_a = self.luma_of(epoch, d.frame_a)
        luma_b = self.luma_of(epoch, d.frame_b)
        vectors, fetch, fade = motion(luma_a, luma_b, d.k, frame.field_used, cfg)
        frame.motion = Motion(width, height, vectors[..., 0], vectors[..., 1], fetch, fade)
        frame.counts = {"prev": int((fetch == 1).sum()), "next": int((fetch == 2).sum()),
                        "fade": int((fade > 0).sum())}
