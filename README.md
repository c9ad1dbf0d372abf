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
runs end to end at the top level, where the vector fields written to memory
match the model bit for bit. The interpolated pixels at the top level do not
match the model, because the refinement does not deliver its vectors in time
there and the output falls back to co-sited pixels (see the known issues). The requirements' quality targets are mostly missed, and
one lock run misses the lock-time target.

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
make lint elab test mutants formal
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the television and gaming builds |
| `make elab` | Yosys elaboration of both builds, checked for latches, loops, undriven and multiply driven nets |
| `make test` | Unit tests, model self-tests and top-level tests listed in `dv/tests.list`, ending in one summary line |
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
| Coarse estimator, both passes of a field, 250-cycle memory | 2.17 M cycles for 3840x2160 (128,358 at 3840x128, scaled), 0.97 M for 2560x1440 | 3.0 M, 1.5 M | `make test`, `unit_coarse` (perf4k, perf_gaming) |
| Coarse estimator at the top level, first read to last field write, full-range pan | 3.32 M cycles for 3840x2160 (196,694 at 3840x128, scaled) | 3.0 M | `make test`, `top_throughput` |
| Refinement rate, full-range pan (128, 64), 3840x32, k = 8, 6-cycle hits | 3.920 pixels per clock | 3.2 | `make test`, `unit_refine` (perf_pan4k) |
| Refinement rate, small pan (6, 2), k = 1, 3840x16 | 2.534 pixels per clock | 3.2 | `make test`, `unit_refine` (perf_small_k1) |
| Median and occlusion rate | 4.000 pixels per clock each | 4 | `make test`, `unit_median` |
| Interpolator rate, uniform vectors, 6-cycle cache hit | 3.908 pixels per clock | 3.2 | `make test`, `unit_interp` (throughput) |
| Interpolator rate at the top level, full-range pan at 3840x128, 250-cycle memory | 0 groups interpolated in the three measured frames, the refinement delivers no vector in time | 3.2 | `make test`, `top_throughput` |
| Memory traffic at the top level, same pan, scaled to 3840x2160 at 120 Hz | 6.15 GB/s (cache 1.65, rescue 2.48, coarse read 0.59, capture 1.37, coarse write 0.06), hit rate 0.9990, 57 refetches, with the output on the rescue path | 7.3 GB/s | `make test`, `top_throughput` |
| Rescue reads, 3840 wide, interpolator stalled for 72 lines, 250-cycle memory | 0 black groups, every group co-sited | 0 black | `make test`, `unit_interp` (wide_stall) |
| Lock time, 60 to 120, 24 to 120, 50 to 100 at +100 and -100 ppm | 5 to 12 input frames | 16 | `make lock` |
| Lock time, 50 to 75 | 16 input frames at +100 ppm, 17 at -100 ppm | 16 | `make lock` |
| Worst output frame start after lock, 2,000 frames, half a line of jitter each way | 0.81 to 0.97 lines, no slip | 1 line | `make lock` |
| Lock at the top level, one input line of jitter | locked after 12 input frames at +100 and -100 ppm | 16 | `make test`, `top_lock_plus100`, `top_lock_minus100` |
| True vectors after the median, model | 91.2% to 100% per clip, 4 of 11 clips below target | 97% | `make quality` |
| PSNR of interpolated frames against rendered truth, model | 26.8 to 66.7 dB worst frame, 7 of 11 clips below target | 38 dB | `make quality` |
| PSNR against minterpolate | within 1 dB or better on every clip | within 1 dB | `make quality` |
| Mutants killed, proved equivalent or waived | 30 drawn: 27 killed, 2 proved equivalent by eqy, 1 waived (M19, it only adds field-row reads) | 30 | `make mutants` |
| Proofs: cache fill lands only in the set and way recorded for its tag, allocator never takes a pending line and lets a demand miss progress, memory port limits and routing, raster counters in bounds, sequencer ownership and monotonic displayed instant | 19 of 19 passed, unbounded (k-induction or pdr) | | `make formal` |

