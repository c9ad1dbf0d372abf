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
clk_in_i               in    1      clk_in    Input pixel clock
rst_in_ni              in    1      async     Input domain reset, active low
clk_core_i             in    1      clk_core  Core and memory clock
rst_core_ni            in    1      async     Core domain reset and AXI ARESETn
clk_out_i              in    1      clk_out   Output pixel clock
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
take effect at a frame start.

The raster is configured by ``H_TOTAL``, ``H_SYNC``, ``V_TOTAL``, ``V_SYNC``,
``SYNC_POL``, ``PIC_SIZE`` and ``CTRL.ENABLE``. The core sends the active
values of these registers to the output domain whenever they change while the
active ``CTRL.ENABLE`` is set, and once more when it is cleared. The raster
keeps the last configuration it has received and takes it at every frame
start. Values that become active at S(n) are therefore used by the raster from
S(n+1) on.

A stopped raster starts within 16 cycles of ``clk_out_i`` after
``CTRL.ENABLE`` becomes active, at ``h = 0``, ``v = 0``. When the
configuration taken at a frame start has ``CTRL.ENABLE`` clear, the raster
stops in that cycle and creates no frame start. So a cleared ``CTRL.ENABLE``
that becomes active at S(n) lets frame n run to its end. While the raster is
stopped, DE and the data are low and each sync is at its inactive level.

DE, HSYNC, VSYNC and the data leave registers in the same ``clk_out_i``
cycle, so their relative timing is exact. The programmed raster must meet the
rules in the following table.

=====================================================  ==============================
Rule                                                   Reason
=====================================================  ==============================
``H_TOTAL`` is a multiple of 4 and at least 64         Line starts must cross to the
                                                       core one at a time
``WIDTH < H_TOTAL`` and ``HEIGHT < V_TOTAL``           Every frame has blanking
``H_SYNC_START <= H_SYNC_END <= H_TOTAL``              Sync inside the line
``V_SYNC_START <= V_SYNC_END <= V_TOTAL``              Sync inside the frame
=====================================================  ==============================

Output words
~~~~~~~~~~~~

The interpolator delivers one four-pixel word for every group of every active
line, and the first word of each output frame is marked as first. The words
reach ``clk_out_i`` through a FIFO of 32 words. A raster frame shows words
only while they line up with it. At the first active beat (``h = 0``,
``v = V_TOTAL - HEIGHT``) the word at the head of the FIFO must be a first
word, and at every later active beat it must be a word that is not marked
first. When the FIFO is empty at an active beat, or the head breaks this
rule, that beat and the rest of the frame are black. The raster then drops
words, one per ``clk_out_i`` cycle, until a first word is at the head. That
word is kept for the first active beat of a later frame.

Note that a first word that reaches the FIFO after the first active beat of
its frame would be shown one frame late, and the frames after it would stay
late for as long as the interpolator delivered them that way. The core
therefore tells the interpolator when the first active line is near. The
``active_soon`` level is high from the arrival in the core of the line start
of line ``V_TOTAL - HEIGHT - 1`` until the next frame start is applied, using
the ``V_TOTAL`` and ``HEIGHT`` that the raster uses for that frame. Line
starts are counted from the frame start, which arrives with the line start of
line 0, and ``active_soon`` rises two core cycles after the counted line start
arrives. It is low while the active ``CTRL.ENABLE`` is clear and after a reset
of either domain until a frame start has been applied. A frame start that the
core ignores does not restart the count, so the level is kept through that
raster frame.

The interpolator sends the first word of a frame within four core cycles after
``active_soon`` rises, or gives the frame up (section "Drain"). The first word
then reaches the FIFO ahead of the first active beat on every raster line of
at least 20 core cycles, which holds for the shortest allowed line
(``H_TOTAL = 64``) at a 297 MHz ``clk_out_i``. A frame that is given up shows
black and leaves no word behind, so the next frame starts aligned.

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
counter of core cycles reset by the core reset.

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

Stream checks
-------------

The input domain checks the stream beat by beat. The enable and the picture
size reach the input domain through a request/acknowledge crossing that is
refreshed continuously, and each start of frame samples the values that have
arrived. A change therefore applies from the first start of frame after it
has crossed, which takes a few clk_in and core cycles. The low six bits of
``WIDTH`` and the low three bits of ``HEIGHT`` are ignored.

A frame is taken when the enable is set at its start of frame. A frame that
is not taken is neither numbered nor counted, and its beats are ignored. A
frame that is taken is numbered and keeps being captured if the enable is
cleared before its end.

Within a taken frame, ``TLAST`` must be set on beat ``WIDTH / 4 - 1`` of every
line and on no other beat. The first beat that breaks this rule ends the
frame with a format error. That beat and every later beat up to the next start
of frame are ignored and not counted. A start of frame that arrives before
the last beat of the frame ends the open frame with a format error and starts
the new frame at that beat, which is checked as its first beat. A start of
frame with ``TLAST`` set is a format error of the new frame.

Beats that follow the last beat of a taken frame and precede the next start
of frame each count one ``IN_EXTRA_LINES``. This applies whether or not the
core later discards that frame. No beat is counted after a format error, after
a capture FIFO overflow or before the first start of frame after a reset.

Capture FIFO
------------

Checked beats cross to the core in a 16-entry asynchronous FIFO, which the
core reads in every cycle. The FIFO can fill only if the core clock runs
slower than clk_in. A beat of a taken frame that finds it full ends the frame
with an overflow (``IN_DROP_OVERFLOW``), and the rest of the frame is ignored.
A start of frame that finds it full is lost together with its frame, which is
neither numbered nor counted.

Frame start in the core
-----------------------

The stamp is the value of the core timebase in the cycle in which the
start-of-frame entry is read from the capture FIFO. The entry is written one
clk_in cycle after the beat is accepted and becomes readable through a
two-flop pointer synchronizer. Without metastability, the core cycle that the
stamp names therefore begins more than one clk_in period plus one core cycle,
and at most one clk_in period plus two core cycles, after the clk_in edge at
which the start of frame is accepted.

The core numbers every start of frame that it reads, starting at 0 after a
core reset and wrapping at 2^16. One core cycle after the entry is read,
capture takes the offered buffer (``free_take`` for one cycle). If no buffer is
offered, the frame is discarded, ``IN_DROP_NOBUF`` is counted in that cycle and
no buffer is taken. Capture tracks at most four taken frames from the take to
the hand-off. A start of frame that finds four frames in flight is discarded
without a take and counted as ``IN_DROP_OVERFLOW``.

Frame memory writes
-------------------

Lines of a taken frame collect in a band buffer of two bands. When the eighth
line of band ``ty`` has arrived, its tiles are written in order of increasing
``tx``, each as one 20-beat burst at ``tile(i, tx, ty)``. The tiles of a band
are written after those of the band before. A band that starts while both
halves of the band buffer still hold bands whose tiles have not all been sent
is an overflow.

