#!/usr/bin/env python3
# ============================================================================
# loop_model.py : bit-true frame lock loop against input jitter
# ============================================================================
"""Runs the lock servo's fixed-point arithmetic frame by frame against a
jittered input, and checks lock time, start error and slips."""

import argparse
import math
import random
import sys

# ============================================================================
# Servo constants
# ============================================================================
FRAC_BITS    = 24
LEAD_BITS    = 26
LEAD_SHIFT   = 12
WINDOW_SHIFT = 6
KI_SHIFT     = 4
CLAMP_MAX    = (1 << 23) - 1
LEAD_MAX     = (1 << (LEAD_BITS - 1)) - 1
SCHEDULE_MAX = 254
RESTART      = 4
LOCK_COUNT   = 2
LOCK_INPUTS  = 14

# ============================================================================
# Lock target
# ============================================================================
CORE_NS      = 2.5
OUT_NS       = 1000.0 / 297.0
IN_CLOCK_NS  = 1000.0 / 148.5
V_TOTAL      = 450
TRIM         = 14
LIST_NS      = 40.0
STAMP_SLACK  = 1

CONVERSIONS = {
    "60_120": (1, 2, 76),
    "24_120": (1, 5, 76),
    "50_100": (1, 2, 92),
    "50_75":  (2, 3, 76),
    "24_60":  (2, 5, 76),
}
PATTERNS = ("uniform", "alternating")


def reciprocal(n):
    return round((1 << FRAC_BITS) / n)


def clamp(value, low, high):
    return max(low, min(high, value))


def level_of(k):
    return k.bit_length() - 1


def schedule(boost, level):
    """Shifts of the proportional and integral gains at a schedule level."""
    if level == 0:
        prop = boost
    else:
        prop = clamp(boost + 1 - level, 0, boost)
    if level == 1:
        integ = 2 * boost - 2
    else:
        integ = clamp(2 * boost + 1 - 2 * level, 0, 2 * boost)
    return prop, integ


# ============================================================================
# Servo
# ============================================================================
class Servo:
    def __init__(self, n, m, kp, ki, boost, trim, lock, unlock, offset):
        self.n, self.m = n, m
        self.kp, self.ki, self.boost, self.trim = kp, ki, boost, trim
        self.lock_thresh, self.unlock_thresh, self.offset = lock, unlock, offset
        self.limit = trim << FRAC_BITS
        self.frac = 0
        self.owed = 0
        self.integ = 0
        self.lead = 0
        self.made = 0
        self.phase = 0
        self.queue = []
        self.listed = 0
        self.near_run = 0
        self.locked = False
        self.slewing = False
        self.events = []

    # one entry per listed source frame, with its position in the frame
    def push(self, stamp):
        fraction = self.phase * reciprocal(self.n)
        self.phase = (self.phase + self.m) % self.n
        self.listed = min(self.listed + 1, LOCK_INPUTS)
        if len(self.queue) < 4:
            self.queue.append((stamp + self.offset, fraction))

    # total of the frame whose start is accepted
    def accept(self):
        correction = clamp(self.owed - self.integ, -self.limit, self.limit)
        self.lead = self.frac + self.owed
        self.slewing = correction != self.owed - self.integ
        self.owed -= correction + self.integ
        total = self.frac + correction
        low = total & ((1 << FRAC_BITS) - 1)
        if low >= 1 << (FRAC_BITS - 1):
            low -= 1 << FRAC_BITS
        step = (total - low) >> FRAC_BITS
        self.frac = low
        return V_TOTAL + clamp(step, -self.trim, self.trim)

    # measurement at a frame start with stamp S and length E
    def start(self, stamp, length, p64):
        if not self.queue:
            return None
        target, fraction = self.queue[0]
        diff = stamp - target
        ideal = ((V_TOTAL << FRAC_BITS) - self.integ) >> LEAD_SHIFT
        position = (fraction * ideal) >> FRAC_BITS
        lead = clamp((self.lead >> LEAD_SHIFT) + position, -LEAD_MAX, LEAD_MAX)
        error = diff + ((lead * p64) >> (FRAC_BITS - LEAD_SHIFT + WINDOW_SHIFT))
        half = length >> 1
        if error < -half:
            return None
        self.queue.pop(0)
        if error > half:
            return None

        clamped = clamp(error, -CLAMP_MAX, CLAMP_MAX)
        k = self.made + 1
        prop_shift, integ_shift = schedule(self.boost, level_of(k))
        prop = (self.kp * clamped) << prop_shift
        integ_try = self.integ
        if self.made != 0:
            integ_try += ((self.ki * clamped) << integ_shift) >> KI_SHIFT
        if abs(integ_try) <= self.limit and abs(clamped) <= self.unlock_thresh:
            self.integ = integ_try
        self.owed -= prop
        if abs(clamped) > self.lock_thresh and self.made >= RESTART:
            self.made = RESTART
        elif self.made != SCHEDULE_MAX:
            self.made += 1

        near = abs(clamped) <= self.lock_thresh and clamped == error and not self.slewing
        far = abs(clamped) > self.unlock_thresh or clamped != error
        if not self.locked:
            if near:
                if self.near_run + 1 >= LOCK_COUNT and self.listed == LOCK_INPUTS:
                    self.locked = True
                    self.near_run = 0
                    self.events.append("lock")
                else:
                    self.near_run = min(self.near_run + 1, LOCK_COUNT)
            else:
                self.near_run = 0
        elif far:
            self.locked = False
            self.events.append("unlock")
        return error


