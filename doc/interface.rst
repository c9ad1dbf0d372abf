==========================================
Bingol-FRC Interface Specification
==========================================

.. sectnum::

Design
======

Bingol-FRC converts 3840x2160 10-bit 4:2:2 video at 24 to 60 frames per second
into an output raster of up to 120 frames per second. Every input frame is
written to a ring of frame buffers in DRAM together with a quarter-resolution
luma copy. For every output frame the sequencer picks a pair of source frames
(A, B) and a phase, and the interpolator fetches both frames through a tile
cache along per-pixel vectors and blends them. The output raster runs from its
own clock and is locked to the input.

The block has three clock domains, listed in the following table.

============  ==============================  ==============================================
Domain        Clock                           Contents
============  ==============================  ==============================================
Input         ``clk_in_i``, 148.5 MHz         AXI4-Stream slave, stream checks
              (297 MHz in the gaming build)
Core          ``clk_core_i``, 400 MHz         All processing, AXI4 master, APB4 slave
Output        ``clk_out_i``, 297 MHz          Raster generator
============  ==============================  ==============================================

Two builds come from one source. The television build is sized for 3840x2160
and holds up to 8 frame buffers. The gaming-monitor build is sized for
2560x1440 at up to 240 frames per second and holds up to 16 frame buffers. The
gaming build is selected by the macro ``FRC_GAMING`` in its file list. The
programmed picture may be smaller than the build's maximum.

The motion estimators, the vector median, the occlusion unit, the cadence
detector and the lock servo are not part of this release. The interpolator
receives zero vectors with bidirectional fetch and no fade, and the output
vertical total is the programmed one.

Ports
=====

All ports are listed in the following table. The AXI4 and APB4 signals follow
their protocols. ``rst_core_ni`` is also the ARESETn of the AXI4 interface.

=====================  ====  =====  ========  ==========================================
Port                   Dir   Width  Clock     Description
=====================  ====  =====  ========  ==========================================
clk_in_i               in    1               Input pixel clock
rst_in_ni              in    1      async     Input domain reset, active low
clk_core_i             in    1               Core and memory clock
rst_core_ni            in    1      async     Core domain reset and AXI ARESETn
clk_out_i              in    1               Output pixel clock
rst_out_ni             in    1      async     Output domain reset, active low
s_axis_tvalid_i        in    1      clk_in    Stream beat valid
s_axis_tready_o        out   1      clk_in    Stream beat accepted
s_axis_tdata_i         in    80     clk_in    Four pixels
s_axis_tuser_i         in    1      clk_in    Start of frame, first beat of a frame
s_axis_tlast_i         in    1      clk_in    End of line, last beat of a line
vid_de_o               out   1      clk_out   Data enable
vid_hsync_o            out   1      clk_out   Horizontal sync, programmed polarity
vid_vsync_o            out   1      clk_out   Vertical sync, programmed polarity
vid_data_o             out   80     clk_out   Four pixels, zero outside DE
m_axi_aw*              out          clk_core  Write address: id 6, addr 40, len 8, size,
                                              burst, lock, cache, prot, qos
m_axi_w*               out          clk_core  Write data: data 256, strb 32, last
m_axi_b*               in           clk_core  Write response: id 6, resp 2
m_axi_ar*              out          clk_core  Read address, as write address
m_axi_r*               in           clk_core  Read data: id 6, data 256, resp 2, last
psel_i .. pslverr_o                 clk_core  APB4 slave, 12-bit address, PSTRB, PPROT
irq_o                  out   1      clk_core  Level interrupt, high while any enabled
                                              interrupt is raised
=====================  ====  =====  ========  ==========================================

Video Formats
=============

Pixels
------

A beat carries four pixels of one line. Pixel p occupies bits
``[20p+19:20p]`` of the beat, with luma in the low 10 bits and chroma in the
high 10 bits. Chroma is Cb on even columns and Cr on odd columns, both
co-sited with the even luma sample. The raster output uses the same
four-pixel word. Black is luma 64 and chroma 512.

Input stream
------------

A frame is ``HEIGHT`` lines of ``WIDTH / 4`` beats. ``TUSER[0]`` is set on the
first beat of the frame and ``TLAST`` on the last beat of every line. TVALID
may drop between beats. The receiver cannot be stalled, so ``TREADY`` is high
at all times except while the input or core domain is in reset.

Output raster
-------------