The quarter-resolution samples are formed as the lines arrive. When line
``2y + 1`` has arrived, quarter line ``y`` is written as one burst of
``WIDTH / 64`` beats. The quarter line buffer holds two quarter lines, and a
quarter line that starts while both are still waiting to be sent is an
overflow.

The write client issues every burst with full strobes and a tag from 0 to 15,
and each tag has one burst outstanding. The request and the data of a burst
may be presented in either order, and data follows the order of the
requests. At a burst boundary a waiting quarter line is granted before a tile.
The order of tile and quarter-line bursts is otherwise free. A listed frame
has every tile and every quarter line written exactly once. A discarded frame
may have written any subset of them.

The band buffer sets the throughput that the memory port must sustain. The
tiles of one band must all have been accepted before the band after next
begins, which at 4 pixels per clk_in cycle without gaps is eight lines of
input time. A quarter line must have been accepted within three lines of
input time after its odd line ends.

Hand-off
--------

Frames are handed to the sequencer in the order of their starts of frame,
each after the write response of its last burst. A frame without error is
listed (``src_discard = 0``) and ``IN_FRAME`` is counted in the cycle of the
handshake. A discarded frame is handed off with ``src_discard = 1`` after every
response of a burst that it had requested, so the sequencer can return its
buffer to FREE.

The frame difference is ``2^32 - 1`` when any of the following holds. Otherwise
it is the sum defined in the Frame difference section, taken against the frame
handed off just before.

* The frame is the first frame taken after a core reset.
* The start of frame before it, among those read while enabled, belongs to a
  frame that was discarded or not taken.
* The frame before it has another number of tile columns or tile rows.

Discards
--------

A discarded frame is counted once, under the first error that capture finds,
in the core cycle in which it finds it. An entry of the capture FIFO is
processed one core cycle after it is read. From then on no new burst of the
frame is started, and bursts already requested are completed. The decision
points are given in the following table.

=======================================  ======================================
Error                                    Counted when
=======================================  ======================================
Format error in a line                   The discard entry is processed
Start of frame before the last line      The new start of frame is processed
Input reset                              The core sees the input domain leave
                                         its live state, two to three core
                                         cycles after the reset asserts
No free buffer, four frames in flight    The start of frame is processed
Capture FIFO full                        The discard entry or the next start
                                         of frame is processed
Band or quarter line buffer full         The first beat of the band or quarter
                                         line that does not fit is processed
Write response SLVERR or DECERR          The response arrives
=======================================  ======================================

A write response error on a frame that is already discarded is not counted
again. ``IN_DROP_WRESP`` therefore counts frames, not responses.

Capture resets
--------------

``TREADY`` is low while either domain is in reset. After both resets have
ended, it rises when the picture setup has crossed to the input domain again,
which takes a few cycles of each clock. The first beat accepted must be a
start of frame to be captured. Beats before it are ignored and not counted.

An input reset empties the capture FIFO. The core learns of it through a
two-flop synchronizer of a level that the input domain holds high while out of
reset, and discards the open frame as a format error. A core reset clears
every frame in flight and creates no hand-off or event. The input domain then
waits for a start of frame.

Frame Schedule and Phase
========================


Output frame start
------------------

Every frame start S(n) reaches the core through a synchronizer. Three core
cycles after it arrives, the registers copy their shadow values to the active
set and S(n) is stamped with the core timebase. The stamp is therefore offset
from the ``clk_out_i`` edge of S(n) by a constant to within one core cycle.
The timebase counts core cycles from zero, which it holds in the first core
cycle after the core reset.

The core ignores a frame start that arrives while the active ``CTRL.ENABLE``
is low or while a raster configuration is on its way to the output domain.
A configuration is on its way from the cycle it is sent until its handshake
has completed, about ten core cycles. A stopped raster starts from such a
configuration, so the first frame start after the raster starts is always
ignored. Output frames are numbered from 0 at the first frame start that the
core does not ignore after ``CTRL.ENABLE`` is set, which is the second frame
start of a raster that was stopped. At every such frame start frame n becomes
the frame being shown and the sequencer schedules frame n+1. Frame 0 has no
source and is black.

Expected frame length
---------------------

A line start is a ``clk_out_i`` cycle with ``h = 0`` while the raster runs, and
each line start reaches the core through its own synchronizer. The core
measures ``P64``, the number of core cycles from the arrival of one line start
to the arrival of the 64th line start after it. The next window begins with
the arrival that ends the one before, so the windows run back to back and are
not aligned to frame starts. Windows are measured only while the active
``CTRL.ENABLE`` is set. Clearing it, or a reset of the output domain, abandons
the window in progress, and the next line start that arrives begins a new
one. ``P64`` holds the last completed window, saturating at ``2^24 - 1``. It
is zero after a core reset until the first window completes, and it is kept
while ``CTRL.ENABLE`` is clear.

The expected length of frame n is ``E(n) = (V(n) * P64) >> 6``. ``P64`` is
the value held in the core cycle in which S(n) arrives, so a window that ends
in that cycle is not included. ``V(n)`` is the vertical total with which the
raster shows frame n. Because a frame start is ignored while a configuration
is on its way, this is always the vertical total of the last configuration
sent before S(n) arrives.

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
4. The frame has B, its k is above zero after cases 1 to 3, and the frame
   difference of B is above ``CUT_THRESH``. The frame is a copy of the nearer
   frame, A when ``k < 8`` and otherwise B as in case 3. ``SCENE_CUT`` is
   counted.
5. The displayed instant never goes back. If A is older than A of the frame
   before, or A is the same frame and k is smaller, the frame repeats the
   pair and k of the frame before. Frame numbers are compared modulo 2^16.
   The numerator is formed with the new T, and the source-late and scene-cut
   flags are cleared.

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

Sequencer
=========

The sequencer keeps the list of source frames and the table of frame buffers,
and at every output frame start it schedules the frame that follows. It runs
on the core clock. A schedule is formed in a short pipeline that computes T,
compares T with every listed frame in parallel, picks A and B, forms the
numerator and denominator, divides them in a restoring divider that yields one
quotient bit every two cycles, and applies the special cases. Every 48-bit sum
and difference is formed in two halves of 24 bits on consecutive cycles. The
result is the descriptor of the next frame, and the references on its buffers
are taken in the same cycle as the descriptor becomes valid.

Unit interface
--------------

The sequencer's signals towards the other units are listed in the following
table. Every signal is on the core clock.

======================  ====  ==================================================
Signal                  Dir   Description
======================  ====  ==================================================
frame_start_i           in    Frame start pulse with its stamp S and length E
free_valid_o            out   A FREE buffer is offered to capture
free_buf_o              out   Lowest FREE buffer below ``NUM_BUF``
free_take_i             in    Capture takes the offered buffer (one cycle)
src_valid_i             in    A captured frame is handed over
src_ready_o             out   The handover is accepted
src_i                   in    Buffer, frame number, stamp and difference
src_discard_i           in    The frame is discarded and its buffer is freed
field_ready_i           in    The vector field of the frame about to start is
                              complete
