# ============================================================================
# schedule.py : frame schedule, exact phase and buffer rules
# ============================================================================

from dataclasses import dataclass, field, replace

TIME_BITS = 48
TIME_MASK = (1 << TIME_BITS) - 1
FRAME_NUMBER_MASK = 0xFFFF
PHASE_ONE = 16


# ============================================================================
# Time arithmetic, modulo 2^48
# ============================================================================
def wrap_time(value):
    return value & TIME_MASK


def signed_time(value):
    value &= TIME_MASK
    return value - (1 << TIME_BITS) if value >> (TIME_BITS - 1) else value


def at_or_before(time, instant):
    return signed_time(instant - time) >= 0


def frame_is_older(frame, other):
    """Serial comparison of 16-bit source frame numbers."""
    difference = (frame - other) & FRAME_NUMBER_MASK
    return difference >= 0x8000


def step_divisor(step):
    return 2 << (step & 3)


def expected_length(vertical_total, line_period_64):
    return (vertical_total * line_period_64) >> 6


def source_instant(start, length, latency):
    return wrap_time(start + length - latency)


def quantize(numerator, denominator, divisor):
    return (2 * divisor * numerator + denominator) // (2 * denominator)


def phase_from_step(q, divisor):
    return q * PHASE_ONE // divisor


# ============================================================================
# Source frames and descriptors
# ============================================================================
@dataclass(frozen=True)
class Source:
    frame: int
    buffer: int
    stamp: int
    difference: int = 0


@dataclass
class Descriptor:
    seq: int = 0
    has_a: bool = False
    has_b: bool = False
    copy: bool = False
    source_late: bool = False
    estimator_late: bool = False
    scene_cut: bool = False
    k: int = 0
    buffer_a: int = 0
    buffer_b: int = 0
    frame_a: int = 0
    frame_b: int = 0
    start: int = 0
    length: int = 0
    t: int = 0
    t_a: int = 0
    t_b: int = 0
    num: int = 0
    den: int = 0
    source_a: Source = field(default=None, compare=False)
    source_b: Source = field(default=None, compare=False)

    # register words
    def flags_word(self):
        return (int(self.has_a) | int(self.has_b) << 1 | int(self.copy) << 2
                | int(self.source_late) << 3 | int(self.estimator_late) << 4
                | int(self.scene_cut) << 5 | (self.k & 0xF) << 8
                | (self.buffer_a & 0xF) << 16 | (self.buffer_b & 0xF) << 20)

    def frames_word(self):
        return (self.frame_a & 0xFFFF) | (self.frame_b & 0xFFFF) << 16

    @classmethod
    def from_words(cls, seq, flags, frames, start, length, t, t_a, t_b, num, den):
        descriptor = cls(seq=seq, has_a=bool(flags & 1), has_b=bool(flags >> 1 & 1),
                         copy=bool(flags >> 2 & 1), source_late=bool(flags >> 3 & 1),
                         estimator_late=bool(flags >> 4 & 1), scene_cut=bool(flags >> 5 & 1),
                         k=flags >> 8 & 0xF, buffer_a=flags >> 16 & 0xF,
                         buffer_b=flags >> 20 & 0xF, frame_a=frames & 0xFFFF,
                         frame_b=frames >> 16 & 0xFFFF, start=start, length=length,
                         t=t, t_a=t_a, t_b=t_b, num=num, den=den)
        if descriptor.has_a:
            descriptor.source_a = Source(descriptor.frame_a, descriptor.buffer_a, t_a)
        if descriptor.has_b:
            descriptor.source_b = Source(descriptor.frame_b, descriptor.buffer_b, t_b)
        return descriptor


def descriptor_differences(expected, observed):
    """Names of the fields in which an observed descriptor differs. Fields
    of A or B are compared only when the frame has that source."""
    names = ["has_a", "has_b", "copy", "source_late", "estimator_late",
             "scene_cut", "k"]
    if expected.has_a:
        names += ["buffer_a", "frame_a", "t_a", "num"]
    if expected.has_b:
        names += ["buffer_b", "frame_b", "t_b", "den"]
    return [name for name in names
            if getattr(expected, name) != getattr(observed, name)]


