#!/usr/bin/env python3
# ============================================================================
# cadence_cases.py : frame sequences and expected results of the detector
# ============================================================================
"""Writes the stimulus and the expected hand-off of one cadence test case.

The expected results come from the rules of the section "Cadence Detector"
of the interface specification, applied frame by frame with its tables.
"""

import argparse
import random
import sys
import zlib
from pathlib import Path

NO_PREVIOUS = 0xFFFF_FFFF
TIME_MASK = (1 << 48) - 1

# Window of the frame and the four before it, oldest first, by position
WINDOWS_32 = {"RRNRN": 0, "RNRNR": 1, "NRNRR": 2, "RNRRN": 3, "NRRNR": 4}
WINDOWS_22 = {"NRNRN": 0, "RNRNR": 1}
PATTERN_32 = "NRRNR"
PATTERN_22 = "NR"

VIDEO, C32, C22 = 0, 1, 2


# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------
class Detector:
    """Frame-level model of the detector as the specification states it."""

    def __init__(self):
        self.reset()
        self.enable = 0
        self.film = 0
        self.periods = 4
        self.thresh = 0

    def reset(self):
        self.window = ""
        self.run32 = 0
        self.run22 = 0
        self.locked = False
        self.cadence = VIDEO
        self.prev_stamp = None
        self.pending_release = 0

    def active(self):
        return self.enable and self.film

    def configure(self, enable, film, periods, thresh):
        was_active = self.active()
        self.enable, self.film, self.periods, self.thresh = enable, film, periods, thresh
        if was_active and not self.active():
            if self.locked:
                self.pending_release += 1
            self.locked = False
            self.cadence = VIDEO
        if not self.active():
            self.window = ""
            self.run32 = self.run22 = 0

    def classify(self, diff):
        if diff == NO_PREVIOUS:
            return "B"
        if diff <= self.thresh:
            return "R"
        if diff > 4 * self.thresh:
            return "N"
        return "B"

    def frame(self, stamp, diff, discard):
        """Returns (discard, time, status, events, bypass) of one frame."""
        events = [0, self.pending_release, 0]
        self.pending_release = 0
        if not self.active():
            self.window = ""
            self.run32 = self.run22 = 0
            return discard, stamp, (VIDEO, 0, 0), events, True

        cls = "B" if discard else self.classify(diff)
        window = (self.window + cls)[-5:] if cls != "B" else ""
        full = len(self.window) == 4 and cls != "B"
        pos32 = WINDOWS_32.get(window) if full else None
        pos22 = WINDOWS_22.get(window) if full else None
        self.run32 = self.run32 + 1 if pos32 is not None else 0
        self.run22 = self.run22 + 1 if pos22 is not None else 0
        periods = max(1, self.periods)

        locked_now = False
        if self.locked:
            keep = pos32 if self.cadence == C32 else pos22
            if keep is None:
                events[1] += 1
                self.locked = False
                self.cadence = VIDEO
            else:
                locked_now = True
        elif pos32 is not None and self.run32 >= 5 * periods:
            events[0] += 1
            self.locked, self.cadence, locked_now = True, C32, True
        elif pos22 is not None and self.run22 >= 2 * periods:
            events[0] += 1
            self.locked, self.cadence, locked_now = True, C22, True

        out_discard = discard
        out_time = stamp
        if locked_now:
            position = pos32 if self.cadence == C32 else pos22
            status = (self.cadence, 1, position)
            if cls == "R":
                out_discard = 1
                events[2] += 1
            elif self.cadence == C32 and position == 3:
                step = (stamp - self.prev_stamp) & TIME_MASK
                out_time = (self.prev_stamp + (step >> 1)) & TIME_MASK
        elif pos32 is not None and (pos22 is None or self.run32 >= self.run22):
            status = (C32, 0, pos32)
        elif pos22 is not None:
            status = (C22, 0, pos22)
        else:
            status = (VIDEO, 0, 0)

        self.window = window[-4:] if cls != "B" else ""
        if not discard:
            self.prev_stamp = stamp
        return out_discard, out_time, status, events, False