The raster counts pixels ``h`` from 0 to ``H_TOTAL - 1`` in steps of four and
lines ``v`` from 0 to ``V_TOTAL - 1``. A frame begins with its vertical
blanking. Lines ``v < V_TOTAL - HEIGHT`` are blanking lines and the following
``HEIGHT`` lines are active. Within an active line the first ``WIDTH`` pixels
are active. The signals are defined in the following table.

==========  ==================================================================
Signal      Asserted when
==========  ==================================================================
DE          ``v >= V_TOTAL - HEIGHT`` and ``h < WIDTH``
HSYNC       ``H_SYNC_START <= h < H_SYNC_END``
VSYNC       ``V_SYNC_START <= v < V_SYNC_END``, for whole lines
==========  ==================================================================

Sync signals are driven at the level given by ``SYNC_POL`` while asserted and
at the opposite level otherwise. The output frame start S(n) is the clk_out
cycle in which ``h = 0`` and ``v = 0``, which is the end of the last active
line of the frame before. All raster registers, including the vertical total,
take effect at a frame start. The raster stops (DE, syncs and data inactive)
while ``CTRL.ENABLE`` is low and starts at ``h = 0``, ``v = 0`` when it is set.

Frame Memory Layout
===================

Tiles
-----

Full-resolution frames are stored as tiles of 32x8 pixels. A tile is 640
bytes, eight rows of 80 bytes in row order. Within a row, pixel p occupies
bits ``[20p+19:20p]`` of the row taken as a little-endian 640-bit string, as
on the stream. Within a beat, byte b is ``data[8b+7:8b]``. Six tiles share a
4 KiB page and the last 256 bytes of each page are unused, so every tile is
one 20-beat INCR burst that never crosses a 4 KiB boundary.

The byte address of tile column ``tx`` and tile row ``ty`` of buffer ``i`` is
given by the following formula, where ``RP = ceil(WIDTH / 32 / 6)`` is the
number of pages per tile row.

.. code-block:: text

   base(i)     = (FB_BASE + i * FB_STRIDE) * 4096
   tile(i,tx,ty) = base(i) + (ty * RP + floor(tx / 6)) * 4096 + (tx mod 6) * 640

Quarter-resolution copy
-----------------------

The quarter-resolution copy holds 8-bit luma at half width and half height.
Sample ``q(x, y)`` is the rounded average of four luma samples.

.. code-block:: text

   q(x, y) = min(255, (Y(2x, 2y) + Y(2x+1, 2y) + Y(2x, 2y+1) + Y(2x+1, 2y+1) + 8) >> 4)

Line ``y`` of buffer ``i`` starts at ``(QTR_BASE + i * QTR_STRIDE) * 4096 +
2048 * y`` and sample x is byte x of the line. A line is one INCR burst of
``WIDTH / 64`` beats.

Frame difference
----------------

Each tile has a signature, the sum of the 64 quarter-resolution samples that
lie inside it (16 wide and 4 high). The frame difference of a frame is the sum
over all tiles of the absolute difference between its signature and the
signature of the same tile in the previous completed frame. A frame has no
previous frame, and reports ``2^32 - 1``, when it is the first one completed
after a core reset or after ``CTRL.ENABLE`` is set, or when the start of
frame before it did not complete (for any reason, including no free buffer).

Picture constraints
-------------------

``WIDTH`` must be a multiple of 64 from 64 to the build's maximum and
``HEIGHT`` a multiple of 8 from 16 to the build's maximum. Every base must be
a page number, and each buffer's region must not overlap another's.

Capture
=======

Capture takes a frame only while ``CTRL.ENABLE`` is set. At a start of frame it
takes a free buffer. It numbers every start of frame it sees while enabled,
starting at 0 after a core reset, and that number is the source frame number.
The frame start is stamped with the core timebase, a free-running 48-bit
counter of core cycles reset by the core reset. The stamp is taken in the core
cycle in which the start of frame arrives through its synchronizer, so its
offset from the input edge is constant to within one core cycle.

A frame is complete at the end of its last line. Its tiles are written when
each band of eight lines is complete and its quarter-resolution lines as each
pair of lines is complete. The frame is handed to the sequencer, with its
buffer, number, stamp and difference, only after the write response of its
last burst, and it is listed within 64 core cycles of that response. Beats
between the end of a frame and the next start of frame are
ignored and counted (``IN_EXTRA_LINES``).

