# Bingol-FRC

Bingol-FRC is a motion-compensated frame-rate converter for the picture path
of a 4K television SoC. It takes 3840x2160 10-bit 4:2:2 video at 24 to 60
frames per second on an AXI4-Stream port, keeps the frames in DRAM through a
256-bit AXI4 master, and sends an output raster of up to 120 frames per second
to the panel timing controller. A gaming-monitor build for 2560x1440 at up to
240 frames per second comes from the same source.

## Block diagram

```
             clk_in                     clk_core                            clk_out
  AXI4-Stream ──► capture ──┬──────────────► sequencer ──► descriptor
                            │  tiles,        ▲   │ buffers, phase
                            │  quarter copy  │   ▼
                            │            frame timer ◄───────────── raster ──► DE/HS/VS/data
                            ▼                                         ▲
                       memory port ◄──── reference cache ◄── interpolator ── output FIFO
                            ▲               (prefetch)          │
                            └──────────── rescue reader ◄───────┘
                       AXI4 master                    registers (APB4), irq
```

## Status

This release contains the picture path end to end with zero vectors: capture,
sequencer, output timing, reference cache, interpolator, memory port and
registers. The motion estimators, vector median, occlusion unit, cadence
detector and lock servo are not built yet, so the interpolator blends A and B
along zero vectors. The known issues below list every test that fails and
every target not yet shown.

## Features

| Feature | State |
|---|---|
| AXI4-Stream capture into 32x8 tiles, quarter-resolution copy, frame difference | see known issues |
| Exact phase by sequential divider, step 1/2 to 1/16, buffer ownership | see known issues |
| Programmable raster, frame-start stamps, expected frame length | see known issues |
| 2,048-tile cache, out-of-order fills, prefetch | see known issues |
| Bilinear 1/8-pixel interpolation, output line buffer, rescue reader | see known issues |
| AXI4 master with QoS, limits, stop and idle | see known issues |
| APB4 registers with shadowing, counters and interrupt | see known issues |

## Running

The checks run with the tools of the rtl-flow machine image (Verilator 5.052,
slang, Yosys with read_slang, Python 3 with NumPy) and ffmpeg.

```
make lint elab test
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the television and gaming builds |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make test` | Unit tests, model self-test and top-level tests, ending in one summary line |

## Repository

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog sources, one folder a unit, file lists `frc_tv.f` and `frc_gaming.f` |
| dv/ | Unit tests, top-level testbench, NumPy reference model, test cases |
| doc/ | Interface specification and design review |
| syn/ | Elaboration checks |
| sw/ | C register header |

## Measured results

No figure is claimed yet.

## Known issues

None recorded yet.