# ============================================================================
# Lock run
# ============================================================================
def gains(n, m, line_cycles, gain_exp, integ_exp):
    kp = round(2.0 ** (FRAC_BITS - gain_exp) / line_cycles)
    ki = round(2.0 ** (FRAC_BITS + KI_SHIFT - integ_exp) * n / (m * line_cycles))
    return kp, ki


def run(conversion, pattern, ppm, seed, frames=2000, gain_exp=6, integ_exp=12, boost=6,
        trace=False):
    n, m, h_total = CONVERSIONS[conversion]
    rng = random.Random(seed)
    groups = h_total // 4
    out_ns = OUT_NS / (1.0 + ppm * 1.0e-6)
    line_ns = groups * out_ns
    line_cycles = line_ns / CORE_NS
    frame_ns = V_TOTAL * groups * OUT_NS
    in_period = frame_ns * m / n
    in_line = in_period / V_TOTAL
    latency = IN_CLOCK_NS / CORE_NS - 4.0

    # recommended registers, with the thresholds raised by half an input line
    kp, ki = gains(n, m, line_cycles, gain_exp, integ_exp)
    spread = 0.5 * in_line / CORE_NS
    offset = math.floor((in_period + 1.5 * frame_ns) / CORE_NS)
    lock = int(1.5 * line_cycles + spread)
    unlock = int(5.0 * line_cycles + spread)
    servo = Servo(n, m, kp, ki, boost, TRIM, lock, unlock, offset)

    # core timebase origin and clocks at random phases
    origin = -rng.random() * CORE_NS
    enabled = 1000.0
    first_sof = enabled + rng.random() * in_period
    sign = 1 if rng.random() < 0.5 else -1

    def jitter(index):
        if pattern == "uniform":
            return (rng.random() - 0.5) * in_line
        return 0.5 * in_line * (sign if index % 2 == 0 else -sign)

    def stamp_in(at):
        return math.floor((at - origin) / CORE_NS + IN_CLOCK_NS / CORE_NS + 1.0) + 1

    def stamp_out(at):
        return math.floor((at - origin) / CORE_NS + 5.0) + 1

    sources = []
    index = 0
    start_at = enabled + rng.random() * line_ns + 2.0 * frame_ns
    p64_phase = rng.random()
    starts = []
    locked_at = None
    lock_frame = None
    errors = []
    limit_frames = 64 * m + frames + 200
    for frame in range(limit_frames):
        stamp = stamp_out(start_at)

        # sources listed before this frame start
        while True:
            sof = first_sof + index * in_period
            listed = sof + in_period + LIST_NS
            if (listed - origin) / CORE_NS >= stamp - STAMP_SLACK:
                break
            sources.append(sof)
            servo.push(stamp_in(sof + jitter(index)))
            index += 1

        p64 = math.floor(64.0 * line_ns / CORE_NS + p64_phase)
        p64_phase = (p64_phase + 0.37) % 1.0
        total = servo.accept()
        length = (total * p64) >> WINDOW_SHIFT
        error = servo.start(stamp, length, p64)
        if trace and error is not None:
            print(f"frame {frame} V {total} e {error / line_cycles:+.3f} "
                  f"owed {servo.owed / 2 ** 24:+.3f} I {servo.integ / 2 ** 24:+.5f} "
                  f"k {servo.made} locked {servo.locked}")
        if servo.locked and locked_at is None:
            locked_at = start_at + 20 * CORE_NS
            lock_frame = len(starts)
        starts.append(start_at)
        start_at += total * line_ns
        if lock_frame is not None and len(starts) >= lock_frame + frames:
            break

    result = {"conversion": conversion, "pattern": pattern, "ppm": ppm, "seed": seed}
    if locked_at is None:
        result.update(lock=None, worst=float("inf"), slips=0, frames=0,
                      unlocks=servo.events.count("unlock"))
        return result

    # ideal instants from the first listed source
    lock_inputs = math.floor((locked_at - enabled) / in_period)
    step = in_period * n / m
    base = sources[0] + (offset + latency) * CORE_NS
    worst = 0.0
    slips = 0
    last = None
    signed = []
    for at in starts[lock_frame:lock_frame + frames]:
        j = math.floor((at - base) / step + 0.5)
        signed.append((at - base - j * step) / line_ns)
        error = abs(signed[-1])
        worst = max(worst, error)
        if last is not None and j != last + 1:
            slips += 1
        last = j
    result.update(lock=lock_inputs, worst=worst, slips=slips,
                  frames=len(starts) - lock_frame, unlocks=servo.events.count("unlock"),
                  errors=signed)
    return result