# ----------------------------------------------------------------------------
# Sequence builder
# ----------------------------------------------------------------------------
class Case:
    def __init__(self, seed, period=6_666_667, base=None, jitter=1):
        self.rng = random.Random(seed)
        self.period = period
        self.jitter = jitter
        self.stamp = base if base is not None else self.rng.randrange(1 << 40)
        self.number = self.rng.randrange(1 << 16)
        self.thresh = 0
        self.items = []
        self.buffer = 0

    def cfg(self, enable=1, film=1, periods=4, thresh=None):
        if thresh is not None:
            self.thresh = thresh
        self.items.append(("cfg", enable, film, periods, self.thresh))

    def stall(self, percent):
        self.items.append(("stall", percent))

    def reset(self):
        self.items.append(("reset",))

    def diff_of(self, cls):
        c = self.thresh
        if cls == "R":
            return self.rng.randint(0, c)
        if cls == "N":
            low = 4 * c + 1
            if self.rng.random() < 0.1:
                return self.rng.randint(low, NO_PREVIOUS - 1)
            return min(NO_PREVIOUS - 1, low + self.rng.randrange(2_000_000))
        if cls == "band":
            return self.rng.randint(c + 1, 4 * c) if c > 0 else NO_PREVIOUS
        return NO_PREVIOUS

    def frame(self, cls, discard=0, diff=None):
        if diff is None:
            diff = self.diff_of(cls)
        jitter = self.rng.randint(-self.jitter, self.jitter) if self.jitter else 0
        stamp = (self.stamp + jitter) & TIME_MASK
        self.items.append(("frame", self.buffer, self.number, stamp, diff, discard))
        self.buffer = (self.buffer + 1) % 8
        self.number = (self.number + 1) & 0xFFFF
        self.stamp = (self.stamp + self.period) & TIME_MASK

    def pattern(self, pattern, count, start=0):
        for index in range(count):
            self.frame(pattern[(start + index) % len(pattern)])


# ----------------------------------------------------------------------------
# Expected results
# ----------------------------------------------------------------------------
def expect(items):
    model = Detector()
    lines = []
    records = []
    prev_kind = None
    for item in items:
        kind = item[0]
        if kind == "cfg":
            model.configure(*item[1:])
        elif kind == "reset":
            # A reset right after a frame hits it inside the pipeline, two
            # cycles after its handshake. Otherwise the detector is empty.
            if prev_kind == "frame" and not records[-1]["bypass"]:
                records[-1]["lost"] = True
            model.reset()
        elif kind == "frame":
            _, buf, number, stamp, diff, discard = item
            out_discard, out_time, status, events, bypass = model.frame(stamp, diff, discard)
            records.append(dict(buf=buf, number=number, diff=diff, discard=out_discard,
                                time=out_time, status=status, events=events,
                                bypass=bypass, lost=False))
        prev_kind = kind
    for record in records:
        if record["lost"]:
            lines.append("lost")
            continue
        lines.append("out %d %d %d %d %d %d %d %d %d %d %d %d" % (
            record["buf"], record["number"], record["time"], record["diff"],
            record["discard"], *record["status"], *record["events"], int(record["bypass"])))
    lines.append("end %d" % model.pending_release)
    return lines, records


def listed_times(records):
    return [r["time"] for r in records if not r["discard"] and not r["lost"]]


def stim_lines(items):
    out = []
    for item in items:
        out.append(" ".join(str(x) for x in item))
    return out


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def check(ok, what):
    if not ok:
        raise SystemExit("model self-check failed: " + what)


def lock_count(records):
    return sum(r["events"][0] for r in records)


def first_locked(records):
    for index, record in enumerate(records):
        if record["status"][1]:
            return index
    return None