Full-size synthesis of the television build (`make synth`) ran on the design
before the estimators, median, occlusion, cadence detector and servo were
added. It gave 582,029 cells, 51,416 flops, 764,002 um2 with macros, and a
worst setup slack at the slow corner of -1,892 ps on clk_core (the drain's
read address of the output line buffer, unbuffered before placement),
+3,711 ps on clk_in and +1,852 ps on clk_out. The design as released, and the
gaming build, have not been synthesized.

## Known issues

| Issue | Reason or state |
|---|---|
| Interpolated pixels at the top level fall back to co-sited pixels | The refinement's window fills are too slow at the top level. In `top_motion_pan_odd` it completes about 140 of the 256 steps a frame needs (0.17 columns per core cycle against at least 0.31), so most groups of every interpolated frame are shown co-sited (counted in `UNDERFLOW`) and the frames do not match the model. Counters placed in a copy of the design show the issue stage waiting for fills 77% of the time. When the vertical coarse vector changes between blocks, a chunk already held for a live step must be read again with new lines, and the fill waits for every step using it to retire. Misses on the B window port are served one at a time. Nothing hangs, and each unit matches the model bit for bit at unit level. Every `top_motion_*` case except `top_motion_paper`, every `top_film_*` case, `top_throughput`, and the earlier passing `top_conv_50_75` and `top_conv_50_62p5` fail for this reason and are listed in `dv/known_failures.txt`. |
| Small rasters and the coarse estimator | On the 296-pixel rasters of the older top-level cases a field takes longer than an output frame, so every frame there is a copy under the estimator-late rule, and `top_conv_60_120` no longer exercises interpolation. |
| Refinement rate with varying coarse vectors | Window fills limit the refinement to 0.6 to 0.9 pixels per clock when the coarse vector changes from block to block, and to 2.5 for small pans at phases near 0 or 1. |
| Coarse estimator at the top level | 3.32 M cycles per 4K field in the top-level pan against 3.0 M, because each block row waits for a memory latency before it starts. |
| Quality targets missed | The model misses 97% true vectors on 4 of 11 clips (best 91.2% on the (-127, 63) pan) and 38 dB on 7 of 11 clips. Interpolating along the true vectors gives 28 to 34 dB on the same clips, so the bilinear sum bounds the PSNR of detailed textures. `quality_short` fails and is listed. |
| Lock targets | 50 to 75 at -100 ppm locks in 17 input frames against 16, and the loss-and-relock run reaches 1.004 lines. Both runs are in `make lock`, which ends 8 passed, 2 failed. Those runs use half an input line of jitter each way. With a whole input line at the top level, `top_lock_plus100` places a frame start 1.35 lines from its ideal instant against 1, and is listed. |
| `top_reset_out` | After an output reset the interpolator replays the frame it holds, but the schedule of the frame after it was formed before the reset, so `check_phase` still flags that frame's interval. |
| Variable refresh at the top level | `top_vrr_240`, `top_vrr_drop`, `top_vrr_jitter` and `top_vrr_below_min` fail on pixels, with frames at the minimum total that are late for the estimator and interpolated frames that the refinement does not reach in time. `top_vrr_below_min` also finds coarse writes outside every logged frame period and an output frame without a logged descriptor, which are not analysed yet. |
| Read errors | After a tile fill read error the interpolator falls back to co-sited pixels for later frames too (`top_motion_fill_rresp`), and a coarse quarter-line error causes underflow in one frame (`top_motion_coarse_rresp`). |
| Timing | The drain's read address fails timing by 1.9 ns before placement. The estimators, median and occlusion have not been synthesized. `make pnr` has not been run. |
| Coverage | Coverage is not collected. |
| Level synchronizer | `frc_sync_2ff` takes its destination reset only and is used for static configuration levels. |
| Idle under stop | The coarse estimator begins no field write while `CTRL.STOP` is set, but a write burst queued in the memory port while STOP is set keeps `STATUS.IDLE` low until STOP is cleared. |
