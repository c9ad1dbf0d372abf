#!/usr/bin/env python3
# ============================================================================
# test_checkers.py : checkers on model runs with injected faults
# ============================================================================

import argparse
import os
import shutil
import subprocess
import sys

from dataclasses import replace

import numpy as np

from capture import TILE_BYTES, Layout
from checklib import Tally
from make_clip import film_clip, flat_clip, noise_clip, pan_clip
from pipeline import Pipeline, PipelineConfig, array_registers, run_pipeline
from pipeline import write_run as write_model_run
from check_pixels import find_frame
from estimation import (FIELD_ROW_BYTES, FieldLayout, estimate_bounds, interpolated,
                        period_bounds)
from runlog import Run, Timeline, build_sessions
from schedule import quantize, wrap_time
from video import read_clip, write_clip

HERE = os.path.dirname(os.path.abspath(__file__))
CHECKERS = ("check_capture", "check_phase", "check_fields", "check_pixels", "check_ownership")

tally = Tally("test_checkers")


# ============================================================================
# Runs
# ============================================================================
def baseline(directory, clip, timing=None, **registers):
    settings = dict(SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=6)
    settings.update(registers)
    config = PipelineConfig(clip=clip, registers=array_registers(128, 32, **settings),
                            source_frames=14, output_frames=26, in_htotal=40, in_vtotal=42)
    if timing is not None:
        config.timing_seed = timing
        config.enable_cycle = 9600
        config.discarded_sources = frozenset({6})
    result = run_pipeline(config)
    if result.trace_errors:
        raise AssertionError(f"model run broke an ownership rule: {result.trace_errors[0]}")
    write_run(directory, result)


