# ============================================================================
# pipeline.py : transaction-level model of the whole block
# ============================================================================

import heapq
import os
from dataclasses import dataclass, field

import numpy as np

from cadence import Detector, detector_active, film_time
from capture import (Layout, capture_bursts, quarter_copy, tile_signatures,
                     frame_difference, BEAT_BYTES)
from estimation import FieldLayout, interpolated
from interp import Motion, expected_output
from motion import MotionConfig, coarse_estimate, field_words, motion
from schedule import (Descriptor, OwnershipTrace, Source, expected_length,
                      schedule_frame, signed_time, source_instant, step_divisor, with_times,
                      frame_is_older, wrap_time)
from shadow import CTRL_ENABLE, CTRL_HOLD
from video import Frame, write_clip

# Delays in core cycles, (fixed, lowest, highest). A run with a timing seed
# draws each delay from its range instead of taking the fixed value.
SYNC_CYCLES = 3
LIST_DELAY = (4, 1, 200)
SCHEDULE_DELAY = (100, 10, 250)
POLL_DELAY = (30, 5, 60)
RETIRE_DELAY = (40, -60, 60)
FREE_DELAY = (20, 1, 100)
RESPONSE_JITTER = (0, 0, 64)
VRR_QUEUE_DEPTH = 16
VRR_LIST_LEAD = 64
INPUT_LOSS_STARTS = 8


