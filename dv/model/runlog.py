# ============================================================================
# runlog.py : testbench run directory and its logs
# ============================================================================

import os
from dataclasses import dataclass, field

from cadence import run_handovers
from capture import LAYOUT_REGISTERS, RunLayout
from schedule import Descriptor, frame_starts, wrap_time
from shadow import CTRL_FILM, ShadowError, ShadowHistory, inert_registers
from video import read_clip

SHADOWED_REGISTERS = ("PIC_SIZE", "NUM_BUF", "FB_BASE", "FB_STRIDE", "QTR_BASE",
                      "QTR_STRIDE", "SEQ_LATENCY", "SEQ_CTRL", "CUT_THRESH",
                      "H_TOTAL", "V_TOTAL")
POSITION_DROP = 12
STAMP_SYNC_MAX = 8
DESC_SNAPSHOT_CYCLES = 64
COARSE_WRITE_CLIENT = 0b01
COUNT_RATE = 7
COUNT_GAP = 8


class RunError(Exception):
    """A log is missing or cannot be read, so the check cannot run."""


# ============================================================================
# Records
# ============================================================================
@dataclass
class SourceRecord:
    index: int
    intact: bool
    error: str
    first_beat_cycle: int
    first_beat_ps: float
    lost_beats: int
    clip_frame: int
    sof_core: int = 0
    jitter_cycles: int = None

    def ideal_ps(self, clk_in_ps):
        """First beat of the frame without its displacement, or None when the
        log does not give the displacement."""
        if self.jitter_cycles is None:
            return None
        return self.first_beat_ps - self.jitter_cycles * clk_in_ps

    @property
    def capturable(self):
        """Capture must list this frame. Extra lines after the last line are
        ignored, so such a frame is whole."""
        return self.intact or (self.error == "extra_lines" and not self.lost_beats)


@dataclass
class DescRecord:
    read_ps: int
    cycle: int
    descriptor: Descriptor
    epoch: int = 0


@dataclass
class Burst:
    cycle: int
    ident: int
    address: int
    response: int
    data: bytes
    problems: list = field(default_factory=list)


@dataclass
class ReadBeat:
    cycle: int
    ident: int
    address: int
    response: int
    last: bool


@dataclass
class OutputRecord:
    index: int
    first_de_cycle: int
    first_de_ps: float
    vertical_total: int
    complete: bool
    timing_errors: int


@dataclass
class DrainFrame:
    """One frame as the drain sent it. Flagged groups are keyed by their
    word number in raster order and hold the core cycle of the send. words
    stays None when the log ends before the frame does."""
    index: int
    cycle: int
    given_up: bool = False
    words: int = None
    cosited: dict = field(default_factory=dict)
    black: dict = field(default_factory=dict)
    given_up_groups: int = 0
    last_cycle: int = 0


@dataclass
class DrainLog:
    """drain.log: the frames, the drain resets, the flagged words that were
    withdrawn before they were accepted as (cycle, underflow, hard), and
    counter pulses that no word explains as (cycle, underflow, hard, word)."""
    frames: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    withdrawn: list = field(default_factory=list)
    strays: list = field(default_factory=list)


@dataclass
class Session:
    """Every burst capture wrote into one buffer for one source frame."""
    buffer: int
    epoch: int
    bursts: dict = field(default_factory=dict)
    first_cycle: int = 0
    last_cycle: int = 0
    highest_line: int = -1
    errors: int = 0
    repeats: int = 0
    source: int = None
    layouts: frozenset = None

    def complete(self, layout):
        expected = layout.tile_rows * layout.tile_columns + layout.quarter_lines
        return self.errors == 0 and len(self.bursts) == expected

    def add_layouts(self, layouts):
        self.layouts = layouts if self.layouts is None else self.layouts & layouts

    def layout(self, run_layout):
        """The layout every burst of the capture lies in, or None when the
        bursts lie in no common layout."""
        if not self.layouts:
            return None
        return run_layout.layouts[min(self.layouts)]


# ============================================================================
# Parsing
# ============================================================================
def _lines(path):
    if not os.path.exists(path):
        raise RunError(f"{path} is missing")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if text and not text.startswith("#"):
                yield number, text.split()


