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
     clk_in                          clk_core                                      clk_out
                ┌────────── free buffers ◄─────────┐
                ▼                                  │
AXI4-Stream ─► capture ─► cadence detector ─► sequencer ─► descriptors to the cache,
               │ │ │      (television build)       ▲       estimators, motion path,
               │ │ │                  frame starts │       interpolator, registers
               │ │ └─ input frames, stamps ─► output timing ──────────────────────► DE/HS/VS/data
               │ │                            frame timer, lock servo or       ▲
               │ │                            variable refresh, output   words │
               │ │                            FIFO, raster                     │
               │ └─ pages ─► buffer pages ─► cache, coarse estimator,          │
               │ tiles, quarter copy         rescue reader                     │
               │     coarse estimator ─► refinement ─► median ─► occlusion ─► interpolator
               │       │ fields             ▲ tile ports                motion │  line buffer,
               │       │                    ▼                                  │  drain, rescue
               │       ├─ vectors ─────► reference cache ◄──── window ports ───┤  reader
               ▼       ▼                    ▼ fills                            │
            memory port, AXI4 master ◄───────────────────── rescue reads ──────┘
                                                           registers (APB4), irq_o
```

The lock servo is built in the television build and variable refresh in the
gaming build, whose capture feeds the sequencer directly. Capture writes the
tile and quarter pages of each buffer it takes into the buffer page table,
and the cache, the coarse estimator and the rescue reader address a buffer
through that table. The sequencer also sends invalidations and bank bits to
the cache, and it takes field-ready from the coarse estimator and
retirements from the interpolator. Output timing gives capture its core time
and sends frame starts to the sequencer, the cache, the coarse estimator and
the interpolator. The motion path starts a frame at the frame start or when
the interpolator replays a frame after an output reset. The cache's prefetch
asks the coarse estimator for coarse vectors, and the cache also takes the
interpolator's consumed row and the refinement's busy state. The rescue
reader tells the memory port while a first-band read is on its way, so that
the port holds the cache's reads. The registers configure every unit and
collect their events and status. A reset synchronizer is placed in the top
level for each clock domain.

## Status

Every unit of the block plan is built and passes its own tests: capture,
cadence detector, sequencer, output timing with the frame-lock servo and
variable refresh, reference cache, coarse estimator, refinement, vector
median, occlusion, interpolator, memory port and registers. The refinement
searches a patch around the clamped left result in 32x32 register windows that
the cache fills a tile at a time. It touches the tiles of up to sixteen steps
ahead, so that the cache fills a miss before the window fill reads the tile by
its way, and it reaches 3.40 to 3.90 pixels per clock in its unit test with
every touch a hit, and 3.73 to 3.86 in the full-range pan behind a cache
model with 300-cycle misses. At the top level every motion case at the
specified start-time blanking matches the model in every vector field and
output pixel, and every frame is read at the buffer layout it was captured
with. The full-range pan sends no black group, but its motion path starts
later than the start time, so the first lines of each frame go out
co-sited. The interpolator's throughput target is missed in that pan (about
2.1 pixels per clock against 3.2), the frame lock misses its target at 24
to 120 with uniform jitter, and the quality targets are missed on some clips.
The cadence detector, output timing, registers and sequencer have been
through layout on this release's RTL and SDC and meet setup and hold at both
corners. Capture routed globally but did not finish detailed routing, and the
television build's chip was synthesized and timed before placement (see the
known issues).

## Features

| Feature | Unit | Checked by |
|---|---|---|
| AXI4-Stream capture into 32x8 tiles, quarter-resolution copy, tile signatures and frame difference, stream format errors, a page table that keeps each buffer's tile and quarter pages from its take, so every frame is read at the layout it was captured with | capture, buffer pages | `unit_capture`, `top_format_errors`, `top_shadow_layout`, `top_enable_restart_layout`, `check_capture` and `check_ownership` in the top-level cases named in the test plan's section "Features" |
| 3:2 and 2:2 lock from frame differences, film times, repeats freed at once, release within one frame (television build) | cadence detector | `unit_cadence`, `top_film_*` |
| Source list, exact rational phase by sequential divider, step 1/2 to 1/16, special cases, estimator-late rule, buffer ownership that numbers started and retired frames, so that any number of frames can wait to retire behind one whose reads are held, and bank bits | sequencer | `unit_seq_*`, `seq_ownership` proof, `check_phase`, `check_ownership`, `top_stop_held`, `top_read_held` |
| Programmable raster, frame-start stamps, per-frame release of the vertical total, PI lock servo measured at every input frame with a gain schedule and fractional line accumulator and restarted by a new N or M (television build), variable refresh between panel limits (gaming build), the last frame before a disable drained as any other, no word from before a stop shown after the next enable | output timing | `unit_output`, `unit_lock`, `model_lock`, `top_lock_*`, `top_servo_ratio_change`, `top_disable_*`, `top_vrr_*`, `check_vrr` in every `top_vrr_*` run but `top_vrr_rule` |
| 2,048-tile cache with two window ports and two tile ports, out-of-order fills by tag, a demand miss of the current row that may take a way reserved for a later row and never the reverse, a touch victim order that takes lines of rows after the touch's rank before unread lines and the oldest unread line last, touches that pin a line until its take (at most three pinned lines per set), six tiles in assembly per tile port, invalidation that waits for every fill and open tile read of its buffer, prefetch along coarse vectors and the refinement's reach, a next-frame walk that survives the frame start and leaves no record of its tiles when its schedule is withdrawn | reference cache | `unit_cache`, `unit_cache_touch`, `unit_cache_rate`, `cache_alloc` and `cache_set` proofs, `top_walk_after_copy` (`check_start_window`) |
| Two-pass 3D recursive search on 4x4 quarter-resolution blocks, eight candidates with a programmed penalty per kind, symmetric about the phase, fields in memory, global median, the current field as the previous final field of the next estimate, so that after an output reset the field of the dropped schedule is written over and the field being shown is not | coarse estimator | `unit_coarse`, `check_fields` in every `top_motion_*` run, `top_reset_out_ready_field`, `top_reset_out_ready_field_gaming` |
| Per-pixel search of the reference paper, four lanes of four segments, 32x32 register windows filled a tile at a time with reuse, touches sixteen steps ahead of the fill with 128 pins per port and takes by way, patch reads around the clamped left result, C, H and V scored from bands, flat all-pairs compare | refinement | `unit_refine`, `unit_refine_fill` |
| 3x3 componentwise vector median, divergence and residual occlusion decision, fade | median, occlusion | `unit_median` |
| Bilinear 1/8-pixel interpolation with chroma on the chroma grid, six-slot output line buffer, drain, rescue reader whose first band of a frame ends at its half tile row, replay after an output reset, given up and counted when it misses the first active beat of the restarted raster, every group of a frame with A that retires without starting counted as a hard underflow, however many frame starts wait behind a frame whose reads are held | interpolator | `unit_interp`, `check_pixels`, `top_reset_out_late_replay`, `top_retire_unstarted`, `top_retire_stop`, `top_stop_held`, `top_stop_held_long`, `top_read_held`, `top_read_held_long` |
| AXI4 master with QoS, per-client limits, 32 reads, read-after-write ordering, cache held to four reads while a rescue read of a frame's first band waits, stop with drain of accepted work, and idle, which `STATUS.IDLE` combines with capture's, beat counters | memory port | `unit_memport`, `top_stop_idle`, `top_quiesce`, DRAM model in every `top_*` run |
| APB4 registers with shadow and active copies, 47 counters, per-frame statistics, 13 interrupts, C header checked against the specification's tables | registers | `unit_regs*`, `top_registers`, `top_shadow_*` (among them `top_shadow_random`), `top_enable_restart` |
| Crossings that flush both halves on a one-sided reset, the far half entering reset on an edge of its own clock, the frame start and the mark of a restarted raster's first frame start carried as data bits of the raster's line start, a reset synchronizer per clock domain | common wrappers in capture and output timing, synchronizers in the top level | `unit_common`, `unit_output` (with a synchronizer model whose first stage resolves a cycle late at random), `top_reset_*` |
| Television and gaming builds from one source (gaming: 2560x1440, 16 buffers, no cadence detector, variable refresh) | top level | `make lint`, `make elab`, `unit_regs_gaming`, `top_gaming_240`, `top_vrr_*` |

## Running

The checks use the tools of the rtl-flow machine image (Verilator 5.052,
slang, Verible, Yosys with read_slang, SymbiYosys, eqy, Python 3 with NumPy,
OpenROAD-flow-scripts for ASAP7) and ffmpeg, which `.ci/run` installs from
Debian's packages.

```
make -j8 -O lint elab coverage mutants formal
```

The targets run side by side and each prints its output when it ends.
`make coverage` runs `make test` once with coverage and then checks the data.
The mutants run beside it, and each takes its unchanged-design result from
the status of its unit test as soon as that test ends.
`make test` runs `JOBS` tests at once (`nproc` by default), longest first by
the previous run's times, and prints results in list order. Verilator builds
share a ccache folder under `BUILD_ROOT` when ccache is installed. A unit
test build compiles with `VERILATOR_JOBS` threads (2 by default), and
`unit_refine` runs `UNIT_JOBS` of its cases at once (4 by default).

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the television and gaming builds |
| `make elab` | Yosys elaboration of both builds, checked for latches, loops, undriven and multiply driven nets |
| `make test` | Builds the three top-level testbenches side by side, then runs the unit tests, model self-tests and top-level tests listed in `dv/tests.list`, ending in one summary line |
| `make coverage` | Runs `make test` once with line, branch and cover-point coverage of the RTL, built under `BUILD_ROOT/coverage`, and checks each build against 90% of lines and branches and the cover points of `doc/test_plan.rst` |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of `rtl/` |
| `make formal` | SymbiYosys proofs at small sizes in `dv/formal/`, each with its Verilator twin |
| `make lock` | The 2,000-frame lock runs of the timing units (about 30 minutes, outside CI) |
| `make quality` | Picture quality of the motion model on 22 generated clips, point-rendered and camera-like, against ffmpeg's minterpolate, two clips at a time (about 4 minutes, outside CI) |
| `make throughput` | The long top-level throughput runs of `dv/throughput.list` (`top_throughput` at 3840x128 and `top_throughput_long` at 3840x256, both at the start-time blanking), summarized as in `make test` (outside CI) |
| `make synth` | Bottom-up synthesis of both builds on ASAP7, one run per module listed in `syn/modules.txt`, and timing of the stitched netlist before placement (hours, outside CI) |
| `make pnr` | The stock OpenROAD flow on single core-domain units, `PNR_UNITS` naming them (outside CI) |

Top-level cases live in `dv/tests/cases/` and run alone with
`dv/tb/run.sh NAME`. The testbench checks the ports on the fly. After the
run the checkers that the case names compare the captured frames, the
descriptors, the vector fields, every output pixel, buffer ownership and the
status registers with the NumPy model in `dv/model/`. `make test` runs
short versions of the lock, quality and throughput measurements
(`unit_lock`, `quality_short`, `top_throughput_short`).
A top-level case run with `+TRACE=1` (`dv/tb/run.sh NAME +TRACE=1`) also
writes `trace.log`, one line per output frame with the refinement's busy and
wait cycles, the touch walker's lead against the fill latency, misses,
fills, evictions and refetches per requester, the motion path's first events
and the black groups of the frame start.
Every top-level run also writes `drain.log` (`dv/tb/frc_tb_drain_log.sv`),
which names each group that the drain sent co-sited or black, and
`check_pixels` holds those groups to the co-sited pixel or black, every other
group to the model, and `UNDERFLOW` and `HARD_UNDERFLOW` to the flagged
groups exactly.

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
| Coarse estimator, 250-cycle memory shared as at the top level (three own reads of a coarse limit of four, 20 other bursts on the read data) | 2.75 M cycles for 3840x2160 (325,906 at 3840x256, scaled) | 3.0 M | `make test`, `unit_coarse` (perf4k_shared) |
| Coarse estimator at the top level, first quarter-line or field-row read to last field write, full-range pan | 2.50 M cycles for 3840x2160 (148,251 at 3840x128, scaled) | 3.0 M | `make throughput`, `top_throughput`, on earlier RTL and not run in this release |
| Coarse estimator at the top level, same pan, 22 fields of the short run | 2.38 M cycles for 3840x2160 (140,874 at 3840x128, scaled) | 3.0 M | `make test`, `top_throughput_short` |
| Refinement rate, full-range pan (128, 64), 3840x32, 6-cycle hits | 3.897 pixels per clock at k = 8, 3.816 at k = 15 | 3.2 | `make test`, `unit_refine` (perf_pan4k, perf_pan4k_k15) |
| Refinement rate, same pan at k = 7 with 37% of the coarse vectors small and random, 6-cycle hits | 3.754 pixels per clock | 3.2 | `make test`, `unit_refine` (perf_pan4k_mixed) |
| Refinement rate, coarse vector changing on every block, 3840x32, 6-cycle hits | 3.566 pixels per clock at k = 1, 3.578 at k = 15 | 3.2 | `make test`, `unit_refine` (perf_vary_k1, perf_vary_k15) |
| Refinement rate, small pan (6, 2), k = 1, 3840x16 | 3.480 pixels per clock | 3.2 | `make test`, `unit_refine` (perf_small_k1) |
| Refinement rate, odd pan with coarse vectors rounding either way per block at 256x32, and random fields at 128x32 | 3.486 (perf_jitter), 3.396 (random_a), 3.459 (random_b) pixels per clock | 3.2 | `make test`, `unit_refine` |
| Refinement lookups (touches and reads) per step and frame, 6-cycle hits, no port stall | 4.98 in the full-range pan, 7.8 to 12.2 on a field changing on every block at k = 1 and 15, 16.4 on B in the small pan at k = 1 | | `make test`, `unit_refine` |
| Refinement rate, full-range pan behind the testbench's cache model (300-cycle misses, 360 lines per port at 3840x32, 600 at 3840x64) | 3.860 and 3.778 pixels per clock at k = 8 and 15 on 3840x32, 3.733 and 3.760 on 3840x64, with 117 to 960 misses per port | 3.2 | `make test`, `unit_refine` (miss_pan4k, miss_pan4k_k15, miss_tall_pan4k, miss_tall_pan4k_k15) |
| Refinement rate, field changing on every block behind the same cache model | 3.348 and 3.427 pixels per clock at k = 1 and 15 on 3840x32, 2.666 and 2.755 on 3840x64, with up to 6,988 misses on one port | | `make test`, `unit_refine` (miss_vary_k1, miss_vary_k15, miss_tall_vary_*) |
| Refinement rate with tile answers about 105 cycles late | 0.931 pixels per clock | | `make test`, `unit_refine` (tile_slow) |
| Refinement, median and occlusion on a pair of each short quality clip | 32,768 vectors and 8,192 median and motion groups per clip match the model, refinement at 3.510 (pan) and 3.645 (crossing) pixels per clock | bit-exact | `make test`, `unit_refine` and `unit_median` (clip_pan, clip_cross) |
| Tile port of the cache | a hit is answered 5 cycles after acceptance, one tile per cycle; 0.966 tiles per cycle with the interpolator's windows on the same side in 80% of cycles, 0.870 with windows in every cycle | 0.8 | `make test`, `unit_cache` (tile_hits, tile_pressure_80, tile_pressure) |
| Tile port touches | a touch of a valid line that raises no reservation is answered 4 cycles after acceptance, and its take within 5 cycles | | `make test`, `unit_cache_touch` (touch_hit) |
| Coverage over the instrumented `make test`, each build over its own file list | television 99.2% of 7,986 lines and 98.6% of 2,430 branches, gaming 99.1% of 7,819 lines and 98.6% of 2,380 branches, 186 of the 186 cover points of `doc/test_plan.rst` hit, every exclusion of `dv/coverage/exclusions.txt` with its reason | 90%, 90%, every planned point | `make coverage` (in `.ci/run`) |
| Top level, cases that match the model in every vector field and output pixel | every top-level case of `make test` except `top_throughput_short`, the one listed in `dv/known_failures.txt`, among them the estimator-late cases `top_motion_late` and `top_late_reset_out`, the two-object example of the reference paper, 50 to 75 at half step, the 3:2 break, the thin line, ends leaving the picture, every `top_film_*` case, the variable-refresh cases with interpolated inserted frames, eight random motion cases, the last frame before a disable (`top_disable_late_fills`, `top_disable_fill_errors`), frames that retire without starting (`top_retire_unstarted`, `top_retire_stop`) and a new servo ratio (`top_servo_ratio_change`). | bit-exact | `make test` |
| Median and occlusion rate | 4.000 pixels per clock each | 4 | `make test`, `unit_median` |
| Interpolator rate, uniform vectors, 6-cycle cache hit | 3.908 pixels per clock | 3.2 | `make test`, `unit_interp` (throughput) |
| Interpolator rate at the top level, full-range pan (128, 64) at 3840x128, 250-cycle memory, 7 blanking lines (the start time) | 1.755, 2.152 and 1.792 pixels per clock over active lines of the three measured frames (k = 15, 7, 15), REFINE_WAIT 43,614, 26,574 and 44,757 cycles, 669, 549 and 634 tile misses, 429, 98 and 476 refetches, 2,013, 1,891 and 2,160 rescue reads, 533, 486 and 480 black groups | 3.2 | `make throughput`, `top_throughput` (run alone with `dv/tb/run.sh top_throughput +TRACE=1`), on earlier RTL and not run in this release |
| Interpolator rate at the top level, same pan, one measured frame (k = 15, source frames 8 and 9) | 2.086 pixels per clock over active lines, REFINE_WAIT 28,508 cycles, 916 tile misses, 387 refetches, 1,894 rescue reads, 46,921 groups co-sited and none black in the measured frame, 7.99 GB/s (cache 4.67, rescue 1.27, coarse read 0.62, capture 1.37, coarse write 0.06) | 3.2 | `make test`, `top_throughput_short` |
| Memory traffic at the top level, same pan, scaled to 3840x2160 at 120 Hz | 8.02 GB/s (cache 4.66, rescue 1.30, coarse read 0.62, capture 1.37, coarse write 0.06) | 7.3 GB/s | `make throughput`, `top_throughput` (as above), on earlier RTL and not run in this release |
| Interpolator rate in 3:2 film at the top level | 2.921 pixels per clock over active lines of 40 interpolated frames, 2.908 over the 14 whose pair skips source frames | 3.2 | `make test`, `top_film_32` |
| Interpolator fill read errors at the top level, SLVERR on every fill of three tiles, every frame a copy | holes drained co-sited (4,500 groups) or black (1,368), no other group differs, counters and interrupts as specified | | `make test`, `top_interp_fill_rresp` |
| Rescue reads, 3840 wide, interpolator stalled for 72 lines, 250-cycle memory | 0 black groups, every group co-sited | 0 black | `make test`, `unit_interp` (wide_stall) |
| Lock, one input line of jitter (starts displaced up to half an input line either way, uniform and alternating), +100 and -100 ppm, 2,000 output frames | 60 to 120, 50 to 100, 50 to 75 and 24 to 60 in both patterns, and 24 to 120 alternating: lock in 14 or 15 input frames, worst start 0.548 to 0.948 output lines, no slip. 24 to 120 uniform: worst start 1.422 (+100 ppm) and 1.098 (-100 ppm) lines | 16 frames, 1 line | `make lock`, on earlier RTL and not run in this release |
| Lock after input loss, and after a +500 ppm rate change | relock in 14 input frames, worst start 1.123 lines after the rate change | 16 frames, 1 line | `make lock` (loss), on earlier RTL and not run in this release |
| Lock servo loop model, 200 seeds per conversion, pattern and ppm | 60 to 120 uniform: 164 to 170 of 200 seeds meet the target, 24 to 120 uniform: 11 to 13, alternating: 175 to 200 | 200 | `python3 dv/unit/lock/loop_model.py --long`, which no make target runs (`model_lock` of `make test` runs 4 seeds) |
| Lock at the top level, starts displaced up to half an input line either way | 15 input frames, starts within 0.89 (+100 ppm), 0.95 (-100 ppm) and 0.62 (alternating) output lines of their ideal instants, no slip | 16, 1 line | `make test`, `top_lock_plus100`, `top_lock_minus100`, `top_lock_extremes` |
| True vectors after the median, model, with `COARSE_PENALTY` at reset | point-rendered clips 90.76% to 100%, 1 of 11 below target (`quality_cross_pan`); camera-like clips 60.52% to 100%, 2 of 11 below (`quality_camera_pan_m12_6`, `quality_camera_cross_pan`) | 97% | `make quality` |
| PSNR of interpolated frames against rendered truth, model | point-rendered 26.74 to 63.08 dB worst frame, 8 of 11 clips below target; camera-like 27.37 to 68.54 dB, 9 of 11 below | 38 dB | `make quality` |
| PSNR against minterpolate | within 1 dB or better on all 22 clips | within 1 dB | `make quality` |
| Mutants killed, proved equivalent or waived | 31 in the table: 27 killed, 2 proved equivalent by eqy (M06, M14), 2 waived (M19 only adds field-row reads, M31 only adds row-store reads), in `make mutants` run alone on a clean clone after M34 left the table. Rows have since been moved to the lines their text moved to, and `make mutants` was not run on the current table. M05, M21 and M30 left the table earlier when their lines were rewritten, and M34 left it when the touch walker's fill handshake was rewritten for timing. M06, M07 and M35 point at the files that the cache's tile port and prefetcher were split into | 30 | `make mutants` |
| Proofs: cache fill lands only in the set and way recorded for its tag, memory port limits and routing, raster counters in bounds, sequencer ownership with up to 32 frames started and not retired (the harness's own bound) and monotonic displayed instant | passed, unbounded (k-induction), in the run of `.ci/run` on this release | | `make formal` |
| Proofs of the cache allocator with touches, pins and the waiting walk (`cache_alloc`) | bounded, depth 4 (abc bmc3), with its cover at depth 6 and the 200,000-cycle simulation twin (see the known issues) | | `make formal` |
| Proofs of the allocator and the tag store together (`cache_set`): a tile in at most one way of a set, every fill into the set of its tile and the only fill of that tile in flight, no pinned way claimed, at most three pinned lines per set, no fill or line of a buffer after its invalidation until it is requested again | bounded, depth 8 (yices, 369 s), passed, and its cover of a shared set, a waiting walk request and one that finds its tile passed at depth 8; the twin passes 200,000 cycles with 17,783 full sets probed, 2,474 invalidations and 47 waiting walk requests that found their tile on their own compare. A sweep takes 68 cycles, so the last property is reached only by the twin | | `make formal` |

Full-size synthesis (`make synth`) of the television build (`syn/synth.sh
tv`) ran to the end in this release, with every module synthesized on its
final RTL. The gaming build was not run again as a whole, and its figures
are of the RTL before the touch change of the refinement and the cache. The
following table gives the chip figures of each build from the report of
`make synth`, before placement.

| Figure | Television build | Gaming build, earlier RTL |
|---|---|---|
| Cells | 3,398,065 | 2,652,968 |
| Flops | 389,698 | 312,330 |
| Area, standard cells and macros (um2) | 434,912 and 826,270 | 343,764 and 784,499 |
| Macros | 767 | 682 |
| Worst setup slack at the slow corner, clk_core | +61.4 ps, the frame timer's start register to the read address of the cache's tag macros | +194.9 ps |
| Worst setup slack, clk_in and clk_out | +2,334.9 ps and +1,757.5 ps | +1,703.2 ps (297 MHz) and +1,852.1 ps |
| Worst hold slack at the fast corner between units, clk_core | -12.0 ps on 640 endpoints, cache response flops to the interpolator's macro write data | -12.0 ps on 2,521 endpoints |
| Worst hold slack at the fast corner at the chip's outputs | -86.0 ps (clk_core, `irq_o`), -240.8 ps (clk_in, `s_axis_tready_o`), -129.4 ps (clk_out, `vid_data_o`) | not timed then |

The refinement holds 1,899,047 cells and 263,423 flops of the television
build, most of them in its 16 window registers (10,240 flops each), their
four selects and the eight patch cuts. Before placement there is no clock
tree and no hold buffer, so the hold figure on flop-to-macro data is left
to layout. The runs shared the machine with the test suite, so their times
are not a measure of the flow.

`make synth` works bottom-up, and `syn/synth.sh tv` runs the television
build alone. Each module listed in `syn/modules.txt` is synthesized once per
build in a stock OpenROAD flow run of its own, flat inside, and every other
listed module that it instantiates is left to its own run as a black box.
The list holds the units of `frc_top` and the refinement's windows, window
selects, cuts, lanes, loop and bands, which repeat many times and
would take technology mapping of the refinement as one flat run past hours.
`frc_top` is the last run and keeps only its glue. `SYNTH_JOBS` runs (3 by
default) go at once. The netlists are stitched into one hierarchical netlist
per build. Every unit of `frc_top` is timed on its own part of that netlist
with the unit SDC, and then the chip is timed alone with the top-level SDC,
because it needs about 13 GB. The modules below a unit are timed only
inside their unit and the chip. A listed module must be instantiated with
its default parameters, and the stitch stops on any other instance. A run
is reused while the hash of its sources, the packages they name, the
build's defines and the flow configuration is unchanged (`SYNTH_FRESH=1`
runs everything again). The report of each build is written to
`BUILD_ROOT/synth/<build>/report.txt`. Modules named in `SYNTH_SKIP` are
not synthesized and stay black boxes in timing, so the build is reported as
PARTIAL and never as passed. `FRC_UNIT` synthesizes one unit alone and
flat.

The unit SDC gives each port 40% of the cycle outside the unit, so a path
from an input port straight to an output port has 20% of the cycle, which is
tighter than at the top level. The following table gives each unit of the
television build with everything below it, and its worst clk_core setup
slack at the slow corner when timed alone, from the report of `make synth`
on this release (`syn/synth.sh tv`). In the gaming build, on earlier RTL,
every unit had positive slack alone, the least +76.6 ps in `frc_output`. On
this release's RTL the gaming cache and coarse estimator were synthesized
alone and flat (`FRC_UNIT`), with -337.6 ps on 845 endpoints (the same port
path as in the television cache) and +176.6 ps.

| Unit | Cells | Flops | Area with macros (um2) | Macros | Worst clk_core setup slack alone | Worst path |
|---|---|---|---|---|---|---|
| `frc_refine` | 1,899,047 | 263,423 | 260,109 | 2 | +28.0 ps | `frame_start_i` to `events_o`, port to port |
| `frc_cache` | 1,008,790 | 67,349 | 572,645 | 270 | -346.7 ps on 747 endpoints | `motion_start_i` to the read address of the tag macros, port to macro |
| `frc_interp` | 168,150 | 17,946 | 50,872 | 110 | +264.9 ps | `frame_start_i` to `replay_o`, port to port |
| `frc_coarse` | 118,160 | 8,618 | 87,718 | 272 | +172.4 ps | the field writer's `qh_q` to `wr_req_o` |
| `frc_capture` | 50,782 | 9,153 | 112,135 | 35 | +180.8 ps (clk_in +2,334.9 ps) | `free_valid_i` to `free_take_o`, port to port |
| `frc_output` | 44,144 | 5,467 | 5,909 | 0 | -15.5 ps on 1 endpoint (clk_out +1,757.5 ps) | `in_frame_stamp_i` to the servo's `push_target_q`, port to register |
| `frc_median` | 26,505 | 3,343 | 150,948 | 44 | +771.2 ps | `rd_line_q` to `in_ready_o` |
| `frc_sequencer` | 25,209 | 4,238 | 3,572 | 0 | +734.6 ps | `frame_start_i` to the list's unlist mask |
| `frc_regs` | 17,846 | 3,124 | 2,584 | 0 | +372.5 ps | `psel_i` to `pslverr_o`, port to port |
| `frc_occlusion` | 17,117 | 2,724 | 8,933 | 24 | +909.1 ps | `frame_start_i` to `line_q` |
| `frc_memport` | 16,992 | 3,520 | 5,038 | 10 | +56.8 ps | `rd_req_valid_i` of one client to `rd_req_ready_o` of another, port to port |
| `frc_cadence` | 2,884 | 339 | 380 | 0 | +334.1 ps | `src_valid_i` to `src_valid_o`, the pass-through of an inactive detector |

The cache writes its tag RAMs a cycle after the allocator's choice, from
registers of their own, with two forwarding registers for reads in between,
and gives every data bank its own fill data net. Before that change the
cache missed by 278.6 ps on 42,000 endpoints, on the allocator's set
register through the victim choice to the tag write register and on the
fill row data into 64 bank macros. The sequencer registers the active
`NUM_BUF`, and the memory port registers `MEM_QOS` and `MEM_LIMIT` and
applies `CTRL.STOP` at the arbiter's enable, which took the configuration
off their port-to-port paths (+35 ps and +32 ps before). The refinement's
band store is written through a decode per bank and segment instead of a
shift across the whole store, which removed about 600,000 generic cells.

`make pnr` ran in this release on the RTL and SDC of this release for the
units of the following table, each alone (`PNR_UNITS=<unit>`, television
build). Slack is after extraction at the slow and fast corners, and every
netlist passes the gate-level reset check. `frc_regs` ran before the hold
repair's derate of `syn/repair.tcl`. `frc_sequencer` was laid out again on
its final RTL, with the derate.

| Unit | Setup slack, slow and fast (ps) | Hold slack, slow and fast (ps) | Router DRC | Cells | Area (um2) | Utilization | Flow time | Peak memory |
|---|---|---|---|---|---|---|---|---|
| `frc_output` | +22.0 and +252.0 | +67.3 and +24.3 | 0 | 50,356 | 6,371 | 0.433 | 79 min | 13.1 GB |
| `frc_sequencer` | +547.5 and +972.4 | +71.0 and +24.3 | 0 | 36,624 | 4,413 | 0.496 | 75 min | 9.5 GB |
| `frc_regs` | +218.9 and +347.0 | +78.6 and +16.7 | 0 | 28,337 | 3,298 | 0.512 | 54 min | 7.2 GB |
| `frc_cadence` | +90.4 and +292.4 | +67.5 and +25.6 | 0 | 4,710 | 494 | 0.526 | 14 min | 1.9 GB |

## Known issues

The following table lists every test of `dv/known_failures.txt`, every missed
target and every weakness found so far.

| Issue | Reason or state |
|---|---|
| Interpolator throughput at the top level | Missed. In the full-range pan (128, 64) at 3840x128 with 250-cycle memory at the start-time blanking, `top_throughput_short` (`dv/tb/run.sh top_throughput_short +TRACE=1`) reaches 2.094 pixels per clock over the active lines of its measured frame (k = 15) against 3.2, with 45,802 groups co-sited, none black, REFINE_WAIT 28,709 cycles and 8.00 GB/s of memory traffic scaled to 3840x2160 at 120 Hz against 7.3. Before the touch walker's two-entry step buffer, which lets `step_ready_o` come from a register, the same frame gave 2.159 pixels per clock and 43,796 co-sited groups. The buffer starts an idle walker's step a cycle later, and the refinement then ran short of steps for 1,533 cycles of the frame against 896, and the interpolator stayed behind the drain for 35,400 cycles against 30,953. The trace monitor (`dv/tb/frc_tb_trace.sv`, `+TRACE=1`) gives per frame where the time goes. On the RTL before this release's changes the measured frame gave 1.965 pixels per clock and 328 black groups. The refinement was busy for 180,219 cycles of the frame and waited 50,556 of them, 28,436 on touches not yet answered, because the touch walker led the window fill by 324 cycles at the median while a fill took 535 (650 at the 90th percentile) under the pan's load, and 22,104 on take answers with the line present, because a window bank is filled only after the search two steps back has released it. The tile ports missed on 920 touches and 153 reads and the window ports on 13 lookups. 70 prefetches were dropped in full sets and the next-frame walk parked 9,462 times. Touches evicted 585 consumed lines, 28 of later rows and 49 of the current row, prefetches and the walk only consumed lines, and 395 tiles were fetched twice in the frame (242 of them prefetches). The median led the interpolator by 0 lines at its lowest, the first motion group came at 15,391 cycles against the start time of 10,300, and no touch took a line that the interpolator had yet to read while a line that section "Touches" of the specification orders before it was free. Three changes followed from the trace, each measured on the same case. (1) A touch distance of 16 steps with 128 pin credits per port, and pin buckets that fold tile-column bits 5 and 6 into bits 3 and 4 so that the four segments of a 3840-wide picture no longer share buckets, raised the frame to 2.248 pixels per clock. The walker's median lead rose to 664 cycles against a fill latency of 524, and the wait on unanswered touches fell to 12,782 cycles. (2) The hold of the cache at four reads while a first-band rescue read waits, with the first band ending at its half tile row, removed every black group (0 in every frame, 304 to 336 per full-range frame before) at the cost of a first motion group about 1,200 cycles later. Both are in this release, which gives the 2.159 above. (3) A third window bank per segment, so that a fill runs two steps ahead of the search, cut the take waits from 22,104 to 2,189 cycles alone and REFINE_WAIT to 12,312 with (1), but the frame reached only 2.090 pixels per clock alone and 2.229 with (1), against 2.248, because the refinement then waited on output room downstream. It adds 65,536 flops and was left out. A cap of 12 prefetch fills while a demand fill is outstanding was measured on top of (1) and left out (2.188). The trace of the measured frame before the step buffer (`dv/tb/run.sh top_throughput_short +TRACE=1`) gives the refinement busy for 180,219 cycles and waiting 36,365 of them: 14,005 on touches not yet answered, 6 on touches not yet issued and 22,354 on take answers. The walker led the window fill by 661 cycles at the median (885 at the 90th percentile) while a fill took 523 (633). The window ports missed on 12 lookups, the touches on 1,270 and the tile reads on 63. 67 prefetches were dropped in full sets. Touches evicted 933 consumed lines, none past their rank and 86 that the interpolator had yet to read, and never took such a line while a consumed line or one past their rank was free in the set. Windows evicted 1 consumed, 9 later and 1 current line, and prefetches and the walk only consumed lines. Refetches were 10 by windows, 87 by touches, 194 by prefetches and none by reads or the walk. The refinement was level with the interpolator at its lowest. Of the wait, 11,218 cycles fall in block row 0 against 1,100 to 2,000 in every other row, and the first motion group came at 16,125 cycles against the start time of 8,888. The next-frame walk filled 433 tiles before the frame start and parked 9,432 times, because the sets are full of the current frame's last rows, which a prefetch may not take until the interpolator has consumed them. Opening the walk when the refinement reaches its last block row instead of when it leaves it was measured on the same case and left out: the walk opened 8,700 cycles earlier but filled 432 tiles, parked 13,680 times, and the frame fell to 2.110 pixels per clock with 45,751 groups co-sited. So the frame start is short of free ways, not of time, and the interpolator, which can take a group only when its motion has arrived, stays behind the drain until about 34,000 cycles into the frame. `top_throughput` at 3840x128 and `top_throughput_long` at 3840x256 (`make throughput`) were not run on this release's RTL. With change (2) alone `top_throughput` gave 1.973, 2.281 and 1.954 pixels per clock in its three measured frames with no black group. |
| Estimator-late frames | `top_motion_late` and `top_late_reset_out` match the model with no co-sited or black group. Their slow windows (`DRAM_COARSE_SLOW`) delay only the estimator's own reads, because the start time of the specification counts the refinement's field-row reads among the stalls in L, and a 15,000-cycle stall on them is outside what the specification guarantees. The estimator's own reads leave one read of the coarse limit to the coarse-vector ports, which raised the shared estimation time of `unit_coarse` (perf4k_shared) from 2.43 M to 2.75 M cycles at 3840x2160, and requests left from an ended frame are answered with the zero vector without a row read. The rescue reader may start the first band of a frame 512 core cycles before `active_soon` is expected. On the 256-wide test rasters this reads one band (8 reads) in most interpolated frames, because the interpolator has not reached line 2 by then, and at 3840 wide it can add up to 120 reads per frame. Opening that window only while the interpolator has written nothing was not tried. |
| Start-time blanking | `top_below_start_256` and `top_below_start_3840` run below the start time of the specification's section "Start time" and check its rule for such rasters (every group interpolated or co-sited, never black, `UNDERFLOW` equal to the co-sited groups), and both pass. Every word after the first waits for `active_near`, 32 core cycles before the first active line is expected, so the rescue reader has most of a line period for line 0. In the full-range pan the rescue reads of line 0 waited behind the cache's fills of the first rows, and the last third of line 0 went black. The rescue reader now ends the first band of a frame at its half tile row (10-beat reads) and marks its reads, and the memory port grants a cache read only while the cache has fewer than four reads outstanding while such a read waits or is in flight (sections "Rescue reads" and "Reads"). `top_throughput_short` then sends no black group. The last row of line 0 lands 102 to 232 cycles before the drain needs it, and the hold works only because the port limits the cache's reads in flight, since the DRAM model returns every read's beats alike. A band that starts mid-frame as a frame's first band holds the cache as well. |
| Allocator proof | `cache_alloc` is a bounded check at depth 4 only. With the touches, pins and waiting walk requests the unbounded proof with abc pdr decided 11 of its 16 properties in 1,800 s and left the others open, and bounded checks with yices and with abc took minutes per step from the fourth step on. Its cover and its 200,000-cycle simulation twin pass. `cache_set` is bounded at depth 8, and its invalidation property is reached only by its simulation twin, because a sweep takes 68 cycles. |
| Checks with slack | `CAD_STATUS` is judged with timing slack rather than at a defined instant. `check_fill_errors` bounds `UNDERFLOW` and `HARD_UNDERFLOW` from the raster on its own, while `check_pixels` matches them exactly against the drain monitor's log. A flagged group within 8 core cycles of the counters' read or restart fails the check as ambiguous, because the specification gives no latency from a drained group to its count. |
| Refinement with slow tile answers | A window bank is filled only after the search of the step two before it has released it, so every step waits for at least one take answer. Tile answers about 105 cycles late, takes included, limit the refinement to 0.93 pixels per clock (`tile_slow`). A third bank per segment raised this to 1.33 but was left out (see the first row). The cache answers a take of a valid line 5 cycles after it is taken. A take releases its pin when it is accepted, so its line can be chosen as a victim while its rows are still being read, and the take is then read again (`unit_cache_touch` case `touch_claimed`, with correct data). The specification's section "Takes" describes this only for pins dropped at a frame start. |
| Refinement behind a small cache | On the field that changes on every block, the testbench's cache model of 360 or 600 lines per port refetches most tiles of the frame whose reach alternates between two regions, and the refinement reaches 2.67 to 3.43 pixels per clock (`miss_vary_*`, `miss_tall_vary_*`, no target). Whether the cache's own sets hold this working set is shown only at the top level. |
| Quality targets missed | With `COARSE_PENALTY` at its reset value 0x00C01804, chosen on tuning clips of its own (`doc/quality.rst`), `make quality` misses 97% true vectors on 1 of 11 point-rendered clips (90.76% on `quality_cross_pan`) and 2 of 11 camera-like clips (60.52% on `quality_camera_pan_m12_6`, 95.13% on `quality_camera_cross_pan`), and misses 38 dB on 8 of 11 point-rendered and 9 of 11 camera-like clips. Every clip is within 1 dB of minterpolate. The bilinear sum along the true vectors reaches only 26.9 to 36.4 dB on clips with half-sample ends, and on camera-like frames a half-pixel shift shows detail that the input samples do not hold, so the PSNR target cannot be met there with the specified interpolator. `quality_short` fails on PSNR and is listed. |
| Lock jitter | Missed after two gain schedules. With one input line of uniform jitter at 24 to 120 the worst output frame start is 1.422 (+100 ppm) and 1.098 (-100 ppm) lines from its ideal instant in `make lock`, and the loop model meets the target in only 11 to 13 of 200 seeds (`model_lock`, listed). By input frame 16 only about 14 measurements exist, and their least-squares phase error at 24 to 120 is about 0.7 lines RMS before the half-line quantization of frame starts. Uniform jitter at the other conversions also misses in 4% to 38% of the loop model's seeds, although every `make lock` run of them passes. |
| Lock after a rate change | `make lock` (loss) settles to 1.123 lines after a +500 ppm rate change under one input line of jitter, against 1 line. The schedule returns to a high gain only when an error passes the lock threshold, and its integral steps then overshoot the new rate. This rate change is outside the requirement's 100 ppm. |
| Variable refresh alignment | `make lock` (vrr) has 2 of 9,801 aligned frames at 0.87 and 0.79 lines from their source against 0.75. The line period P64 has a resolution of one core cycle, and the commanded length and its prediction can round it in the same direction. A finer line period is the fix, not made. |
| Timing before placement | In the report of `make synth` on this release, `frc_cache` timed alone misses setup at the slow corner by -346.7 ps on 747 endpoints, on the path from the port `motion_start_i` to the read address of the tag macros, which the unit SDC gives 60% of the cycle. In the stitched chip the same endpoint meets with +61.4 ps. The gaming cache synthesized alone misses by -337.6 ps on 845 endpoints on the same port path. `frc_output` timed alone misses by -15.5 ps on one endpoint, from the port `in_frame_stamp_i` to the servo's `push_target_q`, and its layout on the same RTL meets setup with +22.0 ps. Both misses are unit-boundary budgets and were not fixed. Before placement, hold at the fast corner fails on the outputs of every unit by about -85 ps (-240.8 ps on clk_in and -129.4 ps on clk_out), which the SDC asks to hold for 5% of the cycle and which layout repairs, and by -12.0 ps on 640 endpoints from the cache's response flops to the interpolator's macro write data |
| Layout | `frc_capture` (`PNR_UNITS=frc_capture`, second attempt) has a floorplan of its own, with its 35 macros in two hand-placed rows whose pin sides face channels (`syn/capture_macros.tcl`, `syn/capture_pins.tcl`). It reached global route with no overflow, 5,003 hold buffers against 16,927 in the first attempt, a clock insertion of 884 ps at the slow corner, +62.7 and +260.4 ps setup and +58.4 and +19.3 ps hold at the slow and fast corners on global-route parasitics, 85,453 cells, 114,783 um2 and utilization 0.655 with macros, in 40 minutes at 2.8 GB. Its detailed router needs about 16 GB for about three hours. Two router runs were killed for lack of memory at 12.4 and 15.5 GB while other runs shared the machine, the second with 6,650 violations left in its second iteration, and a third was stopped in its first iteration for lack of time. Capture therefore has no final figures, and it is listed after these two attempts. The attempt ran on the RTL before this release's mend of the input reset in capture (`frc_cap_frame`, `frc_cap_stream`, `frc_capture` and the FIFO's `rd_live_o`). `frc_memport`, `frc_occlusion`, `frc_median` and `frc_refine_patch` were not laid out in this release. In earlier releases, on earlier RTL and SDC, memport and occlusion reached global route, median reached it with -445.2 ps setup, and the patch cut stopped at pin placement. `frc_refine`, `frc_cache`, `frc_interp`, `frc_coarse` and the chip are beyond this machine's flow capacity and have synthesis figures only. A gate-level test of the whole chip in Icarus is not feasible at 3.4 million cells and was not run |
| Full-size synthesis | The report of `make synth` on this release comes from the television build, with every module synthesized on this release's RTL in runs that shared the machine with each other, a synthesis of the gaming cache and the test suite, so its run times are not those of a run alone. `frc_cache` took 203 minutes at 3.7 GB and `frc_refine` 79 minutes at 2.1 GB. The gaming build was not synthesized again as a whole. Its coarse estimator and cache were synthesized alone and flat (`FRC_UNIT`) on this release's RTL, with +176.6 and -337.6 ps setup slack at the slow corner, and earlier its sequencer and interpolator, with +763.6 and +239.5 ps, the interpolator before its compares of the waiting counts were taken from one function with the same logic. The refinement sets `Tags` of its window fill to 32 against the fill's default of 16, so the fill is synthesized inside the refinement (`syn/modules.txt`). The chip's timing took about 9 minutes |
| CI time | `.ci/run` on a clean clone with an empty HOME took 3,667 s with coverage, while two synthesis runs of the cache and then the chip's timing shared the 8-core machine. Its targets took: lint 95 and 101 s, elab 315 and 298 s, formal 295 s, the instrumented `make test` of `make coverage` 3,656 s (115 passed, 3 listed) and `make mutants` 1,605 s beside it (29 passed). Its longest test was `top_throughput_short` (2,076 s), so the run cannot end before it does. An earlier run with the machine to itself took 2,541 s. The half hour is missed after these attempts and is listed |
| Register shadowing at the top level | The `top_shadow_*` cases and `top_enable_restart` run at the start-time blanking with no underflow allowed and compare every field and pixel with the registers active in each frame. `top_shadow_random_all` (seed 73) also writes `NUM_BUF`, `FIELD_BASE`, `H_TOTAL`, `V_TOTAL` and `SERVO_CTRL` at random instants. It found that the coarse estimator read the previous and current fields from the active `FIELD_BASE` rather than from the base each field was written at, which the specification's section "Vector fields" requires. The estimator now keeps the page of each field. The model also follows writes of `FB_BASE`, `FB_STRIDE`, `QTR_BASE` and `QTR_STRIDE`. `top_shadow_layout` (seed 83) moves each of them in the active lines, under `CTRL.HOLD`, in the copy cycle, one cycle before and after it and in the blanking, and `top_enable_restart_layout` (seed 59) moves all four while the block is stopped. Both pass, with every frame written and read at the layout it was captured with. Capture writes the tile page and quarter page of each buffer it takes into a page table (`frc_buf_pages`), and the cache, the coarse estimator and the rescue reader address a buffer through that table. A new picture size is allowed only while the block is stopped (the specification's section "Layout and size changes"), and the testbench's logs hold one picture size, so the checkers refuse a run that writes another `PIC_SIZE` and no case changes it. Of the lock servo the checkers follow only the bound of `TRIM` lines on each frame's total, and no checker compares the panel's measured vertical total with the model. A write between an enable and the first frame start, which the core ignores and which makes no shadow copy, cannot be placed by the testbench, so that rule is not tested. |
| Level synchronizer | `frc_sync_2ff` takes its destination reset only and is used for static configuration levels. |
| One-sided resets | A reset of one domain enters the halves of the crossings in the other domains on the third edge of their own clocks (the specification's section "Reset of one domain"), so that every signal that reaches their logic changes on their own edge. After a core reset `TREADY` therefore stays high until the third `clk_in_i` edge, and beats accepted before it are lost with the frame. The requirement that no port accepts a transfer while the logic behind it is in reset is met from that edge on, not from the instant the core reset asserts. The raster shows up to about three words already in the word FIFO before it goes black. Both clocks of a crossing must run for a reset to flush and release it, so a core reset while `clk_in_i` is stopped between frames holds capture's core half of the setup crossing in reset until `clk_in_i` runs again. A start of frame accepted at the last clk_in edge before an input reset has not reached the capture FIFO, so it is lost with the input domain's state and its frame is neither opened nor counted (the specification's section "Capture resets"). |
| Counts of frames that end unstarted | A frame with A that retires without starting counts every group in `HARD_UNDERFLOW` when it retires, which can be after its raster frame has been shown, so `top_retire_unstarted` and `top_retire_stop` read the counter after the following frame. An output reset is seen by the interpolator four core cycles after the word FIFO's live level falls, so a frame start that the raster sent before the reset reaches it first, and `top_reset_out_at_start`, `top_reset_out_after_start`, `top_reset_out_start` and `top_reset_out_start_late` reset the output domain 0.8 to 6.3 clk_out cycles after a frame start with no group counted and every raster frame of a restart showing its frame whole. Frames that wait behind a frame whose reads are held are kept in counts of 64 bits, and the top-level cases hold reads for at most 20.6 output frames and `CTRL.STOP` for at most 12. The frames with A among those that retire without starting are counted first, so a frame without A can retire a count later than its own turn. The retire pulse is internal, and the checkers judge it only through what it causes at the ports: the counts of `HARD_UNDERFLOW`, writes into buffers that a frame not yet retired names, and drops and stale pictures after a hold. A frame held without showing a black group is judged with the usual window of one output frame. The stop branch of the scenario `read_hold` checks that no start of frame is sent while `CTRL.STOP` is set, and with `+HOLD_STOP=70`, `+HOLD_DELAY=200` and seed 11 it fails when the write that sets the bit comes 49 core cycles before a start of frame, which the specification lets capture ignore. No case runs that setting. |
| Hold at unit boundaries | Each unit is laid out and timed alone with port delays measured from the clock at one of its own flops (`syn/frc.sdc`), with inputs that change no earlier than 5% of the cycle after that edge and outputs held for as long. The budgets of two units therefore compose only in a chip whose clock tree brings the flops of every unit to one insertion delay, within the 10 ps hold uncertainty. The reference flop is the first of the unit's flops by name, and its insertion can differ from the tree's typical one by its skew (about 15 ps in `frc_output`), which moves every port budget of the unit by as much. Hold repair aims 20 ps above the requirement and sees early data delays derated to 90% (`syn/repair.tcl`), because extraction made hold-buffer chains 3 to 12% and clock trees 12 to 17% faster than the repair's estimate. `frc_regs` was laid out before the derate. The stitched chip was timed before placement with ideal clocks, where the paths between units have a row of their own in the report of `make synth`, and not with the units' layouts, because this machine's flow cannot hold the chip's 3.4 million cells In the previous release the chip was also timed before placement with the final netlists and extracted parasitics of the four units then laid out to the end in place of their synthesized netlists (`syn/layout_sta.py`, with the clock ports of the laid-out units at the chip's clock edge and the other units on ideal clocks), so that the laid-out units' own clock insertion meets units without a clock tree. Hold into the laid-out units then fails by -51.7 ps on 1,706 endpoints of `frc_output`, -40.8 ps on 39 of `frc_sequencer`, -33.5 ps on 32 of `frc_regs` and -16.6 ps on 101 of `frc_cadence`, and holds out of them (+26.7 ps at the least), and clk_core setup falls to -280.8 ps on 718 endpoints, because the output unit's insertion of 215 to 248 ps at the slow corner delays its outputs into the cache. These figures measure the unbalanced trees of that mix rather than a chip, and a chip tree balanced to one insertion was not built. That timing used the sequencer's earlier layout and netlists from before this release's mend, and it was not run again, because the layouts of output timing, the registers and the cadence detector were not kept on this machine. OpenSTA's `write_timing_model` was not used, because its models carry only the latest arrival of each output arc, and the fast corner's model takes the slow corner's arrivals when both corners are defined |
| Walk request in the cycle of a drop | The cache allocator takes a parked walk request of the next frame into its decision stage in the cycle in which the walk is dropped (a withdrawn schedule, or a frame start without a walk of the next frame), because the drop does not mask that take. The request then allocates or parks again a cycle later, so it can fill one tile of the dropped walk, and an invalidation of that tile's buffer waits for it, which is not answered while the memory holds its reads. A scratch cache test found this at two of four offsets of the withdrawal. Data stays correct, because cache lines are tagged by buffer. It is not mended and has no test of the project |
| Prefetch after an output reset | After a withdrawn schedule the prefetcher marks the walk of the frame being shown complete, so the replay of that frame gets no prefetch walk. The rescue reader's early window restarts its count when `active_soon` falls at the output reset, so the frame after the reset is timed from the restart. The prefetcher tells a withdrawn walk's leftover coarse-vector answers from a new walk's by one generation bit, so a second withdrawal while answers of the first are still queued (for example with the memory held by `CTRL.STOP`) would let a stale answer pass as a prefetch. Each costs prefetches only. They were found by reading the RTL, and none was simulated |
| Field base and the fields in use | The specification does not forbid a new `FIELD_BASE` whose slots overlap the slots of the field still being shown or read as the previous final field. A move of 68 pages puts the new slot 1 on the old slot 2, and the next field would then be written over the current field. Software must keep the field regions of the old and the new base apart. This was found by reading. The testbench moves the base only by 256 or 512 pages, so no test makes the slots overlap |
| Variable refresh after an output reset | `check_vrr` takes each S(n) from the descriptors itself rather than from the checkers' common timeline, so in a variable-refresh run with an output reset it would take the restart's stamp for the start of the replayed frame. No case combines the two |
| Idle under stop | A start of frame that reaches the input domain before `CTRL.STOP` does, within 16 clk_in plus 24 core cycles of the write, is still taken and holds `STATUS.IDLE` low until its frame is written. Software reads IDLE after that time. `top_quiesce` sets `CTRL.STOP` with a coarse burst held in the memory port, waits for IDLE within the specified bound and resets the core in mid-run. |