Errors discard the frame, as the following table shows. A discarded frame's
buffer returns to FREE after every write response of the frame has arrived.
Capture then waits for the next start of frame.

=======================================  =======================  ===========
Error                                    Counter                  Interrupt
=======================================  =======================  ===========
Start of frame before the last line      ``IN_DROP_FORMAT``       FORMAT_ERR
(the new frame starts at this beat)
TLAST missing on the last beat of a      ``IN_DROP_FORMAT``       FORMAT_ERR
line, or set on another beat
No free buffer at the start of frame     ``IN_DROP_NOBUF``        DROP
Capture FIFO or band buffer full         ``IN_DROP_OVERFLOW``     DROP
Write response SLVERR or DECERR          ``IN_DROP_WRESP``        WRESP_ERR
=======================================  =======================  ===========

Frame Schedule and Phase
========================

Output frame start
------------------

Output frames are numbered from 0 at the first frame start after
``CTRL.ENABLE`` is set. Each frame start S(n) is stamped in the core timebase
when it arrives through its synchronizer. At S(n) the registers copy their
shadow values to the active set, frame n becomes the frame being shown, and
the sequencer schedules frame n+1. Frame 0 has no source and is black.

Expected frame length
---------------------

The core measures the output line period ``P64`` as the number of core cycles
spanned by 64 consecutive output lines, measured in back-to-back windows that
run freely from the core reset and are not aligned to frames. The
expected length of frame n is ``E(n) = (V(n) * P64) >> 6``, with V(n) the
vertical total of frame n. Before the first window completes ``P64`` is zero.

Pair and phase
--------------

The source instant of frame n+1 is ``T = S(n) + E(n) - L`` with L the
programmed latency ``SEQ_LATENCY``. All time arithmetic is modulo 2^48, and a
time t is at or before T when ``T - t``, taken as a signed 48-bit number, is
not negative.

A is the newest listed source frame with a time at or before T, and B is the
next listed frame after A. The phase is the exact rational
``(T - t_A) / (t_B - t_A)``, whose numerator and denominator are reported in
the descriptor. For the programmed step ``1/Q`` the quantized phase is
``k = q * 16 / Q`` with

.. code-block:: text

   q = floor((2 * Q * (T - t_A) + (t_B - t_A)) / (2 * (t_B - t_A)))

so the phase rounds to the nearest step and a tie rounds up. The quotient is
formed exactly by a sequential divider.

Special cases
-------------

The cases below are applied in this order.

1. No listed frame is at or before T. If A of the frame being scheduled before
   is still listed, it stays A and the frame is a copy of it (``k = 0``), with
   B the next listed frame if there is one. The numerator ``T - t_A`` is then
   negative and is reported modulo 2^48. Cases 2 to 4 are not applied.
   Otherwise the frame has no source and is black.
2. B is not listed. The frame is a copy of A and ``SOURCE_LATE`` is counted.
3. ``q = Q``. The frame becomes a copy of B, so A moves to B, B to the frame
   after it (if listed) and ``k = 0``. No ``SOURCE_LATE`` is counted when
   nothing follows B.
4. The frame has B and the frame difference of B is above ``CUT_THRESH``,
   whatever k is. The frame is a copy of the nearer frame, A when ``k < 8``
   and otherwise B as in case 3. ``SCENE_CUT`` is counted.
5. The displayed instant never goes back. If A is older than A of the frame
   before, or A is the same frame and k is smaller, the frame repeats the
   pair and k of the frame before. Frame numbers are compared modulo 2^16.
   The numerator is formed with the new T, and the source-late and scene-cut
   flags are those found for this frame before case 5.

A frame with ``k = 0`` is a copy. A copy reads only A and shows it unchanged.

The pair is chosen from the frames listed at the frame start, and the
descriptor of frame n+1 is complete within 256 core cycles of S(n). Output
frame 0 starts when the raster starts, so S(1) - S(0) is one whole frame.

Descriptor
----------

The descriptor of the frame being shown is readable in the ``DESC_*``
registers from its frame start to the next. It holds the output frame number,
the flags (has A, has B, copy, source late, estimator late, scene cut), k, the
buffers and frame numbers of A and B, and the times S(n-1), E(n-1), T, t_A,
t_B and the numerator ``T - t_A`` and denominator ``t_B - t_A``, where S(n-1)
and E(n-1) are those from which T was formed. Fields that name a missing
source (its buffer, frame number, time and the denominator) read zero. A black
frame has k = 0 and copy = 0.