def write_run(directory, result):
    """A model run with the drain log that the testbench monitor writes. The
    model sends every group interpolated, so no group is flagged, and each
    frame begins one line before its first active beat."""
    write_model_run(directory, result)
    run = Run(directory)
    line = (run.registers["H_TOTAL"] // 4) * run.clk_out_ps / run.clk_core_ps
    groups = run.width // 4 * run.height
    events = [(cycle, f"X {cycle}\n") for cycle in run.resets]
    for index, (record, _) in enumerate(run.outputs()):
        cycle = int(record.first_de_ps / run.clk_core_ps - line)
        events.append((cycle, f"F {index} {cycle}\nE {index} {groups} 0 0\n"))
    with open(os.path.join(directory, "drain.log"), "w") as handle:
        handle.writelines(text for _, text in sorted(events))


def flag_groups(directory, frame, kind, words):
    """Adds flags of one kind (C or B) on words of a drain frame."""
    def change(lines):
        changed = []
        for line in lines:
            fields = line.split()
            if fields[:2] == ["F", str(frame)]:
                cycle = int(fields[2])
                changed.append(line)
                changed += [f"{kind} {frame} {word} {cycle + word}\n" for word in words]
                continue
            if fields[:2] == ["E", str(frame)]:
                cosited, black = int(fields[3]), int(fields[4])
                cosited += len(words) if kind == "C" else 0
                black += len(words) if kind == "B" else 0
                line = f"E {frame} {fields[2]} {cosited} {black}\n"
            changed.append(line)
        return changed
    edit_lines(os.path.join(directory, "drain.log"), change)


def set_count(directory, name, value):
    def change(lines):
        words = next(line for line in lines if line.startswith(f"count_{name} "))
        cycle = words.split()[1]
        return [line for line in lines if not line.startswith(f"count_{name} ")] + \
            [f"count_{name} {cycle} {value}\n"]
    edit_lines(os.path.join(directory, "run_info.txt"), change)


def run_checker(name, directory, *options):
    result = subprocess.run([sys.executable, os.path.join(HERE, name + ".py"),
                             "--run", directory, *options], capture_output=True, text=True)
    lines = result.stdout.strip().splitlines()
    well_formed = bool(lines) and lines[-1].endswith(" failed") and " passed, " in lines[-1]
    return result.returncode, well_formed, result.stdout


def expect(directory, name, passes, what, *options, reason=None):
    """A failure expected with a reason must also print that reason, so a
    doctored log is caught by the check it was made for."""
    code, well_formed, output = run_checker(name, directory, *options)
    outcome = "passes" if code == 0 else "fails"
    tally.check(well_formed, f"{name} on {what}: no final count line")
    if not tally.check((code == 0) == passes,
                       f"{name} {outcome} on {what}, expected {'pass' if passes else 'fail'}"):
        print(output[-2000:])
    elif reason is not None and not tally.check(reason in output,
                                                f"{name} on {what} does not report '{reason}'"):
        print(output[-2000:])


def fresh(source, target):
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(source, target)
    return target


def edit_lines(path, change):
    with open(path) as handle:
        lines = handle.readlines()
    with open(path, "w") as handle:
        handle.writelines(change(lines))


def descriptor_lines(lines):
    return [i for i, line in enumerate(lines) if not line.startswith("#")]


def interpolated_row(directory):
    run = Run(directory)
    for index, record in enumerate(run.descriptors):
        d = record.descriptor
        if d.has_a and not d.copy and record.descriptor.seq > 4:
            return index, record
    raise AssertionError("the model run has no interpolated frame")


# ============================================================================
# Faults
# ============================================================================
def set_field(line, position, value):
    words = line.split()
    words[position] = value
    return " ".join(words) + "\n"


def test_faults(work):
    clean = os.path.join(work, "clean")
    baseline(clean, pan_clip(128, 32, 6, 4, 0, seed=21))
    for name in CHECKERS:
        expect(clean, name, True, "a consistent run")

    # capture: one byte of a tile
    run_dir = fresh(clean, os.path.join(work, "byte"))
    def flip(lines):
        writes = [i for i, line in enumerate(lines) if line.startswith("W")]
        target = writes[len(writes) // 2]
        words = lines[target].split()
        words[5] = words[5][:-2] + f"{int(words[5][-2:], 16) ^ 0x10:02x}"
        lines[target] = " ".join(words) + "\n"
        return lines
    edit_lines(os.path.join(run_dir, "axi_wr.log"), flip)
    expect(run_dir, "check_capture", False, "a flipped bit in a tile")

    # capture: a write outside every buffer
    run_dir = fresh(clean, os.path.join(work, "stray"))
    def stray(lines):
        cycle = lines[len(lines) // 2].split()[1]
        return lines + [f"W {cycle} 03 00ffff0000 ffffffff {'00' * 32}\n",
                        f"B {cycle} 03 00ffff0000 0\n"]
    edit_lines(os.path.join(run_dir, "axi_wr.log"), stray)
    expect(run_dir, "check_capture", False, "a stray write")

    # capture: one burst of a frame never written
    run_dir = fresh(clean, os.path.join(work, "lost_burst"))
    def lose(lines):
        responses = [i for i, line in enumerate(lines) if line.startswith("B")]
        target = responses[len(responses) // 2]
        first = target
        while first > 0 and lines[first - 1].startswith("W") and target - first < 20:
            first -= 1
        return lines[:first] + lines[target + 1:]
    edit_lines(os.path.join(run_dir, "axi_wr.log"), lose)
    expect(run_dir, "check_capture", False, "a burst missing from a capture")

    # phase: wrong k on an interpolated frame
    index, record = interpolated_row(clean)
    run_dir = fresh(clean, os.path.join(work, "k"))
    def wrong_k(lines):
        row = descriptor_lines(lines)[index]
        flags = int(lines[row].split()[3], 16) ^ (1 << 8)
        lines[row] = set_field(lines[row], 3, f"{flags:x}")
        return lines
    edit_lines(os.path.join(run_dir, "desc.log"), wrong_k)
    expect(run_dir, "check_phase", False, "k off by one")
    expect(run_dir, "check_pixels", False, "k off by one")

    # phase: T off by one
    run_dir = fresh(clean, os.path.join(work, "t"))
    def wrong_t(lines):
        row = descriptor_lines(lines)[index]
        words = lines[row].split()
        lines[row] = set_field(lines[row], 7, f"{int(words[7], 16) + 1:x}")
        return lines
    edit_lines(os.path.join(run_dir, "desc.log"), wrong_t)
    expect(run_dir, "check_phase", False, "T off by one")

    # phase: num disagrees with T - t_A
    run_dir = fresh(clean, os.path.join(work, "num"))
    def wrong_num(lines):
        row = descriptor_lines(lines)[index]
        words = lines[row].split()
        lines[row] = set_field(lines[row], 10, f"{int(words[10], 16) + 1:x}")
        return lines
    edit_lines(os.path.join(run_dir, "desc.log"), wrong_num)
    expect(run_dir, "check_phase", False, "num off by one")

    # phase: a self-consistent descriptor with an older pair than the rule gives
    run_dir = fresh(clean, os.path.join(work, "older_pair"))
    records = Run(clean).descriptors
    later = next(r for r in records if r.descriptor.seq > 6 and r.descriptor.has_b
                 and not r.descriptor.copy
                 and any(o.descriptor.has_b and o.descriptor.frame_b == r.descriptor.frame_a
                         for o in records))
    older = next(o.descriptor for o in records
                 if o.descriptor.has_b and o.descriptor.frame_b == later.descriptor.frame_a)
    d = replace(later.descriptor, frame_a=older.frame_a, buffer_a=older.buffer_a,
                t_a=older.t_a, frame_b=older.frame_b, buffer_b=older.buffer_b, t_b=older.t_b)
    d.num = wrap_time(d.t - d.t_a)
    d.den = wrap_time(d.t_b - d.t_a)
    q = quantize(d.num, d.den, 8)
    d.k, d.copy = q * 2 % 16, q in (0, 8)
    row_index = records.index(later)
    def older_pair(lines):
        row = descriptor_lines(lines)[row_index]
        words = lines[row].split()[:2] + [f"{w:x}" for w in (
            d.seq, d.flags_word(), d.frames_word(), d.start, d.length, d.t, d.t_a, d.t_b,
            d.num, d.den)]
        lines[row] = " ".join(words) + "\n"
        return lines
    edit_lines(os.path.join(run_dir, "desc.log"), older_pair)
    expect(run_dir, "check_phase", False, "an older pair than the newest frame before T")

    # phase: a descriptor the poller missed
    run_dir = fresh(clean, os.path.join(work, "missed"))
    edit_lines(os.path.join(run_dir, "desc.log"),
               lambda lines: [line for i, line in enumerate(lines)
                              if i != descriptor_lines(lines)[index]])
    expect(run_dir, "check_phase", False, "a missing descriptor")

    # pixels: one luma sample
    run_dir = fresh(clean, os.path.join(work, "pixel"))
    path = os.path.join(run_dir, "out_frames.yuv")
    frames = read_clip(path, 128, 32)
    frames[index].luma[17, 93] ^= 1
    write_clip(path, frames)
    expect(run_dir, "check_pixels", False, "one wrong luma sample")

    # pixels: one group of co-sited A pixels, accepted only when it is flagged
    # and counted. Group 10 of line 9 is word 42 of the 32 groups per line.
    run_dir = fresh(clean, os.path.join(work, "underflow"))
    path = os.path.join(run_dir, "out_frames.yuv")
    frames = read_clip(path, 128, 32)
    clip = read_clip(os.path.join(run_dir, "clip.yuv"), 128, 32)
    a_frame = clip[record.descriptor.frame_a % len(clip)]
    word = 9 * 32 + 10
    frames[index].luma[9, 40:44] = a_frame.luma[9, 40:44]
    frames[index].chroma[9, 40:44] = a_frame.chroma[9, 40:44]
    write_clip(path, frames)
    if tally.check(not np.array_equal(frames[index].luma[9, 40:44],
                                      read_clip(os.path.join(clean, "out_frames.yuv"),
                                                128, 32)[index].luma[9, 40:44]),
                   "co-sited group equals the interpolated one"):
        expect(run_dir, "check_pixels", False, "a co-sited group that was not flagged")
        set_count(run_dir, "UNDERFLOW", 1)
        expect(run_dir, "check_pixels", False, "a co-sited group counted but not flagged")
        flag_groups(run_dir, index, "C", [word])
        expect(run_dir, "check_pixels", True, "a co-sited group flagged and counted once")
        set_count(run_dir, "UNDERFLOW", 2)
        expect(run_dir, "check_pixels", False, "UNDERFLOW one above the flagged groups")
        set_count(run_dir, "UNDERFLOW", 0)
        expect(run_dir, "check_pixels", False, "UNDERFLOW one below the flagged groups")
        set_count(run_dir, "UNDERFLOW", 1)
        set_count(run_dir, "HARD_UNDERFLOW", 1)
        expect(run_dir, "check_pixels", False, "HARD_UNDERFLOW one above the flagged groups")
        set_count(run_dir, "HARD_UNDERFLOW", 0)

        # a flag on a group that equals the model and not co-sited A
        run_dir = fresh(os.path.join(work, "underflow"), os.path.join(work, "underflow_moved"))
        model = read_clip(os.path.join(clean, "out_frames.yuv"), 128, 32)[index]
        moved = next(n for n in range(32 * 32) if not np.array_equal(
            model.luma[n // 32, 4 * (n % 32):4 * (n % 32) + 4],
            a_frame.luma[n // 32, 4 * (n % 32):4 * (n % 32) + 4]) and n != word)
        flag_groups(run_dir, index, "C", [moved])
        set_count(run_dir, "UNDERFLOW", 2)
        expect(run_dir, "check_pixels", False, "a flagged group that equals the model and "
                                               "not co-sited A")

        # the monitor log must be there and whole
        run_dir = fresh(os.path.join(work, "underflow"), os.path.join(work, "underflow_nolog"))
        os.remove(os.path.join(run_dir, "drain.log"))
        expect(run_dir, "check_pixels", False, "a run without drain.log")
        run_dir = fresh(os.path.join(work, "underflow"), os.path.join(work, "underflow_cut"))
        edit_lines(os.path.join(run_dir, "drain.log"),
                   lambda lines: [line for line in lines if not line.startswith("E ")])
        expect(run_dir, "check_pixels", False, "a drain log without frame ends")
        run_dir = fresh(os.path.join(work, "underflow"), os.path.join(work, "underflow_stray"))
        edit_lines(os.path.join(run_dir, "drain.log"),
                   lambda lines: lines + ["U 100 1 0 0\n"])
        expect(run_dir, "check_pixels", False, "a counter pulse that no word explains")

        # the counters must be logged, and read outside every frame's drain
        run_dir = fresh(os.path.join(work, "underflow"), os.path.join(work, "underflow_lost"))
        edit_lines(os.path.join(run_dir, "run_info.txt"),
                   lambda lines: [line for line in lines if not line.startswith("count_")])
        expect(run_dir, "check_pixels", False, "counters that were not logged")
        for name in ("UNDERFLOW", "HARD_UNDERFLOW"):
            run_dir = fresh(os.path.join(work, "underflow"),
                            os.path.join(work, f"underflow_lost_{name.lower()}"))
            edit_lines(os.path.join(run_dir, "run_info.txt"),
                       lambda lines: [line for line in lines
                                      if not line.startswith(f"count_{name} ")])
            expect(run_dir, "check_pixels", False, f"{name} alone not logged")
            run_dir = fresh(os.path.join(work, "underflow"),
                            os.path.join(work, f"underflow_short_{name.lower()}"))
            edit_lines(os.path.join(run_dir, "run_info.txt"),
                       lambda lines: [" ".join(line.split()[:2]) + "\n"
                                      if line.startswith(f"count_{name} ") else line
                                      for line in lines])
            expect(run_dir, "check_pixels", False, f"{name} logged without its value")
        run_dir = fresh(os.path.join(work, "underflow"), os.path.join(work, "underflow_mid"))
        run = Run(run_dir)
        middle = int(run.outputs()[index][0].first_de_ps / run.clk_core_ps) + 10
        def move(lines):
            return [(" ".join([line.split()[0], str(middle), line.split()[2]]) + "\n")
                    if line.startswith("count_") else line for line in lines]
        edit_lines(os.path.join(run_dir, "run_info.txt"), move)
        expect(run_dir, "check_pixels", False, "counters read in the middle of a frame")

    # pixels: a black group, accepted only with --allow-black and when flagged
    # and counted
    run_dir = fresh(clean, os.path.join(work, "black"))
    path = os.path.join(run_dir, "out_frames.yuv")
    frames = read_clip(path, 128, 32)
    frames[index].luma[9, 40:44] = 64
    frames[index].chroma[9, 40:44] = 512
    write_clip(path, frames)
    set_count(run_dir, "HARD_UNDERFLOW", 1)
    expect(run_dir, "check_pixels", False, "a counted black group that was not flagged",
           "--allow-black")
    flag_groups(run_dir, index, "B", [9 * 32 + 10])
    expect(run_dir, "check_pixels", False, "a flagged black group without --allow-black")
    expect(run_dir, "check_pixels", True, "a flagged black group with --allow-black",
           "--allow-black")
    set_count(run_dir, "HARD_UNDERFLOW", 0)
    expect(run_dir, "check_pixels", False, "HARD_UNDERFLOW one below the flagged groups",
           "--allow-black")

    # pixels: a frame given up shows black and counts every group
    run_dir = fresh(clean, os.path.join(work, "given_up"))
    path = os.path.join(run_dir, "out_frames.yuv")
    frames = read_clip(path, 128, 32)
    frames[index].luma[:] = 64
    frames[index].chroma[:] = 512
    write_clip(path, frames)
    def give_up(lines):
        changed = []
        for line in lines:
            fields = line.split()
            if fields[:2] == ["F", str(index)]:
                cycle = int(fields[2])
                line = f"G {index} {cycle} {cycle + 146} 1024\n"
            elif fields[:2] == ["E", str(index)]:
                continue
            changed.append(line)
        return changed
    edit_lines(os.path.join(run_dir, "drain.log"), give_up)
    set_count(run_dir, "HARD_UNDERFLOW", 1024)
    expect(run_dir, "check_pixels", True, "a frame given up with --allow-black",
           "--allow-black")
    set_count(run_dir, "HARD_UNDERFLOW", 1023)
    expect(run_dir, "check_pixels", False, "a frame given up and one group short",
           "--allow-black")

    # ownership: a write into buffer A while the frame is in flight
    run_dir = fresh(clean, os.path.join(work, "overwrite"))
    run = Run(clean)
    d = record.descriptor
    address = run.layout.tile_address(d.buffer_a, 1, 1)
    cycle = record.cycle + 300
    def overwrite(lines):
        extra = [f"W {cycle} 05 {address + 32 * beat:010x} ffffffff {'00' * 32}\n"
                 for beat in range(20)]
        extra.append(f"B {cycle} 05 {address:010x} 0\n")
        later = next(i for i, line in enumerate(lines) if int(line.split()[1]) > cycle)
        return lines[:later] + extra + lines[later:]
    edit_lines(os.path.join(run_dir, "axi_wr.log"), overwrite)
    expect(run_dir, "check_ownership", False, "a write into a named buffer")
    expect(run_dir, "check_capture", False, "a write into a named buffer")

    # ownership: a read of a buffer that no frame names
    run_dir = fresh(clean, os.path.join(work, "read"))
    named = {r.descriptor.buffer_a for r in run.descriptors if r.descriptor.has_a}
    named |= {r.descriptor.buffer_b for r in run.descriptors if r.descriptor.has_b}
    unused = next(b for b in range(run.layout.num_buffers) if b not in named) \
        if len(named) < run.layout.num_buffers else None
    read_address = (run.layout.tile_address(unused, 0, 0) if unused is not None
                    else 0xFFFF0000)
    edit_lines(os.path.join(run_dir, "axi_rd.log"),
               lambda lines: lines + [f"R {cycle} 01 {read_address:010x} 0 1 {'00' * 32}\n"])
    expect(run_dir, "check_ownership", False, "a read of an unnamed buffer")

    # every checker fails when a log is missing
    run_dir = fresh(clean, os.path.join(work, "no_desc"))
    os.remove(os.path.join(run_dir, "desc.log"))
    for name in CHECKERS:
        expect(run_dir, name, False, "a run without desc.log")
    run_dir = fresh(clean, os.path.join(work, "empty_writes"))
    open(os.path.join(run_dir, "axi_wr.log"), "w").close()
    expect(run_dir, "check_capture", False, "an empty write log")


# ============================================================================
# Frames held by their reads
# ============================================================================
def drop_drain_frame(directory, frame):
    """Takes a frame out of the drain log, as one that retired without
    starting, and numbers the frames after it down by one."""
    def change(lines):
        changed = []
        for line in lines:
            fields = line.split()
            if fields and fields[0] in "FCBEG":
                number = int(fields[1])
                if number == frame:
                    continue
                if number > frame:
                    line = " ".join([fields[0], str(number - 1)] + fields[2:]) + "\n"
            changed.append(line)
        return changed
    edit_lines(os.path.join(directory, "drain.log"), change)


def add_info(directory, *entries):
    edit_lines(os.path.join(directory, "run_info.txt"),
               lambda lines: lines + [f"{entry}\n" for entry in entries])


def test_held_frames(work):
    clean = os.path.join(work, "held_clean")
    baseline(clean, pan_clip(128, 32, 6, 4, 0, seed=21))
    expect(clean, "check_pixels", True, "a consistent run", "--black-from-panel")
    expect(clean, "check_ownership", True, "a consistent run")
    index, record = interpolated_row(clean)

    # pixels: a frame with A that retires without starting sends no word, is
    # shown black and must be counted all the same
    run_dir = fresh(clean, os.path.join(work, "unstarted"))
    path = os.path.join(run_dir, "out_frames.yuv")
    frames = read_clip(path, 128, 32)
    frames[index].luma[:] = 64
    frames[index].chroma[:] = 512
    write_clip(path, frames)
    drop_drain_frame(run_dir, index)
    set_count(run_dir, "HARD_UNDERFLOW", 1024)
    expect(run_dir, "check_pixels", True, "an unstarted frame with A, black and counted",
           "--black-from-panel")
    expect(run_dir, "check_pixels", False, "an unstarted frame without --black-from-panel",
           reason="the drain began no frame")
    set_count(run_dir, "HARD_UNDERFLOW", 0)
    expect(run_dir, "check_pixels", False, "an unstarted frame with A, black and not counted",
           "--black-from-panel", reason="1024 black groups were shown")
    set_count(run_dir, "HARD_UNDERFLOW", 1023)
    expect(run_dir, "check_pixels", False, "an unstarted frame counted one group short",
           "--black-from-panel", reason="1024 black groups were shown")
    run_dir = fresh(os.path.join(work, "unstarted"), os.path.join(work, "unstarted_half"))
    path = os.path.join(run_dir, "out_frames.yuv")
    frames[index].luma[16:] = read_clip(os.path.join(clean, "out_frames.yuv"),
                                        128, 32)[index].luma[16:]
    write_clip(path, frames)
    set_count(run_dir, "HARD_UNDERFLOW", 512)
    expect(run_dir, "check_pixels", False, "an unstarted frame shown half black",
           "--black-from-panel", reason="the drain began no frame")

    # pixels: HARD_UNDERFLOW after every raster frame follows the black
    # groups shown, counted once the unstarted frame can have retired
    run_dir = fresh(os.path.join(work, "unstarted"), os.path.join(work, "unstarted_deltas"))
    set_count(run_dir, "HARD_UNDERFLOW", 1024)
    run = Run(run_dir)
    line = run.longest_line_cycles()
    def snapshots(value_of):
        lines = ["# desc_seq phase first_cycle last_cycle FRC_EV_HARD_UNDERFLOW\n"]
        for position, (shown, _) in enumerate(run.outputs()):
            first = int(shown.first_de_ps // run.clk_core_ps + run.height * line + 20)
            lines.append(f"{position} end {first} {first + 60} {value_of(position, first)}\n")
        with open(os.path.join(run_dir, "active_stats.log"), "w") as handle:
            handle.writelines(lines)
    snapshots(lambda position, first: 1024 if position > index else 0)
    expect(run_dir, "check_pixels", True, "HARD_UNDERFLOW rising after an unstarted frame",
           "--black-from-panel")
    snapshots(lambda position, first: 1024 if position >= index - 1 else 0)
    expect(run_dir, "check_pixels", False, "HARD_UNDERFLOW rising before the frame is shown",
           "--black-from-panel", reason="HARD_UNDERFLOW read 1024")
    snapshots(lambda position, first: 1024 if position > index + 4 else 0)
    expect(run_dir, "check_pixels", False, "HARD_UNDERFLOW rising frames after the unstarted "
                                           "frame can have retired",
           "--black-from-panel", reason="HARD_UNDERFLOW read 0")
    edit_lines(os.path.join(run_dir, "active_stats.log"),
               lambda lines: lines[:-1] + [" ".join(lines[-1].split()[:4]) + "\n"])
    expect(run_dir, "check_pixels", False, "an active_stats.log line without its count",
           "--black-from-panel", reason="cannot be parsed")
    # ownership: a read of a buffer after the frames naming it have retired,
    # accepted only while reads were held up to shortly before it
    run = Run(clean)
    by_seq = {row.descriptor.seq: row for row in run.descriptors}
    buffer = record.descriptor.buffer_a
    def names(seq):
        d = by_seq[seq].descriptor
        return d.has_a and (d.buffer_a == buffer or d.has_b and d.buffer_b == buffer)
    last = record.descriptor.seq
    while names(last + 1):
        last += 1
    later = next(seq for seq in sorted(by_seq) if seq > last and names(seq))
    free_from = by_seq[last + 1].cycle + 3000
    free_to = by_seq[later - 1].cycle - 1000
    if tally.check(free_from < free_to, f"buffer {buffer} is named again too soon for the "
                                        f"held read test"):
        cycle = (free_from + free_to) // 2
        address = run.layout.tile_address(buffer, 0, 0)
        run_dir = fresh(clean, os.path.join(work, "held_read"))
        edit_lines(os.path.join(run_dir, "axi_rd.log"),
                   lambda lines: lines + [f"R {cycle} 01 {address:010x} 0 1 {'00' * 32}\n"])
        expect(run_dir, "check_ownership", False, "a read after the frames naming its buffer",
               reason="that no frame in flight names")
        held = fresh(run_dir, os.path.join(work, "held_read_stop"))
        add_info(held, f"stop_set {by_seq[last].cycle}", f"stop_cleared {cycle - 500}")
        expect(held, "check_ownership", True, "a read let go by clearing CTRL.STOP")
        held = fresh(run_dir, os.path.join(work, "held_read_memory"))
        add_info(held, f"read_hold {by_seq[last].cycle} {cycle - 500 - by_seq[last].cycle} 0")
        expect(held, "check_ownership", True, "a read held by the memory")
        held = fresh(run_dir, os.path.join(work, "held_read_early"))
        add_info(held, f"stop_set {by_seq[last].cycle}", f"stop_cleared {free_from - 2000}")
        expect(held, "check_ownership", False, "a read long after CTRL.STOP was cleared",
               reason="that no frame in flight names")


def blacken_group(directory, position):
    """Shows group 0 of line 0 of a raster frame black."""
    path = os.path.join(directory, "out_frames.yuv")
    frames = read_clip(path, 128, 32)
    frames[position].luma[0, 0:4] = 64
    frames[position].chroma[0, 0:4] = 512
    write_clip(path, frames)


def shown_position(run, seq):
    """Raster frame that shows an output frame, and its first active cycle."""
    timeline = Timeline(run, build_sessions(run)[0])
    for position, (record, _) in enumerate(run.outputs()):
        cycle = int(record.first_de_ps // run.clk_core_ps)
        if find_frame(run, timeline, cycle) == (0, seq):
            return position, cycle
    raise AssertionError(f"no raster frame shows output frame {seq}")


def drop_captures(directory, from_cycle):
    """Removes every capture burst from a core cycle on."""
    def change(lines):
        return [line for line in lines
                if line.split()[0] not in "WB" or int(line.split()[1]) < from_cycle
                or int(line.split()[2], 16) >> 4 == 1]
    edit_lines(os.path.join(directory, "axi_wr.log"), change)


def test_held_checks(work):
    clean = os.path.join(work, "holds_clean")
    baseline(clean, pan_clip(128, 32, 6, 4, 0, seed=21))
    run = Run(clean)
    index, record = interpolated_row(clean)
    by_seq = {row.descriptor.seq: row for row in run.descriptors}

    # ownership: capture takes a buffer that a held frame still names, after
    # the next frame start
    buffer = record.descriptor.buffer_a
    last = record.descriptor.seq
    while by_seq[last + 1].descriptor.buffer_a == buffer:
        last += 1
    sessions, _ = build_sessions(run)
    taken = min(session.first_cycle for session in sessions
                if session.buffer == buffer and session.first_cycle > by_seq[last].cycle)
    if tally.check(by_seq[last + 1].cycle + 500 < taken,
                   f"buffer {buffer} is taken again too soon for the held write test"):
        position, shown = shown_position(run, last)
        begin = min(shown, by_seq[last].cycle) - 200
        expect(clean, "check_ownership", True, "a buffer taken after the frames naming it")
        held = fresh(clean, os.path.join(work, "held_write"))
        add_info(held, f"read_hold {begin} {taken + 1000 - begin} 0")
        blacken_group(held, position)
        expect(held, "check_ownership", False, "a buffer taken while a frame naming it is "
                                               "held by a read hold",
               reason=f"buffer {buffer} written at cycle {taken} while the frame names it")
        held = fresh(clean, os.path.join(work, "held_write_stop"))
        add_info(held, f"stop_set {begin}", f"stop_cleared {taken + 1000}")
        blacken_group(held, position)
        expect(held, "check_ownership", False, "a buffer taken while a frame naming it is "
                                               "held by CTRL.STOP",
               reason=f"buffer {buffer} written at cycle {taken} while the frame names it")
        held = fresh(clean, os.path.join(work, "held_write_shown"))
        add_info(held, f"read_hold {begin} {taken + 1000 - begin} 0")
        expect(held, "check_ownership", True, "a buffer taken during a read hold, the frame "
                                              "naming it shown whole")
        held = fresh(clean, os.path.join(work, "held_write_after"))
        add_info(held, f"read_hold {begin} {by_seq[last + 1].cycle + 500 - begin} 0")
        blacken_group(held, position)
        expect(held, "check_ownership", True, "a buffer taken after the read hold of a frame "
                                              "shown black")

    # capture: the last source frames, captured and never named, dropped
    # after or during a read hold
    sessions, _ = build_sessions(Run(clean))
    named = max(r.descriptor.frame_a for r in Run(clean).descriptors if r.descriptor.has_a)
    dropped = [session for session in sessions if session.source > named + 1]
    if tally.check(len(dropped) >= 2, "the model run names its last captures"):
        first = min(session.first_cycle for session in dropped)
        source = min(session.source for session in dropped)
        sof = Run(clean).sources[source].sof_core
        run_dir = fresh(clean, os.path.join(work, "held_drops"))
        drop_captures(run_dir, first - 100)
        early = fresh(run_dir, os.path.join(work, "held_drops_early"))
        add_info(early, "read_hold 1000 3000 0")
        expect(early, "check_capture", False, "frames dropped long after a read hold",
               reason=f"intact source frame {source} was not captured")
        expect(early, "check_capture", False, "frames dropped long after a read hold",
               "--allow-held-drops", reason=f"intact source frame {source} was not captured")
        late = fresh(run_dir, os.path.join(work, "held_drops_late"))
        add_info(late, f"read_hold {sof - 2000} 3000 0")
        expect(late, "check_capture", False, "frames dropped during a read hold",
               reason=f"intact source frame {source} was not captured")
        expect(late, "check_capture", True, "frames dropped during a read hold",
               "--allow-held-drops", reason="not captured while held frames")
        expect(clean, "check_capture", False, "a run without a held read", "--allow-held-drops",
               reason="no read was held")

    # capture: a start of frame that finds CTRL.STOP set gets no frame number
    records = Run(clean).descriptors
    named = sorted({r.descriptor.frame_a for r in records if r.descriptor.has_a})
    skipped = named[len(named) // 2]
    def renumber(lines):
        changed = []
        for line in lines:
            words = line.split()
            if line.startswith("#"):
                changed.append(line)
                continue
            flags, frames = int(words[3], 16), int(words[4], 16)
            low, high = frames & 0xFFFF, frames >> 16
            low += flags & 1 and low >= skipped
            high += flags >> 1 & 1 and high >= skipped
            words[4] = f"{high << 16 | low:08x}"
            changed.append(" ".join(words) + "\n")
        return changed
    run_dir = fresh(clean, os.path.join(work, "stop_numbers"))
    edit_lines(os.path.join(run_dir, "desc.log"), renumber)
    expect(run_dir, "check_capture", False, "frame numbers that skip a source frame",
           reason="frame numbers do not follow the source frames")
    sof = Run(clean).sources[skipped].sof_core
    stopped = fresh(run_dir, os.path.join(work, "stop_numbers_ignored"))
    add_info(stopped, f"stop_set {sof - 20}", f"stop_cleared {sof + 100}")
    expect(stopped, "check_capture", True, "a frame number skipped at a start of frame just "
                                           "after CTRL.STOP was set")
    stopped = fresh(run_dir, os.path.join(work, "stop_numbers_late"))
    add_info(stopped, f"stop_set {sof + 1000}", f"stop_cleared {sof + 2000}")
    expect(stopped, "check_capture", False, "a frame number skipped with CTRL.STOP set after "
                                            "every start of frame",
           reason="frame numbers do not follow the source frames")

    # phase: after a hold, A follows the source frames due to be listed
    run_dir = fresh(clean, os.path.join(work, "held_phase"))
    add_info(run_dir, "read_hold 1000 2000 0")
    code, _, output = run_checker("check_phase", run_dir)
    followed = [line for line in output.splitlines() if "after the held reads followed" in line]
    tally.check(code == 0 and followed and not followed[0].split()[1] == "0",
                f"check_phase follows no frame after an early read hold: {followed}")
    records = Run(run_dir).descriptors
    row = next(i for i, r in enumerate(records) if r.descriptor.seq > 12 and r.descriptor.has_a
               and records[i - 2].descriptor.has_a
               and records[i - 2].descriptor.frame_a != r.descriptor.frame_a)
    older = records[row - 2].descriptor
    d = replace(records[row].descriptor, frame_a=older.frame_a, buffer_a=older.buffer_a,
                t_a=older.t_a)
    d.num = wrap_time(d.t - d.t_a)
    def older_a(lines):
        target = descriptor_lines(lines)[row]
        words = lines[target].split()[:2] + [f"{w:x}" for w in (
            d.seq, d.flags_word(), d.frames_word(), d.start, d.length, d.t, d.t_a, d.t_b,
            d.num, d.den)]
        lines[target] = " ".join(words) + "\n"
        return lines
    edit_lines(os.path.join(run_dir, "desc.log"), older_a)
    expect(run_dir, "check_phase", False, "A older than a frame due after a read hold",
           reason="was due to be listed")


def field_write_lines(lines):
    return [i for i, line in enumerate(lines)
            if line.startswith("W") and int(line.split()[2], 16) >> 4 == 1]


def test_fields(work):
    clean = os.path.join(work, "fields")
    baseline(clean, pan_clip(128, 32, 6, 4, 2, seed=23))
    expect(clean, "check_fields", True, "a consistent run with vector fields")

    # one vector of a final field
    run_dir = fresh(clean, os.path.join(work, "field_word"))
    def flip(lines):
        target = field_write_lines(lines)[-3]
        words = lines[target].split()
        data = bytearray(bytes.fromhex(words[5])[::-1])
        data[0] ^= 0x01
        words[5] = bytes(data[::-1]).hex()
        lines[target] = " ".join(words) + "\n"
        return lines
    edit_lines(os.path.join(run_dir, "axi_wr.log"), flip)
    expect(run_dir, "check_fields", False, "a wrong vector in a field")

    # a missing row
    run_dir = fresh(clean, os.path.join(work, "field_row"))
    def lose(lines):
        target = field_write_lines(lines)[-1]
        address = lines[target].split()[3]
        return [line for line in lines if not (line.split()[3] == address
                                               and line.startswith(("W", "B"))
                                               and int(line.split()[2], 16) >> 4 == 1)]
    edit_lines(os.path.join(run_dir, "axi_wr.log"), lose)
    expect(run_dir, "check_fields", False, "a field row never written")

    # a row written over the field that the frame being shown reads
    layout = FieldLayout(Run(clean).registers, 128, 32)
    run_dir = fresh(clean, os.path.join(work, "field_current"))
    def overwrite(lines):
        finals = [i for i in field_write_lines(lines)
                  if layout.locate(int(lines[i].split()[3], 16))[0]]
        target = finals[len(finals) // 2]
        slot, row = layout.locate(int(lines[target].split()[3], 16))
        ident = lines[target].split()[2]
        answer = next(i for i in range(target, len(lines))
                      if lines[i].startswith("B") and lines[i].split()[2] == ident)
        address = layout.slot_base(3 - slot) + 1024 * row
        beats = [i for i in range(target, answer)
                 if lines[i].startswith("W") and lines[i].split()[2] == ident]
        moved = [set_field(lines[i], 3, f"{address + 32 * beat:010x}")
                 for beat, i in enumerate(beats)]
        moved.append(set_field(lines[answer], 3, f"{address:010x}"))
        return lines[:answer + 1] + moved + lines[answer + 1:]
    edit_lines(os.path.join(run_dir, "axi_wr.log"), overwrite)
    expect(run_dir, "check_fields", False, "a field row written over the current field",
           reason="reads while it is shown")

    # the last interpolated frame shown late, its field never written
    run = Run(clean)
    expect(clean, "check_fields", True, "a run without a late field", "--none-late")
    rows = descriptor_lines(open(os.path.join(clean, "desc.log")).readlines())
    last = max(i for i, record in enumerate(run.descriptors)
               if record.descriptor.has_b and not record.descriptor.copy)
    begin, end = run.descriptors[last - 1].cycle - 50, run.descriptors[last].cycle
    run_dir = fresh(clean, os.path.join(work, "field_late"))
    def late(lines):
        row = rows[last]
        lines[row] = set_field(lines[row], 3, f"{int(lines[row].split()[3], 16) | 1 << 4:x}")
        return lines
    edit_lines(os.path.join(run_dir, "desc.log"), late)
    edit_lines(os.path.join(run_dir, "axi_wr.log"),
               lambda lines: [line for line in lines if not (
                   line.startswith(("W", "B")) and int(line.split()[2], 16) >> 4 == 1
                   and begin <= int(line.split()[1]) <= end)])
    expect(run_dir, "check_fields", True, "an estimator-late frame whose field was not written")
    expect(run_dir, "check_fields", False, "an estimator-late frame where none may be late",
           "--none-late")

    # an interpolated frame must show motion, not zero vectors
    run = Run(clean)
    tally.check(any(r.descriptor.has_a and not r.descriptor.copy for r in run.descriptors),
                "the field run has no interpolated frame")


def test_film(work):
    """3:2 film through the cadence detector: repeats are never listed and
    the film times of position 3 lie between two starts of frame."""
    clean = os.path.join(work, "film")
    settings = dict(SEQ_LATENCY=20000, SEQ_CTRL=3, H_TOTAL=160, V_TOTAL=40, NUM_BUF=8,
                    CTRL=0x9, CAD_CTRL=1, CAD_THRESH=64)
    config = PipelineConfig(clip=film_clip(128, 32, 30, 2, 1, 31, 32),
                            registers=array_registers(128, 32, **settings),
                            source_frames=30, output_frames=44, in_htotal=40, in_vtotal=42)
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"film run: {result.trace_errors[:1]}")
    write_run(clean, result)
    for name in CHECKERS:
        expect(clean, name, True, "a 3:2 film run")
    run = Run(clean)
    named = {r.descriptor.frame_a for r in run.descriptors if r.descriptor.has_a}
    tally.check(len(named) >= 6, f"the film run names only {len(named)} frames")

    # the film time of a frame moved to its own start of frame
    run_dir = fresh(clean, os.path.join(work, "film_time"))
    stamps = {}
    for record in run.descriptors:
        d = record.descriptor
        if d.has_a:
            stamps[d.frame_a] = d.t_a
    frames = sorted(stamps)
    gaps = [stamps[b] - stamps[a] for a, b in zip(frames, frames[1:])]
    short = min(range(len(gaps)), key=lambda i: gaps[i])
    target = frames[short + 1]
    def move(lines):
        for row in descriptor_lines(lines):
            words = lines[row].split()
            if int(words[4], 16) & 0xFFFF == target and int(words[3], 16) & 1:
                lines[row] = set_field(lines[row], 8, f"{stamps[target] + 500:x}")
        return lines
    edit_lines(os.path.join(run_dir, "desc.log"), move)
    expect(run_dir, "check_phase", False, "a film time that is not the midpoint")

    # CTRL.FILM cleared in mid-run is refused, not judged with the detector on
    run_dir = fresh(clean, os.path.join(work, "film_cleared"))
    cycle = run.descriptors[len(run.descriptors) // 2].cycle
    edit_lines(os.path.join(run_dir, "run_info.txt"),
               lambda lines: lines + [f"reg_write {cycle} CTRL 00000001\n"])
    for name in CHECKERS:
        expect(run_dir, name, False, "a film run with CTRL.FILM cleared in mid-run",
               reason="CTRL.FILM was changed")


def test_scene_cuts(work):
    clean = os.path.join(work, "cuts")
    clip = flat_clip(128, 32, 3, 100, 500, 520) + noise_clip(128, 32, 1, seed=5) \
        + flat_clip(128, 32, 2, 300, 510, 490)
    baseline(clean, clip, CUT_THRESH=20000)
    run = Run(clean)
    cuts = [i for i, r in enumerate(run.descriptors) if r.descriptor.scene_cut]
    tally.check(len(cuts) >= 2, f"the cut run shows {len(cuts)} scene cuts")
    for name in CHECKERS:
        expect(clean, name, True, "a run with scene cuts")
    if cuts:
        run_dir = fresh(clean, os.path.join(work, "cut_flag"))
        def clear_cut(lines):
            row = descriptor_lines(lines)[cuts[-1]]
            flags = int(lines[row].split()[3], 16) & ~(1 << 5)
            lines[row] = set_field(lines[row], 3, f"{flags:x}")
            return lines
        edit_lines(os.path.join(run_dir, "desc.log"), clear_cut)
        expect(run_dir, "check_phase", False, "a scene cut not flagged")


def test_rough_timing(work):
    """Random delays inside the bounds the checkers assume, two source frames
    before enable and one frame cut short."""
    for seed in (1, 2, 3):
        directory = os.path.join(work, f"rough{seed}")
        baseline(directory, pan_clip(128, 32, 7, -2, 1, seed=seed), timing=seed)
        run = Run(directory)
        kinds = [r.descriptor for r in run.descriptors]
        tally.check(any(d.has_a and not d.copy for d in kinds),
                    f"rough run {seed} has no interpolated frame")
        for name in CHECKERS:
            expect(directory, name, True, f"rough run {seed}")


def test_core_reset(work):
    """A core reset in mid-run starts a second epoch with its own frame
    numbers, timebase and output frames."""
    directory = os.path.join(work, "core_reset")
    settings = dict(SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=6)
    config = PipelineConfig(clip=pan_clip(128, 32, 5, 2, 0, seed=9),
                            registers=array_registers(128, 32, **settings),
                            source_frames=26, output_frames=20, in_htotal=40, in_vtotal=42,
                            timing_seed=4, core_reset=(52000, 52100, 60000, 22))
    result = run_pipeline(config)
    tally.check(not result.trace_errors and len(result.resets) == 1,
                f"core reset run: {result.trace_errors[:1]}")
    write_run(directory, result)
    run = Run(directory)
    epochs = run.epochs()
    tally.check(len(epochs) == 2 and all(any(r.descriptor.has_a and not r.descriptor.copy
                                             for r in records.values())
                                         for records in epochs.values()),
                "core reset run does not interpolate in both epochs")
    for name in CHECKERS:
        expect(directory, name, True, "a run with a core reset")


def test_shadow(work):
    """Schedule registers written in mid-frame, in the copy cycle and the
    cycle after it, and under CTRL.HOLD. Each fault moves one logged write
    so that the checker expects the copy at another frame start."""
    directory = os.path.join(work, "shadow")
    settings = dict(SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=6)
    config = PipelineConfig(clip=pan_clip(128, 32, 6, 4, 0, seed=31),
                            registers=array_registers(128, 32, **settings),
                            source_frames=16, output_frames=26, in_htotal=40, in_vtotal=42)
    probe = Pipeline(config)
    half = int(config.out_frame_cycles() / 2)

    # A write logged at start_cycle(n) + 1 completed in the copy cycle of S(n)
    def mid(seq):
        return probe.start_cycle(seq) - half

    def exact(seq):
        return probe.start_cycle(seq) + 1

    enable, hold = 0x1, 0x5
    config.register_writes = (
        (mid(6), "SEQ_CTRL", 3),
        (mid(6), "SEQ_LATENCY", 13500),
        (exact(8), "SEQ_LATENCY", 12400),
        (exact(10) + 1, "SEQ_LATENCY", 11800),
        (mid(12), "CTRL", hold),
        (mid(12), "SEQ_CTRL", 1),
        (mid(13), "SEQ_LATENCY", 12900),
        (exact(15), "CTRL", enable),
        (mid(17), "SEQ_LATENCY", 12300),
        (exact(17), "CTRL", hold),
        (exact(18) + 1, "CTRL", enable),
    )
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"shadow run: {result.trace_errors[:1]}")
    write_run(directory, result)
    for name in CHECKERS:
        expect(directory, name, True, "a run with shadowed writes", *(
            ("--boundary", "1", "--slips", "2") if name == "check_phase" else ()))

    def moved(label, index, cycle):
        run_dir = fresh(directory, os.path.join(work, "shadow_" + label))
        def change(lines):
            rows = [i for i, line in enumerate(lines) if line.startswith("reg_write")]
            words = lines[rows[index]].split()
            if cycle is None:
                del lines[rows[index]]
            else:
                lines[rows[index]] = " ".join([words[0], str(cycle)] + words[2:]) + "\n"
            return lines
        edit_lines(os.path.join(run_dir, "run_info.txt"), change)
        expect(run_dir, "check_phase", False, f"a shadowed write {label}")

    moved("after_copy", 2, exact(8) + 1)
    moved("in_copy", 3, exact(10))
    moved("frame_early", 1, mid(5))
    moved("hold_lost", 4, None)
    moved("release_late", 7, exact(15) + 1)


# ============================================================================
# Motion registers written during the run
# ============================================================================
def write_log_line(directory, line):
    edit_lines(os.path.join(directory, "run_info.txt"), lambda lines: lines + [line + "\n"])


def test_shadow_motion(work):
    """Motion registers written in mid-frame, in the copy cycle and under
    CTRL.HOLD. The field of frame n takes the values made active at S(n-1)
    and its motion those made active at S(n). Each fault moves or drops one
    logged write."""
    directory = os.path.join(work, "shadow_motion")
    settings = dict(SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=6)
    config = PipelineConfig(clip=pan_clip(128, 32, 6, 4, 2, seed=41),
                            registers=array_registers(128, 32, **settings),
                            source_frames=16, output_frames=26, in_htotal=40, in_vtotal=42)
    probe = Pipeline(config)
    half = int(config.out_frame_cycles() / 2)

    def mid(seq):
        return probe.start_cycle(seq) - half

    def exact(seq):
        return probe.start_cycle(seq) + 1

    enable, hold = 0x1, 0x5
    config.register_writes = (
        (mid(9), "OCC_CTRL", 0x00010001),
        (mid(11), "OCC_CTRL", 0x1FFF),
        (exact(15), "COARSE_CTRL", 0x10),
        (mid(16), "FADE_CTRL", 0),
        (mid(18), "CTRL", hold),
        (mid(18), "SEARCH", 0x10),
        (exact(20), "CTRL", enable),
        (exact(22) + 1, "REFINE_CTRL", 0x140),
        (mid(23), "COARSE_SEED", 0x1234567),
        (mid(23), "COARSE_PENALTY", 0x40202010),
        (mid(24), "CAD_THRESH", 0x40),
    )
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"motion shadow run: {result.trace_errors[:1]}")
    write_run(directory, result)
    for name in CHECKERS:
        expect(directory, name, True, "a run with motion registers written")

    def moved(label, index, cycle, checker):
        run_dir = fresh(directory, os.path.join(work, "shadow_motion_" + label))
        def change(lines):
            rows = [i for i, line in enumerate(lines) if line.startswith("reg_write")]
            words = lines[rows[index]].split()
            if cycle is None:
                del lines[rows[index]]
            else:
                lines[rows[index]] = " ".join([words[0], str(cycle)] + words[2:]) + "\n"
            return lines
        edit_lines(os.path.join(run_dir, "run_info.txt"), change)
        expect(run_dir, checker, False, f"a motion register write {label}")

    moved("occlusion_frame_late", 0, mid(10), "check_pixels")
    moved("coarse_after_copy", 2, exact(15) + 1, "check_fields")
    moved("fade_frame_early", 3, mid(15), "check_pixels")
    moved("hold_lost", 4, None, "check_fields")
    moved("release_late", 6, exact(20) + 1, "check_fields")

    # A new picture size in mid-run stops every model checker, and a
    # register of an inactive unit stops them once the unit can run.
    run_dir = fresh(directory, os.path.join(work, "shadow_motion_size"))
    write_log_line(run_dir, f"reg_write {mid(20)} PIC_SIZE 00100080")
    for name in ("check_fields", "check_pixels", "check_phase"):
        expect(run_dir, name, False, "a PIC_SIZE write of another size")
    run_dir = fresh(directory, os.path.join(work, "shadow_motion_film"))
    write_log_line(run_dir, f"reg_write {mid(21)} CTRL 00000009")
    expect(run_dir, "check_pixels", False, "CAD_THRESH written with CTRL.FILM set later")


# ============================================================================
# Raster registers written during the run
# ============================================================================
def raster_starts(config, writes, count):
    """Core cycles of S(0) to S(count - 1) when the raster takes the totals
    made active one frame start earlier."""
    shadow = {"H_TOTAL": config.registers["H_TOTAL"], "V_TOTAL": config.registers["V_TOTAL"]}
    pending = sorted(w for w in writes if w[1] in shadow)
    following = (shadow["V_TOTAL"], shadow["H_TOTAL"])
    cycle = config.enable_cycle + 8
    starts = []
    for _ in range(count):
        starts.append(cycle)
        total, line = following
        while pending and pending[0][0] <= cycle + 1:
            _, name, value = pending.pop(0)
            shadow[name] = value
        following = (shadow["V_TOTAL"], shadow["H_TOTAL"])
        cycle += int(total * ((line // 4) * config.clk_out_ps / config.clk_core_ps))
    return starts


def test_shadow_raster(work):
    """H_TOTAL and V_TOTAL written in mid-frame, in the copy cycle, in the
    cycle after it and under CTRL.HOLD. The raster shows frame n with the
    totals made active at S(n-1). Each fault moves or drops one logged
    write."""
    directory = os.path.join(work, "shadow_raster")
    settings = dict(SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=6)
    config = PipelineConfig(clip=pan_clip(128, 32, 6, 4, 2, seed=59),
                            registers=array_registers(128, 32, **settings),
                            source_frames=16, output_frames=26, in_htotal=40, in_vtotal=42)
    enable, hold = 0x1, 0x5
    plan = ((6, "mid", "V_TOTAL", 44), (9, "mid", "H_TOTAL", 176), (12, "copy", "V_TOTAL", 40),
            (15, "after", "H_TOTAL", 160), (18, "mid", "CTRL", hold), (18, "mid", "V_TOTAL", 43),
            (20, "copy", "CTRL", enable))
    writes = []
    for seq, when, name, value in plan:
        starts = raster_starts(config, writes, seq + 2)
        half = (starts[seq + 1] - starts[seq]) // 2
        cycle = {"mid": starts[seq] - half, "copy": starts[seq] + 1,
                 "after": starts[seq] + 2}[when]
        writes.append((cycle, name, value))
    config.register_writes = tuple(writes)
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"raster shadow run: {result.trace_errors[:1]}")
    tally.check(sorted(set(result.totals.values())) == [40, 43, 44],
                f"raster shadow run shows totals {sorted(set(result.totals.values()))}")
    write_run(directory, result)
    for name in CHECKERS:
        expect(directory, name, True, "a run with raster totals written")

    def moved(label, index, cycle):
        run_dir = fresh(directory, os.path.join(work, "shadow_raster_" + label))
        def change(lines):
            rows = [i for i, line in enumerate(lines) if line.startswith("reg_write")]
            words = lines[rows[index]].split()
            if cycle is None:
                del lines[rows[index]]
            else:
                lines[rows[index]] = " ".join([words[0], str(cycle)] + words[2:]) + "\n"
            return lines
        edit_lines(os.path.join(run_dir, "run_info.txt"), change)
        expect(run_dir, "check_phase", False, f"a raster total write {label}")

    starts = raster_starts(config, writes, 24)
    moved("frame_early", 0, writes[0][0] - (starts[6] - starts[5]))
    moved("width_late", 1, writes[1][0] + (starts[10] - starts[9]))
    moved("after_copy", 2, writes[2][0] + 1)
    moved("in_copy", 3, writes[3][0] - 1)
    moved("hold_lost", 4, None)

    # The longer frames read as the lock servo's when it runs with TRIM
    # large enough, and only while it runs.
    def servo(label, trim, stop, passes):
        run_dir = fresh(directory, os.path.join(work, "shadow_raster_servo_" + label))
        def change(lines):
            rows = [i for i, line in enumerate(lines) if line.startswith("reg_write")]
            lines[rows[0]] = f"reg_write {writes[0][0]} SERVO_CTRL {trim << 16 | 1:08x}\n"
            lines[rows[2]] = f"reg_write {stop} SERVO_CTRL {trim << 16:08x}\n"
            return lines
        edit_lines(os.path.join(run_dir, "run_info.txt"), change)
        expect(run_dir, "check_phase", passes, f"longer frames under a servo {label}")

    servo("within_trim", 4, writes[2][0], True)
    servo("beyond_trim", 3, writes[2][0], False)
    servo("stopped_early", 4, writes[2][0] - (starts[12] - starts[11]), False)


def test_shadow_buffers(work):
    """NUM_BUF lowered and raised in mid-frame. Capture takes only buffers
    below the active count. The fault logs the raise after the first
    capture into a buffer above the lower count."""
    directory = os.path.join(work, "shadow_buffers")
    settings = dict(SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=8)
    registers = array_registers(128, 32, **settings)
    registers["NUM_BUF"] = 6
    config = PipelineConfig(clip=pan_clip(128, 32, 6, 4, 2, seed=67), registers=registers,
                            source_frames=20, output_frames=30, in_htotal=40, in_vtotal=42)
    probe = Pipeline(config)
    half = int(config.out_frame_cycles() / 2)

    def mid(seq):
        return probe.start_cycle(seq) - half

    config.register_writes = ((mid(9), "NUM_BUF", 5), (mid(17), "NUM_BUF", 8))
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"buffer count run: {result.trace_errors[:1]}")
    write_run(directory, result)
    used = {buffer for buffer in range(8) for cycle, _, address, _ in result.writes
            if result.layout.region_of(address) == (buffer, "tile")
            and mid(17) < cycle}
    tally.check({6, 7} <= used, f"buffers {sorted(used)} written after NUM_BUF rose to 8")
    for name in CHECKERS:
        expect(directory, name, True, "a run with NUM_BUF written")

    first_high = min(cycle for cycle, _, address, _ in result.writes
                     if (result.layout.region_of(address) or (0,))[0] >= 5)
    run_dir = fresh(directory, os.path.join(work, "shadow_buffers_late"))
    edit_lines(os.path.join(run_dir, "run_info.txt"), lambda lines: [
        f"reg_write {first_high + half} NUM_BUF 00000008\n" if line.startswith("reg_write")
        and line.split()[2:] == ["NUM_BUF", "00000008"] else line for line in lines])
    expect(run_dir, "check_capture", False, "NUM_BUF logged after a capture that needs it")


def test_shadow_fields(work):
    """FIELD_BASE written in mid-frame and in the copy cycle. Each field is
    written at the base made active at the start of the period in which it
    is estimated. The faults log a write one frame early or one cycle late."""
    directory = os.path.join(work, "shadow_fields")
    settings = dict(SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=6)
    config = PipelineConfig(clip=pan_clip(128, 32, 6, 4, 2, seed=73),
                            registers=array_registers(128, 32, **settings),
                            source_frames=16, output_frames=26, in_htotal=40, in_vtotal=42)
    probe = Pipeline(config)
    half = int(config.out_frame_cycles() / 2)

    def mid(seq):
        return probe.start_cycle(seq) - half

    def exact(seq):
        return probe.start_cycle(seq) + 1

    config.register_writes = ((mid(10), "FIELD_BASE", 0x1000), (exact(16), "FIELD_BASE", 0x2000))
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"field base run: {result.trace_errors[:1]}")
    write_run(directory, result)
    for name in CHECKERS:
        expect(directory, name, True, "a run with FIELD_BASE written")

    def moved(label, index, cycle):
        run_dir = fresh(directory, os.path.join(work, "shadow_fields_" + label))
        def change(lines):
            rows = [i for i, line in enumerate(lines) if line.startswith("reg_write")]
            words = lines[rows[index]].split()
            lines[rows[index]] = " ".join([words[0], str(cycle)] + words[2:]) + "\n"
            return lines
        edit_lines(os.path.join(run_dir, "run_info.txt"), change)
        expect(run_dir, "check_fields", False, f"a FIELD_BASE write {label}")

    moved("frame_early", 0, mid(9))
    moved("after_copy", 1, exact(16) + 1)


def test_shadow_layout(work):
    """Frame buffer and quarter copy bases and strides written in mid-frame
    and in a copy cycle. Each frame is written at the layout active at its
    start of frame and read there while it is shown. The faults log a write
    one frame late or one cycle late, read a frame at the layout active
    when it is shown, and write one tile of a frame at another layout."""
    directory = os.path.join(work, "shadow_layout")
    settings = dict(SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=6,
                    FB_STRIDE=8, QTR_BASE=0x200, QTR_STRIDE=16)
    config = PipelineConfig(clip=pan_clip(128, 32, 6, 4, 2, seed=79),
                            registers=array_registers(128, 32, **settings),
                            source_frames=20, output_frames=30, in_htotal=40, in_vtotal=42)
    probe = Pipeline(config)
    half = int(config.out_frame_cycles() / 2)

    def mid(seq):
        return probe.start_cycle(seq) - half

    def exact(seq):
        return probe.start_cycle(seq) + 1

    # The copy-cycle write lands in a frame period that holds a start of frame.
    frame_cycles = config.in_vtotal * config.in_htotal * config.clk_in_ps
    starts = [int((config.source_start_ps + source * frame_cycles) // config.clk_core_ps)
              for source in range(config.source_frames)]
    aimed = next(seq for seq in range(13, 24)
                 if any(probe.start_cycle(seq) + 40 < cycle < probe.start_cycle(seq + 1) - 40
                        for cycle in starts))
    config.register_writes = (
        (mid(8), "FB_BASE", 0x104), (mid(8), "FB_STRIDE", 0x400),
        (mid(8), "QTR_BASE", 0x208), (mid(8), "QTR_STRIDE", 0x400),
        (exact(aimed), "FB_BASE", 0x100), (mid(aimed + 5), "QTR_STRIDE", 16))
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"layout run: {result.trace_errors[:1]}")
    write_run(directory, result)
    for name in CHECKERS:
        expect(directory, name, True, "a run with the layout written")

    home = Layout.from_registers(config.registers)
    away = Layout.from_registers({**config.registers, "FB_BASE": 0x104, "FB_STRIDE": 0x400})
    changed = probe.start_cycle(8)
    old_reads = [(cycle, address) for cycle, address, _ in result.reads
                 if cycle > changed + 1000 and home.region_of(address) is not None
                 and away.region_of(address) is None]
    new_writes = [address for cycle, tag, address, _ in result.writes
                  if cycle > changed and tag >> 4 == 0 and away.region_of(address) is not None
                  and home.region_of(address) is None]
    tally.check(old_reads and new_writes, f"{len(old_reads)} reads at the old layout after the "
                                          f"change and {len(new_writes)} writes at the new one")
    if not old_reads or not new_writes:
        return

    def moved(label, index, cycle):
        run_dir = fresh(directory, os.path.join(work, "shadow_layout_" + label))
        def change(lines):
            rows = [i for i, line in enumerate(lines) if line.startswith("reg_write")]
            words = lines[rows[index]].split()
            lines[rows[index]] = " ".join([words[0], str(cycle)] + words[2:]) + "\n"
            return lines
        edit_lines(os.path.join(run_dir, "run_info.txt"), change)
        expect(run_dir, "check_capture", False, f"a layout write {label}")

    moved("frame_late", 0, mid(12))
    moved("after_copy", 4, exact(aimed) + 1)

    # one frame read at the layout active when it is shown
    cycle, address = old_reads[0]
    _, buffer, column, row = home.burst_of(address)
    target = away.tile_address(buffer, column, row)
    run_dir = fresh(directory, os.path.join(work, "shadow_layout_read_active"))
    def read_moved(lines):
        edited = []
        for line in lines:
            words = line.split()
            if words and words[0] == "R":
                beat = int(words[3], 16) - address
                if 0 <= beat < TILE_BYTES and cycle <= int(words[1]) < cycle + 20:
                    words[3] = f"{target + beat:010x}"
                    line = " ".join(words) + "\n"
            edited.append(line)
        return edited
    edit_lines(os.path.join(run_dir, "axi_rd.log"), read_moved)
    expect(run_dir, "check_ownership", False, "a frame read at a layout it was not written with")

    # one tile of a frame written at the other layout
    address = new_writes[len(new_writes) // 2]
    _, buffer, column, row = away.burst_of(address)
    target = home.tile_address(buffer, column, row)
    run_dir = fresh(directory, os.path.join(work, "shadow_layout_split"))
    def write_moved(lines):
        edited = []
        for line in lines:
            words = line.split()
            if words and words[0] in "WB" and len(words) >= 4:
                beat = int(words[3], 16) - address
                if 0 <= beat < TILE_BYTES:
                    words[3] = f"{target + beat:010x}"
                    line = " ".join(words) + "\n"
            edited.append(line)
        return edited
    edit_lines(os.path.join(run_dir, "axi_wr.log"), write_moved)
    expect(run_dir, "check_capture", False, "a frame written at two layouts")


# ============================================================================
# Enable restart
# ============================================================================
def test_enable_restart(work):
    """CTRL.ENABLE cleared in mid-frame and set again after the raster has
    stopped. The frames after the restart are numbered from 0, the list is
    empty and the estimator has forgotten its fields."""
    directory = os.path.join(work, "enable_restart")
    settings = dict(SEQ_LATENCY=12000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=6)
    config = PipelineConfig(clip=pan_clip(128, 32, 6, 4, 2, seed=47),
                            registers=array_registers(128, 32, **settings),
                            source_frames=24, output_frames=0, in_htotal=40, in_vtotal=42,
                            enable_restart=(12, 5000, 14))
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"enable restart run: {result.trace_errors[:1]}")
    write_run(directory, result)
    epochs = Run(directory).epochs()
    tally.check(len(epochs) == 2 and all(
        any(r.descriptor.has_a and not r.descriptor.copy for r in records.values())
        for records in epochs.values()), "the enable restart run does not interpolate on both "
                                         "sides of the restart")
    for name in CHECKERS:
        expect(directory, name, True, "a run with an enable restart")

    # the restart not logged, or logged a frame late
    run_dir = fresh(directory, os.path.join(work, "enable_restart_lost"))
    edit_lines(os.path.join(run_dir, "run_info.txt"),
               lambda lines: [line for line in lines if not line.startswith("enable_set ")])
    for name in ("check_phase", "check_pixels"):
        expect(run_dir, name, False, "an enable restart that was not logged")
    restart = result.restarts[0]
    run_dir = fresh(directory, os.path.join(work, "enable_restart_late"))
    edit_lines(os.path.join(run_dir, "run_info.txt"),
               lambda lines: [f"enable_set {restart + 2 * int(config.out_frame_cycles())}\n"
                              if line.startswith("enable_set ") else line for line in lines])
    expect(run_dir, "check_phase", False, "an enable restart logged two frames late")

    # a new layout written while stopped, active at once
    directory = os.path.join(work, "enable_restart_layout")
    settings.update(FB_STRIDE=8, QTR_BASE=0x200, QTR_STRIDE=16)
    config = replace(config, registers=array_registers(128, 32, **settings))
    stopped = Pipeline(config).restart_cycle - 2000
    away = {"FB_BASE": 0x104, "FB_STRIDE": 0x400, "QTR_BASE": 0x208, "QTR_STRIDE": 0x400}
    config.register_writes = tuple((stopped, name, value) for name, value in away.items())
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"restart layout run: {result.trace_errors[:1]}")
    write_run(directory, result)
    moved = Layout.from_registers({**config.registers, **away})
    restart = result.restarts[0]
    tally.check(any(cycle > restart and tag >> 4 == 0 and moved.region_of(address) is not None
                    for cycle, tag, address, _ in result.writes),
                "no frame captured at the new layout after the restart")
    for name in CHECKERS:
        expect(directory, name, True, "a run with the layout written while stopped")
    run_dir = fresh(directory, os.path.join(work, "enable_restart_layout_late"))
    late = restart + 3 * int(config.out_frame_cycles())
    edit_lines(os.path.join(run_dir, "run_info.txt"), lambda lines: [
        " ".join(["reg_write", str(late)] + line.split()[2:]) + "\n"
        if line.startswith("reg_write") and line.split()[2] in away else line
        for line in lines])
    expect(run_dir, "check_capture", False, "a layout written while stopped logged after the "
                                            "restart")


# ============================================================================
# Output restart
# ============================================================================
def restart_run(clean, directory, seq, restart):
    """A copy of a model run with an output reset late in frame seq and
    frame seq + 1 scheduled again from a restart at a testbench cycle, as
    the descriptors and the reset record show it. The model raster does not
    replay frame seq, so only the frame timing and the memory traffic are
    checked on it."""
    run = Run(clean)
    timeline = Timeline(run, build_sessions(run)[0])
    low, high = timeline.offset(0)
    stamp = restart - (low + high) // 2
    row = descriptor_lines(open(os.path.join(clean, "desc.log")).readlines())[
        [r.descriptor.seq for r in run.descriptors].index(seq + 1)]
    fresh(clean, directory)
    edit_lines(os.path.join(directory, "desc.log"),
               lambda lines: lines[:row] + [set_field(lines[row], 5, f"{stamp:016x}")]
               + lines[row + 1:])
    add_info(directory, f"reset_out {(restart - 90) * run.clk_core_ps:.0f} "
                        f"{(restart - 60) * run.clk_core_ps:.0f}")
    return Run(directory)


def field_bursts(lines, begin, end):
    """Lines (W beats and B) of each field row burst answered in a span of
    core cycles."""
    bursts = []
    for i in field_write_lines(lines):
        ident = lines[i].split()[2]
        answer = next(j for j in range(i, len(lines))
                      if lines[j].startswith("B") and lines[j].split()[2] == ident)
        if begin <= int(lines[answer].split()[1]) < end:
            bursts.append(lines[i:answer + 1])
    return bursts


def burst_address(burst):
    return int(burst[-1].split()[3], 16)


def insert_bursts(directory, bursts, cycle, address_of=lambda address: address):
    """Copies of field row bursts, one every two cycles from a core cycle,
    each moved to the address that address_of gives."""
    extra = []
    for number, burst in enumerate(bursts):
        base = burst_address(burst)
        for line in burst:
            words = line.split()
            words[1] = str(cycle + 2 * number)
            words[3] = f"{address_of(base) + int(words[3], 16) - base:010x}"
            extra.append(" ".join(words) + "\n")
    def place(lines):
        later = next(i for i, line in enumerate(lines) if int(line.split()[1]) > cycle)
        return lines[:later] + extra + lines[later:]
    edit_lines(os.path.join(directory, "axi_wr.log"), place)


def test_output_restart(work):
    """An output reset late in frame n: frame n is replayed and frame n + 1
    is scheduled again from the restart, so its descriptor names the
    restart instead of S(n). The checkers must still take S(n) for the
    frame start of frame n."""
    clean = os.path.join(work, "restart_clean")
    baseline(clean, pan_clip(128, 32, 6, 4, 2, seed=23))
    run = Run(clean)
    records = run.epochs()[0]
    timeline = Timeline(run, build_sessions(run)[0])
    low, high = timeline.offset(0)
    middle = (low + high) // 2
    starts = {seq: timeline.frame_start(0, seq) + middle for seq in records}
    layout = FieldLayout(run.registers, 128, 32)

    # Frame n - 1 retires at S(n) and its buffer is captured again before
    # the restart, while the field of frame n + 1 is written after it.
    seq = None
    for candidate in sorted(records)[2:-2]:
        d = records[candidate].descriptor
        before = records[candidate - 1].descriptor
        following = records[candidate + 1].descriptor
        named = {d.buffer_a, d.buffer_b, following.buffer_a, following.buffer_b}
        if not (interpolated(following) and before.has_a and before.buffer_a not in named):
            continue
        fields = [b.cycle for b in run.writes if b.ident >> 4 == 1
                  and starts[candidate] < b.cycle < starts[candidate + 1]]
        captured = [b.cycle for b in run.writes if b.ident >> 4 == 0
                    and run.layout.region_of(b.address) is not None
                    and run.layout.region_of(b.address)[0] == before.buffer_a
                    and starts[candidate] + 200 < b.cycle]
        if fields and captured and captured[0] + 200 < min(fields):
            seq, restart = candidate, min(fields) - 60
            break
    if not tally.check(seq is not None, "the restart run has no frame whose predecessor's "
                                        "buffer is captured again before the next field"):
        return
    run_dir = os.path.join(work, "restart")
    restarted = restart_run(clean, run_dir, seq, restart)
    after = Timeline(restarted, build_sessions(restarted)[0])

    # the timeline
    tally.check(after.restart_of(0, seq + 1) is not None,
                f"frame {seq + 1} is not seen as scheduled again after the output reset")
    shown = after.frame_start(0, seq) + middle
    tally.check(abs(shown - starts[seq]) <= 1,
                f"S({seq}) of the frame replayed after an output reset is taken at cycle "
                f"{shown}, the frame started at {starts[seq]}")
    span = period_bounds(restarted, after, 0, seq - 1)
    tally.check(span is not None and abs(span[1] - starts[seq]) <= 1,
                f"the period of frame {seq - 1} ends at {span and span[1]}, not at S({seq}) "
                f"{starts[seq]}")
    span = estimate_bounds(restarted, after, 0, seq)
    tally.check(span is not None and abs(span[0] - restart) <= 1,
                f"the field of frame {seq + 1} is taken to be estimated from {span and span[0]}, "
                f"not from the restart at {restart}")
    position, cycle = shown_position(run, seq)
    tally.check(find_frame(restarted, after, cycle) == (0, seq),
                f"raster frame {position}, shown before the output reset, is taken for "
                f"{find_frame(restarted, after, cycle)}, not frame {seq}")

    # checkers that follow the frame periods
    expect(run_dir, "check_ownership", True, "a buffer captured again after the frame before "
                                             "the replayed one retired")
    expect(run_dir, "check_fields", True, "a field written after the restart")

    # the withdrawn schedule's rows, in its own slots or over the current field
    lines = open(os.path.join(clean, "axi_wr.log")).readlines()
    written = field_bursts(lines, restart, starts[seq + 1])
    current = estimate_bounds(run, timeline, 0, seq - 1)
    current = {layout.locate(burst_address(burst))[0]
               for burst in field_bursts(lines, *current)} - {0}
    run_dir = fresh(os.path.join(work, "restart"), os.path.join(work, "restart_withdrawn"))
    insert_bursts(run_dir, written, starts[seq] + 300)
    expect(run_dir, "check_fields", True, "rows of the withdrawn schedule in its own slots")
    run_dir = fresh(os.path.join(work, "restart"), os.path.join(work, "restart_over"))
    def over(address):
        slot, row = layout.locate(address)
        return layout.slot_base(min(current) if slot else 0) + FIELD_ROW_BYTES * row
    insert_bursts(run_dir, written, starts[seq] + 300, over)
    expect(run_dir, "check_fields", False, "rows of the withdrawn schedule over the current "
                                           "field", reason=f"withdrawn schedule of seq {seq + 1}")

    # a copy scheduled again: rows of the withdrawn field only before the restart
    copy = next((c for c in sorted(records)[2:-1] if records[c + 1].descriptor.copy
                 and interpolated(records[c].descriptor)), None)
    if not tally.check(copy is not None, "the restart run has no copy after an interpolated "
                                         "frame"):
        return
    restart = (starts[copy] + starts[copy + 1]) // 2
    base = os.path.join(work, "restart_copy")
    restart_run(clean, base, copy, restart)
    pass_one = [burst for burst in field_bursts(lines, *period_bounds(run, timeline, 0, copy - 1))
                if layout.locate(burst_address(burst))[0] == 0]
    expect(base, "check_fields", True, "a copy scheduled again after an output reset")
    run_dir = fresh(base, os.path.join(work, "restart_copy_before"))
    insert_bursts(run_dir, pass_one, restart - 400)
    expect(run_dir, "check_fields", True, "field rows before the restart of a copy")
    run_dir = fresh(base, os.path.join(work, "restart_copy_after"))
    insert_bursts(run_dir, pass_one, restart + 200)
    expect(run_dir, "check_fields", False, "field rows after the restart of a copy",
           reason=f"for seq {copy + 1}, which is not interpolated")


# ============================================================================
# Variable refresh
# ============================================================================
def vrr_run(directory, v_max, seed):
    settings = dict(SEQ_LATENCY=20000, SEQ_CTRL=2, H_TOTAL=160, V_TOTAL=40, NUM_BUF=8,
                    SERVO_CTRL=2, VRR_LIMITS=36 | v_max << 16)
    config = PipelineConfig(clip=pan_clip(128, 32, 6, 4, 0, seed=seed),
                            registers=array_registers(128, 32, **settings),
                            source_frames=14, output_frames=30, in_htotal=40, in_vtotal=42)
    result = run_pipeline(config)
    tally.check(not result.trace_errors, f"variable refresh run: {result.trace_errors[:1]}")
    write_run(directory, result)
    return result


def info_value(directory, key):
    with open(os.path.join(directory, "run_info.txt")) as handle:
        for line in handle:
            if line.startswith(key + " "):
                return line.split()[1:]
    raise AssertionError(f"run_info.txt has no {key}")


def replace_info(directory, key, words):
    edit_lines(os.path.join(directory, "run_info.txt"),
               lambda lines: [(" ".join([key] + [str(w) for w in words]) + "\n")
                              if line.startswith(key + " ") else line for line in lines])


def test_vrr(work):
    """Frame lengths between V_MIN and V_MAX by the rules, and VRR_INSERT
    read between two frame starts."""
    clean = os.path.join(work, "vrr")
    result = vrr_run(clean, 70, 37)
    tally.check(len(result.inserted) >= 4 and 36 in result.totals.values(),
                f"the variable refresh run inserts {len(result.inserted)} frames")
    expect(clean, "check_vrr", True, "a variable refresh run", "--require-inserted")
    for name in CHECKERS:
        expect(clean, name, True, "a variable refresh run",
               *(("--vary-vtotal", "34") if name == "check_phase" else ()))
    aligned = os.path.join(work, "vrr_aligned")
    vrr_run(aligned, 120, 37)
    expect(aligned, "check_vrr", True, "a variable refresh run aligned to its sources")
    expect(aligned, "check_vrr", False, "a run whose inserted frames are all copies",
           "--require-inserted")

    # S(11) moved, so frame 10 is longer or shorter and frame 11 the opposite
    run = Run(clean)
    rows = descriptor_lines(open(os.path.join(clean, "desc.log")).readlines())
    target = next(i for i, record in enumerate(run.descriptors)
                  if record.descriptor.seq == 12)
    line_cycles = 40 * 3367.0 / 2500

    def shift(label, lines):
        run_dir = fresh(clean, os.path.join(work, "vrr_" + label))
        def change(text):
            row = rows[target]
            words = text[row].split()
            start = wrap_time(int(words[5], 16) + round(lines * line_cycles))
            text[row] = set_field(text[row], 5, f"{start:x}")
            return text
        edit_lines(os.path.join(run_dir, "desc.log"), change)
        return run_dir

    # a frame after an inserted one shown as an estimator-late copy of A
    inserted = {seq for _, seq in result.inserted}
    late = next(i for i, record in enumerate(run.descriptors)
                if record.descriptor.seq - 1 in inserted
                and record.descriptor.k > 0 and not record.descriptor.copy)
    run_dir = fresh(clean, os.path.join(work, "vrr_late_copy"))
    def late_copy(text):
        row = rows[late]
        flags = (int(text[row].split()[3], 16) | 1 << 2 | 1 << 4) & ~(0xF << 8)
        text[row] = set_field(text[row], 3, f"{flags:x}")
        return text
    edit_lines(os.path.join(run_dir, "desc.log"), late_copy)
    expect(run_dir, "check_vrr", False, "an estimator-late copy after an inserted frame")

    expect(shift("length", 3), "check_vrr", False, "a frame three lines longer than the rules",
           reason="the rules give")
    expect(shift("beyond", 40), "check_vrr", False, "a frame longer than V_MAX",
           reason="outside V_MIN")
    before = run.descriptors[target].descriptor.start - run.descriptors[target - 1].descriptor.start
    short = round(before / line_cycles) - 30
    expect(shift("below", -short), "check_vrr", False, "a frame shorter than V_MIN",
           reason="outside V_MIN")

    # the count
    cycle, shown, counted = (int(word) for word in info_value(clean, "vrr_insert"))
    for label, words in (("count_high", (cycle, shown, counted + 1)),
                         ("count_low", (cycle, shown, counted - 1)),
                         ("read_late", (cycle + int(40 * line_cycles), shown, counted)),
                         ("read_at_start", (run.descriptors[target].cycle - 200, 11, counted)),
                         ("read_unknown", (cycle, 29, counted))):
        run_dir = fresh(clean, os.path.join(work, "vrr_" + label))
        replace_info(run_dir, "vrr_insert", words)
        expect(run_dir, "check_vrr", False, f"VRR_INSERT {label.replace('_', ' ')}")
    run_dir = fresh(clean, os.path.join(work, "vrr_count_lost"))
    edit_lines(os.path.join(run_dir, "run_info.txt"),
               lambda lines: [line for line in lines if not line.startswith("vrr_insert ")])
    expect(run_dir, "check_vrr", False, "VRR_INSERT not logged", reason="was not read")
    run_dir = fresh(clean, os.path.join(work, "vrr_count_short"))
    replace_info(run_dir, "vrr_insert", (cycle, counted))
    expect(run_dir, "check_vrr", False, "VRR_INSERT logged without its frame",
           reason="was not read")

    # limits written in mid-run, a core reset, and too few frame starts
    run_dir = fresh(clean, os.path.join(work, "vrr_limits_written"))
    edit_lines(os.path.join(run_dir, "run_info.txt"),
               lambda lines: lines + [f"reg_write {cycle} VRR_LIMITS {36 | 60 << 16:08x}\n"])
    expect(run_dir, "check_vrr", False, "VRR_LIMITS written in mid-run",
           reason="do not follow that")
    run_dir = fresh(clean, os.path.join(work, "vrr_core_reset"))
    edit_lines(os.path.join(run_dir, "axi_wr.log"), lambda lines: lines + [f"X {cycle}\n"])
    expect(run_dir, "check_vrr", False, "a variable refresh run with a core reset",
           reason="core reset")
    run_dir = fresh(clean, os.path.join(work, "vrr_one_start"))
    edit_lines(os.path.join(run_dir, "desc.log"),
               lambda lines: [line for number, line in enumerate(lines)
                              if number not in descriptor_lines(lines)[2:]])
    expect(run_dir, "check_vrr", False, "a run with one logged frame start",
           reason="no frame length could be checked")

    # a run without variable refresh or without descriptors
    run_dir = fresh(clean, os.path.join(work, "vrr_off"))
    replace_info(run_dir, "reg_SERVO_CTRL", ["0"])
    expect(run_dir, "check_vrr", False, "a run with SERVO_CTRL.VRR clear")
    run_dir = fresh(clean, os.path.join(work, "vrr_no_desc"))
    os.remove(os.path.join(run_dir, "desc.log"))
    expect(run_dir, "check_vrr", False, "a variable refresh run without desc.log")


# ============================================================================
# First rows after a copy
# ============================================================================
def write_active_stats(directory, names=("TILE_MISS", "TILE_HIT", "CACHE_MISS", "CACHE_FILL",
                                         "CACHE_PREFETCH", "REFINE_WAIT", "UNDERFLOW")):
    """Counters at the first and after the last active beat of every raster
    frame, as the testbench logs them with +ACTIVE_STATS=1."""
    run = Run(directory)
    groups = run.width // 4
    line_groups = run.registers["H_TOTAL"] // 4
    lines = ["# desc_seq phase first_cycle last_cycle "
             + " ".join("FRC_EV_" + name for name in names) + "\n"]
    for record, _ in run.outputs():
        begin = int(record.first_de_ps // run.clk_core_ps)
        end = begin + int(((run.height - 1) * line_groups + groups) * run.clk_out_ps
                          / run.clk_core_ps) + 1
        zeros = " ".join("0" for _ in names)
        lines.append(f"{record.index} begin {begin} {begin + 30} {zeros}\n")
        lines.append(f"{record.index} end {end} {end + 30} {zeros}\n")
    with open(os.path.join(directory, "active_stats.log"), "w") as handle:
        handle.writelines(lines)


def test_start_window(work):
    """Tiles of B filled during a copy are not filled again between the next
    frame start and the first active beat of the interpolated frame."""
    clean = os.path.join(work, "start_window")
    baseline(clean, pan_clip(128, 32, 6, 4, 0, seed=43))
    write_active_stats(clean)
    expect(clean, "check_start_window", True, "a run whose walks are not repeated")

    run = Run(clean)
    records = run.epochs()[0]
    seq = next(seq for seq in sorted(records) if seq >= 2
               and records[seq].descriptor.has_b and not records[seq].descriptor.copy
               and records[seq - 1].descriptor.copy)
    d = records[seq].descriptor
    latency = int(run.info["dram_latency"])
    snapshots = {}
    with open(os.path.join(clean, "active_stats.log")) as handle:
        for line in handle:
            words = line.split()
            if words[0] != "#":
                snapshots[(int(words[0]), words[1])] = int(words[2])
    during = (snapshots[(seq - 1, "begin")] + snapshots[(seq - 1, "end")]) // 2
    after = (snapshots[(seq - 1, "end")] + snapshots[(seq, "begin")]) // 2

    def add_reads(label, entries):
        run_dir = fresh(clean, os.path.join(work, "start_window_" + label))
        extra = [f"R {cycle + latency} 03 {address:010x} 0 1 {'00' * 32}\n"
                 for cycle, address in entries]
        edit_lines(os.path.join(run_dir, "axi_rd.log"),
                   lambda lines: sorted(lines + extra, key=lambda line: int(line.split()[1])))
        return run_dir

    tile = run.layout.tile_address(d.buffer_b, 2, 1)
    run_dir = add_reads("again", [(during, tile), (after, tile)])
    expect(run_dir, "check_start_window", False, "a tile of B walked in the copy and filled "
                                                 "again after the frame start",
           reason="filled again after the frame start")
    run_dir = add_reads("at_start", [(during, tile), (snapshots[(seq - 1, "end")], tile)])
    expect(run_dir, "check_start_window", False, "a tile of B walked in the copy and filled "
                                                 "again in the cycle of the frame start",
           reason="filled again after the frame start")
    late = run.layout.tile_address(d.buffer_b, 3, 0)
    run_dir = add_reads("after_active", [(during, late), (snapshots[(seq, "begin")] + 1, late)])
    expect(run_dir, "check_start_window", True, "a tile of B walked in the copy and filled "
                                                "again after the first active beat")
    other = run.layout.tile_address(d.buffer_a, 2, 1)
    run_dir = add_reads("other_buffer", [(during, other), (after, other)])
    expect(run_dir, "check_start_window", True, "a tile of A filled in the copy and again "
                                                "after the frame start")

    # every interpolated frame after a copy must be measured
    run_dir = fresh(clean, os.path.join(work, "start_window_unmeasured"))
    edit_lines(os.path.join(run_dir, "active_stats.log"),
               lambda lines: [line for line in lines if " begin " not in line])
    expect(run_dir, "check_start_window", False, "a run without begin snapshots",
           reason="no interpolated frame after a copy frame was measured")
    run_dir = fresh(clean, os.path.join(work, "start_window_unended"))
    edit_lines(os.path.join(run_dir, "active_stats.log"),
               lambda lines: [line for line in lines if " end " not in line])
    expect(run_dir, "check_start_window", False, "a run without end snapshots",
           reason="no interpolated frame after a copy frame was measured")
    run_dir = fresh(clean, os.path.join(work, "start_window_missing"))
    os.remove(os.path.join(run_dir, "active_stats.log"))
    expect(run_dir, "check_start_window", False, "a run without active_stats.log",
           reason="cannot run")
    run_dir = fresh(clean, os.path.join(work, "start_window_no_desc"))
    os.remove(os.path.join(run_dir, "desc.log"))
    expect(run_dir, "check_start_window", False, "a run without desc.log", reason="cannot run")
    run_dir = fresh(clean, os.path.join(work, "start_window_copies"))
    def all_copies(lines):
        for row in descriptor_lines(lines):
            words = lines[row].split()
            flags = int(words[3], 16) & ~0xF00 | 0x4
            lines[row] = set_field(lines[row], 3, f"{flags:x}")
        return lines
    edit_lines(os.path.join(run_dir, "desc.log"), all_copies)
    expect(run_dir, "check_start_window", False, "a run with no interpolated frame")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=os.path.join("build", "model", "test_checkers"))
    parser.add_argument("--only", nargs="+", metavar="TEST",
                        help="run only these tests, named without the test_ prefix")
    options = parser.parse_args()
    os.makedirs(options.work, exist_ok=True)
    tests = (test_faults, test_fields, test_film, test_scene_cuts, test_rough_timing,
             test_core_reset, test_shadow, test_shadow_motion, test_shadow_raster,
             test_shadow_buffers, test_shadow_fields, test_shadow_layout, test_enable_restart,
             test_output_restart, test_vrr,
             test_start_window, test_held_frames, test_held_checks)
    if options.only:
        tests = [test for test in tests if test.__name__[5:] in options.only]
        tally.check(len(tests) == len(options.only), f"unknown test in {options.only}")
    for test in tests:
        try:
            test(options.work)
        except Exception as error:
            tally.fail(f"{test.__name__} raised {type(error).__name__}: {error}")
    return tally.finish()


if __name__ == "__main__":
    sys.exit(main())
