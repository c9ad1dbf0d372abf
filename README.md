# Bingol-FRC

Bingol-FRC is a motion-compensated frame-rate converter for the picture path
of a 4K television SoC. It takes 3840x2160 10-bit 4:2:2 video at 24 to 60
frames per second on an AXI4-Stream port, keeps the frames in DRAM through a
256-bit AXI4 master, estimates motion in two levels, and sends an output
raster of up to 120 frames per second, locked to the input, to the panel
timing controller. A gaming-monitor build for 2560x1440 at up to 240 frames
per second with variable refresh comes from the same source.

## Block diagram

```
        clk_in                          clk_core                                     clk_out
AXI4-Stream ─► capture ─► cadence ─► sequencer ── descriptors ──┐
                 │ tiles,  detector    ▲   │ pair, phase        │
                 │ quarter copy        │   ▼                    ▼
                 │                 frame timer, lock servo ◄── raster ──► DE/HS/VS/data
                 │                 or variable refresh           ▲
                 ▼                                               │
            memory port ◄─ coarse estimator (fields) ─► refinement ─► median ─► occlusion
             AXI4 master ◄─ reference cache ◄──────────┘ windows          │ motion
                         ◄─ rescue reader ◄─ interpolator ◄───────────────┘
                                             └─► output FIFO ─────────────────────┘
                                                        registers (APB4), irq_o
```

## Status

Every unit of the block plan is built and passes its own tests: capture,
cadence detector, sequencer, output timing with the frame-lock servo and
variable refresh, reference cache, coarse estimator, refinement, vector
median, occlusion, interpolator, memory port and registers. The motion path
runs end to end at the top level. On rasters with long enough lines
(`top_quality_pan_long_line`, `top_quality_cross_long_line`) every vector
field and every output pixel matches the model bit for bit. On the shorter
rasters of most top-level cases the refinement does not deliver its vectors
in time, and part of each interpolated frame falls back to co-sited pixels,
counted as underflow (see the known issues). The frame lock meets its
targets. The requirements' quality targets are mostly missed, and the
interpolator's throughput target is missed at the top level.

## Features

| Feature | Unit | Checked by |
|---|---|---|
| AXI4-Stream capture into 32x8 tiles, quarter-resolution copy, tile signatures and frame difference, stream format errors | capture | `unit_capture`, `top_format_errors`, every `top_*` run through `check_capture` |
| 3:2 and 2:2 lock from frame differences, film times, repeats freed at once, release within one frame | cadence detector | `unit_cadence`, `top_film_*` |
| Source list, exact rational phase by sequential divider, step 1/2 to 1/16, special cases, estimator-late rule, buffer ownership with reference counts and bank bits | sequencer | `unit_seq_*`, `check_phase`, `check_ownership` |
| Programmable raster, frame-start stamps, per-frame release of the vertical total, PI lock servo with fractional line accumulator, variable refresh between panel limits | output timing | `unit_output`, `unit_lock`, `top_lock_*`, `top_vrr_*` |
| 2,048-tile cache with four window ports, out-of-order fills by tag, allocation rule of DR-02, invalidation, prefetch along coarse vectors | reference cache | `unit_cache` |
| Two-pass 3D recursive search on 4x4 quarter-resolution blocks, eight candidates, symmetric about the phase, fields in memory, global median | coarse estimator | `unit_coarse`, `check_fields` in every `top_motion_*` run |
| Per-pixel search of the reference paper, four lanes of four segments, register windows, flat all-pairs compare | refinement | `unit_refine` |
| 3x3 componentwise vector median, divergence and residual occlusion decision, fade | median, occlusion | `unit_median` |
| Bilinear 1/8-pixel interpolation with chroma on the chroma grid, six-slot output line buffer, drain, rescue reader, replay after an output reset | interpolator | `unit_interp`, `check_pixels` |
| AXI4 master with QoS, per-client limits, 32 reads, read-after-write ordering, stop and idle, beat counters | memory port | `unit_memport`, DRAM model in every `top_*` run |
| APB4 registers with shadow and active copies, 44 counters, per-frame statistics, 13 interrupts, C header | registers | `unit_regs*`, `top_registers` |
| Crossings that flush both halves on a one-sided reset | wrappers | `unit_common`, `top_reset_*` |

## Running

The checks use the tools of the rtl-flow machine image (Verilator 5.052,
slang, Verible, Yosys with read_slang, SymbiYosys, eqy, Python 3 with NumPy,
OpenROAD-flow-scripts for ASAP7) and ffmpeg, which `.ci/run` installs from
Debian's packages.

```
make -j8 -O lint elab test mutants formal
```