# ============================================================================
# Configuration
# ============================================================================
@dataclass
class PipelineConfig:
    clip: list
    registers: dict
    source_frames: int
    output_frames: int
    in_htotal: int
    in_vtotal: int
    clk_in_ps: float = 6734.0
    clk_core_ps: float = 2500.0
    clk_out_ps: float = 3367.0
    dram_latency: int = 250
    reset_release: int = 10
    enable_cycle: int = 200
    source_start_ps: float = 1_000_000.0
    discarded_sources: frozenset = frozenset()
    with_reads: bool = True
    timing_seed: int = None
    core_reset: tuple = None
    # (cycle, name, value) with cycle as the testbench logs it, the count of
    # core edges up to the one that completed the write
    register_writes: tuple = ()
    # (frame, cycles, frames): CTRL.ENABLE cleared in the middle of the frame
    # before that frame, set again that many cycles after the raster stops,
    # and that many output frames after the restart
    enable_restart: tuple = None

    @property
    def width(self):
        return self.registers["PIC_SIZE"] & 0xFFF

    @property
    def height(self):
        return self.registers["PIC_SIZE"] >> 16 & 0xFFF

    def in_line_cycles(self):
        return self.in_htotal * self.clk_in_ps / self.clk_core_ps

    def out_line_cycles(self):
        return (self.registers["H_TOTAL"] // 4) * self.clk_out_ps / self.clk_core_ps

    def out_frame_cycles(self):
        return self.registers["V_TOTAL"] * self.out_line_cycles()

    def vrr_limits(self):
        """(V_MIN, V_MAX) under variable refresh, otherwise None."""
        if not self.registers.get("SERVO_CTRL", 0) & 0x2:
            return None
        limits = self.registers.get("VRR_LIMITS", 0)
        return limits & 0xFFF, limits >> 16 & 0xFFF


@dataclass
class PipelineResult:
    config: PipelineConfig
    layout: Layout
    descriptors: list = field(default_factory=list)
    desc_reads: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    sources: list = field(default_factory=list)
    outputs: list = field(default_factory=list)
    trace_errors: list = field(default_factory=list)
    captured: dict = field(default_factory=dict)
    resets: list = field(default_factory=list)
    totals: dict = field(default_factory=dict)
    inserted: list = field(default_factory=list)
    restarts: list = field(default_factory=list)
    register_writes: list = field(default_factory=list)


# ============================================================================
# Simulation
# ============================================================================
class Pipeline:
    def __init__(self, config):
        self.config = config
        counts = [value for _, name, value in config.register_writes if name == "NUM_BUF"]
        self.layout = Layout.from_registers(
            {**config.registers, "NUM_BUF": max([config.registers["NUM_BUF"]] + counts)})
        self.result = PipelineResult(config, self.layout)
        self.events = []
        self.order = 0
        self.generation = 0
        self.enable_cycle = config.enable_cycle
        self.reset_release = config.reset_release
        self.next_tag = 0
        self.memory = {}
        self.random = (np.random.default_rng(config.timing_seed)
                       if config.timing_seed is not None else None)
        if config.register_writes and config.core_reset is not None:
            raise ValueError("register writes across a core reset are not modelled")
        self.shadow = {"CTRL": CTRL_ENABLE, **config.registers}
        self.active = dict(self.shadow)
        self.disabled = False
        self.restart_cycle = None
        self.starts = {}
        writes = list(config.register_writes)
        if config.enable_restart is not None:
            frame, off_cycles, _ = config.enable_restart
            period = config.out_frame_cycles()
            self.restart_cycle = self.start_cycle(frame + 1) + off_cycles
            writes += [(self.start_cycle(frame) - int(period / 2), "CTRL", 0),
                       (self.restart_cycle + 1, "CTRL", CTRL_ENABLE)]
        self.register_writes = sorted(writes)
        # Frame starts follow the raster registers once they are written
        self.chained = any(name in ("H_TOTAL", "V_TOTAL") for _, name, _ in writes)
        self.raster_next = (config.registers["V_TOTAL"], config.registers["H_TOTAL"])
        self.shown_h = config.registers["H_TOTAL"]
        self.shown_line = config.out_line_cycles()
        self.frame_lines = {}
        self.result.register_writes = self.register_writes
        self.pending_writes = list(self.register_writes)
        self.clear()

    def clear(self):
        self.trace = OwnershipTrace(self.layout.num_buffers)
        self.buffer_layouts = {}
        self.buffer_state = ["FREE"] * self.layout.num_buffers
        self.buffer_count = [0] * self.layout.num_buffers
        self.listed = []
        self.frame_count = 0
        self.previous_signatures = None
        self.previous_completed = None
        self.scheduled = {}
        self.result.captured = {}
        self.prev_final = None
        self.prev_slot = None
        registers = self.config.registers
        self.detector = None
        if detector_active(registers):
            self.detector = Detector(registers.get("CAD_THRESH", 0),
                                     registers.get("CAD_CTRL", 4) & 0xF)
        self.previous_stamp = None
        self.targets = []
        self.starts = {}
        self.unlisted_starts = 0

    def delay(self, setting):
        fixed, lowest, highest = setting
        if self.random is None:
            return fixed
        return int(self.random.integers(lowest, highest + 1))

    def post(self, cycle, kind, *arguments):
        self.post_in(self.generation, cycle, kind, *arguments)

    def post_in(self, generation, cycle, kind, *arguments):
        """Events of a generation are dropped by a later core reset; those
        posted with generation None always run."""
        heapq.heappush(self.events, (cycle, self.order, generation, kind, arguments))
        self.order += 1

    def start_cycle(self, seq):
        if seq in self.starts:
            return self.starts[seq]
        return self.enable_cycle + 8 + int(seq * self.config.out_frame_cycles())

    def line_period_64(self, cycle):
        if self.chained and self.frame_lines:
            # lines of the frame before the last frame start
            shown = [seq for seq in self.frame_lines if self.starts.get(seq, cycle + 1) <= cycle]
            if shown and max(shown) - 1 in self.frame_lines:
                return int(64 * self.frame_lines[max(shown) - 1])
        window_done = self.start_cycle(0) + 64 * self.config.out_line_cycles()
        return int(64 * self.config.out_line_cycles()) if cycle >= window_done else 0

    def timebase(self, cycle):
        return cycle - self.reset_release - SYNC_CYCLES

    def timebase_zero(self):
        return self.reset_release + SYNC_CYCLES

    def apply_writes(self, stamp):
        """Writes up to a timebase cycle, which the active copy follows while
        its CTRL.ENABLE is low."""
        zero = self.timebase_zero()
        while self.pending_writes and self.pending_writes[0][0] - 1 - zero <= stamp:
            _, name, value = self.pending_writes.pop(0)
            self.shadow[name] = value
            if not self.active["CTRL"] & CTRL_ENABLE:
                self.active = dict(self.shadow)

    def shadow_copy(self, stamp):
        """Writes up to the copy cycle, then the copy unless CTRL.HOLD is set."""
        self.apply_writes(stamp)
        if not self.shadow["CTRL"] & CTRL_HOLD:
            self.active = dict(self.shadow)

    def check(self, errors, cycle):
        self.result.trace_errors += [f"cycle {cycle}: {error}" for error in errors]

    def run(self):
        config = self.config
        frame_cycles = config.in_vtotal * config.in_htotal * config.clk_in_ps
        line_ps = config.in_htotal * config.clk_in_ps
        for source in range(config.source_frames):
            sof_ps = config.source_start_ps + source * frame_cycles
            if self.random is not None and source:
                sof_ps += int(self.random.integers(-1, 2)) * line_ps
            self.post_in(None, int(sof_ps // config.clk_core_ps), "sof", source, sof_ps)
        if config.core_reset is not None:
            self.post_in(None, config.core_reset[0], "core_reset", *config.core_reset[1:])

        if config.enable_restart is not None:
            frame, _, frames_after = config.enable_restart
            self.post_frames(frame + 1)
            self.post_in(None, self.restart_cycle, "enable_set", frames_after)
        else:
            self.post_frames(config.output_frames)

        while self.events:
            cycle, _, generation, kind, arguments = heapq.heappop(self.events)
            if generation is None or generation == self.generation:
                getattr(self, "on_" + kind)(cycle, *arguments)
        return self.result

    def on_core_reset(self, cycle, release, enable, output_frames):
        self.generation += 1
        self.clear()
        self.result.resets.append(cycle)
        period = self.config.out_frame_cycles()
        self.result.reads = [r for r in self.result.reads if r[0] < cycle]
        self.result.outputs = [o for o in self.result.outputs if o[0] + period < cycle]
        self.reset_release = release
        self.enable_cycle = enable
        self.post_frames(output_frames)

    def post_frames(self, count):
        """Every frame start at once at a fixed total, or under variable
        refresh only the first, each frame start posting the next."""
        self.output_limit = count
        if self.config.vrr_limits() is not None or self.chained:
            self.post(self.start_cycle(0), "frame_start", 0)
            return
        for seq in range(count):
            self.post(self.start_cycle(seq), "frame_start", seq)

    def commanded_total(self, seq, cycle):
        """V(seq) by the rules of variable refresh, decided when S(seq)
        arrives, from the prediction S(seq - 1) + E(seq - 1)."""
        v_min, v_max = self.config.vrr_limits()
        p64 = self.line_period_64(cycle)
        self.unlisted_starts += 1
        descriptor = self.scheduled.get(seq)
        if seq == 0 or p64 == 0 or descriptor is None or descriptor.length == 0:
            return v_max
        predicted = wrap_time(descriptor.start + descriptor.length)
        queue = [target for listed, target in self.targets if listed + VRR_LIST_LEAD <= cycle]
        if not queue:
            self.insert(cycle, seq)
            return v_max
        e_min = (v_min * p64) >> 6
        e_max = (v_max * p64) >> 6
        distance = signed_time(queue[0] - predicted)
        if distance <= e_min:
            gone = {target for target in queue if signed_time(target - predicted) <= e_min}
            self.targets = [entry for entry in self.targets if entry[1] not in gone]
            return v_min
        if distance <= e_max:
            self.targets.remove(next(entry for entry in self.targets if entry[1] == queue[0]))
            lines = (128 * distance + p64) // (2 * p64)
            return min(max(lines, v_min), v_max)
        self.insert(cycle, seq)
        return v_max

    def insert(self, cycle, seq):
        """VRR_INSERT counts a frame at V_MAX, except from the eighth frame
        start without a listed source frame on."""
        if self.unlisted_starts < INPUT_LOSS_STARTS:
            self.result.inserted.append((cycle, seq))

    # capture
    def on_sof(self, cycle, source, sof_ps):
        config = self.config
        clip_frame = source % len(config.clip)
        discarded = source in config.discarded_sources
        self.result.sources.append((source, int(not discarded),
                                    "early_sof" if discarded else "none",
                                    int(sof_ps // config.clk_in_ps), int(sof_ps), 0, clip_frame))
        if cycle < self.enable_cycle or self.disabled:
            return
        frame_number = self.frame_count
        self.frame_count += 1
        stamp = self.timebase(cycle + SYNC_CYCLES)
        free = [b for b in range(min(self.layout.num_buffers, self.active["NUM_BUF"] & 0x1F))
                if self.buffer_state[b] == "FREE" and self.buffer_count[b] == 0]
        if not free:
            self.previous_completed = None
            return
        buffer = free[0]
        self.check(self.trace.take(buffer), cycle)
        self.buffer_state[buffer] = "WRITING"

        # written at the layout active at the take, and read there
        layout = Layout.from_registers({**self.active, "NUM_BUF": self.layout.num_buffers})
        self.buffer_layouts[buffer] = layout
        frame = config.clip[clip_frame]
        bursts = capture_bursts(frame, layout, buffer)
        line = config.in_line_cycles()
        last_line = config.height if not discarded else config.height // 2
        last_response = cycle
        for address, data in sorted(bursts.items()):
            kind = layout.burst_of(address)
            done_line = (8 * kind[3] + 8) if kind[0] == "tile" else (2 * kind[2] + 2)
            if done_line > last_line:
                continue
            issue = cycle + int(done_line * line) + 8
            response = (issue + config.dram_latency + len(data) // BEAT_BYTES
                        + self.delay(RESPONSE_JITTER))
            self.post(response, "write", buffer, address, data, self.next_tag)
            self.next_tag = (self.next_tag + 1) % 16
            last_response = max(last_response, response)
        if discarded:
            self.post(last_response + self.delay(LIST_DELAY), "discard", buffer)
            return
        signatures = tile_signatures(quarter_copy(frame))
        self.post(last_response + self.delay(LIST_DELAY), "list",
                  Source(frame_number, buffer, stamp, 0), signatures, source)

    def on_write(self, cycle, buffer, address, data, tag):
        self.check(self.trace.write(buffer), cycle)
        self.result.writes.append((cycle, tag, address, data))
        self.memory[address] = data

    def on_discard(self, cycle, buffer):
        self.check(self.trace.discard(buffer), cycle)
        self.buffer_state[buffer] = "FREE"
        self.previous_completed = None
        if self.detector is not None:
            self.detector.discarded()

    def on_list(self, cycle, source, signatures, source_index):
        consecutive = (self.previous_completed is not None
                       and self.previous_completed + 1 == source.frame)
        difference = frame_difference(signatures,
                                      self.previous_signatures if consecutive else None)
        self.previous_signatures = signatures
        self.previous_completed = source.frame
        stamp = source.stamp
        if self.detector is not None:
            # repeats are freed, and position 3 of 3:2 takes the midpoint time
            handover = self.detector.frame(difference)
            previous_stamp, self.previous_stamp = self.previous_stamp, source.stamp
            self.result.captured[source.frame] = source_index
            if handover.discard:
                self.on_discard_repeat(cycle, source.buffer)
                return
            if handover.midpoint:
                stamp = film_time(source.stamp, previous_stamp)
        source = Source(source.frame, source.buffer, stamp, difference)
        self.check(self.trace.list(source.buffer), cycle)
        if self.disabled:
            # listed while disabled, and unlisted at once
            self.check(self.trace.unlist(source.buffer), cycle)
            self.buffer_state[source.buffer] = "UNLISTED"
            self.release_buffers(cycle)
            return
        self.buffer_state[source.buffer] = "LISTED"
        self.listed.append(source)
        self.result.captured[source.frame] = source_index
        if self.config.vrr_limits() is not None and len(self.targets) < VRR_QUEUE_DEPTH:
            latency = self.config.registers["SEQ_LATENCY"]
            self.targets.append((cycle, wrap_time(stamp + latency)))
        self.unlisted_starts = 0

    def on_discard_repeat(self, cycle, buffer):
        self.check(self.trace.discard(buffer), cycle)
        self.buffer_state[buffer] = "FREE"

    # output frames
    def on_frame_start(self, cycle, seq):
        config = self.config
        start = self.timebase(cycle)
        field_registers = dict(self.active)
        self.shadow_copy(start)
        self.starts[seq] = cycle

        # The raster shows this frame with the values made active one copy before
        total, self.shown_h = self.raster_next
        self.shown_line = (self.shown_h // 4) * config.clk_out_ps / config.clk_core_ps
        self.raster_next = (self.active["V_TOTAL"], self.active["H_TOTAL"])
        self.frame_lines[seq] = self.shown_line
        if config.vrr_limits() is not None:
            total = self.commanded_total(seq, cycle)
        if (config.vrr_limits() is not None or self.chained) and seq + 1 < self.output_limit:
            self.starts[seq + 1] = cycle + int(total * self.shown_line)
            self.post(self.starts[seq + 1], "frame_start", seq + 1)
        self.result.totals[seq] = total
        if not self.active["CTRL"] & CTRL_ENABLE:
            self.disable(cycle, seq, descriptor=self.scheduled.get(seq, Descriptor(seq=seq)),
                         field_registers=field_registers, total=total)
            return
        if seq == 0:
            descriptor = Descriptor(seq=0)
        else:
            descriptor = self.scheduled.get(seq, Descriptor(seq=seq))
        self.result.descriptors.append(descriptor)
        read_cycle = cycle + self.delay(POLL_DELAY)
        self.result.desc_reads.append((read_cycle * config.clk_core_ps, read_cycle, descriptor))
        self.post(cycle + int(total * self.shown_line) + self.delay(RETIRE_DELAY),
                  "retire", seq)
        self.post(cycle + self.delay(SCHEDULE_DELAY), "schedule", seq + 1, start,
                  dict(self.active))
        self.add_output(cycle, descriptor, field_registers, total)

    # enable restart
    def disable(self, cycle, seq, descriptor, field_registers, total):
        """Frame seq starts and runs to its end, and then the raster stops.
        The schedule, the list and the frame numbers are cleared."""
        config = self.config
        self.result.descriptors.append(descriptor)
        read_cycle = cycle + self.delay(POLL_DELAY)
        self.result.desc_reads.append((read_cycle * config.clk_core_ps, read_cycle, descriptor))
        self.post(cycle + int(total * self.shown_line) + self.delay(RETIRE_DELAY),
                  "retire", seq)
        self.add_output(cycle, descriptor, field_registers, total)
        self.disabled = True
        for gone in self.listed:
            self.check(self.trace.unlist(gone.buffer), cycle)
            self.buffer_state[gone.buffer] = "UNLISTED"
        self.listed = []
        self.release_buffers(cycle)

    def on_enable_set(self, cycle, frames_after):
        """Frame 0 of the new numbering starts one raster frame after the
        raster starts again, and the estimator has forgotten its fields."""
        self.disabled = False
        self.apply_writes(self.timebase(cycle + 1))
        self.enable_cycle = cycle + int(self.config.out_frame_cycles())
        self.result.restarts.append(cycle + 1)
        self.scheduled = {}
        self.starts = {}
        self.prev_final = None
        self.prev_slot = None
        self.previous_completed = None
        self.post_frames(frames_after)

    def on_schedule(self, cycle, seq, start, registers):
        line_period_64 = self.line_period_64(cycle)
        length = expected_length(self.result.totals.get(seq - 1, registers["V_TOTAL"]),
                                 line_period_64)
        instant = source_instant(start, length, registers["SEQ_LATENCY"])
        previous = self.scheduled.get(seq - 1)
        descriptor = schedule_frame(instant, self.listed, previous,
                                    step_divisor(registers["SEQ_CTRL"]),
                                    registers["CUT_THRESH"])
        descriptor = with_times(descriptor, seq, start, length)
        self.scheduled[seq] = descriptor

        buffers = []
        if descriptor.has_a:
            buffers.append(descriptor.buffer_a)
            if descriptor.has_b:
                buffers.append(descriptor.buffer_b)
            # unlist frames older than the new A
            keep = [s for s in self.listed if not frame_is_older(s.frame, descriptor.frame_a)]
            for gone in self.listed:
                if gone not in keep:
                    self.check(self.trace.unlist(gone.buffer), cycle)
                    self.buffer_state[gone.buffer] = "UNLISTED"
            self.listed = keep
        self.check(self.trace.schedule(seq, buffers), cycle)
        for buffer in buffers:
            self.buffer_count[buffer] += 1
        self.release_buffers(cycle)

    def on_retire(self, cycle, seq):
        if seq < 1 or seq not in self.scheduled:
            return
        self.check(self.trace.retire(seq), cycle)
        descriptor = self.scheduled[seq]
        if descriptor.has_a:
            self.buffer_count[descriptor.buffer_a] -= 1
            if descriptor.has_b:
                self.buffer_count[descriptor.buffer_b] -= 1
        self.release_buffers(cycle)

    def release_buffers(self, cycle):
        for buffer, state in enumerate(self.buffer_state):
            if state == "UNLISTED" and self.buffer_count[buffer] == 0:
                self.buffer_state[buffer] = "FREEING"
                self.post(cycle + self.delay(FREE_DELAY), "free", buffer)

    def on_free(self, cycle, buffer):
        self.check(self.trace.invalidate(buffer), cycle)
        self.check(self.trace.free(buffer), cycle)
        self.buffer_state[buffer] = "FREE"

    def add_output(self, cycle, descriptor, field_registers, total):
        config = self.config
        frame_a = frame_b = None
        if descriptor.has_a:
            frame_a = config.clip[self.result.captured[descriptor.frame_a] % len(config.clip)]
        if descriptor.has_b:
            frame_b = config.clip[self.result.captured[descriptor.frame_b] % len(config.clip)]
        frame_motion = None
        if interpolated(descriptor):
            frame_motion = self.estimate(cycle, descriptor, frame_a, frame_b, field_registers)
        picture = expected_output(descriptor, frame_a, frame_b, config.width, config.height,
                                  frame_motion)
        blank_lines = total - config.height
        first_de_ps = cycle * config.clk_core_ps + blank_lines * (
            self.shown_h // 4) * config.clk_out_ps
        self.result.outputs.append((cycle, first_de_ps, picture))

        if config.with_reads and descriptor.has_a:
            buffers = [descriptor.buffer_a]
            if descriptor.has_b and not descriptor.copy:
                buffers.append(descriptor.buffer_b)
            read_cycle = cycle + 200
            for buffer in buffers:
                self.check(self.trace.read(buffer), read_cycle)
                layout = self.buffer_layouts.get(buffer, self.layout)
                for row in range(layout.tile_rows):
                    for column in range(layout.tile_columns):
                        address = layout.tile_address(buffer, column, row)
                        self.result.reads.append((read_cycle, address, self.memory[address]))
                        read_cycle += 2


    # motion
    def estimate(self, cycle, descriptor, frame_a, frame_b, field_registers):
        """Field of an interpolated frame, written in the period before its
        frame start with the registers active then, and the motion that the
        frame is shown with, which takes the registers of its own start."""
        config = self.config
        settings = MotionConfig.from_registers(field_registers)
        result = coarse_estimate(quarter_copy(frame_a), quarter_copy(frame_b), descriptor.k,
                                 settings.search_x, settings.search_y, settings.thresh,
                                 settings.penalty, settings.seed, self.prev_final,
                                 kind_penalties=settings.kind_penalties())
        slot = 1 if self.prev_slot in (None, 2) else 2
        geometry = FieldLayout(field_registers, config.width, config.height)
        write_cycle = cycle - 4 * geometry.blocks_h - 200
        for pass_slot, field in ((0, result["pass1"]), (slot, result["final"])):
            words = field_words(field)
            for row in range(geometry.blocks_h):
                data = words[row].astype("<u2").tobytes().ljust(geometry.row_bytes, b"\0")
                address = geometry.slot_base(pass_slot) + 1024 * row
                self.result.writes.append((write_cycle, 0x10 | row % 16, address, data))
                write_cycle += 2
        self.prev_final = result["final"]
        self.prev_slot = slot
        used = result["final"]
        if not self.active["CTRL"] & CTRL_ENABLE:
            # the current field is forgotten, and the zero vector answers
            used = np.zeros_like(used)
            used[..., 2] = 1
        vectors, fetch, fade = motion(frame_a.luma, frame_b.luma, descriptor.k,
                                      used, MotionConfig.from_registers(self.active))
        return Motion(config.width, config.height, vectors[..., 0], vectors[..., 1],
                      fetch, fade)


# ============================================================================
# Run directory in the testbench's formats
# ============================================================================
REGISTER_DEFAULTS = {
    "PIC_SIZE": 0, "NUM_BUF": 4, "FB_BASE": 0, "FB_STRIDE": 0, "QTR_BASE": 0,
    "QTR_STRIDE": 0, "FIELD_BASE": 0, "SEQ_LATENCY": 0, "SEQ_CTRL": 3,
    "CUT_THRESH": 0xFFFFFFFF, "H_TOTAL": 4400, "H_SYNC": 0x10080FB0,
    "V_TOTAL": 2250, "V_SYNC": 0x120008, "SYNC_POL": 3, "RESCUE": 2,
}


def beat_hex(data):
    return data[::-1].hex()


def write_run(directory, result, test="model"):
    config = result.config
    os.makedirs(directory, exist_ok=True)
    join = os.path.join

    write_clip(join(directory, "clip.yuv"), config.clip)

    with open(join(directory, "run_info.txt"), "w") as handle:
        info = {"test": test, "seed": 1, "width": config.width, "height": config.height,
                "frames": len(config.clip), "in_htotal": config.in_htotal,
                "in_vtotal": config.in_vtotal, "clk_in_ps": config.clk_in_ps,
                "clk_core_ps": config.clk_core_ps, "clk_out_ps": config.clk_out_ps,
                "dram_latency": config.dram_latency}
        for key, value in info.items():
            handle.write(f"{key} {value}\n")
        for name, value in {**REGISTER_DEFAULTS, "CTRL": CTRL_ENABLE,
                            **config.registers}.items():
            handle.write(f"reg_{name} {value:x}\n")
        writes = result.register_writes
        if writes:
            handle.write(f"timebase_zero {config.reset_release + SYNC_CYCLES}\n")

        # The model drains no group co-sited or black, and the counters are
        # read in the blanking after the last frame.
        last_ps = max((first_de_ps for _, first_de_ps, _ in result.outputs), default=0.0)
        line_ps = (config.registers["H_TOTAL"] // 4) * config.clk_out_ps
        blanking = config.registers["V_TOTAL"] - config.height
        read_cycle = int((last_ps + (config.height + blanking // 2) * line_ps)
                         // config.clk_core_ps)
        for name in ("UNDERFLOW", "HARD_UNDERFLOW", "LATE_WRITE"):
            handle.write(f"count_{name} {read_cycle} 0\n")
        if config.vrr_limits() is not None:
            # VRR_INSERT at the end and in the middle of the fourth frame
            # from the end, with the frame then shown
            handle.write(f"count_VRR_INSERT {read_cycle} {len(result.inserted)}\n")
            shown = len(result.outputs) - 4
            middle = result.outputs[shown][0] + int(
                result.totals[shown] * config.out_line_cycles() / 2)
            count = sum(1 for _, seq in result.inserted if seq <= shown)
            handle.write(f"vrr_insert {middle} {shown} {count}\n")
        for cycle, name, value in writes:
            handle.write(f"reg_write {cycle} {name} {value:08x}\n")
        for cycle in result.restarts:
            handle.write(f"enable_set {cycle}\n")

    with open(join(directory, "src_frames.log"), "w") as handle:
        handle.write("# index intact error first_beat_cycle first_beat_ps lost_beats clip_frame\n")
        for line in result.sources:
            handle.write(" ".join(str(v) for v in line) + "\n")

    with open(join(directory, "desc.log"), "w") as handle:
        handle.write("# read_ps core_cycle seq flags frames s e t ta tb num den\n")
        for read_ps, cycle, d in result.desc_reads:
            words = [d.seq, d.flags_word(), d.frames_word(), d.start, d.length, d.t,
                     d.t_a, d.t_b, d.num, d.den]
            handle.write(f"{int(read_ps)} {cycle} " + " ".join(f"{w:x}" for w in words) + "\n")

    resets = sorted(result.resets)
    with open(join(directory, "axi_wr.log"), "w") as handle:
        pending = list(resets)
        for cycle, tag, address, data in sorted(result.writes, key=lambda w: w[0]):
            while pending and pending[0] <= cycle:
                handle.write(f"X {pending.pop(0)}\n")
            for beat in range(0, len(data), BEAT_BYTES):
                handle.write(f"W {cycle} {tag:02x} {address + beat:010x} ffffffff "
                             f"{beat_hex(data[beat:beat + BEAT_BYTES])}\n")
            handle.write(f"B {cycle} {tag:02x} {address:010x} 0\n")
        for cycle in pending:
            handle.write(f"X {cycle}\n")

    with open(join(directory, "axi_rd.log"), "w") as handle:
        pending = list(resets)
        for cycle, address, data in sorted(result.reads, key=lambda r: r[0]):
            while pending and pending[0] <= cycle:
                handle.write(f"X {pending.pop(0)}\n")
            count = len(data) // BEAT_BYTES
            for beat in range(count):
                chunk = data[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]
                handle.write(f"R {cycle + beat} 00 {address + beat * BEAT_BYTES:010x} 0 "
                             f"{int(beat == count - 1)} {beat_hex(chunk)}\n")

    with open(join(directory, "out_frames.log"), "w") as handle:
        handle.write("# index first_de_cycle first_de_ps vtotal complete timing_errors\n")
        # A panel frame runs from its first DE to the next, over the blanking
        # of the raster frame after it.
        for index, (_, first_de_ps, _) in enumerate(result.outputs):
            total = result.totals.get(index + 1, config.registers["V_TOTAL"])
            handle.write(f"{index} {int(first_de_ps // config.clk_out_ps)} {int(first_de_ps)} "
                         f"{total} 1 0\n")
    write_clip(join(directory, "out_frames.yuv"), [picture for _, _, picture in result.outputs])


def run_pipeline(config):
    return Pipeline(config).run()


def array_registers(width, height, num_buffers=4, **overrides):
    """Register values for a picture with buffers placed one after another."""
    num_buffers = overrides.pop("NUM_BUF", num_buffers)
    layout_pages = (height // 8) * (-(-(width // 32) // 6))
    quarter_pages = -(-(height // 2) * 2048 // 4096)
    registers = dict(REGISTER_DEFAULTS)
    registers.update(PIC_SIZE=width | height << 16, NUM_BUF=num_buffers,
                     FB_BASE=0x100, FB_STRIDE=layout_pages,
                     QTR_BASE=0x100 + num_buffers * layout_pages,
                     QTR_STRIDE=quarter_pages)
    registers.update(overrides)
    return registers


def random_clip(width, height, count, seed):
    generator = np.random.default_rng(seed)
    return [Frame(generator.integers(64, 941, (height, width)),
                  generator.integers(64, 961, (height, width))) for _ in range(count)]