# ============================================================================
# Frame starts
# ============================================================================
@dataclass
class FrameStarts:
    """S(seq) of the logged frames of one epoch in the timebase. restarts
    maps each frame scheduled again after an output reset to that reset.
    The S of the frames in replayed and predicted is S + E of the frame
    before, which can be a cycle off. A predicted S, that of the last
    logged frame, may also not have come before the run ended."""
    starts: dict = field(default_factory=dict)
    restarts: dict = field(default_factory=dict)
    replayed: set = field(default_factory=set)
    predicted: set = field(default_factory=set)


def frame_starts(records, resets=(), offset=0):
    """S(seq) from the descriptor of frame seq + 1, which was scheduled at
    S(seq). resets are the (begin, end) testbench cycles of the output
    resets, and offset is the testbench cycle of timebase zero."""
    found = FrameStarts()
    for seq, record in records.items():
        if seq >= 1:
            found.starts[seq - 1] = record.descriptor.start

    # A frame scheduled again after an output reset carries the stamp of
    # the restart. The frame before it is replayed, and it began where its
    # own descriptor predicts. E(0) is not known, so S(0) keeps the stamp.
    for seq in sorted(records):
        before = records.get(seq - 1)
        if before is None:
            continue
        start = records[seq].descriptor.start + offset
        start_before = before.descriptor.start + offset
        reset = next(((begin, end) for begin, end in resets
                      if start_before < begin and end <= start), None)
        if reset is None:
            continue
        found.restarts[seq] = reset
        if seq >= 2 and before.descriptor.length:
            found.starts[seq - 1] = wrap_time(before.descriptor.start
                                              + before.descriptor.length)
            found.replayed.add(seq - 1)

    # The last logged frame starts where its own descriptor predicts, which
    # holds under the servo and variable refresh as well.
    last = max(records, default=0)
    if last >= 1 and last not in found.starts:
        d = records[last].descriptor
        found.starts[last] = wrap_time(d.start + d.length)
        found.predicted.add(last)
    return found


# ============================================================================
# Pair and phase of one output frame
# ============================================================================
def _position(listed, source):
    for index, candidate in enumerate(listed):
        if candidate.frame == source.frame:
            return index
    return None


def _following(listed, index):
    return listed[index + 1] if index + 1 < len(listed) else None


def schedule_frame(instant, listed, previous, divisor, cut_threshold):
    """Descriptor of the next output frame. listed holds the listed source
    frames oldest first, previous is the descriptor of the frame scheduled
    before (None or one without A when there is none)."""
    at_or_earlier = [i for i, source in enumerate(listed)
                     if at_or_before(source.stamp, instant)]
    source_late = False
    scene_cut = False

    # case 1, no listed frame at or before T
    if not at_or_earlier:
        index = None
        if previous is not None and previous.has_a:
            index = _position(listed, previous.source_a)
        if index is None:
            return _finish(instant, None, None, 0, False, False)
        # Open reading until the specification rules on it: the frame after
        # A is reported as B, and of the later cases only case 5 applies.
        a, b, k = listed[index], _following(listed, index), 0
    else:
        index = at_or_earlier[-1]
        a, b = listed[index], _following(listed, index)
        k = 0

        # case 2, B not listed
        if b is None:
            source_late = True
        else:
            q = quantize(wrap_time(instant - a.stamp), wrap_time(b.stamp - a.stamp), divisor)
            k = phase_from_step(q, divisor)

            # case 3, phase rounds to one
            # With no frame after B this is a copy of B without B, and
            # SOURCE_LATE is not raised because case 2 has passed.
            if q == divisor:
                index += 1
                a, b, k = b, _following(listed, index), 0

            # case 4, scene cut between A and B, only for a frame not
            # already a copy
            if b is not None and k > 0 and b.difference > cut_threshold:
                scene_cut = True
                if k >= 8:
                    index += 1
                    a, b = b, _following(listed, index)
                k = 0

    # case 5, displayed instant never goes back
    # The repeat clears the source-late and scene-cut flags and forms num
    # with the new T.
    if previous is not None and previous.has_a:
        older = frame_is_older(a.frame, previous.frame_a)
        same = a.frame == previous.frame_a
        if older or (same and k < previous.k):
            a, b, k = previous.source_a, previous.source_b, previous.k
            source_late = scene_cut = False

    return _finish(instant, a, b, k, source_late, scene_cut)


