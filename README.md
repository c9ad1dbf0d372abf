# Bingol-FRC

Bingol-FRC is a motion-compensated frame-rate converter for the picture path
of a 4K television SoC. It takes 3840x2160 10-bit 4:2:2 video at 24 to 60
frames per second on an AXI4-Stream port, keeps the frames in DRAM through a
256-bit AXI4 master, and sends an output raster of up to 120 frames per second
to the panel timing controller. A gaming-monitor build for 2560x1440 at up to
240 frames per second comes from the same source.

## Block diagram

```
              clk_in                      clk_core                               clk_out
 AXI4-Stream ──► capture ──┬──────────────► sequencer ── descriptor ─┐
                           │ tiles,          ▲  │ buffers, phase      │
                           │ quarter copy    │  ▼                     ▼
                           │             frame timer ◄──────────── raster ──► DE/HS/VS/data
                           ▼                                          ▲
                      memory port ◄── reference cache ◄── interpolator ┴─ output FIFO
                           ▲          (next-row and        │
                           │           next-frame prefetch)│
                           └────────── rescue reader ◄─────┘
                      AXI4 master                         registers (APB4), irq_o
```

## Status

This release is the picture path end to end with zero vectors: capture,
sequencer, output timing, reference cache, interpolator, memory port and
registers. The motion estimators, the vector median, the occlusion unit, the
cadence detector, the lock servo and the gaming build's variable-refresh
scheduling are not built yet, so the interpolator blends A and B along zero
vectors with bidirectional fetch and no fade. The datapath of the
interpolator is general and is tested with per-pixel vectors at unit level.

## Features

| Feature | Unit | Checked by |
|---|---|---|
| AXI4-Stream capture into 32x8 tiles, quarter-resolution copy, tile signatures and frame difference, stream format errors | capture | `unit_capture`, `top_format_errors`, every `top_*` run through `check_capture` |
| Source list, exact rational phase by sequential divider, step 1/2 to 1/16, special cases, estimator-late rule, buffer ownership with reference counts and bank bits | sequencer | `unit_seq_*`, `check_phase`, `check_ownership` |
| Programmable raster, frame-start stamps, P64 line period, expected frame length, word alignment | output timing | `unit_output`, panel model in every `top_*` run |
| 2,048-tile cache, out-of-order fills by tag, DR-02 allocation, invalidation, next-row and next-frame prefetch | reference cache | `unit_cache` |
| Bilinear 1/8-pixel interpolation with chroma on the chroma grid, edge clamp, blend and fade, six-slot output line buffer, drain, rescue reader | interpolator | `unit_interp`, `check_pixels` |
| AXI4 master with QoS, per-client limits, 32 reads, read-after-write ordering, stop and idle, beat counters | memory port | `unit_memport`, DRAM model in every `top_*` run |
| APB4 registers with shadow and active copies, 29 counters, interrupts, C header | registers | `unit_regs*`, `top_registers` |
| Crossings that flush both halves on a one-sided reset | wrappers | `unit_common`, `top_reset_*` |

## Running

The checks use the tools of the rtl-flow machine image (Verilator 5.052,
slang, Yosys with read_slang, eqy, Python 3 with NumPy) and ffmpeg, which
`.ci/run` installs from Debian's packages.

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

Top-level cases live in `dv/tests/cases/` and run alone with
`dv/tb/run.sh NAME`. The testbench checks the ports on the fly, and the NumPy
model in `dv/model/` checks the captured frames, the descriptors, every output
pixel and buffer ownership after the run.

## Repository

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog sources, one folder per unit, file lists `frc_tv.f` and `frc_gaming.f` |
| dv/ | Unit tests, top-level testbench, NumPy reference model, test cases, mutants |
| doc/ | Interface specification and design review |
| syn/ | Elaboration checks |
| sw/ | C register header `frc_regs.h` |

## Measured results

The following figures were measured on this release. Each names the test and
the make target that ran it.

| Figure | Value | Measured by |
|---|---|---|
| Cache windows per cycle per port, 250-cycle memory, 3840 wide, static and full-range pan (128, 64), uniform vectors | 1.000 (4 pixels per clock), hit rate 1.0000 | `make test`, `unit_cache` (perf4k, pan4k) |
| Interpolator rate, uniform vectors, 6-cycle cache hit | 3.908 pixels per clock | `make test`, `unit_interp` (throughput) |
| Interpolator rate, random per-pixel vectors | 1.24 pixels per clock | `make test`, `unit_interp` |
| Output frames bit-exact against the model, zero vectors, 256x128 at 60 to 120, 24 to 120, 50 to 75, 50 to 62.5 | every complete frame, no underflow | `make test`, `top_conv_*` |
| Mutants killed or proved equivalent | 18 of 18 drawn (16 killed, 2 proved equivalent by eqy, none waived) | `make mutants` |
| Proofs: cache fill lands only in the set and way recorded for its tag, allocator never takes a pending line and lets a demand miss progress, memory port limits and routing, raster counters in bounds, sequencer ownership and monotonic displayed instant | 19 of 19 passed, unbounded (k-induction or pdr) | `make formal` |

The requirements' targets for lock, interpolator throughput in a full-range
pan at the top level, and picture quality need units that are not built yet
and have not been measured. They are listed below.

## Known issues

| Issue | Reason or state |
|---|---|
| Motion estimators, vector median, occlusion, cadence detector, lock servo and variable-refresh scheduling are not built | Later units of the block plan. Vectors are zero and the vertical total is the programmed one. |
| Lock target (lock within 16 input frames, no slip over 2,000 frames) not measured | Needs the lock servo |
| Throughput target (3.2 pixels per clock through a full-range pan at the top level, 250-cycle latency) not measured | Needs vectors from the estimators. The unit-level figures are above. |
| Quality targets (97% true vectors, 38 dB PSNR, within 1 dB of minterpolate) not measured | Needs the estimators |
| `top_reset_out` fails (listed in `dv/known_failures.txt`) | After an output-domain reset in mid-frame, the first interpolated frame begins late behind the flush of the aborted one and is given up, so it shows black without an underflow count. `check_phase` also flags the frame-start interval across the restart. |
| The first rows of a frame can underflow when a pair changes and the vertical blanking is shorter than the cache fills | The next-frame prefetch covers block rows 0 and 1. A vertical blanking shorter than about two fill latencies (the reduced rasters have 5 lines) still depends on it. |
| Rescue bandwidth at 3840 wide | With 8 rescue reads in flight the reader keeps pace only with reads of three rows or more, so a long stall near the end of a tile row leaves some groups black (96 of 8,331 underflowed groups in `unit_interp` wide_rescue, `make test`). |
| Coverage and layout | Coverage is not collected. `make synth` and `make pnr` are not written, and no timing figure is claimed. |
| RAM mapping | The RAM wrapper maps large arrays onto small fakeram macros (292 for capture), which has not been through place and route. |
| Level synchronizer | `frc_sync_2ff` takes its destination reset only and is used for static configuration levels. |
| Cache reservations | A hit does not refresh a line's reservation, and frames are told apart modulo 4, which can cost refetches but not correctness. |
| Idle under stop | A write burst queued while `CTRL.STOP` is set keeps `STATUS.IDLE` low until STOP is cleared, so write clients must stop first. |
| Mutant share | 18 of the 30 faults are drawn. The shares of the units not yet built (12) are drawn when their tests pass. |