desc_o                  out   Descriptor of the frame being shown
next_desc_o             out   Descriptor of the frame scheduled next
next_desc_valid_o       out   next_desc_o holds a complete schedule
retire_i                in    The oldest started frame is retired (one cycle)
inval_valid_o           out   Request to invalidate every line of a buffer
inval_ready_i           in    The cache has invalidated that buffer (one cycle)
buf_bank_o              out   Bank bit of every buffer
events_o                out   SOURCE_LATE, ESTIMATOR_LATE and SCENE_CUT
======================  ====  ==================================================

Schedule timing
---------------

The schedule of frame n+1 starts with the frame start of frame n. The source
list is sampled in the cycle after ``frame_start_i``, so a frame whose handover
completes in or before the cycle of the frame start is considered, and a frame
handed over later waits for the next frame start. The following table gives
the cycles, counted from the cycle in which ``frame_start_i`` is high.

==========  ===================================================================
Cycle       Event
==========  ===================================================================
1           ``desc_o`` shows frame n, the events of frame n are counted
1           ``next_desc_valid_o`` is low
12          ``next_desc_valid_o`` rises when no division is needed
25          ``next_desc_valid_o`` rises after a division with step 1/16
==========  ===================================================================

A division takes two cycles per quotient bit and needs ``STEP + 2`` bits, so
coarser steps finish earlier. The schedule is complete at most 25 cycles after
the frame start. ``next_desc_o`` then holds until the next frame start, and
``desc_o`` holds from the cycle after one frame start to the cycle of the
next. A frame start that arrives before the schedule is complete drops it, no
references are taken for it, and the new frame is black.

Frame starts are ignored while ``CTRL.ENABLE`` is low.

Pair and phase rules
--------------------

The rules of the section "Special cases" are applied with the following
definitions:

* B is the listed frame that follows A, for every frame that has A, copies
  included. The exceptions are a copy of B made by the estimator-late rule
  and its repeat by case 5, which have no B. A frame without B has no B
  buffer, no B reference and a zero denominator.
* "The frame before" in cases 1 and 5 is the last frame shown that had A,
  after any change made by the estimator-late rule at its frame start. A black
  frame does not replace it.
* Case 1 takes the last A only while that frame is still listed.
* Case 4 applies only to a frame whose k is above zero after cases 1 to 3. A
  frame that is already a copy is not changed by a scene cut and does not
  count ``SCENE_CUT``.
* Case 5 takes A, B and k of the frame before and keeps T, S(n) and E(n) of
  the new frame. It clears the source-late and scene-cut flags, because the
  repeated pair is not a copy for either reason.

The exact quotient is ``q = (m + 1) >> 1`` with ``m = floor(2Q (T - t_A) /
(t_B - t_A))``, which equals the formula of the section "Pair and phase" and
rounds a tie up. The numerator is below the denominator, so m has ``STEP + 2``
bits.

Descriptor fields
-----------------

The numerator and denominator always describe the final A and B of the
descriptor. After case 3, case 4 or case 5 the numerator ``T - t_A`` can be
negative, taken as a signed 48-bit number. The fields of the three kinds of
frame are given in the following table.

=====================  =========================================================
Frame                  Fields
=====================  =========================================================
Interpolated or copy   Every field as in the section "Descriptor". Without B
                       the B buffer, frame number, t_B and denominator are 0.
Black by case 1        Output frame number, S(n), E(n) and T, all others 0
Black, not scheduled   Output frame number only, all others 0
in time
=====================  =========================================================

Frame 0 after an enable carries only its number, because nothing was
scheduled for it.

Estimator-late rule
-------------------

The rule is applied to a frame scheduled with k above zero when
``field_ready_i`` is low in the cycle of its frame start. A field is kept when
the last frame scheduled with k above zero had ``field_ready_i`` high at its
frame start. Such a frame that starts with ``field_ready_i`` low leaves no field
kept, because its late field may still be written over the older one. Frames
scheduled as copies do not change the kept field. The outcomes are given in the
following table, tried in order.

============================================  =================================
Condition                                     Frame shown
============================================  =================================
A field is kept and its frame had the same    Interpolated with its own k and
A and B                                       the estimator-late flag
No frame with this A has been shown with k    Copy of A (k = 0), B kept, with
above zero                                    the estimator-late flag
Otherwise                                     Copy of B with the estimator-late
                                              flag. A becomes B, there is no B,
                                              the numerator is ``T - t_B``.
============================================  =================================

``ESTIMATOR_LATE`` is counted for each of the three outcomes. The displayed
instant (frame number of A, then k) does not decrease. The rule changes the
descriptor only. The frame keeps the references taken when it was scheduled,
and the source list is not trimmed again.

Events
------

``SOURCE_LATE``, ``ESTIMATOR_LATE`` and ``SCENE_CUT`` are counted once for each
frame whose descriptor carries the flag, in the cycle after its frame start.
A schedule that is dropped counts nothing.

Buffer table
------------

Each buffer is in one of four states. The state UNLISTED is the wait between
leaving the list and returning to FREE. The transitions are given in the
following table.

==========  ===========  ======================================================
From        To           When
==========  ===========  ======================================================
FREE        WRITING      Capture takes the buffer
WRITING     FREE         Capture hands the frame over with discard set
WRITING     LISTED       Capture hands the frame over without discard, enabled
WRITING     UNLISTED     Capture hands the frame over without discard, disabled
LISTED      UNLISTED     A schedule trims the list, or the block is disabled
UNLISTED    FREE         The cache acknowledges the invalidation
==========  ===========  ======================================================

The offer on ``free_valid_o`` and ``free_buf_o`` is the lowest FREE buffer
below ``NUM_BUF``, and it changes in the cycle after a take. Buffers at or above
``NUM_BUF`` finish their current use and are no longer offered.
``src_ready_o`` is high from the first cycle after reset, because the list has
room for every buffer.

A schedule takes one reference on A and one on B, which count from the cycle
in which ``next_desc_valid_o`` rises, and trims the list to its final A. Every
listed frame older than A becomes UNLISTED one cycle later. A black schedule
trims nothing. At the frame start the references pass to a queue of started frames,
and each ``retire_i`` drops those of the oldest one. Black frames enter the
queue without references. The queue holds 4 frames, and a frame start with 4
frames not yet retired is an error. Every buffer can therefore hold at most 5
references.

An UNLISTED buffer whose count is zero is invalidated. Requests go out one at a
time, lowest buffer first, and ``inval_valid_o`` and ``inval_buf_o`` hold until
the one-cycle ``inval_ready_i``, after which the buffer is FREE. Every buffer
that leaves the list is invalidated, whether it was scheduled or not. A
discarded buffer returns to FREE at once, because no reader can have seen it.

A buffer that is first scheduled without B takes bank 0. In a pair where
one buffer already has a bank the other takes the opposite one, and a pair of
two new buffers takes bank 0 for A and 1 for B. The bank holds until the
buffer returns to FREE.

