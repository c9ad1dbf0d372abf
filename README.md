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
| APB4 registers with shadow and active copies, 44 counters, per-frame statistics, 13 interrupts, C header | registers | `unit_regs*`, `top_registers`, `top_shadow_*` |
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
| Refinement rate, full-range pan (128, 64), 3840x32, k = 15, 6-cycle hits | 3.756 pixels per clock | 3.2 | `make test`, `unit_refine` (perf_pan4k_k15) |
| Refinement rate, same pan at k = 7 with 37% of the coarse vectors small and random, 6-cycle hits | 1.366 pixels per clock | 3.2 | `make test`, `unit_refine` (perf_pan4k_mixed) |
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
| Mutants killed, proved equivalent or waived | 30 in the table: 26 killed, 2 proved equivalent by eqy, 2 waived (M19 only adds field-row reads, M31 only adds row-store reads). M21 left the table when its line was rewritten, and M31 was drawn in its place | 30 | `make mutants` |
| Proofs: cache fill lands only in the set and way recorded for its tag, allocator never takes a pending line and lets a demand miss progress, memory port limits and routing, raster counters in bounds, sequencer ownership and monotonic displayed instant | 19 of 19 passed, unbounded (k-induction or pdr) | | `make formal` |

Full-size synthesis of the television build (`make synth`) last ran to
the end on the design before the estimators, median, occlusion, cadence
detector and servo were added. It gave 582,029 cells, 51,416 flops,
764,002 um2 with macros, and a worst setup slack at the slow corner of
-1,892 ps on clk_core (the drain's read address of the output line buffer,
since registered per bank), +3,711 ps on clk_in and +1,852 ps on clk_out.
The design with every unit has no full-size figure in either build. Its
television run, on the release before the unit fixes below, took Yosys to
13.8 GB and was stopped after three hours and ten minutes, an hour of it in
technology mapping (ABC, a further 7 GB), and the gaming run was not started
(see the known issues).

Units were also synthesized and timed alone (`make synth` with `FRC_UNIT`,
television build, before placement). The unit SDC gives each port 40% of
the cycle outside the unit, so a path from an input port straight to an
output port has 20% of the cycle, which is tighter than at the top level.
The following table gives the worst clk_core setup slack at the slow corner
of each unit that finished. The median, occlusion and cadence figures come
from the previous release's RTL, and the occlusion's two line RAMs have since
been merged into one.

| Unit | Worst setup slack | Worst path |
|---|---|---|
| `frc_median` | +906 ps | |
| `frc_occlusion` | +822 ps | |
| `frc_regs` | +370 ps | `psel_i` to `pslverr_o`, timed as a port-to-port path |
| `frc_cadence` | +334 ps | |
| `frc_sequencer` | +161 ps | `cfg_i` to `free_buf_o`, timed as a port-to-port path |
| `frc_output` | +46 ps (clk_out +1,852 ps) | `cfg_i` (servo integral gain) to the servo's product register |
| `frc_coarse` | +14 ps | `qh_q` to the write request `wr_req_o`, an output port |
| `frc_memport` | +14 ps | `cfg_i` (coarse read limit) through the read arbiter to `rd_req_ready_o`, timed as a port-to-port path |
| `frc_capture` | -104 ps (clk_in +3,724 ps, and +1,703 ps at 297 MHz in the gaming build) | `wr_rsp_i` through the writer's response and the frame unit's drop count to `events_o`, timed as a port-to-port path |

The refinement, cache and interpolator have no unit figure. The cache's unit
run was stopped by the host running out of memory during mapping, and the
refinement's unit run was stopped for memory before mapping (see the known
issues). Memory macros per core-domain unit in the television build, counted
after the flow's elaboration step, are: capture 35, cache 254 (128
fakeram7_256x256, 64 fakeram_256x128 and 62 register files), coarse estimator
272, interpolator 110, median 44, occlusion 24 and memory port 10.

## Known issues