def passed(result, frames):
    return (result["lock"] is not None and result["lock"] <= 16 and result["worst"] <= 1.0
            and result["slips"] == 0 and result["frames"] >= frames
            and result["unlocks"] == 0)


# ============================================================================
# Sweep
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=4)
    parser.add_argument("--long", action="store_true", help="200 seeds a case")
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--gain", type=int, default=6, help="tracking gain 2^-GAIN")
    parser.add_argument("--integ", type=int, default=12, help="tracking integral gain 2^-INTEG")
    parser.add_argument("--boost", type=int, default=6)
    parser.add_argument("--case", help="conversion,pattern,ppm,seed to trace")
    options = parser.parse_args()

    settings = dict(gain_exp=options.gain, integ_exp=options.integ, boost=options.boost)
    if options.case:
        conversion, pattern, ppm, seed = options.case.split(",")
        print(run(conversion, pattern, int(ppm), int(seed), options.frames, trace=True,
                  **settings))
        return 0

    seeds = 200 if options.long else options.seeds
    failures = 0
    print(f"{'case':<28} {'runs':>5} {'pass':>5} {'lock max':>9} {'worst':>7} "
          f"{'slips':>6}")
    for conversion in CONVERSIONS:
        for pattern in PATTERNS:
            for ppm in (100, -100):
                results = [run(conversion, pattern, ppm, 1000 * seed + 7, options.frames,
                               **settings) for seed in range(seeds)]
                good = sum(passed(r, options.frames) for r in results)
                locks = [r["lock"] for r in results if r["lock"] is not None]
                lock_max = max(locks) if len(locks) == len(results) else "none"
                worst = max(r["worst"] for r in results)
                slips = sum(r["slips"] for r in results)
                failures += len(results) - good
                print(f"{conversion + ' ' + pattern + ' ' + str(ppm):<28} {len(results):>5} "
                      f"{good:>5} {lock_max!s:>9} {worst:>7.3f} {slips:>6}")
    print(f"{failures} failing runs")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