Disable
-------

While ``CTRL.ENABLE`` is low the scheduled frame is cancelled and its
references are dropped, every listed frame is unlisted, the last shown frame
and the kept field are forgotten, and output frame numbers restart at 0.
Frames already started keep their references until they are retired. Every
buffer therefore returns to FREE once the started frames are retired and the
cache has acknowledged the invalidations.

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

The interpolator writes four-pixel groups into an output line buffer of six
line slots, and a drain moves them in raster order to the output FIFO. A line
is written only while the drain is on that line or on one of the five lines
before it, so the interpolator can run up to five whole lines ahead of the
drain. Every group of a line in the buffer has one of the states in the
following table, which also gives what the drain sends for it.

=============  ================================  ================================  ======================
State          Set by                            Pixels sent                       Counter
=============  ================================  ================================  ======================
Interpolated   An interpolator write             The interpolated group            none
Co-sited       A rescue read                     The co-sited pixels of A          ``UNDERFLOW``
Empty          Neither                           Black                             ``HARD_UNDERFLOW``
=============  ================================  ================================  ======================

An interpolator write replaces co-sited data. A rescue read never replaces
interpolated data.

Drain
~~~~~

When a frame begins the drain starts at group 0 of line 0 and sends one word
per group in raster order, up to the last group of the last active line. The
first flag is set on group 0 of line 0 and on no other word. In a black frame
every word is black, the drain sends as fast as the output accepts, and no
counter moves. In any other frame the drain sends the next group as soon as
one of the following holds:

* the group is interpolated,
* the group is co-sited and the interpolator has already passed it, so no
  interpolated data can follow,
* ``word_low`` is high and urgency is armed.

Urgency is armed once ``word_low`` has been seen low in the frame, that is
once the output FIFO has held 16 words, or while ``active_soon`` is high. The
FIFO starts every frame empty while the raster is still in vertical blanking,
and an unarmed drain waits for interpolated data instead of sending black.
From the line before the first active line on, the drain sends whatever it
has, so the first word and the words after it are in the FIFO before the
raster needs them even when the interpolator has not reached them. An urgent
group is sent in the state it has, co-sited or empty, and is counted as in the
table.

A frame whose first word has not been sent four core cycles after
``active_soon`` rose is given up. This happens when the frame begins late,
for example behind the flush of the frame before it. The drain then sends no
word of that frame, the frame ends at once and retires at the next frame
start, and no underflow is counted for its groups. The raster misses its first
active beat and shows the frame black. The next frame begins at its own frame
start and is not affected.

Late writes
~~~~~~~~~~~

A group that the interpolator finishes in or after the cycle in which the
drain sends it is dropped and counted once in ``LATE_WRITE``. A group of a
line that the drain has left is never written, so a late group cannot reach
the line six below, which uses the same slot. A group that the drain has
already sent when the interpolator takes it up (with its motion, in an
interpolated frame) is skipped. A skipped group reads no window, is not
written and is not counted. After a long miss burst the interpolator therefore
regains the drain at one group per cycle.

Read errors on fills
~~~~~~~~~~~~~~~~~~~~

A group whose window response carries ``err`` is a hole. It is not written,
and when the interpolator leaves the tile column of eight groups that holds it,
it hands that row of A to the rescue reader as a hole read. Up to four such
requests wait, and the holes of any further one stay empty. A hole whose row
has been read drains at once as co-sited and counts in ``UNDERFLOW``.

Rescue reads
------------

While the interpolator's line is less than the drain's line plus
``RESCUE.MARK`` and the interpolator still has lines of the frame to write,
the rescue reader reads co-sited rows of A straight from the frame buffer. It
works through a band of lines. A band starts at the first line the
interpolator has not finished, or at the drain's line if that is later, or
after the previous band. It ends at the last line of the same tile row, at the
drain's line plus five or at the last line of the picture, whichever comes
first. The reader makes one read per tile column of the band, starting at the
column of the first group still needed and wrapping to column 0, so the
drain's own line is read first. Each read covers the rows of its tile from the
first row still needed to the end of the band. The reader stops issuing when the lead reaches the mark. In the vertical
blanking of a frame the lead only shows how far the interpolator has got, so
no rescue read (band or hole) is started before ``active_soon`` is high. This
leaves the memory to the cache fills of the first rows while the frame starts.
From ``active_soon`` on the rules above apply, and because the lead may still
be short then, the reader may read the first band of the frame until the
interpolator is ``RESCUE.MARK`` lines ahead (at most 120 reads of 15 beats at
3840 wide). Holes found before ``active_soon`` wait in their queue.

A read of rows r0 to r1 of tile (tx, ty) of buffer A is one INCR burst that
starts at ``tile(A, tx, ty) + 32 * b0`` and has ``b1 - b0 + 1`` beats, with
``b0 = floor(80 * r0 / 32)`` and ``b1 = floor((80 * r1 + 79) / 32)``. The
beats of each row are given in the following table.

===  ==========  =========
Row  First beat  Last beat
===  ==========  =========
0    0           2
1    2           4
2    5           7
3    7           9
4    10          12
5    12          14
6    15          17
7    17          19
===  ==========  =========

A hole read has the same form for a single row. Reads use tags 0 to 15, with
at most 16 outstanding, and the memory port applies the rescue limit of
``MEM_LIMIT``. Beats of different reads may interleave.

A rescue group is written only if the drain has not sent it and the
interpolator has not reached it. A hole read writes only the holes of its
segment. A row becomes co-sited when every beat that carries it has arrived
without error. From the first beat with an error response to the end of the
read every beat is discarded, and the row of that first beat stays empty. Rows
that were complete before the error keep their co-sited data.
``RESCUE_READ`` counts every read issued and ``RESCUE_RRESP_ERR`` every read
with at least one error beat.

A group drains black only if the FIFO runs low before both the interpolator
and the rescue reader have delivered it. When the lead first falls below the
mark, the drain needs the first group the interpolator has not written after
at least ``RESCUE.MARK - 1`` line periods, and a rescue read that takes longer
than that leaves groups black. While the interpolator stays stalled the reader
keeps pace with the drain when

.. code-block:: text

   N * 8 * R / lambda >= (WIDTH / 4) / T_line

with N the reads in flight, R the rows per read, lambda the read latency and
T_line the output line period, both in core cycles. At 3840 wide and 120 Hz,
with the default limit of 8 reads and a latency of 270 cycles, reads of three
rows or more keep pace.

Miss-burst bound
----------------

A cache miss burst in which no window returns for M core cycles drains no
co-sited or black group if

.. code-block:: text

   M <= 5 * T_line - Lambda
   T_line = (H_TOTAL / 4) * f_core / f_out