class Run:
    def __init__(self, directory):
        self.directory = directory
        self.info = {}
        self.registers = {}
        self.register_writes = []
        self.enable_restarts = []
        self._read_info()
        self.width = int(self.info["width"])
        self.height = int(self.info["height"])
        self.clk_in_ps = float(self.info["clk_in_ps"])
        self.clk_core_ps = float(self.info["clk_core_ps"])
        self.clk_out_ps = float(self.info["clk_out_ps"])
        try:
            # Buffers are decoded up to the largest NUM_BUF of the run, in
            # every layout that its bases and strides can form.
            self.layout = RunLayout.from_registers(
                {**self.registers, "NUM_BUF": max(v & 0x1F for v in self.values_of("NUM_BUF"))},
                {name: self.values_of(name) for name in LAYOUT_REGISTERS})
        except ValueError as error:
            raise RunError(f"programmed layout: {error}") from error
        if (self.layout.width, self.layout.height) != (self.width, self.height):
            raise RunError("PIC_SIZE does not match width and height in run_info.txt")
        self._clip = None
        self._sources = None
        self._descriptors = None
        self._writes = None
        self._reads = None
        self._resets = []
        self._raster_history = None
        self._drain = None

    def path(self, name):
        return os.path.join(self.directory, name)

    def _read_info(self):
        for _, words in _lines(self.path("run_info.txt")):
            if words[0] == "reg_write":
                self.register_writes.append(tuple(words[1:]))
            elif words[0] == "enable_set" and len(words) == 2:
                self.enable_restarts.append(int(words[1]))
            elif words[0].startswith("reg_") and len(words) == 2:
                self.registers[words[0][4:]] = int(words[1], 16)
            elif len(words) >= 2:
                self.info[words[0]] = " ".join(words[1:])
        for key in ("width", "height", "clk_in_ps", "clk_core_ps", "clk_out_ps",
                    "in_htotal", "in_vtotal"):
            if key not in self.info:
                raise RunError(f"run_info.txt has no {key}")
        for name in SHADOWED_REGISTERS:
            if name not in self.registers:
                raise RunError(f"run_info.txt has no reg_{name}")

    def require_fixed_registers(self, followed=()):
        """Stops a checker that would judge a run with a register it does
        not follow written after the enable."""
        writes = [(int(w[0]), w[1], int(w[2], 16)) for w in self.register_writes
                  if len(w) == 3]
        followed = tuple(followed) + inert_registers(self.registers, writes)
        changed = [w for w in self.register_writes
                   if len(w) >= 2 and w[1] != "CTRL" and w[1] not in followed]
        if changed:
            raise RunError("a shadowed register was written during the run "
                           f"({' '.join(changed[0])}); the checkers do not follow that")
        size = self.width | self.height << 16
        resized = [value for value in self.values_of("PIC_SIZE") if value & 0x0FFF0FFF != size]
        if resized:
            raise RunError(f"PIC_SIZE was written as {resized[0]:08x} during the run; a new "
                           f"picture size is taken only while stopped and the logs hold one "
                           f"size, so the checkers do not follow that")
        # CTRL.FILM switches the detector's hand-off path at a frame start,
        # and the checkers run the detector with the value at the enable.
        film = {value & CTRL_FILM for value in self.values_of("CTRL")}
        if len(film) > 1:
            raise RunError("CTRL.FILM was changed during the run; the checkers follow the "
                           "cadence detector with the value at the enable only")
        servo = self.values_of("SERVO_CTRL")
        if len(servo) > 1 and any(value & 0x2 for value in servo):
            raise RunError("SERVO_CTRL was written in a run with variable refresh; "
                           "the checkers do not follow that")

    # inputs
    @property
    def clip(self):
        if self._clip is None:
            try:
                self._clip = read_clip(self.path("clip.yuv"), self.width, self.height)
            except (OSError, ValueError) as error:
                raise RunError(str(error)) from error
        return self._clip

    @property
    def sources(self):
        if self._sources is None:
            records = []
            for number, words in _lines(self.path("src_frames.log")):
                if len(words) < 7:
                    raise RunError(f"src_frames.log line {number} is short")
                record = SourceRecord(int(words[0]), words[1] == "1", words[2],
                                      int(words[3]), float(words[4]), int(words[5]),
                                      int(words[6]))
                record.sof_core = int(record.first_beat_ps // self.clk_core_ps)
                if len(words) >= 8:
                    record.jitter_cycles = int(words[7])
                records.append(record)
            if not records:
                raise RunError("src_frames.log lists no frame")
            self._sources = {record.index: record for record in records}
        return self._sources

    def output_resets(self):
        """Testbench core cycles at which each output reset began and ended."""
        resets = []
        for _, words in _lines(self.path("run_info.txt")):
            if words[0] == "reset_out" and len(words) == 3:
                resets.append((int(float(words[1]) // self.clk_core_ps),
                               int(float(words[2]) // self.clk_core_ps) + 1))
        return resets

    def in_line_cycles(self):
        return int(self.info["in_htotal"]) * self.clk_in_ps / self.clk_core_ps

    def in_frame_cycles(self):
        return int(self.info["in_vtotal"]) * self.in_line_cycles()

    def out_frame_cycles(self):
        """Raster frame at V_TOTAL, the longest of the run when it is written."""
        total = max(value & 0xFFF for value in self.values_of("V_TOTAL"))
        return total * self.longest_line_cycles()

    def values_of(self, name):
        """The value at the enable and every value written after it."""
        values = [self.registers.get(name, 0)]
        values += [int(w[2], 16) for w in self.register_writes if len(w) == 3 and w[1] == name]
        return values

    def line_cycles_at(self, cycle):
        """Line period of the raster frame running at a testbench core
        cycle, or the longest of the run when the copies cannot be placed."""
        if self._raster_history is None:
            try:
                self._raster_history = ShadowHistory.from_run(self) or False
            except ShadowError:
                self._raster_history = False
        if self._raster_history is False:
            if len(set(self.values_of("H_TOTAL"))) > 1:
                return self.longest_line_cycles()
            registers = self.registers
        else:
            registers = self._raster_history.raster_at(cycle)
        return (registers["H_TOTAL"] & 0x1FFF) // 4 * self.clk_out_ps / self.clk_core_ps

    def longest_line_cycles(self):
        """Longest raster line over every H_TOTAL of the run."""
        return (max(self.values_of("H_TOTAL")) & 0x1FFF) // 4 * self.clk_out_ps / self.clk_core_ps

    def longest_frame_cycles(self):
        """Longest raster frame over every total of the run, V_MAX under
        variable refresh."""
        total = max(value & 0xFFF for value in self.values_of("V_TOTAL"))
        if self.registers.get("SERVO_CTRL", 0) & 0x2:
            total = max(total, (self.registers.get("VRR_LIMITS", 0) >> 16) & 0xFFF)
        return total * self.longest_line_cycles()

    # DRAM logs
    @property
    def writes(self):
        if self._writes is None:
            self._writes = self._read_writes()
        return self._writes

    def _read_writes(self):
        pending = {}
        bursts = []
        for number, words in _lines(self.path("axi_wr.log")):
            kind = words[0]
            if kind == "X":
                self._resets.append(int(words[1]))
                pending = {}
            elif kind == "W" and len(words) == 6:
                ident = int(words[2], 16)
                pending.setdefault(ident, []).append(
                    (int(words[3], 16), int(words[4], 16), bytes.fromhex(words[5])[::-1]))
            elif kind == "B" and len(words) == 5:
                ident = int(words[2], 16)
                address = int(words[3], 16)
                beats = pending.pop(ident, [])
                problems = []
                for beat, (beat_address, strobe, _) in enumerate(beats):
                    if beat_address != address + 32 * beat:
                        problems.append(f"beat {beat} at {beat_address:#x}")
                    if strobe != 0xFFFFFFFF:
                        problems.append(f"beat {beat} strobe {strobe:08x}")
                data = b"".join(chunk for _, _, chunk in beats)
                bursts.append(Burst(int(words[1]), ident, address, int(words[4]), data,
                                    problems))
            else:
                raise RunError(f"axi_wr.log line {number} cannot be parsed")
        self._resets.sort()
        return bursts

    @property
    def reads(self):
        if self._reads is None:
            beats = []
            for number, words in _lines(self.path("axi_rd.log")):
                if words[0] == "X":
                    continue
                if words[0] != "R" or len(words) != 7:
                    raise RunError(f"axi_rd.log line {number} cannot be parsed")
                beats.append(ReadBeat(int(words[1]), int(words[2], 16), int(words[3], 16),
                                      int(words[4]), words[5] == "1"))
            self._reads = beats
        return self._reads

    @property
    def resets(self):
        """Cycles of the core resets, from the X lines of the write log."""
        if self._writes is None:
            self._writes = self._read_writes()
        return self._resets

    def epoch_of(self, cycle):
        """Core resets and enable restarts before a cycle. Output frame
        numbers start again at both."""
        return (sum(1 for reset in self.resets if reset <= cycle)
                + sum(1 for restart in self.enable_restarts if restart <= cycle))

    # descriptors
    @property
    def descriptors(self):
        if self._descriptors is None:
            records = []
            for number, words in _lines(self.path("desc.log")):
                if len(words) != 12:
                    raise RunError(f"desc.log line {number} has {len(words)} fields, not 12")
                values = [int(word, 16) for word in words[2:]]
                descriptor = Descriptor.from_words(*values)
                record = DescRecord(int(words[0]), int(words[1]), descriptor)
                record.epoch = self.epoch_of(record.cycle)
                records.append(record)
            if not records:
                raise RunError("desc.log holds no descriptor")
            self._descriptors = records
        return self._descriptors

    def epochs(self):
        """Descriptors of each core-reset epoch, as {seq: DescRecord}."""
        grouped = {}
        for record in self.descriptors:
            grouped.setdefault(record.epoch, {})[record.descriptor.seq] = record
        return grouped

    # output frames
    def outputs(self):
        records = []
        for number, words in _lines(self.path("out_frames.log")):
            if len(words) < 6:
                raise RunError(f"out_frames.log line {number} is short")
            records.append(OutputRecord(int(words[0]), int(words[1]), float(words[2]),
                                        int(words[3]), words[4] == "1", int(words[5])))
        try:
            frames = read_clip(self.path("out_frames.yuv"), self.width, self.height)
        except (OSError, ValueError) as error:
            raise RunError(str(error)) from error
        if len(frames) != len(records):
            raise RunError(f"out_frames.yuv holds {len(frames)} frames and "
                           f"out_frames.log lists {len(records)}")
        return list(zip(records, frames))


    # drained groups
    @property
    def drain(self):
        if self._drain is None:
            self._drain = self._read_drain()
        return self._drain

    def _read_drain(self):
        log = DrainLog()
        frames = log.frames
        current = None
        sizes = {"F": 2, "C": 3, "B": 3, "E": 4, "G": 4, "W": 3, "X": 1, "U": 4}
        for number, words in _lines(self.path("drain.log")):
            kind = words[0]
            try:
                values = [int(word) for word in words[1:]]
            except ValueError:
                raise RunError(f"drain.log line {number} cannot be parsed") from None
            if sizes.get(kind) != len(values):
                raise RunError(f"drain.log line {number} cannot be parsed")
            if kind in "FG":
                frame = DrainFrame(values[0], values[1], given_up=kind == "G",
                                   last_cycle=values[1])
                if frames and frame.index != frames[-1].index + 1:
                    raise RunError(f"drain.log line {number}: frame {frame.index} follows "
                                   f"frame {frames[-1].index}")
                if kind == "G":
                    frame.last_cycle = values[2]
                    frame.given_up_groups = values[3]
                    current = None
                else:
                    current = frame
                frames.append(frame)
            elif kind in "CBE":
                if current is None or values[0] != current.index:
                    raise RunError(f"drain.log line {number} names frame {values[0]}, which "
                                   f"is not being sent")
                if kind == "E":
                    current.words = values[1]
                    if (values[2], values[3]) != (len(current.cosited), len(current.black)):
                        raise RunError(f"drain.log line {number}: its counts do not match "
                                       f"the groups listed")
                    current = None
                else:
                    flagged = current.cosited if kind == "C" else current.black
                    flagged[values[1]] = values[2]
                    current.last_cycle = values[2]
            elif kind == "X":
                log.resets.append(values[0])
                current = None
            elif kind == "W":
                log.withdrawn.append(tuple(values))
            else:
                log.strays.append(tuple(values))
        return log


# ============================================================================
# Counters at the active picture
# ============================================================================
def read_active_stats(run):
    """Counter names and the snapshots at the first and after the last active
    beat of each raster frame, as {seq: {"begin" or "end": (cycle, word,
    values)}}, or None without active_stats.log."""
    path = run.path("active_stats.log")
    if not os.path.exists(path):
        return None
    names = None
    snapshots = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "#":
                names = [word.removeprefix("FRC_EV_") for word in words[5:]]
                continue
            if names is None or len(words) != 4 + len(names) or words[1] not in ("begin",
                                                                                   "end"):
                raise RunError(f"active_stats.log line {number} cannot be parsed")
            seq, phase = int(words[0]), words[1]
            snapshots.setdefault(seq, {})[phase] = (int(words[2]), int(words[3]),
                                                     [int(word) for word in words[4:]])
    if names is None:
        raise RunError("active_stats.log has no header")
    return names, snapshots


# ============================================================================
# Held reads
# ============================================================================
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


def settled_spans(run):
    """(begin, end) of each held span with the core cycle by which every
    frame it held can have retired and freed its buffers: the held reads
    are answered, each waiting frame counts its groups, and two frame
    starts trim the list and return the buffers to FREE."""
    groups = run.width // 4 * run.height
    count_cycles = -(-groups // COUNT_RATE) + COUNT_GAP
    starts = sorted(record.cycle for record in run.descriptors)
    found = []
    for begin, end in held_spans(run):
        answered = end + read_slack(run)
        waiting = sum(1 for cycle in starts if begin <= cycle <= answered)
        found.append((begin, end, answered + waiting * count_cycles
                      + 2 * round(run.longest_frame_cycles())))
    return found


# ============================================================================
# Capture sessions
# ============================================================================
def burst_line(kind):
    """Last input line a burst depends on."""
    return 8 * kind[3] + 7 if kind[0] == "tile" else 2 * kind[2] + 1


def build_sessions(run):
    """Groups the write bursts into captures, one buffer and source frame
    each. Returns (sessions, stray bursts)."""
    layout = run.layout
    gap = run.in_frame_cycles() / 2
    open_sessions = {}
    sessions = []
    stray = []
    for burst in run.writes:
        if burst.ident >> 4 == COARSE_WRITE_CLIENT:
            continue
        kind = layout.burst_of(burst.address)
        if kind is None:
            stray.append(burst)
            continue
        buffer = kind[1]
        line = burst_line(kind)
        epoch = run.epoch_of(burst.cycle)
        session = open_sessions.get(buffer)
        if (session is None or session.epoch != epoch
                or line < session.highest_line - POSITION_DROP
                or burst.cycle - session.last_cycle > gap):
            session = Session(buffer, epoch, first_cycle=burst.cycle)
            open_sessions[buffer] = session
            sessions.append(session)
        session.last_cycle = burst.cycle
        session.highest_line = max(session.highest_line, line)
        session.add_layouts(layout.layouts_of(burst.address))
        if burst.response:
            session.errors += 1
            continue
        if burst.address in session.bursts:
            session.repeats += 1
        session.bursts[burst.address] = burst

    _assign_sources(run, sessions)
    return sessions, stray


def _assign_sources(run, sessions):
    sources = sorted(run.sources.values(), key=lambda r: r.sof_core)
    line = run.in_line_cycles()
    for session in sessions:
        if session.complete(run.layout):
            reference, lead = session.last_cycle, (run.height - 2) * line
        else:
            reference, lead = session.first_cycle, line
        candidates = [r.index for r in sources if r.sof_core + lead <= reference]
        session.source = candidates[-1] if candidates else None


def last_capture(sessions, layout, buffer, cycle):
    """The newest complete capture of a buffer that ended before a cycle."""
    found = None
    for session in sessions:
        if (session.buffer == buffer and session.complete(layout)
                and session.last_cycle <= cycle):
            if found is None or session.last_cycle > found.last_cycle:
                found = session
    return found


# ============================================================================
# Frame identity and time alignment
# ============================================================================
class Timeline:
    """Source frame of every (buffer, frame number) a descriptor names and
    the offset between the core timebase and the testbench cycle count, per
    core-reset epoch."""

    def __init__(self, run, sessions):
        self.run = run
        self.sessions = sessions
        self.problems = []
        self.frame_source = {}
        self.offsets = {}
        self.starts = {}
        self.restarts = {}
        self._map_frames()
        self._align()

    def _map_frames(self):
        run = self.run
        for record in run.descriptors:
            d = record.descriptor
            names = []
            if d.has_a:
                names.append((d.buffer_a, d.frame_a))
            if d.has_b:
                names.append((d.buffer_b, d.frame_b))
            for buffer, frame in names:
                key = (record.epoch, frame)
                session = last_capture(self.sessions, run.layout, buffer, record.cycle)
                if session is None or session.source is None:
                    self.problems.append(f"epoch {record.epoch} seq {d.seq}: buffer {buffer} "
                                         f"holds no complete capture before cycle "
                                         f"{record.cycle}")
                    continue
                known = self.frame_source.get(key)
                if known is not None and known != session.source:
                    self.problems.append(f"epoch {record.epoch} seq {d.seq}: frame {frame} in "
                                         f"buffer {buffer} holds source frame "
                                         f"{session.source}, earlier {known}")
                    continue
                self.frame_source[key] = session.source

        numbering = {}
        for (epoch, frame), source in sorted(self.frame_source.items()):
            numbering.setdefault(epoch, set()).add((source - frame) & 0xFFFF)
        for epoch, offsets in numbering.items():
            if len(offsets) > 1 and not self._input_trouble():
                self.problems.append(f"epoch {epoch}: frame numbers do not follow the "
                                     f"source frames (offsets {sorted(offsets)})")

    def _input_trouble(self):
        """Lost beats, or a start of frame that can have found CTRL.STOP set
        in the input domain, which capture ignores without a frame number."""
        run = self.run
        if any(r.lost_beats for r in run.sources.values()):
            return True
        if "stop_set" not in run.info:
            return False
        reach = 16 * run.clk_in_ps / run.clk_core_ps + 24
        begin = int(run.info["stop_set"]) - reach
        end = int(run.info.get("stop_cleared", 1 << 62)) + reach
        return any(begin <= r.sof_core <= end for r in run.sources.values())

    def source_of(self, epoch, frame):
        return self.frame_source.get((epoch, frame))

    def _align(self):
        run = self.run
        # Film times at position 3 of 3:2 lie between two starts of frame.
        handovers = run_handovers(run, self.sessions) or {}
        for epoch, records in run.epochs().items():
            low, high = -(1 << 62), 1 << 62
            stamped = {seq - 1: record.descriptor.start
                       for seq, record in records.items() if seq >= 1}
            # DESC_SEQ reads 0 from reset, so a read of frame 0 may come before
            # S(0) and bounds the offset from one side only. After an output
            # reset the next frame is scheduled again from the restarted
            # raster, so the frame shown through the reset is read before the
            # start that its successor names, and gives no upper bound.
            resets = run.output_resets()
            for seq, record in records.items():
                before = records.get(seq - 1)
                after = records.get(seq + 1)
                near_reset = any((before is None or before.cycle < end)
                                 and (after is None or begin < after.cycle)
                                 for begin, end in resets)
                if seq in stamped and seq >= 1 and not near_reset:
                    high = min(high, record.cycle - stamped[seq])
                if seq + 1 in stamped:
                    low = max(low, record.cycle - stamped[seq + 1] - DESC_SNAPSHOT_CYCLES)
            for seq, record in records.items():
                d = record.descriptor
                for frame, stamp, present in ((d.frame_a, d.t_a, d.has_a),
                                              (d.frame_b, d.t_b, d.has_b)):
                    source = self.frame_source.get((epoch, frame)) if present else None
                    if source is None or source not in run.sources:
                        continue
                    handover = handovers.get((epoch, source))
                    if handover is not None and handover.midpoint:
                        continue
                    base = run.sources[source].sof_core - stamp
                    low = max(low, base - 1)
                    high = min(high, base + STAMP_SYNC_MAX + 1)
            if low > high:
                self.problems.append(f"epoch {epoch}: descriptor reads and frame stamps "
                                     f"give no common timebase offset ({low} > {high})")
                high = low
            self.offsets[epoch] = (low, high)
            found = frame_starts(records, resets, (low + high) // 2)
            self.starts[epoch] = found.starts
            self.restarts[epoch] = found.restarts

    def offset(self, epoch):
        return self.offsets[epoch]

    def restart_of(self, epoch, seq):
        """The output reset (begin, end) after which frame seq was scheduled
        again, when S of its descriptor follows the reset and S of the
        descriptor before precedes it, otherwise None."""
        return self.restarts.get(epoch, {}).get(seq)

    def restart_start(self, epoch, seq):
        """The stamp of the restart from which frame seq was scheduled again,
        or None. Frame seq - 1 was replayed from it."""
        if self.restart_of(epoch, seq) is None:
            return None
        return self.run.epochs()[epoch][seq].descriptor.start

    def frame_start(self, epoch, seq):
        """S(seq) in the timebase, from the next descriptor or extrapolated
        from the nearest known start."""
        starts = self.starts.get(epoch, {})
        if seq in starts:
            return starts[seq]
        if not starts:
            return None
        nearest = min(starts, key=lambda known: abs(known - seq))
        return wrap_time(starts[nearest] + round((seq - nearest) * self.run.out_frame_cycles()))