| Issue | Reason or state |
|---|---|
| Interpolated pixels at the top level fall back to co-sited pixels | The refinement is still too slow on the short rasters of most top-level cases. Its window fills now refill only the missing line pairs of a held chunk, each cache window port sends the misses of its queued windows ahead, and the prefetch covers the refinement's reach below each block row. Underflow in `top_motion_pan_odd` fell from 170,364 to 28,427 groups. On the 256x128 rasters the first groups of each interpolated frame are still late after the frame start, because the vertical blanking is shorter than the refinement, median and occlusion need to start, and frames with k of 3 or 4 still fall behind where B windows need up to 9 line pairs per chunk. The groups concerned are co-sited and counted in `UNDERFLOW`, or black and counted in `HARD_UNDERFLOW`. Every `top_motion_*` case except `top_motion_paper`, every `top_film_*` case, `top_conv_50_75`, `top_conv_50_62p5`, `top_quality_pan`, `top_quality_cross` and `top_throughput` fail for this reason and are listed in `dv/known_failures.txt`. With lines three times as long both quality clips pass bit for bit. |
| Interpolator throughput at the top level | Missed. In the full-range pan (128, 64) at 3840x128 with 250-cycle memory (`top_throughput`) no group of the three measured frames is interpolated (0.000 pixels per clock against 3.2), and 367,050 groups are counted as underflow and 1,600 as hard underflow. Counters bound into a testbench build outside the repository show that the refinement delivers 1.64, 0.92 and 1.60 pixels per clock in these frames (k = 7, 15 and 7), below the 2.59 that the raster consumes, so the interpolator stays behind the drain and skips every group. The median, the occlusion unit and the interpolator never hold the refinement up. The coarse field of this pan keeps the true vector on about 63% of the blocks and changes vector between neighbours on 35%, so most steps hold none of their chunks. At k = 15 the A window port needs about 22 windows per segment and step, and at k = 7 the B port waits on cache misses for about a third of the frame, while rescue reads take as much memory bandwidth as the cache. With 6-cycle hits the refinement reaches 1.366 pixels per clock on such a field (`perf_pan4k_mixed`). A frame that the refinement does not finish also leaves rows 0 and 1 of the next frame unprefetched, and the next frame then delivers its first vectors about 5,000 cycles after its frame start. A fix needs a wider window fill path (more rows per window or a second port per frame), a prefetch along the refinement's own reach, or better coarse fields, which is an architecture change not made here. |
| Refinement rate with varying coarse vectors | Window fills limit the refinement to 1.3 to 2.8 pixels per clock when the coarse vector changes from block to block (`random_a`, `perf_jitter`), 0.62 in `random_b`, and to 2.5 for small pans at phases near 0 or 1. A narrow segment (64 columns at 256 wide) waits at every change of line group, because the new group's chunks need ring slots that the last steps of the previous group still hold. |
| Small rasters and the coarse estimator | On the 296-pixel rasters of the older top-level cases a field takes longer than an output frame, so every frame there is a copy under the estimator-late rule, and `top_conv_60_120` no longer exercises interpolation. |
| Quality targets missed | The model misses 97% true vectors on 3 of 11 clips (lowest 91.15% on the (-127, 63) pan) and 38 dB on 8 of 11 clips. The vectors are lost in the coarse field. Odd motion is half a sample at quarter resolution, so on detailed texture the vectors next to the true motion cost more than the zero candidate on isolated blocks, and the refinement cannot leave C +/- 8. A cost on the zero candidate raised the two worst clips to 98.3% and 95.1% in a trial on a copy of the model, which is not in the design. The rendered truth is a plain shift of the input frames (a fitted 6x6 filter of A reaches it to 49.4 dB or better), but the bilinear sum along the true vectors reaches only 27.0 to 36.4 dB on the clips with half-sample ends, so the PSNR target cannot be met there with the specified interpolator. `quality_short` fails and is listed. |
| Lock jitter | `make lock` jitters each stamp uniformly over one output line, which the specification takes as one line of input jitter. A loop model of the servo with a whole output line each way missed the 50 to 75 targets in many seeds, because only about seven measurements are made by input frame 16. The top-level lock cases displace starts by up to one input line either way and pass on their fixed seeds, and their check removes the mean offset of the frame starts, which it takes as the constant stamp latency. |
| Variable refresh at the top level | `top_vrr_240`, `top_vrr_jitter`, `top_vrr_drop`, `top_vrr_below_min` and `top_vrr_rule` fail only on interpolated frames whose groups fall back to co-sited or black pixels because the refinement does not deliver its vectors in time, and on the testbench's check that nothing underflows. Each passes `check_pixels --allow-underflow`. Frames commanded at `V_MIN` are copies under the estimator-late rule, because a field on these rasters takes longer than a `V_MIN` frame. When the source runs at exactly the panel's maximum rate (`top_vrr_240`), every frame start keeps the offset from its target left by the two `V_MAX` frames after the start. `top_vrr_drop` runs below the specification's minimum latency. |
| Read errors | `top_motion_fill_rresp` and `top_motion_coarse_rresp` fail on pixels and underflow for the refinement's rate, as `top_motion_pan_odd` does without errors. Their fields, error counts and ownership checks pass. In `top_motion_fill_rresp` only the refinement's window ports receive responses with an error, and the interpolator's error path is not reached by any top-level case. |
| Timing | The coarse estimator, memory port, sequencer, output timing and register file meet 400 MHz alone at the slow corner before placement. The capture unit misses by 104 ps alone on a path from its write-response input to its event output, which the unit SDC leaves 20% of the cycle. At the top level that path starts at the memory port's response register and ends at the register file's counters, and it was not fixed. The cache's unit run was stopped by the host running out of memory during mapping, and the interpolator was not run alone. `make pnr` of `frc_memport` stopped at clock-tree synthesis in the previous release, where hold repair on the FIFO macros' write data reached the flow's buffer limit. |
| Full-size synthesis | Missed after two attempts. `make synth` has not run to the end on the design with every unit. The first attempt was stopped by the host running out of memory, and the second, on the television build alone, was stopped after three hours and ten minutes in technology mapping, with Yosys at 13.8 GB and ABC at 7 GB. The gaming build was not run. The best figures are the unit runs of the Measured results and the earlier full run of the design without the motion path. The size comes mostly from the refinement (next row). |
| Size of the refinement | The refinement keeps its windows in registers (about 164,000 flops) and reads each of the 48 candidates of a cycle through its own 32-way row select and 64-way sample selects, which comes to an estimated 5.7 million two-input multiplexers. Its unit synthesis was stopped for memory before mapping, and it makes the full-size run take about 13 GB in Yosys. The figure is a count from the RTL, not a measurement. Sharing the row selects between candidates with the same row, or windows in banked RAM, would cut it. |
| Coverage | `make coverage` collects line, branch and cover-point data over every test of `make test`, and the top-level testbench writes its data in its own exit function. It has not yet run to the end over the whole suite. The 26 tests with data (four model tests, 19 unit tests, the testbench self-test and six top-level cases) reach 98.9% of lines and 98.6% of branches of the files they reach, and 102 of the 115 cover points. `frc_median_filter.sv` is at 82.1% of branches. Coverage is not part of the CI run, because the build and simulation cost of coverage at the top level has not been measured in full. |
| Register shadowing at the top level | `top_shadow_midframe`, `top_shadow_hold` and `top_shadow_frame_start` write the phase step, latency and sync positions in mid-frame, under `CTRL.HOLD` and in the copy cycle of the frame start, and pass, as does `top_enable_restart`, which clears `CTRL.ENABLE` in mid-frame and sets it again. The model follows only writes of `SEQ_LATENCY`, `SEQ_CTRL`, `CUT_THRESH`, `H_SYNC`, `V_SYNC`, `SYNC_POL` and `CTRL`. The first two cases allow underflow, because their 480-pixel lines make interpolated frames underflow. |
| Level synchronizer | `frc_sync_2ff` takes its destination reset only and is used for static configuration levels. |
| Idle under stop | The coarse estimator begins no field write while `CTRL.STOP` is set, but a write burst queued in the memory port while STOP is set keeps `STATUS.IDLE` low until STOP is cleared. |