where Lambda is the time from the end of the burst to the first interpolated
group in the buffer, that is the cache's hit latency plus about 11 cycles of
the interpolator's pipeline. The bound holds when the interpolator has its full
lead at the start of the burst. It regains one line of lead in
``(WIDTH / 4) / (r - (WIDTH / 4) / T_line)`` cycles, where r is its rate in
groups per cycle. At 3840x2160 and 120 Hz (``H_TOTAL`` 4400, 297 MHz and
400 MHz) the line period is 1,481.5 core cycles, so a burst of up to
7,407 cycles less Lambda, about 18.5 us, causes no underflow. At 3.2 pixels per
clock the interpolator regains one line of lead in 4.3 line periods.

Frame retirement
----------------

A frame begins when the frame before it has been retired. The interpolator
then latches the descriptor from ``desc`` and the picture size, the frame
buffer layout and ``RESCUE.MARK`` from the active configuration, and treats
the frame as in the following table.

===============================  ==============  ==============================================
Descriptor                       Frame           Reads
===============================  ==============  ==============================================
has A clear                      Black           None
copy set, k = 0 or has B clear   Copy            One co-sited window of A per group, no motion
Otherwise                        Interpolated    Windows of A and B along the motion input
===============================  ==============  ==============================================

The retire pulse comes once per frame start and in order. A frame that runs to
its end retires at the next frame start, once its last word has left the
drain and no window request, window response, rescue read or group of the
frame is left in the interpolator. The wait for the next frame start keeps the
frame's buffers referenced while the cache's prefetcher still follows its
descriptor. Its last word is then in the 32-word output FIFO, so the pulse
can come as early as 32 words before the raster shows the last group of the
frame, which is ahead of the horizontal blanking of the last active line and
of the next frame start. A frame start that arrives while a frame runs aborts that frame.
The drain stops at once and no new request is made. Requests already made
complete, their data is dropped, and the frame retires when nothing of it is
left. When several frame starts are waiting, all but the newest retire
without starting, and the newest begins with the descriptor then on ``desc``.
The drain and the window requests of a new frame start four core cycles after
the retire pulse of the frame before.

Interpolator counters
---------------------

``INTERP_CYCLES`` counts the cycles of a copy or interpolated frame in which
the interpolator either has a next group it may take, whether or not its
motion is valid, or has groups between its intake and the line buffer. A group
may be taken when its line is at most five lines after the drain's.
``INTERP_GROUPS`` counts the groups that reach the line buffer, including late
ones and holes but not skipped groups. ``4 * INTERP_GROUPS / INTERP_CYCLES``
is the interpolator's rate in pixels per clock.

Reference Cache
===============

The reference cache holds tiles of the source frames A and B for the
interpolator. It has two window ports, port 0 for A and port 1 for B, each
taking one window of 2 rows by 8 pixels per cycle and answering in request
order. A missing tile is read from memory as one 20-beat burst and written
into the line recorded for its fill. A prefetcher reads the coarse vectors of
the next block row and requests the tiles of A and B that they reach, so that
the windows of a block row normally hit.

Organization
------------

The cache holds 2048 tiles of 32x8 pixels with luma and chroma, as 4 ways of
512 sets. Every buffer carries a bank bit (its side), and a tile of a buffer
is placed only in the half of the cache of that side. Within a half, the tile
column parity and the tile row parity select one of four tag banks, and the
set within a tag bank is

.. code-block:: text

   set(tx, ty) = (floor(tx / 2) + floor(ty / 2) * (WIDTH / 64)) mod 64

Tile rows are stored by row within the tile, so the data of a half is spread
over 16 banks. The bank map is given in the following table.

=============  ====================================  ===================================
Storage        Bank selected by                      Entry within the bank
=============  ====================================  ===================================
Tags           side, tx mod 2, ty mod 2              set, all four ways in one row
Tile rows      side, tx mod 2, row within the tile   ty mod 2, set, way
=============  ====================================  ===================================

A window touches at most two tile columns of opposite parity and two rows of
consecutive index, so its tiles sit in four different tag banks and its rows
in four different data banks. A and B always have opposite bank bits, so
their windows never compete for a bank whatever the vectors. A window reads
at most 4 of the 16 data banks of its side, and the bank grant takes up to
three ports in turn, which leaves room for a third client such as the
refinement window fill. A tile row write of a fill waits for a free bank for
at most 16 cycles, then takes the bank and holds the window that needs it for
two cycles.

Window ports
------------

A window request is accepted when ``win_req_ready`` is high. Ready is low
during reset and in the first cycle after it. A request whose tiles are all
valid is answered 6 cycles after the cycle in which it is accepted, and a
port takes a new request every cycle while its requests hit. Responses of a
port leave in the order of its requests. The two ports are independent, so
no order holds between them.

A request that touches a tile that is absent or still being filled stays in
its port until every tile it touches is valid. Only that port stalls. Its
absent tiles are handed to the allocator, and the request compares its tags
again every second cycle. The ``err`` flag of a response is set when any tile
the window touches had a read response error on its fill.

Fills
-----

One read of 20 beats is issued per fill, at the address of the tile given in
section "Frame Memory Layout", with a tag of 0 to 31 that is not in use by
another fill. A tag is used again only after the last row of its fill has
been written, so at most 32 fills are outstanding. Fills for window requests
are issued ahead of waiting prefetch fills. ``MEM_LIMIT`` bounds the reads
in flight at the memory port.

Read data may return in any order across tags. Each beat is placed by its
tag, and a fill is written into its line once all 20 beats have arrived. The
line becomes valid in the cycle after its last row is written. A tile that is
requested while its fill is outstanding is not read again. Every fill writes
exactly the line recorded when it was allocated.

Allocation and replacement
--------------------------

An allocator takes one request per cycle, a window port's miss before a
prefetch and the two ports in turn. Each line records the block row and the
frame for which it was last requested (its reservation). The current row is
``consume_row`` of the interpolator, taken as 0 from a frame start until
``consume_row`` reads 0. Frames are told apart modulo 4.

A line that is being filled is never chosen. The other lines of a set are
ranked in the following order, and the victim is taken from the first class
that is not empty.

===========  ===========================================================  ==========  ==========
Class        Line                                                         Miss        Prefetch
===========  ===========================================================  ==========  ==========
Empty        Not valid                                                    taken       taken
Consumed     Reserved for a row below the current row, or in another      taken       taken
             frame
Later        Reserved for a row after the current row                     taken       never
Current      Reserved for the current row                                 taken       never
===========  ===========================================================  ==========  ==========

Within a class the search starts at a way that advances with every
allocation. A miss whose set has every way being filled waits until one of
them lands. A prefetch that finds no empty or consumed way is dropped, and so
is a prefetch when 4 or fewer fill tags are free, so prefetches never hold up
a miss. A request for a tile that is present or being filled raises the
reservation of that line to the requested row and does not allocate.

Prefetch
--------

The prefetcher samples A, B, k and copy from the descriptor in the cycle
after ``frame_start``. At a frame start it walks block rows 0 and 1, and then
block row r once ``consume_row`` has reached r - 1. For each block of a row
it asks for the coarse vector ``(cx, cy)`` (quarter resolution) and forms the
displacement of each frame in whole pixels. Coarse vectors may come back with
any latency, in request order, and at most 8 requests are outstanding.