Buffer Ownership
================

The sequencer owns ``NUM_BUF`` frame buffers. Each is FREE, WRITING or
LISTED and has a reference count. Capture takes only a FREE buffer whose count
is zero. A buffer becomes LISTED after the write response of its frame's last
burst. Each scheduled output frame takes one reference on A and one on B (if
it has B) and drops them when the frame is retired. A frame is retired when
its last group has been drained to the raster, the next frame has started,
and no unit can still issue a request for it. A LISTED buffer stays listed while it is A, or newer than A,
of the newest scheduled frame. It returns to FREE when it is no longer listed,
its count is zero and the cache has invalidated every line tagged with it. If
no buffer is FREE at a start of frame, capture discards the frame.

The latency and the buffer count must suit the range of input rates. The
latency must cover the longest source interval plus the capture time, so that
B is listed when a frame needs it. The buffers must then hold every frame from
A onward at the highest input rate, plus two being written, which gives
``NUM_BUF >= ceil(L / T_min) + 3`` for a shortest source interval ``T_min``.
A gaming panel that shows a 30 frames per second game needs a latency of about
37 ms, and at 240 frames per second this asks for 12 buffers, so the gaming
build holds 16.

Each buffer carries a bank bit for the cache. The bit is set when the buffer
is first scheduled, to the opposite of its partner in the pair, and is held
until the buffer returns to FREE.

Interpolation
=============

Pixel arithmetic
----------------

For output pixel (x, y) with vector ``(wx, wy)`` and quantized phase k, the
luma positions in A and B in 1/16 pixel are

.. code-block:: text

   ax = 16x - k*wx          ay = 16y - k*wy
   bx = 16x + (16-k)*wx     by = 16y + (16-k)*wy

and each is rounded to 1/8 pixel as ``p8 = (p16 + 1) >>> 1`` (floor). The
integer part is ``p8 >>> 3`` and the fraction ``f = p8 & 7``. The bilinear
sum of a frame at (ix, fx, iy, fy) is

.. code-block:: text

   S = (8-fx)(8-fy) P(ix,iy) + fx(8-fy) P(ix+1,iy)
     + (8-fx) fy P(ix,iy+1) + fx fy P(ix+1,iy+1)

where ``P(i, j)`` is the sample at column ``clamp(i, 0, WIDTH-1)`` and line
``clamp(j, 0, HEIGHT-1)``, so vectors whose ends leave the picture read the
edge.

Chroma uses the same vector on the chroma grid. Output pixel x takes chroma
sample ``c = x >> 1`` of its own component (Cb for even x, Cr for odd x). The
horizontal chroma positions in 1/32 chroma sample are ``32c - k*wx`` in A and
``32c + (16-k)*wx`` in B, rounded to 1/8 chroma sample as ``(p + 2) >>> 2``.
Vertical positions are those of luma. The chroma sample ``P(i, j)`` is the
component at column ``2 * clamp(i, 0, WIDTH/2 - 1) + (x & 1)``.

The two sums are blended with weights ``(wA, wB)``, which are ``(16-k, k)``
for bidirectional fetch, ``(16, 0)`` for previous-only and ``(0, 16)`` for
next-only, and faded by ``f`` in 0..16 toward the co-sited sample ``C0`` of
the nearer frame (A when ``k <= 8``, B otherwise), taking its own component
at column x.

.. code-block:: text

   V   = wA * S_A + wB * S_B
   out = ((16 - f) * V + f * 1024 * C0 + 8192) >> 14

With zero fade this is ``(V + 512) >> 10``. A copy frame shows A unchanged. An
even-vector pan at ``k = 8`` reproduces the shifted original exactly in luma,
and in chroma when ``wx`` is a multiple of 4.

Output line buffer and underflow
--------------------------------

The interpolator writes four-pixel groups into an output line buffer ahead of
the raster, and a drain moves them in raster order to the output FIFO. Every
group that is drained carries one of three kinds of data, given in the
following table.

=====================  ================================  ====================
Group state            Pixels sent                       Counter
=====================  ================================  ====================
Interpolated           The interpolated group            none
Co-sited               The co-sited pixels of A          ``UNDERFLOW``
Empty                  Black                             ``HARD_UNDERFLOW``
=====================  ================================  ====================

