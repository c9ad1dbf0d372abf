# ============================================================================
# shadow.py : shadow and active register copies over a run
# ============================================================================

from dataclasses import dataclass

from schedule import frame_starts, signed_time

CTRL_ENABLE = 0x1
CTRL_HOLD = 0x4
CTRL_FILM = 0x8

# Registers whose active values the checkers apply frame by frame
SCHEDULE_REGISTERS = ("SEQ_LATENCY", "SEQ_CTRL", "CUT_THRESH")
SYNC_REGISTERS = ("H_SYNC", "V_SYNC", "SYNC_POL")
MOTION_REGISTERS = ("SEARCH", "COARSE_CTRL", "COARSE_SEED", "COARSE_PENALTY", "REFINE_CTRL",
                    "OCC_CTRL", "FADE_CTRL")
TIMING_REGISTERS = ("RESCUE",)
BUFFER_REGISTERS = ("NUM_BUF",)
FIELD_REGISTERS = ("FIELD_BASE",)
LAYOUT_REGISTERS = ("FB_BASE", "FB_STRIDE", "QTR_BASE", "QTR_STRIDE")
# A new picture size is legal only while the block is stopped, and the logs
# hold one size, so only writes that keep the size of the run are followed.
PICTURE_REGISTERS = ("PIC_SIZE",)
RASTER_REGISTERS = ("H_TOTAL", "V_TOTAL")
# The lock servo moves each total by at most TRIM lines, which is all that
# the checkers follow of it.
LOCK_REGISTERS = ("SERVO_CTRL", "SERVO_GAIN", "SERVO_OFFSET", "LOCK_THRESH")
FOLLOWED_REGISTERS = (SCHEDULE_REGISTERS + SYNC_REGISTERS + MOTION_REGISTERS + TIMING_REGISTERS
                      + RASTER_REGISTERS + LOCK_REGISTERS + BUFFER_REGISTERS
                      + FIELD_REGISTERS + LAYOUT_REGISTERS + PICTURE_REGISTERS)

# Registers of a unit that is off for the whole run, which then have no effect
CADENCE_REGISTERS = ("CAD_CTRL", "CAD_THRESH")
SERVO_REGISTERS = ("SERVO_GAIN", "SERVO_OFFSET", "LOCK_THRESH")
VRR_REGISTERS = ("VRR_LIMITS",)
SERVO_ENABLE = 0x1
SERVO_VRR = 0x2


class ShadowError(Exception):
    """The run cannot be followed copy by copy."""


@dataclass
class Write:
    cycle: int
    name: str
    value: int


@dataclass
class Copy:
    """The shadow copy at output frame start S(n), stamped in its own cycle."""
    frame: int
    stamp: int
    made: bool
    active: dict
    epoch: int = 0


def inert_registers(initial, writes):
    """Registers that cannot change the run because their unit stays off.
    The cadence detector needs CTRL.FILM, the servo SERVO_CTRL.ENABLE and
    variable refresh SERVO_CTRL.VRR, in the values before the enable and in
    every write."""
    values = {name: [initial.get(name, 0)] for name in ("CTRL", "SERVO_CTRL")}
    for _, name, value in writes:
        if name in values:
            values[name].append(value)
    inert = ()
    if not any(value & CTRL_FILM for value in values["CTRL"]):
        inert += CADENCE_REGISTERS
    if not any(value & SERVO_ENABLE for value in values["SERVO_CTRL"]):
        inert += SERVO_REGISTERS
    if not any(value & SERVO_VRR for value in values["SERVO_CTRL"]):
        inert += VRR_REGISTERS
    return inert


