# ============================================================================
# shadow.py : shadow and active register copies over a run
# ============================================================================

from dataclasses import dataclass

from schedule import signed_time

CTRL_ENABLE = 0x1
CTRL_HOLD = 0x4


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


# ============================================================================
# Register history
# ============================================================================
class ShadowHistory:
    """Active values after every output frame start whose stamp a later
    descriptor reports. Writes are placed in the core timebase by the
    cycle that the core reset releases, so a write in the copy cycle itself
    can be told from one in the cycle after."""

    def __init__(self, enable_values, timebase_zero, writes, stamps):
        self.timebase_zero = timebase_zero
        self.writes = sorted((Write(cycle - 1 - timebase_zero, name, value)
                              for cycle, name, value in writes), key=lambda w: w.cycle)
        self.copies = {}
        shadow = dict(enable_values)
        active = dict(enable_values)
        pending = list(self.writes)
        last_stamp = None
        for frame in sorted(stamps):
            stamp = stamps[frame]
            if last_stamp is not None and signed_time(stamp - last_stamp) <= 0:
                raise ShadowError(f"S({frame}) {stamp:#x} does not follow {last_stamp:#x}")
            last_stamp = stamp

            # Writes up to and including the copy cycle
            while pending and pending[0].cycle <= stamp:
                write = pending.pop(0)
                if not active.get("CTRL", 0) & CTRL_ENABLE and write.name != "CTRL":
                    raise ShadowError(f"{write.name} written at {write.cycle} while the "
                                      "active CTRL.ENABLE is low")
                shadow[write.name] = write.value

            made = not shadow.get("CTRL", 0) & CTRL_HOLD
            if made:
                active = dict(shadow)
            self.copies[frame] = Copy(frame, stamp, made, dict(active))

    @classmethod
    def from_run(cls, run):
        """History of a run with one core-reset epoch, or None when no
        shadowed register was written after the enable and CTRL.HOLD was
        never set."""
        writes = [(int(cycle), name, int(value, 16)) for cycle, name, value in
                  run.register_writes]
        if not any(name != "CTRL" or value & CTRL_HOLD for _, name, value in writes):
            return None
        if run.resets:
            raise ShadowError("register writes across a core reset are not followed")
        if "timebase_zero" not in run.info:
            raise ShadowError("run_info.txt has no timebase_zero")
        stamps = {}
        for record in run.descriptors:
            if record.descriptor.seq >= 1:
                stamps[record.descriptor.seq - 1] = record.descriptor.start
        if not stamps:
            raise ShadowError("no descriptor reports a frame start")
        return cls(run.registers, int(run.info["timebase_zero"].split()[-1]), writes, stamps)

    def active_after(self, frame):
        """Active values from the copy at S(frame), or None when S(frame)
        is not known."""
        copy = self.copies.get(frame)
        return None if copy is None else copy.active

    def schedule_registers(self, seq):
        """Values that the schedule of frame seq used, those made active at
        S(seq - 1)."""
        return self.active_after(seq - 1)

    def boundary_writes(self, offset):
        """Writes that completed offset cycles after a copy cycle, as
        (frame, write) pairs."""
        found = []
        for frame, copy in sorted(self.copies.items()):
            found += [(frame, write) for write in self.writes
                      if write.cycle == copy.stamp + offset]
        return found