def case_lock32(name):
    periods = {"lock32_n1": 1, "lock32_n4": 4, "lock32_n15": 15, "lock32_n0": 0}[name]
    start = {"lock32_n1": 2, "lock32_n4": 0, "lock32_n15": 3, "lock32_n0": 4}[name]
    # an even period without jitter gives exact film spacing of 2.5 periods,
    # and the stamps cross the 2^48 wrap while locked
    case = Case(seed=zlib.crc32(name.encode()), period=6_666_668, jitter=0,
                base=(1 << 48) - 40 * 6_666_668)
    case.cfg(periods=periods, thresh=5000)
    case.frame("N", diff=NO_PREVIOUS)
    total = 5 * max(1, periods) + 4 + 30
    case.pattern(PATTERN_32, total, start)
    lines, records = expect(case.items)
    lock_at = first_locked(records)
    check(lock_at == 1 + 5 * max(1, periods) + 4 - 1, "3:2 locks after 5N + 4 frames")
    times = [r["time"] for r in records[lock_at:] if not r["discard"]]
    steps = {(b - a) & TIME_MASK for a, b in zip(times, times[1:])}
    check(steps == {5 * case.period // 2}, "film times 2.5 periods apart, %s" % steps)
    return case, lines, records


def case_lock22(name):
    periods = {"lock22_n4": 4, "lock22_n2": 2}[name]
    case = Case(seed=7 + periods, period=8_333_333, jitter=2)
    case.cfg(periods=periods, thresh=300)
    case.frame("N", diff=NO_PREVIOUS)
    case.pattern(PATTERN_22, 2 * periods + 4 + 20, 1)
    lines, records = expect(case.items)
    check(first_locked(records) == 1 + 2 * periods + 4 - 1, "2:2 locks after 2N + 4 frames")
    return case, lines, records


def case_edit(name):
    case = Case(seed=31, jitter=1)
    case.cfg(periods=2, thresh=100)
    case.frame("N", diff=NO_PREVIOUS)
    if name == "edit22":
        # a copy repeated once more, then 2:2 again at the other position
        case.pattern(PATTERN_22, 20, 0)
        case.frame("R")
        case.pattern(PATTERN_22, 20, 0)
        lines, records = expect(case.items)
        check(sum(r["events"][1] for r in records) == 1, "edit releases the 2:2 lock")
        check(lock_count(records) == 2, "2:2 locks again")
        return case, lines, records
    if name == "edit_drop":
        # the copies at positions 1 and 2 are cut, so a new frame comes
        # where a repeat is due
        case.pattern(PATTERN_32, 21, 0)
        case.pattern(PATTERN_32, 30, 3)
    elif name == "edit_repeat":
        # one copy too many, so a repeat comes where a new frame is due
        case.pattern(PATTERN_32, 20, 0)
        case.frame("R")
        case.pattern(PATTERN_32, 30, 0)
    lines, records = expect(case.items)
    releases = sum(r["events"][1] for r in records)
    check(releases == 1, "edit releases the lock")
    check(lock_count(records) == 2, "3:2 locks again at its new position")
    return case, lines, records


def case_resume(name):
    case = Case(seed=41)
    case.cfg(periods=3, thresh=2000)
    case.frame("N", diff=NO_PREVIOUS)
    case.pattern(PATTERN_32, 30, 0)
    case.pattern("N", 17)
    case.pattern(PATTERN_32, 40, 3)
    case.pattern(PATTERN_22, 20, 0)
    lines, records = expect(case.items)
    check(lock_count(records) == 3, "3:2, 3:2 again and 2:2 lock")
    return case, lines, records


def case_no_lock(name):
    case = Case(seed=zlib.crc32(name.encode()))
    case.cfg(periods=1, thresh=4000)
    case.frame("N", diff=NO_PREVIOUS)
    if name == "still":
        case.pattern("R", 80)
    elif name == "noise":
        for _ in range(80):
            case.frame("N", diff=case.rng.randint(16001, NO_PREVIOUS - 1))
    elif name == "low_motion":
        # small differences spread over repeats, the band and just above it
        for _ in range(200):
            case.frame("x", diff=case.rng.randint(0, 20000))
    lines, records = expect(case.items)
    check(lock_count(records) == 0, "no lock in " + name)
    return case, lines, records


def case_breaks(name):
    case = Case(seed=53)
    case.cfg(periods=1, thresh=700)
    case.frame("N", diff=NO_PREVIOUS)
    case.pattern(PATTERN_32, 16, 0)
    if name == "no_previous":
        case.frame("N", diff=NO_PREVIOUS)
        case.pattern(PATTERN_32, 16, 4)
    elif name == "capture_discard":
        case.frame("R", discard=1)
        case.frame("N", diff=NO_PREVIOUS)
        case.pattern(PATTERN_32, 16, 1)
    elif name == "band":
        case.frame("band")
        case.pattern(PATTERN_32, 16, 2)
    lines, records = expect(case.items)
    check(sum(r["events"][1] for r in records) == 1, "one release in " + name)
    return case, lines, records


def case_toggle(name):
    case = Case(seed=61)
    case.cfg(periods=2, thresh=900)
    case.frame("N", diff=NO_PREVIOUS)
    case.pattern(PATTERN_32, 25, 0)
    if name == "film_toggle":
        case.cfg(enable=1, film=0, periods=2)
    elif name == "enable_toggle":
        case.cfg(enable=0, film=1, periods=2)
    if name != "film_blip":
        case.pattern(PATTERN_32, 10, 0)
    else:
        # off and on again between two frames, with the cadence unbroken
        case.cfg(enable=1, film=0, periods=2)
    case.cfg(periods=2)
    case.pattern(PATTERN_32, 25, 0)
    lines, records = expect(case.items)
    check(lock_count(records) == 2, "lock, release by the configuration, lock again")
    return case, lines, records


def case_backpressure(name):
    case = Case(seed=71)
    case.stall(90)
    case.cfg(periods=2, thresh=100)
    case.frame("N", diff=NO_PREVIOUS)
    case.pattern(PATTERN_32, 30, 2)
    case.pattern(PATTERN_22, 30, 0)
    lines, records = expect(case.items)
    return case, lines, records


def case_reset(name):
    case = Case(seed=83)
    case.cfg(periods=2, thresh=100)
    case.frame("N", diff=NO_PREVIOUS)
    case.pattern(PATTERN_32, 20, 0)
    case.reset()
    case.frame("N", diff=NO_PREVIOUS)
    case.pattern(PATTERN_32, 25, 1)
    case.reset()
    case.pattern(PATTERN_32, 25, 1)
    lines, records = expect(case.items)
    check(sum(1 for r in records if r["lost"]) == 2, "a frame lost at each reset")
    check(lock_count(records) == 3, "lock before and after each reset")
    return case, lines, records


def case_random(name):
    seed = {"random_a": 1, "random_b": 2, "random_c": 3}[name]
    case = Case(seed=1000 + seed)
    rng = case.rng
    case.stall(rng.choice([0, 20, 60]))
    case.cfg(periods=rng.randint(0, 4), thresh=rng.choice([0, 50, 3000]))
    case.frame("N", diff=NO_PREVIOUS)
    for _ in range(60):
        pick = rng.random()
        if pick < 0.35:
            case.pattern(PATTERN_32, rng.randint(3, 40), rng.randrange(5))
        elif pick < 0.55:
            case.pattern(PATTERN_22, rng.randint(3, 30), rng.randrange(2))
        elif pick < 0.65:
            case.pattern("N", rng.randint(1, 10))
        elif pick < 0.72:
            case.pattern("R", rng.randint(1, 10))
        elif pick < 0.78:
            case.frame("band")
        elif pick < 0.82:
            case.frame("N", discard=1)
            case.frame("N", diff=NO_PREVIOUS)
        elif pick < 0.86:
            case.cfg(film=rng.randint(0, 1), periods=rng.randint(0, 4))
        elif pick < 0.89:
            case.stall(rng.choice([0, 30, 95]))
        elif pick < 0.91:
            case.reset()
            case.frame("N", diff=NO_PREVIOUS)
        else:
            case.cfg(periods=rng.randint(0, 4), thresh=rng.choice([0, 50, 3000]))
    lines, records = expect(case.items)
    return case, lines, records


CASES = {}
for _name in ["lock32_n4", "lock32_n1", "lock32_n15", "lock32_n0"]:
    CASES[_name] = case_lock32
for _name in ["lock22_n4", "lock22_n2"]:
    CASES[_name] = case_lock22
for _name in ["edit_drop", "edit_repeat", "edit22"]:
    CASES[_name] = case_edit
CASES["resume"] = case_resume
for _name in ["still", "noise", "low_motion"]:
    CASES[_name] = case_no_lock
for _name in ["no_previous", "capture_discard", "band"]:
    CASES[_name] = case_breaks
for _name in ["film_toggle", "enable_toggle", "film_blip"]:
    CASES[_name] = case_toggle
CASES["backpressure"] = case_backpressure
CASES["reset_mid"] = case_reset
for _name in ["random_a", "random_b", "random_c"]:
    CASES[_name] = case_random


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--make")
    parser.add_argument("--dir")
    args = parser.parse_args()
    if args.list:
        print("\n".join(CASES))
        return 0
    if args.make not in CASES:
        print("unknown case %s" % args.make, file=sys.stderr)
        return 1
    case, lines, records = CASES[args.make](args.make)
    times = listed_times(records)
    for a, b in zip(times, times[1:]):
        step = (b - a) & TIME_MASK
        check(step < (1 << 47), "listed times never go back")
    out = Path(args.dir)
    out.mkdir(parents=True, exist_ok=True)
    (out / "stim.txt").write_text("\n".join(stim_lines(case.items)) + "\n")
    (out / "expect.txt").write_text("\n".join(lines) + "\n")
    print("%s: %d frames, %d locks, %d releases, %d repeats" % (
        args.make, len(records), lock_count(records),
        sum(r["events"][1] for r in records), sum(r["events"][2] for r in records)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