.. code-block:: text

   dA = floor((1 - 2 * k * c) / 16)          for c = cx and c = cy
   dB = floor((1 + 2 * (16 - k) * c) / 16)

The footprint of block (r, b) in a frame with displacement d spans columns
``8b + dx - 2`` to ``8b + dx + 12`` and lines ``8r + dy`` to ``8r + dy + 8``,
each clamped into the picture, which covers the bilinear neighbour and the
8-pixel windows. Its tiles (at most 2x2) are requested for row r. A is
requested when the frame has A. B is requested when the frame has B, is not a
copy and k is not 0. For a block whose vector is not reliable, the co-sited
tiles (d = 0) of the nearer frame (A for k up to 8, B above) are requested as
well. A tile requested among the last 8 of its frame is skipped.

The first active line follows a frame start after the vertical blanking only,
which on a small raster is shorter than the fills of two block rows. Rows 0
and 1 of the frame scheduled next are therefore walked before its frame start.
This walk begins once the walk of the current frame has requested its last
block row, or at once for a frame without A, and not before
``next_desc_valid`` is high. It samples A, B, k and copy from ``next_desc``
when it begins and applies the rules above to that frame. Its coarse vectors
are asked for rows 0 and 1. A next frame without A requests nothing, and a
copy requests only the co-sited tiles of A.

The tiles of the next frame are reserved for its rows 0 and 1 under the frame
number that follows the current one. From the start of this walk until the
next frame start, the allocator ranks such lines as Later, so prefetches never
take them and a miss takes them only when no empty or consumed way is left. A
request of the current frame does not move their reservation. At the next
frame start they become rows 0 and 1 of the current frame, and the walk of
that frame start finds them present and reads nothing again.

Prefetches queued at a frame start are dropped, those of the next frame
included. Fills already issued complete normally.

Working set
-----------

While block row r is consumed and row r + 1 prefetched, a frame needs 17
consecutive source lines (two block rows and the bilinear row), widened by
the spread S of the vertical displacement within a block row. With C =
WIDTH / 32 tile columns, the tiles held for frame f and the whole working set
are

.. code-block:: text

   T(f) = floor((23 + S(f)) / 8) + 1      tile rows of frame f
   W    = C * (T(A) + T(B))               tiles

where S(A) = k / 16 and S(B) = (16 - k) / 16 times the spread of the vertical
vector component over the block row, rounded up to whole lines. Each half holds 8 tile rows of a
3840-pixel picture and each set takes one tile per tile row of its row parity
class, so the working set fits while T(A) and T(B) are each at most 8. A
uniform pan of any vector has S = 0 and T = 3, so at 3840x2160 W is 720 of
2048 tiles.

Requests meeting on one line or set
-----------------------------------

The outcome where requests meet is given in the following table.

=======================================================  ============================================
Case                                                     Outcome
=======================================================  ============================================
Two ports, or a port and the prefetcher, miss the same   One fill. Every request waits for it.
tile
Requests to a line being filled                          Wait until the line is valid
Two allocations in one set in consecutive cycles         Taken in turn, the second sees the first
A window hits a line chosen as victim in the same cycle  The window reads the old tile, which stays
                                                         intact until the new fill writes it
Fill lands in the cycle a window compares its tags       The window sees the line pending and
                                                         compares again
Invalidation while fills of other buffers land           Independent
=======================================================  ============================================

Fill read errors
----------------

A fill with a SLVERR or DECERR response on any beat is written like any other
and its line is marked bad. Windows touching a bad line are answered with
``err`` set. The line stays bad until it is replaced or invalidated, and a
later fill of the tile is judged on its own responses.

Invalidation
------------

The sequencer asks for the invalidation of a buffer with ``inval_valid`` and
``inval_buf``, held until ``inval_ready``. The cache first waits until no
fill of that buffer is outstanding. It then holds the allocator and reads
every set of every tag bank once, clearing each line of the buffer.
``inval_ready`` is high for one cycle when the sweep is complete, 68 cycles
after the first cycle of the request when no fill of the buffer is
outstanding. Window hits go on during the sweep, and misses wait for it. Lines
of other buffers are untouched. A buffer is invalidated only on its way to
FREE, never when a frame drops its reference, so consecutive frames of one
pair keep their lines.

Cache counters
--------------

The cache drives the counters in the following table. The window counters
may step by one per port in a cycle, the others by one.

==================  ========================================================================
Counter             Steps on
==================  ========================================================================
CACHE_HIT           A window request whose first tag compare finds all its tiles valid
CACHE_MISS          A window request whose first tag compare finds a tile absent or being
                    filled
CACHE_STALL         Each cycle a window request that failed a compare holds its port,
                    including the cycle of the first failed compare
CACHE_FILL          A fill read accepted by the memory port
CACHE_PREFETCH      A fill read accepted by the memory port that the prefetcher asked for
CACHE_RRESP_ERR     A fill whose last row is written, when any of its beats had an error
CACHE_REFETCH       A fill read accepted for a tile (side, tile row, tile column) of A or B
                    of the frame being shown that was already read for A or B in the same
                    frame. Fills of other buffers are neither counted nor recorded. A frame
                    begins with the cycle of its ``frame_start``.
==================  ========================================================================

Cache reset
-----------

A core reset makes every line invalid and drops every fill, prefetch and
invalidation in progress. Read data of fills issued before the reset must
not arrive after it, which the AXI reset of the memory ensures.

Memory Port
===========

The memory port is the block's only AXI4 master. It serves three read clients
(the reference cache, the interpolator's rescue reader and the coarse
estimator) and two write clients (capture and the coarse estimator) on one
interface with 256-bit data, 40-bit addresses and 6-bit IDs. Read and write
requests are arbitrated separately, so the read and write channels run
independently of each other. The port runs on ``clk_core_i`` and is reset by
the core reset, which is also ARESETn.

Bursts
------

Every burst is a full-width INCR burst of ``len + 1`` beats that does not
cross a 4 KiB page. The address channel attributes are listed in the following
table.