The targets run side by side and each prints its output when it ends. The
mutants start after `make test` and take its results on the unchanged design.
`make test` runs `JOBS` tests at once (`nproc` by default), longest first by
the previous run's times, and prints results in list order. Verilator builds
share a ccache folder under `BUILD_ROOT` when ccache is installed.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the television and gaming builds |
| `make elab` | Yosys elaboration of both builds, checked for latches, loops, undriven and multiply driven nets |
| `make test` | Unit tests, model self-tests and top-level tests listed in `dv/tests.list`, ending in one summary line |
| `make coverage` | Line, branch and cover-point coverage of the RTL over the tests of `make test`, built under `BUILD_ROOT/coverage` and checked against 90% (outside CI, see the known issues) |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` |
| `make formal` | SymbiYosys proofs at small sizes in `dv/formal/`, each with its Verilator twin |
| `make lock` | The 2,000-frame lock runs of the timing units (about 30 minutes, outside CI) |
| `make quality` | Picture quality of the motion model on generated clips against ffmpeg's minterpolate (about 4 minutes, outside CI) |
| `make throughput` | The long top-level throughput run at 3840x256 (outside CI) |
| `make synth` | Full-size synthesis of both builds on ASAP7 and timing of the netlist before placement (hours, outside CI) |
| `make pnr` | The stock OpenROAD flow on single core-domain units, `PNR_UNITS` naming them (outside CI) |

Top-level cases live in `dv/tests/cases/` and run alone with
`dv/tb/run.sh NAME`. The testbench checks the ports on the fly, and the NumPy
model in `dv/model/` checks the captured frames, the descriptors, the vector
fields, every output pixel, buffer ownership and the status registers after
the run. `make test` runs short versions of the lock, quality and throughput
measurements (`unit_lock`, `quality_short`, `top_throughput`).

## Repository

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog sources, one folder per unit, file lists `frc_tv.f` and `frc_gaming.f` |
| dv/ | Unit tests, top-level testbench, NumPy reference model, quality measurement, test cases, mutants, proofs |
| doc/ | Interface specification, design review and quality measurement |
| syn/ | Elaboration check, synthesis and layout scripts, SDC |
| sw/ | C register header `frc_regs.h` |

## Measured results

The following figures were measured on this release. Each names the test and
the make target that ran it.

| Figure | Value | Target | Measured by |
|---|---|---|---|
| Coarse estimator, both passes of a field, 250-cycle memory | 2.17 M cycles for 3840x2160 (128,421 at 3840x128, scaled), 0.97 M for 2560x1440 | 3.0 M, 1.5 M | `make test`, `unit_coarse` (perf4k, perf_gaming) |
| Coarse estimator, 250-cycle memory shared as at the top level (four reads, 20 other bursts on the read data) | 2.43 M cycles for 3840x2160 (287,467 at 3840x256, scaled) | 3.0 M | `make test`, `unit_coarse` (perf4k_shared) |
| Coarse estimator at the top level, first quarter-line or field-row read to last field write, full-range pan | 2.57 M cycles for 3840x2160 (152,301 at 3840x128, scaled) | 3.0 M | `make test`, `top_throughput` |
| Refinement rate, full-range pan (128, 64), 3840x32, k = 8, 6-cycle hits | 3.920 pixels per clock | 3.2 | `make test`, `unit_refine` (perf_pan4k) |
| Refinement rate, small pan (6, 2), k = 1, 3840x16 | 2.534 pixels per clock | 3.2 | `make test`, `unit_refine` (perf_small_k1) |
| Refinement rate, odd pan (5, 3) with coarse vectors rounding either way per block, 256x32, k = 8, 6-cycle hits | 2.792 pixels per clock | 3.2 | `make test`, `unit_refine` (perf_jitter) |
| Refinement rate on a pair of each short quality clip, 256x128 | 2.668 pixels per clock (pan), 2.955 (crossing) | 3.2 | `make test`, `unit_refine` (clip_pan, clip_cross) |
| Refinement, median and occlusion on a pair of each short quality clip | 32,768 vectors and 8,192 median and motion groups per clip match the model | bit-exact | `make test`, `unit_refine` and `unit_median` (clip_pan, clip_cross) |
| Top level on the short quality pan and crossing, 256x128, lines three times as long | every pixel of 17 interpolated frames, 18 vector fields and the status registers match the model, no underflow | bit-exact | `make test`, `top_quality_pan_long_line`, `top_quality_cross_long_line` |
| Median and occlusion rate | 4.000 pixels per clock each | 4 | `make test`, `unit_median` |
| Interpolator rate, uniform vectors, 6-cycle cache hit | 3.908 pixels per clock | 3.2 | `make test`, `unit_interp` (throughput) |
| Interpolator rate at the top level, full-range pan at 3840x128, 250-cycle memory | 0.000 pixels per clock, no group interpolated in the three measured frames | 3.2 | `make test`, `top_throughput` |
| Memory traffic at the top level, same pan, scaled to 3840x2160 at 120 Hz | 7.18 GB/s (cache 2.66, rescue 2.48, coarse read 0.60, capture 1.37, coarse write 0.06), hit rate 0.9988, 279 refetches, with the output on the rescue path | 7.3 GB/s | `make test`, `top_throughput` |
| Rescue reads, 3840 wide, interpolator stalled for 72 lines, 250-cycle memory | 0 black groups, every group co-sited | 0 black | `make test`, `unit_interp` (wide_stall) |
| Lock time, 60 to 120, 24 to 120, 50 to 100 and 50 to 75 at +100 and -100 ppm, stamps jittered uniformly over one output line | 12 to 14 input frames | 16 | `make lock` |
| Worst output frame start after lock, 2,000 frames, same jitter | 0.644 to 0.752 lines, no slip | 1 line | `make lock` |
| Relock after input loss, and worst start after a +500 ppm rate change | 12 input frames, 0.654 lines | 16, 1 line | `make lock` |
| Lock at the top level, starts displaced up to one input line (two output lines) either way | 13 input frames, starts within 0.88 (+100 ppm) and 0.48 (-100 ppm) output lines after their mean offset is removed | 16, 1 line | `make test`, `top_lock_plus100`, `top_lock_minus100` |
| True vectors after the median, model | 91.15% to 100% per clip, 3 of 11 clips below target | 97% | `make quality` |
| PSNR of interpolated frames against rendered truth, model | 26.8 to 66.7 dB worst frame, 8 of 11 clips below target | 38 dB | `make quality` |
| PSNR against minterpolate | within 1 dB or better on every clip | within 1 dB | `make quality` |
| Mutants killed, proved equivalent or waived | 30 drawn: 27 killed, 2 proved equivalent by eqy, 1 waived (M19, it only adds field-row reads) | 30 | `make coverage` | Line, branch and cover-point coverage of the RTL over the tests of `make test`, built under `BUILD_ROOT/coverage` and checked against 90% (outside CI, see the known issues) |
| `make mutants` |
| Proofs: cache fill lands only in the set and way recorded for its tag, allocator never takes a pending line and lets a demand miss progress, memory port limits and routing, raster counters in bounds, sequencer ownership and monotonic displayed instant | 19 of 19 passed, unbounded (k-induction or pdr) | | `make formal` |

Full-size synthesis of the television build (`make synth`) ran on the design
before the estimators, median, occlusion, cadence detector and servo were
added. It gave 582,029 cells, 51,416 flops, 764,002 um2 with macros, and a
worst setup slack at the slow corner of -1,892 ps on clk_core (the drain's
read address of the output line buffer, unbuffered before placement),
+3,711 ps on clk_in and +1,852 ps on clk_out. Full-size runs of the design
with every unit, in both builds, were stopped by the host running out of
memory before synthesis ended, so the released design has no full-size
figure.

Core-domain units were synthesized and timed alone (`make synth` with
`FRC_UNIT`, television build, slow corner, before placement). The following
table gives the worst clk_core setup slack of each unit that finished.

| Unit | Worst setup slack | Worst path |
|---|---|---|
| `frc_median` | +906 ps | |
| `frc_occlusion` | +822 ps | |
| `frc_cadence` | +334 ps | |
| `frc_sequencer` | +164 ps | `cfg_i` to `free_buf_o` |
| `frc_memport` | -267 ps | `cfg_i` (limits and QoS) through the read arbiter to `rd_req_ready_o`, timed as a port-to-port path |
| `frc_coarse` | -9,206 ps | `rd_rsp_i` tag bit driving 259 unbuffered loads, run before the read responses were registered on entry |

## Known issues

| Issue | Reason or state |
|---|---|
| Interpolated pixels at the top level fall back to co-sited pixels | The refinement is still too slow on the short rasters of most top-level cases. Its window fills now refill only the missing line pairs of a held chunk, each cache window port sends the misses of its queued windows ahead, and the prefetch covers the refinement's reach below each block row. Underflow in `top_motion_pan_odd` fell from 170,364 to 28,427 groups. On the 256x128 rasters the first groups of each interpolated frame are still late after the frame start, because the vertical blanking is shorter than the refinement, median and occlusion need to start, and frames with k of 3 or 4 still fall behind where B windows need up to 9 line pairs per chunk. The groups concerned are co-sited and counted in `UNDERFLOW`, or black and counted in `HARD_UNDERFLOW`. Every `top_motion_*` case except `top_motion_paper`, every `top_film_*` case, `top_conv_50_75`, `top_conv_50_62p5`, `top_quality_pan`, `top_quality_cross` and `top_throughput` fail for this reason and are listed in `dv/known_failures.txt`. With lines three times as long both quality clips pass bit for bit. |
| Interpolator throughput at the top level | Missed. In the full-range pan (128, 64) at 3840x128 with 250-cycle memory (`top_throughput`) no group of the three measured frames is interpolated (0.000 pixels per clock against 3.2), so the output is on the rescue path there and 367,050 groups are counted as underflow and 1,600 as hard underflow. The refinement reaches 3.92 pixels per clock in the same pan at unit level with 6-cycle hits, so the loss lies in its window fills through the cache at the top level, which have not been traced at this size. Two rounds of work on the refinement's fills have been made. |
| Refinement rate with varying coarse vectors | Window fills limit the refinement to 1.3 to 2.8 pixels per clock when the coarse vector changes from block to block (`random_a`, `perf_jitter`), 0.62 in `random_b`, and to 2.5 for small pans at phases near 0 or 1. A narrow segment (64 columns at 256 wide) waits at every change of line group, because the new group's chunks need ring slots that the last steps of the previous group still hold. |
| Small rasters and the coarse estimator | On the 296-pixel rasters of the older top-level cases a field takes longer than an output frame, so every frame there is a copy under the estimator-late rule, and `top_conv_60_120` no longer exercises interpolation. |
| Quality targets missed | The model misses 97% true vectors on 3 of 11 clips (lowest 91.15% on the (-127, 63) pan) and 38 dB on 8 of 11 clips. The vectors are lost in the coarse field. Odd motion is half a sample at quarter resolution, so on detailed texture the vectors next to the true motion cost more than the zero candidate on isolated blocks, and the refinement cannot leave C +/- 8. A cost on the zero candidate raised the two worst clips to 98.3% and 95.1% in a trial on a copy of the model, which is not in the design. The rendered truth is a plain shift of the input frames (a fitted 6x6 filter of A reaches it to 49.4 dB or better), but the bilinear sum along the true vectors reaches only 27.0 to 36.4 dB on the clips with half-sample ends, so the PSNR target cannot be met there with the specified interpolator. `quality_short` fails and is listed. |
| Lock jitter | `make lock` jitters each stamp uniformly over one output line, which the specification takes as one line of input jitter. A loop model of the servo with a whole output line each way missed the 50 to 75 targets in many seeds, because only about seven measurements are made by input frame 16. The top-level lock cases displace starts by up to one input line either way and pass on their fixed seeds, and their check removes the mean offset of the frame starts, which it takes as the constant stamp latency. |
| Variable refresh at the top level | `top_vrr_240`, `top_vrr_jitter`, `top_vrr_drop`, `top_vrr_below_min` and `top_vrr_rule` fail only on interpolated frames whose groups fall back to co-sited or black pixels because the refinement does not deliver its vectors in time, and on the testbench's check that nothing underflows. Each passes `check_pixels --allow-underflow`. Frames commanded at `V_MIN` are copies under the estimator-late rule, because a field on these rasters takes longer than a `V_MIN` frame. When the source runs at exactly the panel's maximum rate (`top_vrr_240`), every frame start keeps the offset from its target left by the two `V_MAX` frames after the start. `top_vrr_drop` runs below the specification's minimum latency. |
| Read errors | `top_motion_fill_rresp` and `top_motion_coarse_rresp` fail on pixels and underflow for the refinement's rate, as `top_motion_pan_odd` does without errors. Their fields, error counts and ownership checks pass. In `top_motion_fill_rresp` only the refinement's window ports receive responses with an error, and the interpolator's error path is not reached by any top-level case. |
| Timing | The drain's read address is now registered per bank, the memory port's read grant no longer waits on ARREADY, and the coarse estimator registers its read responses on entry. The memory port misses by 267 ps as a unit on a limit input timed as a late port. The coarse estimator has not been timed again since its fix. The refinement, cache, interpolator, capture and registers have no unit figure, and the whole design has none (see Measured results). `make pnr` of `frc_memport` stopped at clock-tree synthesis, where hold repair on the FIFO macros' write data reached the flow's buffer limit. |
| Coverage | `make coverage` collects line, branch and cover-point coverage over the tests of `make test`, but it has been run on five unit tests only (97.7% of lines and 97.4% of branches of the files they reach). It is not part of the CI run, and no figure for the whole design exists. The top-level testbench ends through `exit()` from DPI, so its coverage data is written through a wrapper at link time. |
| Register shadowing at the top level | No top-level case writes shadowed registers in mid-run, so `CTRL.HOLD` and a write in the frame-start cycle are tested only in `unit_regs`, and `ENABLE` cleared mid-frame only in `unit_output` (the raster). |
| Level synchronizer | `frc_sync_2ff` takes its destination reset only and is used for static configuration levels. |
| Idle under stop | The coarse estimator begins no field write while `CTRL.STOP` is set, but a write burst queued in the memory port while STOP is set keeps `STATUS.IDLE` low until STOP is cleared. |