def _finish(instant, a, b, k, source_late, scene_cut):
    # A black frame leaves has A, has B and copy clear, an open reading.
    descriptor = Descriptor(t=instant, k=k, source_late=source_late, scene_cut=scene_cut)
    if a is not None:
        descriptor.has_a = True
        descriptor.copy = k == 0
        descriptor.source_a = a
        descriptor.buffer_a, descriptor.frame_a, descriptor.t_a = a.buffer, a.frame, a.stamp
        descriptor.num = wrap_time(instant - a.stamp)
    if b is not None:
        descriptor.has_b = True
        descriptor.source_b = b
        descriptor.buffer_b, descriptor.frame_b, descriptor.t_b = b.buffer, b.frame, b.stamp
        descriptor.den = wrap_time(b.stamp - a.stamp)
    return descriptor


def with_times(descriptor, seq, start, length):
    return replace(descriptor, seq=seq, start=start, length=length)


# ============================================================================
# Buffer ownership rules over a trace
# ============================================================================
FREE = "FREE"
WRITING = "WRITING"
LISTED = "LISTED"


class OwnershipTrace:
    """Checks a trace of buffer events against the ownership rules. Every
    method returns the list of rule violations it found."""

    def __init__(self, num_buffers):
        self.state = [FREE] * num_buffers
        self.count = [0] * num_buffers
        self.unlisted = [False] * num_buffers
        self.invalidated = [True] * num_buffers
        self.in_flight = {}

    def take(self, buffer):
        errors = []
        if self.state[buffer] != FREE or self.count[buffer]:
            errors.append(f"capture took buffer {buffer} in state {self.state[buffer]} "
                          f"with count {self.count[buffer]}")
        self.state[buffer] = WRITING
        self.unlisted[buffer] = False
        self.invalidated[buffer] = False
        return errors

    def write(self, buffer):
        errors = []
        if self.state[buffer] != WRITING:
            errors.append(f"write into buffer {buffer} in state {self.state[buffer]}")
        for seq, buffers in self.in_flight.items():
            if buffer in buffers:
                errors.append(f"write into buffer {buffer} named by frame {seq} in flight")
        return errors

    def read(self, buffer):
        named = any(buffer in buffers for buffers in self.in_flight.values())
        return [] if named else [f"read of buffer {buffer} that no frame in flight names"]

    def list(self, buffer):
        errors = []
        if self.state[buffer] != WRITING:
            errors.append(f"buffer {buffer} listed from state {self.state[buffer]}")
        self.state[buffer] = LISTED
        return errors

    def discard(self, buffer):
        errors = []
        if self.state[buffer] != WRITING:
            errors.append(f"buffer {buffer} discarded from state {self.state[buffer]}")
        self.state[buffer] = FREE
        self.invalidated[buffer] = True
        return errors

    def schedule(self, seq, buffers):
        errors = []
        for buffer in buffers:
            if self.state[buffer] != LISTED or self.unlisted[buffer]:
                errors.append(f"frame {seq} names buffer {buffer}, which is not listed")
            self.count[buffer] += 1
        self.in_flight[seq] = tuple(buffers)
        return errors

    def retire(self, seq):
        if seq not in self.in_flight:
            return [f"frame {seq} retired while not in flight"]
        if seq != min(self.in_flight):
            errors = [f"frame {seq} retired ahead of frame {min(self.in_flight)}"]
        else:
            errors = []
        for buffer in self.in_flight.pop(seq):
            self.count[buffer] -= 1
        return errors

    def unlist(self, buffer):
        errors = []
        if self.state[buffer] != LISTED:
            errors.append(f"buffer {buffer} unlisted from state {self.state[buffer]}")
        self.unlisted[buffer] = True
        return errors

    def invalidate(self, buffer):
        self.invalidated[buffer] = True
        return []

    def free(self, buffer):
        errors = []
        if self.state[buffer] != LISTED or not self.unlisted[buffer]:
            errors.append(f"buffer {buffer} freed while still listed")
        if self.count[buffer]:
            errors.append(f"buffer {buffer} freed with count {self.count[buffer]}")
        if not self.invalidated[buffer]:
            errors.append(f"buffer {buffer} freed before its cache lines were invalidated")
        self.state[buffer] = FREE
        return errors