==========  ================================================================
Signal      Value
==========  ================================================================
AxSIZE      5 (32 bytes)
AxBURST     INCR (``2'b01``)
AxLEN       the client's ``len``
AxCACHE     ``4'b0011``
AxPROT      ``3'b000``
AxLOCK      0
AxQOS       the client's programmed QoS from ``MEM_QOS`` when it was granted
==========  ================================================================

The ID of a burst names its client and carries the client's tag, as the
following table shows. Responses are returned to the client named by the ID.

================  =======  ======================  =======
Client            Channel  ID                      Tags
================  =======  ======================  =======
Cache             AR       ``{0, tag[4:0]}``       0 to 31
Rescue reader     AR       ``{1, 1, tag[3:0]}``    0 to 15
Coarse estimator  AR       ``{1, 0, tag[3:0]}``    0 to 15
Capture           AW       ``{00, tag[3:0]}``      0 to 15
Coarse estimator  AW       ``{01, tag[3:0]}``      0 to 15
================  =======  ======================  =======

A client may use a tag again while an earlier burst with the same tag is
outstanding, and AXI then returns their responses in order. The coarse write
client is the exception, as described under read-after-write ordering below.

Client rules
------------

The port relies on the following rules at its client side. Each is checked by
an assertion.

* A request or a write data beat that is not yet accepted holds its valid and
  its value.
* The address is a multiple of 32 and the burst stays within its 4 KiB page.
* A tag is below 16, except a read tag of the cache.
* The last write data beat of a burst is marked ``last`` and is beat ``len``.
* A write burst is at most as long as its client's data buffer (128 beats for
  capture, 64 beats for the coarse estimator).

Reads
-----

A read request is accepted (``rd_req_ready_o`` high) in the cycle in which the
port grants it, and its AR appears on the bus in the next cycle. At most one
read is granted per cycle, and AR is held until ARREADY. A read counts as
outstanding from its grant until its last R beat arrives. The following limits
apply.

* No more than 32 reads are outstanding in total.
* No client has more reads outstanding than its limit in ``MEM_LIMIT``. A limit
  of 0 stops the client.
* A client at its limit, or any client while 32 reads are outstanding, waits
  with ``rd_req_ready_o`` low.

A new limit takes effect at once. A client above a lowered limit waits until
its outstanding reads have fallen below it.

Each R beat is passed to its client in the cycle after it arrives, with its
tag, data, response and ``last``. Beats of different IDs may interleave, and
they reach the clients in the order in which they arrived. The clients always
accept read data, and RREADY is high except in reset and in the first cycle
after it. A SLVERR or DECERR response is passed on with the beat and does not
change the port's behaviour.

Writes
------

A write client hands over its burst address on ``wr_req`` and its data beats on
``wr_data``, in either order. The port queues up to four requests per client
and buffers data up to the client's buffer size. The AW of a burst is issued
only when the request and every data beat of that burst are in the port. W
beats follow AW order exactly, and the first W beat of a burst is presented no
earlier than the cycle after its AW handshake. At most 32 write bursts are
between their AW and their B response. Each B response is passed to the client
named by BID in the cycle after it arrives, and BREADY is high except in reset
and in the first cycle after it.

Arbitration
-----------

Among the read clients that may be granted in a cycle, the client with the
highest programmed QoS wins. Clients with equal QoS are served round robin in
the order cache, rescue, coarse, starting after the client granted last. After
a reset the search starts at the cache. The write clients are arbitrated the
same way among those whose burst is complete, in the order capture, coarse.
The write request queue and the W order are first come, first served.

Read-after-write ordering
-------------------------

AXI does not order a read against a write. The port orders them for the
coarse estimator only, which reads vector field rows that it has just written.
A coarse read waits while a coarse write to the same 4 KiB page, accepted in
an earlier cycle, has not had its B response. A new coarse read request is
first considered one cycle after it appears, so it is never granted in its
first cycle. A coarse write request waits while an earlier coarse write with
the same tag has not had its B response.

Where requests meet on one address or resource, the outcome is as given in the
following table.

===================================================  =============================================
Case                                                 Outcome
===================================================  =============================================
Read requests of several clients in one cycle        One grant, by QoS and then round robin
Complete write bursts of both clients in one cycle   One AW, by QoS and then round robin
Coarse write, then coarse read of the same page      The read waits for the write's B response
Coarse write and coarse read of the same page        The read is not ordered after the write
accepted in the same cycle
Coarse read, then coarse write of the same page      Not ordered. The client waits for its read
                                                     data before it writes.
Reads of the cache or rescue reader and any write    Not ordered
Writes of capture and the coarse estimator to one    Not ordered beyond AW order. The memory
address                                              decides which lands last.
R beats of different IDs                             Passed on in arrival order
===================================================  =============================================

Stop and idle
-------------

While ``CTRL.STOP`` is set, no read or write is granted. An AR or AW already
presented stays until its handshake, the W beats of every issued AW are sent,
and R and B responses are still accepted and delivered. Read requests wait,
while write requests and write data are still taken into the port's queues as
long as there is space.

``STATUS.IDLE`` is high when no read is outstanding, no write request or data
beat is queued, no AW or W is presented, no write awaits its B response and no
response is being delivered to a client. It has this meaning whether
``CTRL.STOP`` is set or not. Note that a write burst queued in the port while
``CTRL.STOP`` is set keeps IDLE low until STOP is cleared, so the write clients
must stop producing bursts before software waits for IDLE.

Memory port counters
--------------------

The port drives the beat counters listed in the following table, one count per
beat, and no other event.

=======================  ================================================
Counter                  Counts
=======================  ================================================
``RD_BEATS_CACHE``       R beats passed to the cache
``RD_BEATS_RESCUE``      R beats passed to the rescue reader
``RD_BEATS_COARSE``      R beats passed to the coarse estimator
``WR_BEATS_CAPTURE``     W beats of capture accepted on the bus
``WR_BEATS_COARSE``      W beats of the coarse estimator accepted on the bus
=======================  ================================================

Memory port reset
-----------------

The core reset clears every queue, count and transaction of the port, and the
interconnect and memory reset their side of the interface with it, so no
transaction survives. In reset and in the first cycle after it, every ready
output of the port (``rd_req_ready``, ``wr_req_ready``, ``wr_data_ready``,
RREADY, BREADY) is low and no valid output is asserted. A request offered
across the end of the reset is accepted from the second cycle after it.

Registers
=========



The register block is an APB4 slave on the core clock with no wait states.
Every register is 32 bits wide at a word address. PSTRB selects the bytes
written and PPROT is ignored. An access to an address that is not listed below
completes with PSLVERR and has no effect, as does a write to a read-only
register. While the core domain is in reset PREADY is low.

Access
------

Every transfer completes in its first access cycle. ``PREADY`` is low while
the core domain is in reset and rises at the third rising edge of
``clk_core_i`` after ``rst_core_ni`` is released, so a transfer that waits
through the reset then completes normally. Read data are the contents of the
register in the cycle before the transfer completes, which is the setup
phase of a transfer without wait states. A write takes effect at the end of
the cycle in which its transfer completes.

Only the word addresses of the register map are decoded, so an address with
``PADDR[1:0]`` not zero is unmapped, and so are ``0x10C`` and every counter
address above ``0x270``. Bits that the map does not list read as zero and
ignore writes. ``STAT_CLEAR`` reads as zero without an error. ``PSTRB``
applies to every writable register, ``IRQ_RAW`` and ``STAT_CLEAR`` included,
so ``STAT_CLEAR`` acts only when byte 0 is strobed.

Shadowing
---------

Registers marked S in the map are shadowed. Software writes the shadow copy.
At every output frame start the shadow copy is copied to the active copy,
unless ``CTRL.HOLD`` is set, which lets software update a group of registers
together. While the active ``CTRL.ENABLE`` is low the active copy follows the
shadow copy at once. A read returns the shadow copy.