When the interpolator's lead over the drain falls below ``RESCUE.MARK``
lines, a rescue reader fetches the co-sited rows of A straight from DRAM at
top priority and marks those groups co-sited. An interpolator write to a group
that has already been drained is dropped and counted (``LATE_WRITE``). A read
response error on a cache fill marks the line bad, and the interpolator leaves
groups that need it to the rescue path. A rescue read with an error leaves its
groups empty. Both errors count and raise ``RRESP_ERR``.

Registers
=========

The register block is an APB4 slave on the core clock with no wait states.
Every register is 32 bits wide at a word address. PSTRB selects the bytes
written and PPROT is ignored. An access to an address that is not listed below
completes with PSLVERR and has no effect, as does a write to a read-only
register. While the core domain is in reset PREADY is low.

Shadowing
---------

Registers marked S in the map are shadowed. Software writes the shadow copy.
At every output frame start the shadow copy is copied to the active copy,
unless ``CTRL.HOLD`` is set, which lets software update a group of registers
together. While the active ``CTRL.ENABLE`` is low the active copy follows the
shadow copy at once. A read returns the shadow copy.

Register map
------------

The registers are listed in the following table. Reset values are for the
television build.

=======  ===============  ====  ==================================================  ===========
Offset   Name             Type  Fields                                              Reset
=======  ===============  ====  ==================================================  ===========
0x000    ID               RO    [31:8] 0x465243, [7:4] version 1, [0] gaming build  0x46524310
0x004    CTRL             RW    [0] ENABLE (S), [1] STOP, [2] HOLD, [3] FILM (S)    0
0x008    STATUS           RO    [0] IDLE, [1] RUNNING                               0x1
0x010    IRQ_RAW          W1C   one bit per interrupt                               0
0x014    IRQ_ENABLE       RW    one bit per interrupt                               0
0x018    IRQ_STATUS       RO    IRQ_RAW and IRQ_ENABLE                              0
0x01C    STAT_CLEAR       WO    [0] write 1 to clear every counter                  0
0x020    PIC_SIZE         S     [11:0] WIDTH, [27:16] HEIGHT                        build max
0x024    NUM_BUF          S     [4:0] buffers, 3 to the build's maximum             4
0x028    FB_BASE          S     [27:0] page of buffer 0                             0
0x02C    FB_STRIDE        S     [19:0] pages between buffers                        0
0x030    QTR_BASE         S     [27:0] page of quarter copy 0                       0
0x034    QTR_STRIDE       S     [19:0] pages between quarter copies                 0
0x038    FIELD_BASE       S     [27:0] page of the vector fields                    0
0x040    SEQ_LATENCY      S     [31:0] L in core cycles                             0
0x044    SEQ_CTRL         S     [1:0] STEP, 0 to 3 for 1/2, 1/4, 1/8, 1/16          3
0x048    CUT_THRESH       S     [31:0] scene-cut threshold                          0xFFFFFFFF
0x050    H_TOTAL          S     [12:0] pixels per line, multiple of 4               4400
0x054    H_SYNC           S     [12:0] START, [28:16] END                           4016, 4104
0x058    V_TOTAL          S     [11:0] lines per frame                              2250
0x05C    V_SYNC           S     [11:0] START, [27:16] END                           8, 18
0x060    SYNC_POL         S     [0] HSYNC high, [1] VSYNC high                      0x3
0x070    RESCUE           S     [2:0] MARK, lead in lines                           2
0x080    MEM_QOS          RW    [3:0] capture, [7:4] cache, [11:8] rescue,          0x44E8F
                                [15:12] coarse read, [19:16] coarse write
0x084    MEM_LIMIT        RW    [5:0] cache, [13:8] rescue, [21:16] coarse          0x040814
0x100    DESC_SEQ         RO    [31:0] output frame number                          0
0x104    DESC_FLAGS       RO    [0] has A, [1] has B, [2] copy, [3] source late,    0
                                [4] estimator late, [5] scene cut, [11:8] k,
                                [19:16] buffer A, [23:20] buffer B
0x108    DESC_FRAMES      RO    [15:0] frame A, [31:16] frame B                     0
0x110    DESC_S_LO/HI     RO    S(n-1), 48 bits over two words                      0
0x118    DESC_E_LO/HI     RO    E(n-1)                                              0
0x120    DESC_T_LO/HI     RO    T                                                   0
0x128    DESC_TA_LO/HI    RO    t_A                                                 0
0x130    DESC_TB_LO/HI    RO    t_B                                                 0
0x138    DESC_NUM_LO/HI   RO    T - t_A                                             0
0x140    DESC_DEN_LO/HI   RO    t_B - t_A                                           0
0x200+   STAT             RO    counter of event i at 0x200 + 4i, wraps at 2^32     0
=======  ===============  ====  ==================================================  ===========