# ============================================================================
# Register history
# ============================================================================
class ShadowHistory:
    """Active values after every output frame start whose stamp is known.
    Writes are placed in the core timebase by the cycle that the core reset
    releases, so a write in the copy cycle itself can be told from one in
    the cycle after. stamps maps (epoch, frame) to S(frame) of each enable
    epoch, and restarts holds the timebase cycles at which CTRL.ENABLE was
    set again. While the active CTRL.ENABLE is low the active copy follows
    every write."""

    def __init__(self, enable_values, timebase_zero, writes, stamps, restarts=(),
                 estimated=(), inexact=()):
        self.timebase_zero = timebase_zero
        self.writes = sorted((Write(cycle - 1 - timebase_zero, name, value)
                              for cycle, name, value in writes), key=lambda w: w.cycle)
        stamps = {(key if isinstance(key, tuple) else (0, key)): stamp
                  for key, stamp in stamps.items()}
        self.copies = {}
        self.estimated = set(estimated)
        self.inexact = set(inexact)
        self.shadow = dict(enable_values)
        self.active = dict(enable_values)
        self.pending = list(self.writes)
        self.starting = {}
        self.restart_points = []
        restarts = sorted(restarts)
        last = None
        for key in sorted(stamps):
            epoch, frame = key
            stamp = stamps[key]
            if last is not None and signed_time(stamp - last[1]) <= 0:
                raise ShadowError(f"S({frame}) of epoch {epoch} {stamp:#x} does not follow "
                                  f"{last[1]:#x}")

            # Enable set again before the first copy of a later epoch
            if last is not None and epoch != last[0]:
                while restarts and signed_time(restarts[0] - stamp) < 0:
                    restart = restarts.pop(0)
                    self.apply_until(restart)
                    self.active = dict(self.shadow)
                    self.restart_points.append((restart, epoch))
            if last is None or epoch != last[0]:
                self.starting[epoch] = dict(self.active)
            last = (epoch, stamp)

            # Writes up to and including the copy cycle
            self.apply_until(stamp)
            made = not self.shadow.get("CTRL", 0) & CTRL_HOLD
            if made:
                self.active = dict(self.shadow)
            self.copies[key] = Copy(frame, stamp, made, dict(self.active), epoch)

    def apply_until(self, cycle):
        while self.pending and signed_time(self.pending[0].cycle - cycle) <= 0:
            write = self.pending.pop(0)
            self.shadow[write.name] = write.value
            if not self.active.get("CTRL", 0) & CTRL_ENABLE:
                self.active = dict(self.shadow)

    @classmethod
    def from_run(cls, run, followed=None):
        """History of a run without core resets, or None when no register
        was written after the enable and CTRL.HOLD was never set. The last
        logged frame, and a frame replayed after an output reset, start
        where their own descriptors predict."""
        writes = [(int(cycle), name, int(value, 16)) for cycle, name, value in
                  run.register_writes]
        if not any(name != "CTRL" or value & CTRL_HOLD for _, name, value in writes):
            if not run.enable_restarts:
                return None
        if run.resets:
            raise ShadowError("register writes across a core reset are not followed")
        if "timebase_zero" not in run.info:
            raise ShadowError("run_info.txt has no timebase_zero")
        zero = int(run.info["timebase_zero"].split()[-1])
        stamps = {}
        estimated = []
        inexact = []
        for epoch, records in run.epochs().items():
            found = frame_starts(records, run.output_resets(), zero + 1)
            stamps.update({(epoch, seq): start for seq, start in found.starts.items()})
            estimated += [(epoch, seq) for seq in found.predicted]
            inexact += [(epoch, seq) for seq in found.replayed]
        if not stamps:
            raise ShadowError("no descriptor reports a frame start")
        restarts = [cycle - 1 - zero for cycle in run.enable_restarts]
        return cls(run.registers, zero, writes, stamps, restarts, estimated, inexact)

    def active_after(self, frame, epoch=0):
        """Active values from the copy at S(frame), or None when S(frame)
        is not known."""
        copy = self.copies.get((epoch, frame))
        return None if copy is None else copy.active

    def schedule_registers(self, seq, epoch=0):
        """Values that the schedule of frame seq used, those made active at
        S(seq - 1)."""
        return self.active_after(seq - 1, epoch)

    def field_registers(self, seq, epoch=0):
        """Values of the coarse estimate of frame seq, which runs in the
        period of frame seq - 1."""
        return self.active_after(seq - 1, epoch)

    def motion_registers(self, seq, epoch=0):
        """Values that the refinement and the occlusion unit take at S(seq)."""
        return self.active_after(seq, epoch)

    def active_at(self, cycle):
        """Active values in a testbench core cycle, from the last copy made
        at or before it, or those of the last enable restart when that came
        later. Copies at an estimated stamp are left out."""
        instant = cycle - 1 - self.timebase_zero
        found = None
        for key, copy in self.copies.items():
            if key in self.estimated or signed_time(copy.stamp - instant) > 0:
                continue
            if found is None or signed_time(copy.stamp - found.stamp) > 0:
                found = copy
        for restart, epoch in reversed(self.restart_points):
            if (signed_time(restart - instant) <= 0 and epoch in self.starting
                    and (found is None or signed_time(restart - found.stamp) > 0)):
                return self.starting[epoch]
        return None if found is None else found.active

    def raster_at(self, cycle):
        """Values of the raster frame running at a testbench core cycle,
        those of the copy before the last one made by then."""
        instant = int(cycle) - 1 - self.timebase_zero
        made = sorted((copy.stamp, key) for key, copy in self.copies.items()
                      if signed_time(copy.stamp - instant) <= 0)
        if not made:
            return self.starting.get(0, self.active)
        epoch, seq = made[-1][1]
        return self.raster_registers(seq, epoch) or self.active

    def raster_registers(self, seq, epoch=0):
        """Values of the raster frame that S(seq) begins, those made active
        at S(seq - 1). A frame start that the core ignores makes no copy, so
        frame 0 and the raster frame before it take the values in force when
        the enable became active."""
        if seq <= 0:
            return self.starting.get(epoch)
        return self.active_after(seq - 1, epoch)

    def boundary_writes(self, offset):
        """Writes that completed offset cycles after a copy cycle, as
        (frame, write) pairs. Copies at an estimated stamp, or at the
        rebuilt stamp of a frame replayed after an output reset, are left
        out."""
        found = []
        for key, copy in sorted(self.copies.items()):
            if key in self.estimated or key in self.inexact:
                continue
            found += [(copy.frame, write) for write in self.writes
                      if write.cycle == copy.stamp + offset]
        return found