The copy at a frame start takes every shadowed field unless ``CTRL.HOLD`` is
set. A write that completes in the cycle of the copy is part of it, and a
value of ``CTRL.HOLD`` written in that cycle decides whether the copy is
made. While the active ``CTRL.ENABLE`` is low the active copy is loaded from
the shadow copy at the end of every cycle, whatever ``CTRL.HOLD`` holds.
Setting ``CTRL.ENABLE`` therefore takes effect at once, and clearing it takes
effect at the next frame start. Note that no frame start occurs while
``clk_out_i`` is stopped, so an active ``CTRL.ENABLE`` is then cleared only by
a core reset.

The gaming build reads ``0x46524311`` from ``ID`` and ``0x05A00A00`` from
``PIC_SIZE`` after reset. All other reset values are those of the
television build, including the raster registers.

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
is set in a cycle with its event and cleared by writing 1 to it. ``irq_o`` is
high while any bit of ``IRQ_STATUS`` is set.

===  ================  ==================================================
Bit  Name              Raised in a cycle with
===  ================  ==================================================
0    IN_FRAME          an ``IN_FRAME`` event
1    OUT_FRAME         an ``OUT_FRAME`` event
2    FORMAT_ERR        an ``IN_DROP_FORMAT`` event
3    DROP              an ``IN_DROP_NOBUF`` or ``IN_DROP_OVERFLOW`` event
4    WRESP_ERR         an ``IN_DROP_WRESP`` event
5    RRESP_ERR         a ``CACHE_RRESP_ERR`` or ``RESCUE_RRESP_ERR`` event
6    UNDERFLOW         an ``UNDERFLOW`` event
7    HARD_UNDERFLOW    a ``HARD_UNDERFLOW`` event
8    SOURCE_LATE       a ``SOURCE_LATE`` event
9    ESTIMATOR_LATE    an ``ESTIMATOR_LATE`` event
10   IDLE              ``STATUS.IDLE`` and ``CTRL.STOP`` both set, when
                       they were not both set in the cycle before
===  ================  ==================================================

Setting ``CTRL.STOP`` while the block is idle therefore raises ``IDLE`` as
well. A bit that is raised in the cycle of a write that clears it stays set.
``irq_o`` leaves a register and changes in the same cycle as
``IRQ_STATUS``.

A counter adds the events of every core cycle. Writing 1 to bit 0 of
``STAT_CLEAR`` restarts every counter from the events of the same cycle, so
no event is lost.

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

Register header
---------------

The C header ``sw/frc_regs.h`` describes the map for software with the
macros in the following table. Every value in it is checked against the RTL
by a unit test.

=======================================  ==========================================
Macro                                    Value
=======================================  ==========================================
``FRC_REG_<register>``                   Byte offset of the register
``FRC_REG_STAT(i)``                      Byte offset of counter i
``FRC_<register>_<field>_MASK``          Field bits in their register position
``FRC_<register>_<field>_SHIFT``         Lowest bit of the field
``FRC_<register>_RESET``                 Reset value in the television build
``FRC_IRQ_<name>``                       Bit number of the interrupt
``FRC_EV_<name>``                        Index of the counter
``FRC_STEP_<name>``                      Code of ``SEQ_CTRL.STEP``
=======================================  ==========================================

Clock Domain Crossings
======================

Every signal that crosses between clock domains goes through one of the
crossings listed in the following table. The pulse synchronizer, the
request/acknowledge bundle and the asynchronous FIFO take the resets of both
of their domains. The level synchronizer is reset with its destination domain
only and is used for levels that are static while they matter, such as
configuration.

=====================  ==========================================================
Crossing               Transfer
=====================  ==========================================================
Level synchronizer     Two flops in the destination domain. A level is seen two
                       destination edges after it settles.
Pulse synchronizer     A source pulse toggles a level that is synchronized to the
                       destination, where it becomes a one-cycle pulse. The
                       toggle is acknowledged back, and ``busy`` is high in the
                       source until the acknowledge arrives. A pulse given while
                       busy is an error.
Request/acknowledge    A four-phase handshake carries one data word. The source
                       accepts a word only when the previous transfer is fully
                       acknowledged. The destination shows a one-cycle valid and
                       holds the word until the next transfer.
Asynchronous FIFO      Gray-coded pointers through two-flop synchronizers, depth
                       a power of two. The write side also reports a level that
                       may exceed the true fill by the pops still in flight but
                       never falls below it.
=====================  ==========================================================

Reset synchronizers
-------------------

Each domain's reset input is asserted asynchronously and released on the
second rising edge of the domain's clock after the input rises.

Reset of one domain
-------------------

A reset of either domain of a pulse synchronizer, request/acknowledge bundle
or asynchronous FIFO flushes both halves of the crossing at once, without
waiting for a clock. Each half then stays idle until both resets have been
released and the release has passed through that half's own two-flop
synchronizer, and it takes transfers again one cycle later. The effect of a
reset on each crossing is given in the following table. Except for the level
synchronizer, it does not depend on which of the two domains is reset.

=====================  ==========================================================
Crossing               Effect of a reset
=====================  ==========================================================
Level synchronizer     A destination reset returns both flops to their reset
                       value. A source reset reaches the destination only as a
                       change of the level, two edges later.
Pulse synchronizer     A pulse in flight is lost and no pulse is produced by the
                       reset. ``busy`` is high while the crossing is flushed, and
                       a pulse given then is dropped without error.
Request/acknowledge    A word in flight is lost and no transfer is produced by the
                       reset. The source is not ready while flushed and the
                       destination word returns to zero.
Asynchronous FIFO      Every entry is lost and both pointers return to zero. The
                       write side is not ready and the read side has no valid
                       entry while flushed, so the reset creates no entry.
=====================  ==========================================================

A word offered to a crossing in the first cycle after a reset ends waits
until the crossing is live again and is then transferred normally.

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
               it, so no transaction survives. The raster keeps its timing
               and its configuration and sends black. After the reset the
               block is disabled, and the raster keeps the configuration it
               had until software sets ``CTRL.ENABLE`` again. The new
               configuration then takes effect at the next frame start of the
               raster.
rst_out_ni     The raster stops at once and creates no frame start. DE, HSYNC,
               VSYNC and the data are low, whatever the programmed polarity,
               until the raster starts again. The word FIFO and the crossings
               of the output domain are flushed, so words in flight are lost.
               After the reset the core sends the active raster configuration
               again if ``CTRL.ENABLE`` is set, and the raster starts from it at
               ``h = 0``, ``v = 0``. The first frame start after this start is
               ignored, and the core begins its next output frame at the
               second.
=============  ==============================================================

For a core reset that must leave the interconnect running, software sets
``CTRL.STOP`` and waits for ``STATUS.IDLE``, which is set only while no AXI
transaction is outstanding.
