#!/usr/bin/env python3
# ============================================================================
# selftest.py : model invariants against hand-computed values
# ============================================================================

import sys
from fractions import Fraction

import numpy as np

from capture import (Layout, capture_bursts, frame_difference, frame_from_tiles,
                     quarter_copy, tile_bytes, tile_signatures, NO_PREVIOUS_DIFFERENCE)
from checklib import Tally
from interp import (Motion, chroma_position, interpolate, luma_position,
                    FETCH_NEXT, FETCH_PREVIOUS)
from make_clip import pan_clip
from pipeline import PipelineConfig, array_registers, random_clip, run_pipeline
from schedule import (Descriptor, OwnershipTrace, Source, at_or_before, phase_from_step,
                      quantize, schedule_frame, wrap_time, TIME_MASK)
from video import Frame, pack_pixels, unpack_pixels

tally = Tally("selftest")


# ============================================================================
# Bilinear arithmetic, hand-computed pixels
# ============================================================================
def ramp_frames():
    y, x = np.mgrid[0:16, 0:64]
    chroma_a = np.where(x % 2 == 0, 300 + 10 * (x // 2) + 20 * y, 700)
    chroma_b = np.where(x % 2 == 0, 600 - 4 * (x // 2) + 16 * y, 200)
    frame_a = Frame(100 + 4 * x + 32 * y, chroma_a)
    frame_b = Frame(500 - 2 * x + 8 * y, chroma_b)
    return frame_a, frame_b


def test_positions():
    cases = [(luma_position, 145, (9, 1)), (luma_position, 69, (4, 3)),
             (luma_position, 193, (12, 1)), (luma_position, -44, (-3, 2)),
             (luma_position, -36, (-3, 6)), (chroma_position, 145, (4, 4)),
             (chroma_position, 193, (6, 0)), (chroma_position, -61, (-2, 1)),
             (chroma_position, 146, (4, 5)), (chroma_position, -62, (-2, 1))]
    for function, position, expected in cases:
        result = tuple(int(v) for v in function(np.int64(position)))
        tally.check(result == expected,
                    f"{function.__name__}({position}) is {result}, expected {expected}")


def test_hand_pixels():
    frame_a, frame_b = ramp_frames()

    # luma and chroma at (10, 4), vector (3, -1), k = 5
    out = interpolate(frame_a, frame_b, 5, Motion(64, 16, 3, -1))
    tally.check(out.luma[4, 10] == 347, f"luma (10, 4) is {out.luma[4, 10]}, expected 347")
    tally.check(out.chroma[4, 10] == 494, f"Cb (10, 4) is {out.chroma[4, 10]}, expected 494")

    # same pixel faded by 4/16 toward A
    out = interpolate(frame_a, frame_b, 5, Motion(64, 16, 3, -1, fade=4))
    tally.check(out.luma[4, 10] == 327, f"faded luma is {out.luma[4, 10]}, expected 327")

    # vector end above and left of the picture, k = 12
    out = interpolate(frame_a, frame_b, 12, Motion(64, 16, 5, 3))
    tally.check(out.luma[0, 1] == 401, f"edge luma (1, 0) is {out.luma[0, 1]}, expected 401")

    # one-sided fetch takes one frame whole
    out = interpolate(frame_a, frame_b, 5, Motion(64, 16, 0, 0, fetch=FETCH_PREVIOUS))
    tally.check(out == frame_a, "previous-only fetch with zero vector is not A")
    out = interpolate(frame_a, frame_b, 5, Motion(64, 16, 0, 0, fetch=FETCH_NEXT))
    tally.check(out == frame_b, "next-only fetch with zero vector is not B")

    # zero vector blend, ((16 - k) A + k B + 8) >> 4 for k = 3
    out = interpolate(frame_a, frame_b, 3)
    expected = (13 * frame_a.luma + 3 * frame_b.luma + 8) >> 4
    tally.check(np.array_equal(out.luma, expected), "zero-vector blend at k = 3")

    # full fade shows the nearer frame
    out = interpolate(frame_a, frame_b, 9, Motion(64, 16, 7, 2, fade=16))
    tally.check(out == frame_b, "full fade at k = 9 is not B")
    out = interpolate(frame_a, frame_b, 8, Motion(64, 16, 7, 2, fade=16))
    tally.check(out == frame_a, "full fade at k = 8 is not A")


# ============================================================================
# Even-vector pan at half phase
# ============================================================================
def test_even_pan():
    width, height = 128, 32
    for step_x, step_y, chroma_too in ((4, -2, True), (-6, 1, True), (3, 2, False)):
        frames = pan_clip(width, height, 3, step_x, step_y, seed=11)
        vector_x, vector_y = 2 * step_x, 2 * step_y
        out = interpolate(frames[0], frames[2], 8, Motion(width, height, vector_x, vector_y))
        inner = np.s_[abs(step_y) + 1:height - abs(step_y) - 1,
                      abs(step_x) + 2:width - abs(step_x) - 2]
        tally.check(np.array_equal(out.luma[inner], frames[1].luma[inner]),
                    f"pan by ({vector_x}, {vector_y}) at k = 8: luma is not the "
                    f"shifted original")
        if chroma_too:
            tally.check(np.array_equal(out.chroma[inner], frames[1].chroma[inner]),
                        f"pan by ({vector_x}, {vector_y}) at k = 8: chroma is not the "
                        f"shifted original")

    # the wrong vector must not reproduce the original
    frames = pan_clip(width, height, 3, 3, 0, seed=12)
    out = interpolate(frames[0], frames[2], 8, Motion(width, height, 4, 0))
    tally.check(not np.array_equal(out.luma[4:-4, 8:-8], frames[1].luma[4:-4, 8:-8]),
                "a wrong vector reproduced the original exactly")


# ============================================================================
# Exact phase and quantization
# ============================================================================
def test_quantization():
    cases = [(1, 3, 16, 5), (5, 32, 16, 3), (1, 4, 2, 1), (3, 4, 2, 2), (0, 777, 8, 0),
             (999, 1000, 16, 16), (1, 8, 4, 1), (2 ** 47 - 1, 2 ** 47, 16, 16),
             (2 ** 46, 3 * 2 ** 45, 4, 3)]
    for num, den, divisor, expected in cases:
        q = quantize(num, den, divisor)
        tally.check(q == expected, f"q({num}/{den}, 1/{divisor}) is {q}, expected {expected}")

    generator = np.random.default_rng(3)
    mismatches = 0
    for _ in range(2000):
        den = int(generator.integers(1, 2 ** 47))
        num = int(generator.integers(0, den))
        divisor = int(2 << generator.integers(0, 4))
        exact = Fraction(divisor * num, den) + Fraction(1, 2)
        if quantize(num, den, divisor) != exact.numerator // exact.denominator:
            mismatches += 1
    tally.check(mismatches == 0, f"{mismatches} random phases not rounded half up")

    tally.check(phase_from_step(1, 2) == 8 and phase_from_step(3, 16) == 3
                and phase_from_step(3, 4) == 12, "k from q")


def steady_schedule(period_in, period_out, latency, divisor, count):
    """Descriptors of output frames 1 to count with ideal times: source
    frame s stamped s * period_in, S(n) = n * period_out and E = period_out."""
    sources = [Source(s, s % 8, s * period_in) for s in range(count * period_out // period_in + 4)]
    previous = Descriptor()
    results = []
    for seq in range(1, count + 1):
        instant = wrap_time((seq - 1) * period_out + period_out - latency)
        floor = previous.frame_a if previous.has_a else 0
        listed = [s for s in sources if s.frame >= floor]
        previous = schedule_frame(instant, listed, previous, divisor, 2 ** 32 - 1)
        results.append(previous)
    return results


def pattern(descriptors):
    words = []
    for d in descriptors:
        if not d.has_a:
            words.append("black")
        elif d.copy:
            words.append(f"copy {d.frame_a}")
        else:
            words.append(f"{d.frame_a}-{d.frame_b} k{d.k}")
    return words


def test_cadences():
    # 50 to 75, half steps, output instants a sixth of an input period late
    got = pattern(steady_schedule(6000, 4000, 1000, 2, 7))
    expected = ["0-1 k8", "copy 1", "copy 2", "2-3 k8", "copy 3", "copy 4", "4-5 k8"]
    tally.check(got == expected, f"50 to 75: {got}, expected {expected}")

    # 50 to 62.5, half steps, instants on the input frames
    got = pattern(steady_schedule(6000, 4800, 0, 2, 14)[4:])
    expected = ["copy 4", "copy 5", "5-6 k8", "6-7 k8", "copy 7", "copy 8", "copy 9",
                "9-10 k8", "10-11 k8", "copy 11"]
    tally.check(got == expected, f"50 to 62.5: {got}, expected {expected}")

    # 24 to 60, quarter steps: phases 0, 2/5, 4/5, 1/5, 3/5 give k 0, 8, 12, 4, 8
    got = [d.k for d in steady_schedule(5000, 2000, 2000, 4, 5)]
    tally.check(got == [0, 8, 12, 4, 8], f"24 to 60 quarter steps: k {got}")

    # displayed instant never goes back over a long 60 to 120 run with jitter
    generator = np.random.default_rng(5)
    sources = [Source(s, s % 8, s * 4000 + int(generator.integers(-30, 31))) for s in range(60)]
    previous = Descriptor()
    backward = 0
    for seq in range(1, 100):
        instant = seq * 2000 - 6000 + int(generator.integers(-40, 41))
        floor = previous.frame_a if previous.has_a else 0
        current = schedule_frame(instant, [s for s in sources if s.frame >= floor],
                                 previous, 16, 2 ** 32 - 1)
        if previous.has_a and current.has_a and (
                (current.frame_a, current.k) < (previous.frame_a, previous.k)):
            backward += 1
        previous = current
    tally.check(backward == 0, f"displayed instant went back {backward} times")


# ============================================================================
# Special cases of the schedule
# ============================================================================
def describe(d):
    return (d.has_a, d.has_b, d.frame_a if d.has_a else None, d.frame_b if d.has_b else None,
            d.k, d.copy, d.source_late, d.scene_cut)


def test_special_cases():
    f0, f1, f2 = Source(0, 0, 1000), Source(1, 1, 2000), Source(2, 2, 3000)
    cut = Source(1, 1, 2000, difference=500)
    none = 2 ** 32 - 1
    shown_f0 = schedule_frame(1000, [f0, f1], None, 16, none)
    shown_f1_k8 = schedule_frame(2500, [f1, f2], None, 16, none)
    cases = [
        ("normal, k = 5", schedule_frame(1330, [f0, f1], None, 16, none),
         (True, True, 0, 1, 5, False, False, False)),
        ("case 1, A of the frame before kept", schedule_frame(500, [f0, f1], shown_f0, 16, none),
         (True, True, 0, 1, 0, True, False, False)),
        ("case 1, nothing before", schedule_frame(500, [f0, f1], None, 16, none),
         (False, False, None, None, 0, False, False, False)),
        ("case 2, B missing", schedule_frame(1500, [f0], None, 16, none),
         (True, False, 0, None, 0, True, True, False)),
        ("case 3, rounds to one", schedule_frame(1990, [f0, f1, f2], None, 16, none),
         (True, True, 1, 2, 0, True, False, False)),
        ("case 3, no frame after B", schedule_frame(1990, [f0, f1], None, 16, none),
         (True, False, 1, None, 0, True, False, False)),
        ("case 4, cut near A", schedule_frame(1300, [f0, cut, f2], None, 16, 400),
         (True, True, 0, 1, 0, True, False, True)),
        ("case 4, cut near B", schedule_frame(1700, [f0, cut, f2], None, 16, 400),
         (True, True, 1, 2, 0, True, False, True)),
        ("case 4, cut at k = 8", schedule_frame(1500, [f0, cut, f2], None, 16, 400),
         (True, True, 1, 2, 0, True, False, True)),
        ("case 4, difference at the threshold", schedule_frame(1300, [f0, cut, f2], None, 16, 500),
         (True, True, 0, 1, 5, False, False, False)),
        ("case 5, same A, smaller k", schedule_frame(2200, [f1, f2], shown_f1_k8, 16, none),
         (True, True, 1, 2, 8, False, False, False)),
        ("case 5, older A", schedule_frame(1500, [f0, f1, f2], shown_f1_k8, 16, none),
         (True, True, 1, 2, 8, False, False, False)),
    ]
    for name, result, expected in cases:
        tally.check(describe(result) == expected, f"{name}: {describe(result)}, "
                                                  f"expected {expected}")

    repeated = schedule_frame(2200, [f1, f2], shown_f1_k8, 16, none)
    tally.check(repeated.num == 200 and repeated.den == 1000,
                f"case 5 times: num {repeated.num} den {repeated.den}")

    # times across the 2^48 wrap
    early = Source(0, 0, TIME_MASK - 999)
    late = Source(1, 1, 3000)
    result = schedule_frame(500, [early, late], None, 16, none)
    tally.check(at_or_before(TIME_MASK - 999, 500) and result.num == 1500
                and result.den == 4000 and result.k == 6,
                f"wrap: num {result.num} den {result.den} k {result.k}")


# ============================================================================
# Capture formats
# ============================================================================
def test_capture():
    packed = pack_pixels(np.array([0x3FF, 0x001]), np.array([0x001, 0x3FF]))
    tally.check(packed.tobytes() == bytes([0xFF, 0x07, 0x10, 0xC0, 0xFF]),
                f"pixel packing gives {packed.tobytes().hex()}")
    luma, chroma = unpack_pixels(packed)
    tally.check(list(luma) == [0x3FF, 1] and list(chroma) == [1, 0x3FF], "pixel unpacking")

    layout = Layout(256, 128, 4, 0x100, 0x20, 0x400, 0x20)
    tally.check(layout.row_pages == 2, f"pages per tile row {layout.row_pages}")
    tally.check(layout.tile_address(1, 7, 2) == 0x125280,
                f"tile address {layout.tile_address(1, 7, 2):#x}, expected 0x125280")
    tally.check(layout.quarter_address(2, 5) == 0x442800,
                f"quarter address {layout.quarter_address(2, 5):#x}, expected 0x442800")
    tally.check(layout.burst_of(0x125280) == ("tile", 1, 7, 2)
                and layout.burst_of(0x442800) == ("quarter", 2, 5)
                and layout.burst_of(0x125280 + 32) is None
                and layout.burst_of(0x100000 + 6 * 640) is None, "address decoding")

    wide = Layout(1920, 16, 3, 0, 40, 200, 8)
    tally.check(wide.row_pages == 10 and wide.tile_address(0, 59, 1) == (10 + 9) * 4096 + 5 * 640,
                "1920 wide: ten pages a tile row")

    frame = random_clip(256, 128, 1, 4)[0]
    tally.check(frame_from_tiles(tile_bytes(frame)) == frame, "tiles do not round-trip")
    first_row = tile_bytes(frame)[0, 1, :80]
    tally.check(np.array_equal(first_row, pack_pixels(frame.luma[0, 32:64],
                                                      frame.chroma[0, 32:64])),
                "row 0 of tile (1, 0) is not pixels 32 to 63 of line 0")
    bursts = capture_bursts(frame, layout, 3)
    tally.check(len(bursts) == 8 * 16 + 64
                and all(len(data) == 640 for a, data in bursts.items()
                        if layout.burst_of(a)[0] == "tile")
                and all(len(data) == 128 for a, data in bursts.items()
                        if layout.burst_of(a)[0] == "quarter"), "burst count and sizes")

    block = Frame(np.array([[100, 101] * 32, [102, 105] * 32] * 8), np.full((16, 64), 512))
    quarter = quarter_copy(block)
    tally.check(quarter[0, 0] == 26 and quarter.shape == (8, 32), f"quarter sample {quarter[0, 0]}")
    signatures = tile_signatures(quarter)
    tally.check(signatures.shape == (2, 2) and signatures[0, 0] == 64 * 26, "tile signature")
    other = signatures.copy()
    other[1, 1] += 7
    other[0, 1] -= 3
    tally.check(frame_difference(other, signatures) == 10
                and frame_difference(signatures, None) == NO_PREVIOUS_DIFFERENCE,
                "frame difference")


# ============================================================================
# Buffer ownership rules and the whole pipeline
# ============================================================================
def test_ownership_rules():
    trace = OwnershipTrace(3)
    errors = trace.take(0) + trace.write(0) + trace.list(0) + trace.schedule(1, [0])
    tally.check(not errors, f"legal trace rejected: {errors}")
    tally.check(trace.write(0), "write into a named buffer accepted")
    tally.check(trace.take(0), "capture took a listed buffer")
    trace = OwnershipTrace(3)
    trace.take(0), trace.list(0), trace.schedule(1, [0]), trace.unlist(0)
    tally.check(trace.free(0), "buffer freed with a reference")
    trace.retire(1)
    tally.check(trace.read(0), "read of a buffer no frame names accepted")
    trace = OwnershipTrace(3)
    trace.take(1)
    tally.check(trace.schedule(1, [1]), "frame named a buffer still being written")
    trace = OwnershipTrace(3)
    trace.take(0), trace.list(0), trace.take(1), trace.list(1)
    trace.schedule(1, [0]), trace.schedule(2, [1])
    tally.check(trace.retire(2), "out-of-order retire accepted")


def test_pipeline():
    clip = random_clip(128, 32, 5, 8)
    registers = array_registers(128, 32, SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160,
                                V_TOTAL=40, NUM_BUF=4)
    config = PipelineConfig(clip=clip, registers=registers, source_frames=16,
                            output_frames=30, in_htotal=40, in_vtotal=42, with_reads=False)
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"pipeline broke an ownership rule: "
                                         f"{result.trace_errors[:3]}")
    kinds = {"black": 0, "copy": 0, "interpolated": 0}
    for d in result.descriptors:
        kinds["black" if not d.has_a else "copy" if d.copy else "interpolated"] += 1
    tally.check(kinds["interpolated"] >= 10 and kinds["black"] <= 6,
                f"pipeline frame kinds {kinds}")


def main():
    for test in (test_positions, test_hand_pixels, test_even_pan, test_quantization,
                 test_cadences, test_special_cases, test_capture, test_ownership_rules,
                 test_pipeline):
        try:
            test()
        except Exception as error:
            tally.fail(f"{test.__name__} raised {type(error).__name__}: {error}")
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