The ``_HI`` word of a 48-bit value holds bits 47:32 in its low half.

Interrupts and counters
-----------------------

The interrupt bits are listed in the following table. A bit of ``IRQ_RAW``
is set by its event and cleared by writing 1 to it. ``irq_o`` is high while
any bit of ``IRQ_STATUS`` is set.

===  ================  ==================================================
Bit  Name              Raised by
===  ================  ==================================================
0    IN_FRAME          A source frame listed
1    OUT_FRAME         An output frame start
2    FORMAT_ERR        A frame discarded for a stream format error
3    DROP              A frame discarded for no buffer or overflow
4    WRESP_ERR         A write response error
5    RRESP_ERR         A read response error on a fill or rescue read
6    UNDERFLOW         A co-sited group drained
7    HARD_UNDERFLOW    A black group drained
8    SOURCE_LATE       A copy for lack of B
9    ESTIMATOR_LATE    A frame whose vector field was late
10   IDLE              ``STATUS.IDLE`` rising while ``CTRL.STOP`` is set
===  ================  ==================================================

The counters are listed in the following table. Each counts events of the
core clock and wraps.

=====  ====================  =====================================================
Index  Name                  Counts
=====  ====================  =====================================================
0      IN_FRAME              Source frames listed
1      IN_DROP_FORMAT        Frames discarded for a format error
2      IN_DROP_NOBUF         Frames discarded for lack of a free buffer
3      IN_DROP_OVERFLOW      Frames discarded for a full capture FIFO
4      IN_DROP_WRESP         Frames discarded for a write response error
5      OUT_FRAME             Output frame starts
6      SOURCE_LATE           Copies for lack of B
7      ESTIMATOR_LATE        Frames whose vector field was late
8      SCENE_CUT             Copies for a scene cut
9      UNDERFLOW             Co-sited groups drained
10     HARD_UNDERFLOW        Black groups drained
11     LATE_WRITE            Interpolator writes dropped
12     CACHE_HIT             Window requests that hit
13     CACHE_MISS            Window requests that missed
14     CACHE_FILL            Tile fills issued
15     CACHE_RRESP_ERR       Fills with a read response error
16     CACHE_STALL           Cycles a window request waited on a miss
17     CACHE_PREFETCH        Fills issued by the prefetcher
18     RESCUE_READ           Rescue reads issued
19     RESCUE_RRESP_ERR      Rescue reads with a read response error
20     RD_BEATS_CACHE        Read beats of the cache
21     RD_BEATS_RESCUE       Read beats of the rescue reader
22     RD_BEATS_COARSE       Read beats of the coarse estimator
23     WR_BEATS_CAPTURE      Write beats of capture
24     WR_BEATS_COARSE       Write beats of the coarse estimator
25     INTERP_CYCLES         Core cycles the interpolator spent on active lines
26     INTERP_GROUPS         Groups the interpolator produced
27     CACHE_REFETCH         Fills of a tile already filled in the same frame
28     IN_EXTRA_LINES        Beats ignored after the end of a frame
=====  ====================  =====================================================

Resets
======

Each domain has its own asynchronous active-low reset, released through a
synchronizer. Every crossing between domains flushes both of its halves while
either side is in reset and stays idle until both are out of reset, so a reset
of one domain creates no event, FIFO entry or pulse in another. The following
table gives the effect of each reset alone.

=============  ==============================================================
Reset          Effect
=============  ==============================================================
rst_in_ni      TREADY is low. The frame being captured is discarded as a
               format error and capture resumes at the first start of frame
               after the reset ends.
rst_core_ni    Every register, buffer, count and frame in flight is cleared.
               TREADY is low and PREADY is low. The AXI4 interface resets with
               it, so no transaction survives. The raster keeps its timing and
               sends black. After the reset the block is disabled until
               software sets ``CTRL.ENABLE`` again.
rst_out_ni     The raster stops and creates no frame start. After the reset it
               starts again at ``h = 0``, ``v = 0``, and the core begins its
               next output frame at that frame start.
=============  ==============================================================

For a core reset that must leave the interconnect running, software sets
``CTRL.STOP`` and waits for ``STATUS.IDLE``, which is set only while no AXI
transaction is outstanding.
