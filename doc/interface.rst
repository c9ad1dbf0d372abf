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

Motion is estimated in two levels. A coarse estimator runs a two-pass 3D
recursive search on the quarter-resolution copies one output frame ahead and
writes a vector field to memory. While the frame is shown, a refinement finds
a vector for every pixel around the coarse vectors, a vector median filters
the field, and an occlusion unit chooses the fetch mode and fade of every
pixel for the interpolator. In the television build a cadence detector hands
the sequencer the unique frames of 3:2 and 2:2 film, and a servo locks the
output raster to the input. In the gaming build the output frame length
follows the source between the panel's limits.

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
at all times except while the input domain is in reset or a core reset has
reached the input domain (section "Capture resets").
``clk_in_i`` may stop between frames, after the last beat of a frame.

Output raster
-------------

The raster counts pixels ``h`` from 0 to ``H_TOTAL - 1`` in steps of four and
lines ``v`` from 0 to ``V(n) - 1``, where ``V(n)`` is the vertical total of
frame n. A frame begins with its vertical blanking. Lines
``v < V(n) - HEIGHT`` are blanking lines and the following ``HEIGHT`` lines
are active. Within an active line the first ``WIDTH`` pixels are active. The
signals are defined in the following table.

==========  ==================================================================
Signal      Asserted when
==========  ==================================================================
DE          ``v >= V(n) - HEIGHT`` and ``h < WIDTH``
HSYNC       ``H_SYNC_START <= h < H_SYNC_END``
VSYNC       ``V_SYNC_START <= v < V_SYNC_END``, for whole lines
==========  ==================================================================

Sync signals are driven at the level given by ``SYNC_POL`` while asserted and
at the opposite level otherwise. The output frame start S(n) is the clk_out
cycle in which ``h = 0`` and ``v = 0``, which is the end of the last active
line of the frame before. All raster registers take effect at a frame start.

The raster is configured by ``H_TOTAL``, ``H_SYNC``, ``V_TOTAL``, ``V_SYNC``,
``SYNC_POL``, ``PIC_SIZE`` and ``CTRL.ENABLE``. The core sends the active
values of these registers to the output domain whenever they change while the
active ``CTRL.ENABLE`` is set, and once more when it is cleared. The vertical
total sent is ``V_TOTAL``, except in variable refresh, where it is
``VRR_LIMITS.V_MAX``. The raster keeps the last configuration it has received
and takes it at every frame start. Values that become active at S(n) are
therefore used by the raster from S(n+1) on. A new ``H_TOTAL`` or ``V_TOTAL``
thus sets the length of frame n+1 and of every frame after it, and frame n
keeps the totals with which it started.

While the lock servo or variable refresh runs, the core also sends a frame
release for every frame start that it does not ignore (section "Output frame
start"). The release carries the vertical total of that frame and is sent
within 8 core cycles after the frame start arrives in the core, through a
request/acknowledge bundle of its own. A release is not a configuration, so
it never makes the core ignore a frame start. The raster
takes a release that arrives in line v of frame n as ``V(n)`` when
``v + 2 <= V - HEIGHT`` holds both for the total it is using and for the
released total, so the frame is still at least two lines ahead of its first
active line. A release that arrives later, or while the raster is stopped, is
ignored. A frame without a release keeps the vertical total of its
configuration. A release changes neither VSYNC nor any other line of the
blanking before ``v``.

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
``V_TOTAL - TRIM - HEIGHT >= 4`` while the servo       Every release arrives in time
runs, ``V_MIN - HEIGHT >= 4`` in variable refresh
``V_SYNC_END <= V - HEIGHT`` for every total V         Sync inside the blanking
the servo or variable refresh can command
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
word is kept for the first active beat of a later frame. The raster also
drops words in this way from the end of an output reset until the first
word at the head. When the raster
stops, it drops every word, first or not, from then until the end of the
first raster frame after it starts again, which is therefore black. Every
such word belongs to a frame from before the stop, because the core ignores
the frame start of that raster frame (section "Output frame start").

Note that a first word that reaches the FIFO after the first active beat of
its frame would be shown one frame late, and the frames after it would stay
late for as long as the interpolator delivered them that way. The core
therefore tells the interpolator when the first active line is near. The
``active_soon`` level is high from the arrival in the core of the line start
of line ``V_TOTAL - HEIGHT - 1`` until the next frame start is applied, using
the ``V_TOTAL`` and ``HEIGHT`` that the raster uses for that frame. Line
starts are counted from the frame start, which arrives with the line start of
line 0, and ``active_soon`` rises two core cycles after the counted line start
arrives. It is low after a reset of either domain. The first frame start that
the core then ignores, which begins the restarted raster, starts the count
with the ``V_TOTAL`` of the configuration the raster starts from, so the frame
replayed after an output reset has both levels. Any other frame start that
the core ignores does not restart the count, so the level is kept through
that raster frame. The active ``CTRL.ENABLE`` does
not affect either level, so the last frame before a disable has
``active_soon`` and ``active_near`` like any other frame, and both stay high
until a frame start is applied after the next enable.

The ``active_near`` level is high for the same frame and falls with
``active_soon``. It rises 32 core cycles before the line start of the first
active line is expected in the core, one line period after the line start
that raised ``active_soon``. The line period is the number of core cycles
between the two line starts before, so it is taken from the same raster
frame. Without such a period (one blanking line) or when the period is at
most 34 core cycles, ``active_near`` rises in the same cycle as
``active_soon``.

The interpolator sends the first word of a frame within four core cycles after
``active_soon`` rises, or gives the frame up (section "Drain"). The first word
then reaches the FIFO ahead of the first active beat on every raster line of
at least 20 core cycles, which holds for the shortest allowed line
(``H_TOTAL = 64``, 21.5 core cycles at a 297 MHz ``clk_out_i``). From
``active_near`` on the drain sends up to one word per core cycle while the
raster takes at most 0.75 words per core cycle, so the later words stay ahead
of the raster as long as the lead of 32 core cycles covers the line start
crossing, the two registers to the drain and the word crossing. These take
about 13 core cycles together. A frame that is given up shows black, leaves no
word behind and counts every one of its groups in ``HARD_UNDERFLOW``, so the
next frame starts aligned and no black group goes uncounted.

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

``FB_BASE`` and ``FB_STRIDE`` are those with which the frame held in buffer
``i`` was captured (section "Layout and size changes").

Quarter-resolution copy
-----------------------

The quarter-resolution copy holds 8-bit luma at half width and half height.
Sample ``q(x, y)`` is the rounded average of four luma samples.

.. code-block:: text

   q(x, y) = min(255, (Y(2x, 2y) + Y(2x+1, 2y) + Y(2x, 2y+1) + Y(2x+1, 2y+1) + 8) >> 4)

Line ``y`` of buffer ``i`` starts at ``(QTR_BASE + i * QTR_STRIDE) * 4096 +
2048 * y`` and sample x is byte x of the line, again with the values with
which the frame was captured. A line is one INCR burst of ``WIDTH / 64``
beats.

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

Layout and size changes
-----------------------

Every captured frame keeps the ``FB_BASE``, ``FB_STRIDE``, ``QTR_BASE`` and
``QTR_STRIDE`` that capture takes with its buffer (section "Frame start in
the core"). Its tiles and quarter lines are written there, and every later
read of the frame is made from there, by the coarse estimator, the cache and
the rescue reader alike. A new layout therefore applies from the first frame
taken after it becomes active, and a frame already captured or being
captured is never moved. The choice of buffers does not depend on the
layout.

The regions of a new layout must not overlap the region of a buffer with
another number in any layout that a frame still holds, which is every
layout used by a buffer that is not FREE. A region of the same buffer may
overlap, because that buffer is taken again only when it is FREE.

The picture size is changed only while the block is stopped. ``PIC_SIZE``
must be written after the active ``CTRL.ENABLE`` has been cleared, once the
raster has stopped and ``STATUS.IDLE`` is high. The new value is then active
at once, and every frame captured and shown after ``CTRL.ENABLE`` is set
again has the new size, because the frames listed before the stop are
unlisted and the fields are forgotten (section "Disable"). A ``PIC_SIZE``
written while the active ``CTRL.ENABLE`` is set is copied at the next frame
start like every shadowed field, and each unit takes it at its own boundary.
The content of the pictures captured and shown is then undefined until
``CTRL.ENABLE`` has been cleared and set again. The stream checks, the
raster timing and the buffer rules still hold in that time.

Capture
=======

Capture takes a frame only while ``CTRL.ENABLE`` is set and ``CTRL.STOP`` is
clear (section "Stop and idle"). At a start of frame it takes a free buffer.
It numbers every start of frame it sees while enabled, starting at 0 after a
core reset, and that number is the source frame number.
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
capture takes the offered buffer (``free_take`` for one cycle) together with
the active ``FB_BASE``, ``FB_STRIDE``, ``QTR_BASE`` and ``QTR_STRIDE``, and
writes the whole frame with them. If no buffer is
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
Input reset                              The core cycle after the capture
                                         FIFO's read half enters reset, four
                                         core cycles after the reset asserts
No free buffer, four frames in flight    The start of frame is processed
Capture FIFO full                        The discard entry or the next start
                                         of frame is processed
Band or quarter line buffer full         The first beat of the band or quarter
                                         line that does not fit is processed
Write response SLVERR or DECERR          The core cycle after the response
                                         arrives
=======================================  ======================================

A write response error on a frame that is already discarded is not counted
again. ``IN_DROP_WRESP`` therefore counts frames, not responses.

Capture resets
--------------

``TREADY`` is low while the input domain is in reset. A core reset reaches
the input domain through the setup crossing, whose input half enters reset on
an edge of ``clk_in`` (section "Reset of one domain"), and ``TREADY`` falls
on that edge. Beats accepted before it are lost with the frame. After both
resets have ended, ``TREADY`` rises when the picture setup has crossed to the
input domain again, which takes a few cycles of each clock. The first beat
accepted must be a start of frame to be captured. Beats before it are ignored
and not counted.

An input reset empties the capture FIFO, whose read half enters reset on the
third core edge after the reset asserts (section "Reset of one domain"). Every
entry that the read half hands out before that edge is processed as usual, and
a start of frame among them opens its frame. In the next core cycle the open
frame is discarded as a format error. A start of frame accepted at the last
clk_in edge before the reset asserts has not yet been written to the FIFO, so
it is lost with the input domain's state, and its frame is neither opened nor
counted. A core reset clears every frame in flight and creates no hand-off or
event. The input domain then waits for a
start of frame.

Cadence Detector
================

The television build places a cadence detector between the hand-off of
capture and the source input of the sequencer. When ``CTRL.FILM`` is set it
recognises 3:2 and 2:2 pulldown from the frame differences of capture, and
while it is locked it passes on only the unique film frames, each with a film
time, so the sequencer interpolates between film frames instead of between
repeated copies. Every repeated copy is handed over with ``src_discard`` set,
so its buffer returns to FREE at once and the frame is never listed. No
listed frame is therefore ever removed from the middle of the source list,
and the bank rule of the cache, which assumes that A and B are neighbours in
the list, still holds. The gaming build has no detector and connects capture
to the sequencer directly.

Unit interface
--------------

The signals of the detector are listed in the following table. Every signal
is on the core clock, and both handshakes follow the rules of the section
"Hand-off".

======================  ====  ==================================================
Signal                  Dir   Description
======================  ====  ==================================================
cfg_i                   in    Active configuration: ``CTRL.ENABLE``,
                              ``CTRL.FILM``, ``CAD_CTRL``, ``CAD_THRESH``
src_valid_i             in    Capture offers a frame
src_ready_o             out   The detector takes it
src_discard_i           in    Capture discarded the frame
src_i                   in    Buffer, frame number, stamp and difference
src_valid_o             out   A frame is offered to the sequencer
src_ready_i             in    The sequencer takes it
src_discard_o           out   The frame is to be freed, not listed
src_o                   out   Buffer, frame number, time and difference
status_o                out   Cadence, lock and position, read in ``CAD_STATUS``
events_o                out   ``CADENCE_LOCK``, ``CADENCE_RELEASE`` and
                              ``CADENCE_REPEAT``
======================  ====  ==================================================

The detector is active while the active ``CTRL.ENABLE`` and ``CTRL.FILM``
are both set. While it is inactive it holds no cadence, shows video in
``CAD_STATUS`` and passes the hand-off through unchanged in the same cycle,
so the sequencer sees exactly what capture sends. Both bits are shadowed, so
the detector becomes active or inactive at an output frame start.

Frame classes
-------------

Every frame that capture hands over without ``src_discard`` is classified by
its frame difference d, with ``C = CAD_THRESH`` as given in the following
table. The product ``4 * C`` is formed without overflow.

===========  =================================================================
Class        Condition
===========  =================================================================
Break        ``d = 2^32 - 1`` (no previous frame), or ``C < d <= 4 * C``
Repeat       ``d <= C``, and d is not ``2^32 - 1``
New          ``d > 4 * C``, and d is not ``2^32 - 1``
===========  =================================================================

The band between C and 4C keeps frames that are neither clearly repeated
nor clearly new out of any pattern. With ``C = 0`` the band is empty, and
only an exact repeat (d = 0) is a repeat.

Patterns and positions
----------------------

Repeat is written R and new is written N. The window of a frame is the class
of that frame and of the four frames classified before it, oldest first. A
frame follows a cadence when every frame in its window is a repeat or new
and the window is one of that cadence's rows in the following table. The
position is the place of the frame within the cadence period.

=========  ========  ================  ==========================================
Cadence    Position  Window            Frame
=========  ========  ================  ==========================================
3:2        0         R R N R N         First copy of a film frame shown three times
3:2        1         R N R N R         Second copy, a repeat
3:2        2         N R N R R         Third copy, a repeat
3:2        3         R N R R N         First copy of a film frame shown twice
3:2        4         N R R N R         Second copy, a repeat
2:2        0         N R N R N         First copy of a film frame
2:2        1         R N R N R         Second copy, a repeat
=========  ========  ================  ==========================================

The window ``R N R N R`` belongs to both cadences. It cannot appear twice in
a row in either one, so no stream follows both cadences for two consecutive
frames.

The run of a cadence is the number of consecutive frames, ending with the
latest, that follow it. A break, a frame that capture discards, or an
inactive detector clears the window, so the next five classified frames are
needed before any frame follows a cadence again.

Lock and release
----------------

With N the value of ``CAD_CTRL.LOCK_PERIODS``, where 0 is taken as 1, the
detector locks to 3:2 at the frame whose 3:2 run reaches 5N, and to 2:2 at the
frame whose 2:2 run reaches 2N. From the first frame of the pattern this is
5N + 4 frames for 3:2 and 2N + 4 frames for 2:2. The frame that completes the
lock is already handled as a locked frame. A frame that arrives while the
detector is locked keeps the lock when it follows the locked cadence.

The lock is released, and ``CADENCE_RELEASE`` is counted, at the first frame
that does not follow the locked cadence. This is a break, a frame whose class
is not the one its position calls for (an edit that drops a copy or repeats
one), or a frame that capture discards. That frame is already handled as in
video, so the release takes effect within the frame at which the cadence
breaks. The lock is also released when the detector becomes inactive. A frame
that releases the lock cannot lock again, so the earliest new lock is at the
next frame. A cadence that resumes at another position locks again once its
run has reached the count.

Still video, in which every frame is a repeat, and noise or moving video, in
which every frame is new, never form a window of the table and never lock.
Note that a still scene within film also shows only repeats, so it releases
the lock, which is taken again N periods after motion returns.

Frames seen by the sequencer
----------------------------

While the detector is unlocked, or inactive, every frame reaches the
sequencer as capture sent it. While it is locked each frame is handed over
as given in the following table, where s is the stamp of the frame and
``s_prev`` the stamp of the frame classified before it.

=========  ========  ==================  =====================================
Cadence    Position  ``src_discard_o``   Time in ``src_o.stamp``
=========  ========  ==================  =====================================
3:2        0         0                   s
3:2        3         0                   ``s_prev + ((s - s_prev) >> 1)``
2:2        0         0                   s
Either     repeat    1                   s, not used
=========  ========  ==================  =====================================

Time arithmetic is modulo 2^48 and the shift is logical on the 48-bit
difference. The film time at position 3 is the midpoint between the third
copy of the film frame before and the first copy of this one, so with a
steady input period P the film times of 3:2 are 2.5P apart and those of 2:2
are 2P apart. Every film time is at or before the frame's own stamp and after
the time of the frame listed before it, so the times of the source list never
go backwards, and neither a lock nor a release makes the displayed instant go
back. The sequencer then forms the exact phase between film times, quantized
as in the section "Pair and phase".

The buffer, frame number and difference pass unchanged. The difference of a
unique frame is taken against its last repeat, which is the content of the
previous unique frame, so it still serves the scene-cut rule. Frame numbers
of the listed frames skip the numbers of the discarded repeats. A frame that
capture discards is passed on with ``src_discard_o`` set.

Note that capture counts ``IN_FRAME`` at its own hand-off, so a repeat that
the detector discards is still counted there. ``CADENCE_REPEAT`` counts the
repeats that the detector discards, and the number of frames listed while
locked is ``IN_FRAME`` less ``CADENCE_REPEAT``.

While locked, a unique frame is listed up to three input periods after the
film time of the frame before it in 3:2, and two in 2:2, instead of one. For
film, ``T_max`` in the latency rule of the section "Buffer Ownership" is
therefore three input periods, or B is missing and the frame is a copy
(``SOURCE_LATE``).

Timing
------

While the detector is active it takes one frame at a time. The cycles of a
frame are given in the following table, counted from the cycle of the
handshake with capture.

==========  ===================================================================
Cycle       Event
==========  ===================================================================
0           Handshake with capture, ``src_ready_o`` falls after it
3           ``status_o`` shows the frame, ``events_o`` pulses for one cycle
4           ``src_valid_o`` rises, and holds until the sequencer takes the frame
==========  ===================================================================

``src_ready_o`` rises again in the cycle after the sequencer's handshake.
The sequencer's rule on which frames a schedule considers (section "Schedule
timing") applies to the detector's handshake, which comes at least four
cycles after that of capture.

The path changes between the pass-through and the pipeline only in a cycle
in which no frame is in the detector and ``src_valid_i`` is low, so a
handshake in progress always completes on the path on which it began. Frames
that arrive after the detector becomes inactive but before the path has
changed are handled as in video, and frames that pass through before the
path has changed to the pipeline are not classified. A release that is caused
by the detector becoming inactive is counted in the cycle after the active
copy changes. New values of ``CAD_CTRL`` and ``CAD_THRESH`` apply from the
next frame classified.

A core reset clears the detector to video and unlocked, with the window
empty.

Events
------

The events of the detector are listed in the following table. Each is
counted once, in cycle 3 of the frame concerned.

==================  ==========================================================
Event               Counted for
==================  ==========================================================
CADENCE_LOCK        The frame that completes a lock
CADENCE_RELEASE     The frame that releases the lock, or the release by an
                    inactive detector
CADENCE_REPEAT      Every repeat that the detector hands over with
                    ``src_discard_o`` set
==================  ==========================================================

The interrupt ``CADENCE`` (bit 11) is raised by ``CADENCE_LOCK`` and
``CADENCE_RELEASE``.

Registers
---------

The detector is programmed and observed through the registers in the
following table. ``CAD_CTRL`` and ``CAD_THRESH`` are shadowed.

==============  ==============  ================================================
Register        Field           Meaning
==============  ==============  ================================================
CTRL            FILM            Detector active while ``CTRL.ENABLE`` is set
CAD_CTRL        LOCK_PERIODS    N, whole cadence periods to lock, 0 taken as 1
CAD_THRESH      VALUE           C, the highest frame difference of a repeat
CAD_STATUS      CADENCE         0 video, 1 3:2, 2 2:2
CAD_STATUS      LOCKED          The detector is locked to CADENCE
CAD_STATUS      POSITION        Position of the last frame classified
==============  ==============  ================================================

``CAD_STATUS`` describes the last frame classified. While locked, CADENCE is
the locked cadence and POSITION the frame's position in it. While unlocked,
CADENCE and POSITION name the cadence that the frame follows, 3:2 when it
follows both and the 3:2 run is at least the 2:2 run, and otherwise 2:2, or
video with position 0 when it follows neither. A break, a discarded frame, a
core reset or an inactive detector shows video, position 0 and unlocked.

Frame Schedule and Phase
========================


Output frame start
------------------

Every frame start S(n) reaches the core with the line start of line 0, as a
data bit of its transfer (section "Clock Domain Crossings"). Three core
cycles after it arrives, the registers copy their shadow values to the active
set and S(n) is stamped with the core timebase. The stamp is therefore offset
from the ``clk_out_i`` edge of S(n) by a constant to within one core cycle.
The units receive the frame start in the cycle after the copy, so the schedule
of frame n+1 (``SEQ_LATENCY``, ``SEQ_CTRL.STEP``, ``CUT_THRESH``), the coarse
estimator and the motion path of frame n use the values made active at S(n).
The timebase counts core cycles from zero, which it holds in the first core
cycle after the core reset.

The core ignores a frame start that arrives while the active ``CTRL.ENABLE``
is low or while a raster configuration is on its way to the output domain.
The value that decides is the one active in the cycle in which S(n) arrives,
before the copy that S(n) itself makes. A cleared ``CTRL.ENABLE`` that becomes
active at S(n) therefore still lets frame n start, and the raster then stops
at the end of frame n.
A configuration is on its way from the cycle it is sent until its handshake
has completed, about ten core cycles. A stopped raster starts from such a
configuration, but the handshake can complete before the raster's first frame
start arrives, because the two cross apart. The raster therefore marks the
first frame start that it sends after it starts, in a second data bit of the
same transfer, and the core ignores a marked frame start. The first frame
start after the raster starts is always ignored. Output frames are numbered
from 0 at the first frame start that the core does not ignore after
``CTRL.ENABLE`` is set, which is the second frame start of a raster that was
stopped. At every such frame start frame n becomes
the frame being shown and the sequencer schedules frame n+1. Frame 0 has no
source and is black.

Expected frame length
---------------------

A line start is a ``clk_out_i`` cycle with ``h = 0`` while the raster runs,
and every line start reaches the core through one request/acknowledge bundle.
The core measures ``P64``, the number of core cycles from the arrival of one
line start to the arrival of the 64th line start after it. The next window begins with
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
raster shows frame n. It is the total of the release sent for frame n when
the lock servo or variable refresh sent one, and otherwise the vertical total
of the last configuration sent before S(n) arrives. Because a frame start is
ignored while a configuration is on its way, the raster always uses that
total for a frame without a release.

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
LISTED. Capture takes only a FREE buffer that no frame names. A buffer becomes
LISTED after the write response of its frame's last burst. Each scheduled
output frame takes one reference on A and one on B (if it has B) and drops
them when the frame is retired. A frame is retired when its last group has
been drained to the raster, the next frame has started, and no unit can still
issue a request for it. Any number of started frames can wait to be retired,
and each keeps its own references until then. A LISTED buffer stays listed
while it is A, or newer than A, of the newest scheduled frame. It returns to
FREE when it is no longer listed, no frame references it and the cache has
invalidated every line tagged with it. If no buffer is FREE at a start of
frame, capture discards the frame.

The latency and the buffer count must suit the range of input rates. Frame
n+1 is scheduled at S(n), one output frame before it starts, and its B must
already be listed then. B is stamped at most one source interval after A, and
t_A is at or before T, so the latency must meet

.. code-block:: text

   L >= T_max + C + E

with ``T_max`` the longest source interval, C the capture time from the stamp
of a source frame to its listing, and E the longest expected frame length
``E(n)``, all in core cycles. With A at or before T, B is not yet listed at
S(n) when ``T - t_A < (t_B - t_A) + C + E(n) - L``, with C the capture time of
B, and the frame is then a copy of A that counts ``SOURCE_LATE`` (case 2 of
the section "Special cases"). The rule excludes this for every T.

The buffers must then hold every frame from A onward at the highest input
rate, plus two being written, which gives ``NUM_BUF >= ceil(L / T_min) + 3``
for a shortest source interval ``T_min``. A 30 frames per second game on a
240 Hz panel needs a latency of about 41 ms, and at 240 frames per second this
asks for 13 buffers, so the gaming build holds 16.

Each buffer carries a bank bit for the cache. The bit is set when the buffer
is first scheduled, to the opposite of its partner in the pair, and is held
until the buffer returns to FREE.

Frame Lock
==========

In the television build the lock servo adjusts the vertical total of every
output frame so that the output raster follows the input. At every listed
input frame it measures how far the output lies from the frame's start of
frame plus ``SERVO_OFFSET``, at the position within an output frame where
an output at exactly M/N times the input rate would be. A PI filter with
scheduled gains turns the error into an owed phase and a rate, and a
fractional line accumulator hands both to the raster one whole line at a
time, so the output rate is exactly M/N times the input rate in the long
run. The vertical total of each frame is ``V(n) = V_TOTAL + step(n)`` with
``|step(n)| <= TRIM``, and it is sent to the raster in the frame release of
frame n.

Every input frame is measured with the same weight, so a jitter pattern
that repeats with the conversion cycle averages out instead of biasing the
integrator. The gains start high and are halved as measurements accumulate,
so the servo acquires the input phase within a few input frames and then
averages the jitter over many of them. A phase beyond ``TRIM`` is paid over
several frames and stays owed until then, so the measurements made during a
slew also count toward the average.

The servo runs while the active ``CTRL.ENABLE`` and ``SERVO_CTRL.ENABLE`` are
both set. In the gaming build it never runs and ``LOCK_STATUS`` reads zero.

The release of frame n is formed at S(n) with the ``V_TOTAL`` and ``TRIM``
active before the copy that S(n) makes, which are the values that the raster
uses for frame n. The measurement made at S(n) uses the values made active at
S(n), so a new ``SERVO_CTRL``, ``V_TOTAL`` or servo field first shapes the
release of frame n+1. A servo that stops there
restarts (section "Input loss and restart") and frame n+1 is shown at the
configured ``V_TOTAL``. A servo that starts there forms the release of frame
n+1 from its restarted state. A change of N or M while the servo runs
restarts it as well, because the positions of the frames already listed no
longer hold. Other servo fields apply from frame n+1 without a restart.

Servo registers
---------------

The servo fields are listed in the following table. All are shadowed and take
effect at a frame start. Times are core cycles.

=====================  =============  ====================================================
Field                  Bits           Meaning
=====================  =============  ====================================================
SERVO_CTRL.ENABLE      0x064 [0]      Servo on (television build)
SERVO_CTRL.VRR         0x064 [1]      Variable refresh on (gaming build)
SERVO_CTRL.N           0x064 [7:4]    Input frames per conversion cycle, 0 is taken as 1
SERVO_CTRL.M           0x064 [11:8]   Output frames per conversion cycle, 0 is taken as 1
SERVO_CTRL.BOOST       0x064 [14:12]  Depth B of the gain schedule, 0 to 7
SERVO_CTRL.TRIM        0x064 [23:16]  Largest ``|V(n) - V_TOTAL|`` in lines
SERVO_GAIN.KP          0x068 [15:0]   Tracking proportional gain, unsigned, in 2^-24
                                      lines of phase per core cycle of error
SERVO_GAIN.KI          0x068 [31:16]  Tracking integral gain, unsigned, in 2^-28 lines
                                      per frame per core cycle of error
SERVO_OFFSET           0x06C [31:0]   Offset O from an input start of frame to its
                                      aligned output position, signed
LOCK_THRESH.LOCK       0x074 [15:0]   Lock threshold in core cycles
LOCK_THRESH.UNLOCK     0x074 [31:16]  Unlock threshold in core cycles
=====================  =============  ====================================================

The status registers are listed in the following table.

=====================  ==================================================
Register               Meaning
=====================  ==================================================
LOCK_STATUS [0]        LOCKED, the servo is locked
LOCK_ERROR [31:0]      Error e of the last measurement, signed, saturated
                       to 32 bits. Zero after a core reset and whenever
                       the servo stops.
=====================  ==================================================

Gains follow from the line period ``lp = P64 / 64`` in core cycles. A
tracking gain g, the fraction of a measured phase error that is corrected,
is ``KP = g * 2^24 / lp``. A tracking integral gain h per measurement is
``KI = h * 2^28 * N / (M * lp)``. The recommended values are listed in the
following table. With them the schedule starts at g = 1, which cancels the
first measured error.

=====================  =================================  ==========================
Field                  Value                              Reason
=====================  =================================  ==========================
SERVO_GAIN.KP          g = 1/64                           Jitter averaged over
                                                          about 100 measurements
SERVO_GAIN.KI          h = 1/4096                         Damped with KP
SERVO_CTRL.BOOST       6                                  Schedule from g = 1
LOCK_THRESH.LOCK       1.5 output lines plus half an
                       input line
LOCK_THRESH.UNLOCK     5 output lines plus half an
                       input line
SERVO_OFFSET           One input period plus 1.5 output   Every input frame listed
                       frames                             before its measurement
=====================  =================================  ==========================

The thresholds cover one input line of jitter. Where the stamps jitter by
more, both must be raised by the excess, or the servo can fail to lock or can
unlock on a single stamp.

References and measurement
--------------------------

Every source frame listed by capture (before cadence processing) counts as
input. The i-th frame listed since the servo started (i = 0 for the first)
has the position ``p = (i * M mod N) / N`` of an output frame, which is its
place in the ideal output. A frame with stamp t gives the target
``X = t + O`` (modulo 2^48), which joins a queue of 4 targets together with
p. A target that finds the queue full is dropped. The position is held as
``p * round(2^24 / N)`` in 2^-24 frames.

At every output frame start n that the core does not ignore, the oldest
target in the queue gives the error e, in core cycles, of the start after
frame n as it will be once every commanded correction has been paid,
interpolated back to the target's position at the ideal frame length.

.. code-block:: text

   d     = S(n) - X                                (signed 48-bit)
   ideal = (V_TOTAL * 2^24 - I) >>> 12             (2^-12 lines)
   lead  = ((F + W) >>> 12) + ((p * ideal) >>> 24)  (F and W as V(n) was formed)
   lead  = clamp(lead, -(2^25 - 1), 2^25 - 1)
   e     = d + ((lead * P64) >>> 18)

Here F is the line remainder and W the owed phase, both in 2^-24 lines and
both taken before frame n paid its part, and I is the integrator. The
target is then handled as given in the following table. At most one target
is measured at a frame start, so every input frame is measured only when
M is at least N.

================================  ============================================
Condition                         Action
================================  ============================================
``e < -floor(E(n) / 2)``          Kept for a later frame start
``|e| <= floor(E(n) / 2)``        Measured and removed
``e > floor(E(n) / 2)``           Removed without a measurement (the target
                                  was listed too late)
================================  ============================================

``SERVO_OFFSET`` must exceed the time from a start of frame to its listing
by at least half an output frame, or targets are removed unmeasured.

PI filter and accumulator
-------------------------

Each measurement updates the owed phase W in 2^-24 lines and the integrator
I in 2^-24 lines per frame. ``ec`` is the error clamped to
``[-(2^23 - 1), 2^23 - 1]``, k is the number of the measurement since the
servo started (1 for the first, saturating at 255), ``L = floor(log2(k))``
and B is ``SERVO_CTRL.BOOST``. The proportional gain is raised by ``sp`` and
the integral gain by ``si`` bits.

.. code-block:: text

   sp = clamp(B + 1 - L, 0, B)
   si = clamp(2 * B + 1 - 2 * L, 0, 2 * B)         (2 * B - 2 for L = 1, and 0 when B = 0)
   W  = W - ((KP * ec) << sp)
   I' = I + (((KI * ec) << si) >>> 4)              (I' = I for k = 1)
   if |I'| <= TRIM * 2^24 and |ec| <= UNLOCK:  I = I'

With B = 6 and the recommended gains, measurement 1 corrects the whole
error, and the proportional gain is 1, 1/2, 1/4 and so on from measurements
2, 4, 8 onward, down to 1/64 from measurement 128. The integral gain is
1/4 for measurements 2 and 3, then 1/8, 1/32 and a factor of 4 less for
each later range, down to 1/4096. This follows
a least-squares fit of phase and rate to every measurement since the start.
The first measurement leaves I unchanged because one error holds no rate.
The integrator waits while the error is beyond ``LOCK_THRESH.UNLOCK``, so a
phase step does not disturb the rate. A measurement with
``|e| > LOCK_THRESH.LOCK`` and k of at least 4 makes the next one number 5,
so the gains return to their third level and a change of the input rate is
followed quickly.

A positive error means the output is late, so W then falls and the frames
shorten. At every output frame start n that the core does not ignore, the
servo forms the vertical total of the frame from W and I as they were
before S(n) arrived, and pays the frame's part of W. F starts at zero.

.. code-block:: text

   c       = clamp(W - I, -TRIM * 2^24, TRIM * 2^24)
   W       = W - (c + I)
   a       = F + c
   step(n) = floor((a + 2^23) / 2^24)              (nearest line, a tie rounds up)
   F       = a - step(n) * 2^24
   V(n)    = V_TOTAL + step(n)

Because ``|c| <= TRIM * 2^24`` and F stays in ``[-2^23, 2^23)``, step(n) never
exceeds TRIM in magnitude. A frame start that the core ignores has no release
and changes neither F nor W. No frame start may come within 20 core cycles
of the one before.

Lock
----

A measurement is near when ``|e| <= LOCK_THRESH.LOCK`` and frame n, whose
release is formed at the frame start that measures, was not held at the trim
bound. The servo is locked by a near
measurement that follows a near measurement, once at least 14 source frames
have been listed since the servo started. While locked, one measurement with
``|e| > LOCK_THRESH.UNLOCK`` unlocks it and restarts the count of near
measurements. ``SERVO_LOCK`` is counted when LOCKED rises and
``SERVO_UNLOCK`` when it falls, whatever the reason. The ``LOCK`` interrupt
is raised by either event and by ``INPUT_LOSS``.

Input loss and restart
----------------------

The input is lost when more than ``2 * M + 1`` output frame starts that the
core does not ignore pass without a listed source frame. ``INPUT_LOSS`` is
then counted once, and the servo restarts. A restart clears the lock, the
count of near measurements, the count of listed frames, the measurement
number k, I, W, F, the position count, the target queue and ``LOCK_ERROR``,
so the raster runs at ``V_TOTAL`` from the next frame start on. The next
listed frame has position 0. The servo also restarts, without
``INPUT_LOSS``, when it stops running and after a reset of either domain.
Because c only changes by measurement and ``|step(n)| <= TRIM`` always
holds, no restart and no change of the input rate makes a frame longer or
shorter than the bound.

Stamp latency
-------------

The servo aligns stamps, and each stamp lags its pin event by a delay fixed
by the synchronizers. The input start of frame is the ``clk_in_i`` edge at
which its first beat is accepted. Its stamp names a core cycle that begins
more than one ``clk_in_i`` period plus one core cycle, and at most one
``clk_in_i`` period plus two core cycles, after that edge (section "Frame
start in the core"). The output frame start is the ``clk_out_i`` edge at
which the video outputs first show line 0, pixel 0 of the frame. Its stamp
S(n) names a core cycle that begins more than five and at most six core
cycles after that edge.

A servo that holds ``S(n)`` on ``t + O`` for an input stamp t therefore
places the output frame start at the input start of frame plus O plus the
stamp latency ``D`` given in the following table, in core cycles of period
``Tc`` with ``Ti`` the ``clk_in_i`` period.

===========================  ==============================  ===================
Delay                        Value                           Spread
===========================  ==============================  ===================
Input start to its stamp     ``Ti / Tc + 1.5``               +/- 0.5
Output start to its stamp    ``5.5``                         +/- 0.5
Stamp latency D              ``Ti / Tc - 4``                 +/- 1
===========================  ==============================  ===================

D depends only on the ``clk_in_i`` and core clock periods. At 148.5 MHz
``clk_in_i`` and a 400 MHz core it is -1.31 core cycles (-3.27 ns). A
synchronizer flop that goes metastable can add one cycle of its own clock.

Lock target
-----------

The servo is measured with the timing units alone (frame timer, servo,
raster and their crossings), a core clock of 400 MHz and an output clock of
297 MHz offset by +100 or -100 ppm from nominal. The raster is 64 by 432
active pixels in 76 by 450, which keeps the blanking proportions of the
3840x2160 raster in 4400 by 2250, with ``TRIM = 14``. For 50 to 100 the line
is 92 pixels, as the 5280-pixel line of a 100 Hz raster. Input starts of
frame come every ``M / N`` nominal output frame periods from a random initial
phase. The conversions are 60 to 120, 24 to 120, 50 to 100, 50 to 75 and 24
to 60.

The input raster has as many lines as the output raster, so an input line
lasts ``M / N`` output lines. One line of input jitter displaces every input
start of frame from its ideal instant by at most half an input line either
way. Two patterns are used:

* uniform, an independent displacement drawn uniformly from minus half to
  plus half an input line for every frame
* alternating, plus and minus half an input line on successive frames

At 24 to 120 either pattern spans five output lines from end to end. Each
frame is listed one input period and 40 ns after its ideal start, and its
stamp is taken as capture would take it, with a ``clk_in_i`` of 148.5 MHz.

The ideal instants are those of an output locked to the jitter-free input at
exactly M/N times its rate. They are ``t0 + O + D + j * T_in * N / M`` for
every integer j, with ``t0`` the jitter-free start of frame of the first
frame listed after the servo starts, ``T_in`` the input period, O the offset
and D the stamp latency (section "Stamp latency"). Nothing measured in a run
enters them. The targets are that the servo locks within 16 input frames,
counted as the input starts of frame from the servo start to
``SERVO_LOCK``, and that from then on, over 2,000 output frames, no frame
slips and every output frame start lies within one output line of its ideal
instant. A slip is a frame start whose nearest ideal instant is not the one
after that of the frame start before.

Variable Refresh
================

In the gaming build the output frame length follows the source. Variable
refresh runs while the active ``CTRL.ENABLE`` and ``SERVO_CTRL.VRR`` are both
set, and the lock servo is never present in this build. Each frame start
aligns, where the panel limits allow, with a listed source frame plus the
latency L (``SEQ_LATENCY``), so such a frame is shown as a copy at its own
time. The vertical total of every frame is commanded between ``V_MIN`` and
``V_MAX`` and sent in the frame release. The raster configuration carries
``V_MAX``, so a frame that misses its release runs at ``V_MAX``.

The limits are given by ``VRR_LIMITS``, in lines, as listed in the
following table.

=====================  ==========  ==================================================
Field                  Bits        Meaning
=====================  ==========  ==================================================
VRR_LIMITS.V_MIN       [11:0]      Shortest frame, ``HEIGHT + 4 <= V_MIN``, and the
                                   ``V_MIN - HEIGHT`` blanking lines cover the start
                                   time (section "Start time")
VRR_LIMITS.V_MAX       [27:16]     Longest frame, ``V_MIN <= V_MAX``
=====================  ==========  ==================================================

Commanded length
----------------

Every listed source frame with stamp t gives the target ``X = t + L``, which
joins a queue of 16 targets. A target that finds the queue full is dropped.
The vertical total of frame n is decided from the predicted start ``Sp =
S(n-1) + E(n-1)`` of the frame, with ``Emin = (V_MIN * P64) >> 6`` and ``Emax
= (V_MAX * P64) >> 6``, and ``D = X - Sp`` taken as a signed 48-bit number for
every queued target. The rules of the following table are tried in order.

=========================================  ==================================================
Condition                                  V(n)
=========================================  ==================================================
Frame n-1 was ignored, frame n is the      ``V_MAX``
first after the start, or ``P64`` is zero
The oldest target has ``D <= Emin``        ``V_MIN``. Every target with ``D <= Emin`` is
                                           removed.
The oldest target has ``D <= Emax``        ``floor((128 * D + P64) / (2 * P64))`` clamped to
                                           ``[V_MIN, V_MAX]``. The target is removed.
Otherwise                                  ``V_MAX``, and ``VRR_INSERT`` is counted
=========================================  ==================================================

The rules are applied after S(n-1) arrives and again after each later target,
with the ``P64`` held then, so a frame decided only while ``P64`` was zero
takes ``V_MAX`` without ``VRR_INSERT``.
``VRR_INSERT`` is counted in the cycle in which the release of the inserted
frame is sent. A read that comes more than 8 core cycles after a frame start
arrives and before the next one therefore counts every frame up to the one
that ``DESC_SEQ`` reports.

A target listed at least 64 core cycles before S(n) arrives in the core is
considered for frame n. One listed later is considered for frame n or waits
for frame n+1. With the rounding of the rule, a frame start that follows a
commanded target lies within half a line of it, apart from the error of
``E(n-1)`` in the prediction. The unit test allows 0.75 lines. A frame start of V_MAX under the last rule lies
between two sources, and the sequencer gives it the interpolated phase of
its own T.

In this build E in the latency rule of the section "Buffer Ownership" is
``V_MAX`` lines, which also lets a new source be known when its frame is
commanded. Note that the latency and buffer rules together limit the range of
source rates. A 30 frames per second game on a panel with a 48 Hz minimum
needs a latency of about 58 ms, and with 16 buffers the shortest source
interval must then be at least L / 13, about 4.5 ms, so such a game may not
also run at 240 frames per second.

``INPUT_LOSS`` is counted once when 8 frame starts that the core does not
ignore pass without a listed source frame. ``VRR_INSERT`` is not counted at
the eighth frame start or after it until the next source frame is listed.
``E(n)`` is ``(V(n) * P64) >> 6``
with the commanded ``V(n)``, as in every build.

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
frame_restart_i         in    Restart pulse with the stamp S and length E of a
                              frame start that the core ignores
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

The sequencer receives only the frame starts that the core does not ignore
(section "Output frame start"). When the copy made by S(n) clears
``CTRL.ENABLE``, frame n still starts in the sequencer as in the table above,
and the schedule, the list and the frame number are cleared in the next cycle.

Restart after an output reset
-----------------------------

After an output reset the raster starts again from its configuration, and
the core ignores the first frame start of the restarted raster. The frame
being shown is replayed during that raster frame, and the next output frame
begins at the following frame start. The schedule formed before the reset
was meant for an earlier instant, so the sequencer forms it again.

Every frame start that the core ignores while ``CTRL.ENABLE`` is set is passed
to the sequencer as ``frame_restart_i``, with the timing and stamp of an
accepted frame start and the length
``E = (V * P64) >> 6`` of the vertical total ``V`` of the configuration that
the raster starts from. A restart that comes after the first frame start
since ``CTRL.ENABLE`` was set restarts the schedule of frame n+1 as follows:

* the schedule in progress or complete is dropped, its references are
  released in the same cycle, and ``next_desc_valid_o`` falls in the next
  cycle
* frame n+1 is scheduled again with the timing of the table above, counted
  from the restart, with T formed from the stamp and length of the restart
* the frame being shown, its descriptor and events, the frame number, the
  last frame shown and the kept field of the estimator-late rule are unchanged

A restart before the first frame start since ``CTRL.ENABLE`` was set (the
frame start ignored when the raster first starts) is ignored, because frame 0
has no source. The new schedule follows every rule of a schedule, case 5
included. Frames that the dropped schedule trimmed from the list stay
trimmed, so the new pair is never older than the dropped one except through
case 1, which gives a black frame when the last A has been trimmed. The
estimator abandons the field of the dropped schedule when
``next_desc_valid_o`` falls, as it does at a frame start, and estimates the
field of the new schedule, so the first frame after the replay is usually
shown under the estimator-late rule. A field that the dropped schedule
completed is abandoned as well and does not become the previous final field,
so the new field is written to its slot. It is still counted in
``COARSE_FIELD``, and its unreliable blocks in ``COARSE_UNRELIABLE``.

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
``NUM_BUF`` finish their current use and are no longer offered. A capture in
progress into such a buffer completes, and a frame listed in one stays listed
and can still be scheduled until the list is trimmed past it. The sequencer
registers the active ``NUM_BUF``, so a new value applies to the offer one cycle
after it becomes active.
``src_ready_o`` is high from the first cycle after reset, because the list has
room for every buffer.

A schedule takes one reference on A and one on B, which count from the cycle
in which ``next_desc_valid_o`` rises, and trims the list to its final A. Every
listed frame older than A becomes UNLISTED one cycle later. A black schedule
trims nothing. At the frame start the references pass to the started frame,
and its ``retire_i`` drops them. Black frames start without references.

Because frames retire in the order of their frame starts, the sequencer
numbers the frame starts and the retires with two counters of 64 bits, as
wide as the interpolator's counts of waiting frames (section "Frame
retirement"). Each
buffer keeps a flag, set while a started frame not yet retired names it, and
the number of the newest such frame. The flag is cleared in the cycle
after the retire of that frame, unless the frame start of the same cycle
names the buffer again. A buffer is referenced while its flag is set or the
scheduled frame names it.

An UNLISTED buffer that is not referenced is invalidated. Requests go out one at a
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

Motion Estimation
=================

Motion is estimated in two levels for every interpolated frame, which is a
frame with A and B that is not a copy and has k above zero. The coarse
estimator finds one vector per block of 8x8 pixels on the quarter-resolution
copies one output frame ahead and writes it to a vector field in memory. While
the frame is shown, the refinement finds one vector per pixel at full
resolution around the coarse vectors, the vector median filters that field,
and the occlusion unit chooses the fetch mode and fade of every pixel. The
interpolator takes the result in raster order. Copy and black frames are not
estimated.

Vectors are integers. A coarse vector is in quarter-resolution pixels and is
doubled for use at full resolution. For a vector component u and the phase k
of the frame, the displacement of the A end is ``f(u) = (k * u) >>> 4``
(floor), so the A end of a match at position p is ``p - f(u)`` and the B end
is ``p + u - f(u)``. Both ends lie on original samples.

Search range
------------

``SEARCH.X`` and ``SEARCH.Y`` give the search range in full-resolution pixels,
at most 128 and 64. Larger values are taken as 128 and 64. The vertical range
may be zero. The coarse range is ``rx = SEARCH.X >> 1`` and
``ry = SEARCH.Y >> 1`` quarter pixels, and every coarse candidate is clamped
componentwise to ``[-rx, rx]`` and ``[-ry, ry]``.

Coarse search
-------------

The quarter picture is ``QW = WIDTH / 2`` by ``QH = HEIGHT / 2`` samples and
holds ``BW = WIDTH / 8`` by ``BH = HEIGHT / 8`` blocks of 4x4 samples, so a
block row is one tile row. Samples outside the quarter picture take the value
of the nearest edge sample. For block (bx, by) and candidate U the match cost
is the sum of absolute differences

.. code-block:: text

   SAD(U) = sum over i, j in 0..3 of
            | qA(4bx + i - f(ux), 4by + j - f(uy))
            - qB(4bx + i + ux - f(ux), 4by + j + uy - f(uy)) |

with k of the frame being estimated. The estimator makes two passes over the
blocks. Pass 1 scans the rows from top to bottom and each row from left to
right. Pass 2 scans from bottom to top and from right to left. Every block
evaluates the eight candidates of the following table in the order given,
where V1 is the result of pass 1, V2 that of pass 2 and Vt the previous final
field.

=====  ==========  ===================  ===================
Order  Candidate   Pass 1               Pass 2
=====  ==========  ===================  ===================
0      Zero        (0, 0)               (0, 0)
1      Global      G                    G
2      Temporal 1  Vt(bx, by)           V1(bx, by)
3      Temporal 2  Vt(bx+1, by+1)       V1(bx-1, by-1)
4      Spatial 2   V1(bx+1, by-1)       V2(bx-1, by+1)
5      Random 1    S1 + D1              S1 + D1
6      Random 2    S1 + D2              S1 + D2
7      Spatial 1   S1 = V1(bx-1, by)    S1 = V2(bx+1, by)
=====  ==========  ===================  ===================

A candidate taken from a block outside the grid is the zero vector. When there
is no previous final field, G in both passes and the two temporal candidates
of pass 1 are the zero vector. Pass 2 still takes its temporal candidates from
V1. Every candidate is clamped to the search range before it is matched. The
cost of a candidate is its SAD plus the penalty of its kind, saturating at
4095. The penalties are ``COARSE_PENALTY.ZERO`` for the zero candidate,
``COARSE_PENALTY.GLOBAL`` for G, ``COARSE_PENALTY.TEMPORAL`` for both temporal
candidates, ``COARSE_PENALTY.SPATIAL`` for both spatial candidates and
``COARSE_CTRL.PENALTY`` for the two random updates. The block takes the
candidate with the smallest cost, and of equal costs the one earlier in the
order. Its vector is reliable when that cost is at most
``COARSE_CTRL.THRESH``.

The random updates come from a 32-bit xorshift generator. It is loaded with
``COARSE_SEED`` (1 when the register is zero) at the start of pass 1 of every
field and steps once before each block of either pass, so pass 2 continues
the sequence of pass 1. One step is

.. code-block:: text

   s ^= s << 13;  s ^= s >> 17;  s ^= s << 5          (32-bit, logical shifts)

and the updates of the block are taken from the stepped state s with the
table ``D = (-3, -2, -1, 0, 0, 1, 2, 3)``.

.. code-block:: text

   D1 = (D[s[2:0]], D[s[5:3]])       D2 = (D[s[8:6]], D[s[11:9]])

The global vector G of a field is the componentwise lower median of the
previous final field, the value of rank ``floor((BW * BH - 1) / 2)`` among
its x components in ascending order, and the same for y. The previous final
field is the current field of the coarse-vector ports (section "Coarse-vector
ports"), which is the last final field made current at a frame start. A core
reset or a cleared ``CTRL.ENABLE`` forgets it.
``GLOBAL_VEC`` shows G of the last field started, doubled to full-resolution
pixels.

A quarter line whose read returns SLVERR or DECERR is unmatched until it is
read again. Pass 2 reads again only the lines that pass 1 no longer holds
(section "Memory reads"), so a bad line among the last 68 lines of the
picture stays unmatched in pass 2. Every candidate whose A or B block touches
an unmatched line, after clamping to the picture, has cost 4095. ``COARSE_RRESP_ERR`` counts each
read with an error response.

Vector fields
-------------

Fields are kept in three slots of 68 pages from ``FIELD_BASE``. Slot s starts
at ``(FIELD_BASE + 68 * s) * 4096``. Slot 0 holds pass 1. A final field (pass
2) is written to slot 1 or slot 2, whichever does not hold the previous final
field, and to slot 1 when there is none. Each field keeps the ``FIELD_BASE``
taken when it began (section "Estimation schedule"). Its rows are written
there and every later read of it, as the current field or as the previous
final field of the next estimate, is made from there. A new ``FIELD_BASE``
therefore moves the slots from the next field on, and the choice between slot
1 and slot 2 continues as if the base had not changed. Block row by of a slot
starts at byte ``1024 * by``, and block bx is the 16-bit little-endian word at
byte ``2 * bx`` of the row, with the fields in the following table.

=====  =========================================================
Bits   Field
=====  =========================================================
7:0    x, signed quarter-resolution pixels
14:8   y, signed quarter-resolution pixels
15     reliable
=====  =========================================================

Every row of a pass is written as one burst of ``ceil(BW / 16)`` beats with
full strobes, and the bytes after the last block of the row are zero. A row
is read back only after the write response of its burst, which the memory
port orders (section "Read-after-write ordering"). ``COARSE_FIELD`` counts
every final field whose last write response arrived without error, and
``COARSE_UNRELIABLE`` counts the unreliable blocks of every final field as
pass 2 finds them.

Estimation schedule
-------------------

The field of frame n+1 is estimated during the period of frame n. The
estimator samples ``next_desc`` when ``next_desc_valid`` rises and, when the
frame scheduled next is interpolated, reads the quarter copies of its A and B,
runs both passes and writes the field. It takes ``SEARCH``, ``COARSE_CTRL``,
``COARSE_SEED``, ``COARSE_PENALTY`` and ``FIELD_BASE`` in the same cycle and
keeps them for the whole field, so the field of frame n+1 uses the values made
active at S(n). A value that becomes active while a field is being estimated
applies from the next field. ``field_ready`` rises in the cycle after the last
write response of the final field has arrived, when none of the field's writes
had an error response, and falls at the next frame start. A frame start that
arrives before the field is complete abandons it, and a schedule withdrawn
without a frame start abandons its field in the same way. When that field is
already complete, ``field_ready`` falls in the cycle after ``next_desc_valid``
falls. Reads and writes
already issued complete, no further request is made for it, and the next
estimation starts with the next schedule. A write with an error
response makes the field not ready and is counted once per field in
``COARSE_WRESP_ERR``. The sequencer then applies the estimator-late rule.

Both passes of a 3840x2160 field take at most 90% of a 120 Hz output frame,
3.0 million core cycles, and those of a 2560x1440 field at most 1.5 million.

Coarse-vector ports
-------------------

The estimator answers coarse-vector requests of the cache's prefetcher and of
the refinement, each on its own port. A request names a block row and column
and, on the prefetcher's port, whether it is for the frame being shown or for
the frame scheduled next. Requests are never refused. The requester keeps at
most 8 requests unanswered, and every request is answered exactly once, in
request order, including requests made before a frame start. The answer is
the field entry, taken from the fields in the following table.

=====================================  =================================================
Request                                Field
=====================================  =================================================
Frame being shown                      The current field
Frame scheduled next, field_ready      The field of that frame
high when the request is answered
Frame scheduled next, otherwise        The zero vector, reliable
=====================================  =================================================

At every frame start with ``field_ready`` high the field just completed
becomes the current field. At a frame start with ``field_ready`` low the
current field is kept, which is the field that the estimator-late rule reuses.
Before the first field is complete the current field answers the zero vector,
reliable.

A request made before the cycle of a frame start and not yet looked up in
that cycle belongs to the frame that ended, and both requesters drop its
answer. It is answered in order with the zero vector, reliable, and reads no
field row, so that the rows of the frame that ended never delay the first
answers of the new frame.

Coarse estimator operation
--------------------------

The coarse estimator keeps 68 quarter lines of A and 68 of B on chip. A block
row by reads lines ``4by - 30`` to ``4by + 33`` of each, clamped to the
picture, and the next four lines in scan order are read while the row is
searched. A block row starts when every line it reads has arrived for A and
B, its temporal rows have arrived, the results of the block row before it are
in the row buffer and the row buffer has room. Its blocks then follow each
other without a gap, eight cycles each, in the candidate order of the section
"Coarse search". About ten cycles pass between the last candidate of one
block row and the first of the next.

Memory reads
~~~~~~~~~~~~

Every read is one burst with its own tag, and each tag has one burst
outstanding. The tags are given in the following table.

==========  ==================================================================
Tags        Reads
==========  ==================================================================
0 to 11     Quarter lines, one line of one frame per burst
12, 13      Field rows for the temporal candidates
14          Field rows for the prefetcher's port
15          Field rows for the refinement's port
==========  ==================================================================

Pass 1 reads the quarter lines from line 0 downwards, line y of A before line
y of B. Line y is requested after line y - 1 once y is at most
``max(0, 4by - 30) + 67``, where by is the block row being searched (0 before
the first). Pass 2 finds the last 68 lines of the picture in place and reads
upwards from line ``QH - 69``. Line y is requested after line y + 1 once y is
at least ``min(QH - 1, 4by + 33) - 67``. A line that is still on chip is not
read again.

Pass 1 reads the rows of the previous final field and pass 2 the rows of pass
1, each at most three block rows ahead of the row being searched. A row of
pass 1 is read back only after the write request of the last row of pass 1
was accepted in an earlier cycle, which the memory port orders behind the
writes. Without a previous final field pass 1 reads no field rows.

The read requests share one request register. When it is empty, or its
request is accepted in that cycle, it is loaded by the following priority:
refinement port, prefetcher port, field rows, quarter lines.

Field rows and quarter lines are the estimator's own reads. One is loaded
only while fewer than ``limit - 1`` own reads are in flight, counted from
their load to their last beat, where limit is the coarse limit of
``MEM_LIMIT`` (at least one own read is allowed). The last read of the limit
is kept for the ports, so that a row read for the frame being shown never
waits for own reads that the memory stalls.

Memory writes
~~~~~~~~~~~~~

Each block row of a pass is written as one burst when its last block is
known, in scan order, with tags 0 to 15 in turn. The request and the data of a
burst are presented independently from the cycle in which the burst begins.

Field start and abandon
~~~~~~~~~~~~~~~~~~~~~~~

When ``next_desc_valid`` rises for an interpolated frame, the first read
request of the field is presented five cycles later. The field waits longer
while reads or writes of an abandoned field are unanswered, or while a median
is being formed, which ends at most 131 cycles after the last block of its
field. ``GLOBAL_VEC`` takes its new value when the
field begins, two cycles before its first read request, so it waits with the
field. ``GLOBAL_VEC`` is twice the median of the previous final field before
clamping, or zero without one.

A frame start abandons a field whose ``field_ready`` is low in the cycle of
the frame start, including a field whose last write response arrives in that
cycle. From that cycle on no request is made for the field. A request already
presented is held until it is accepted, and a write burst that has begun is
finished with all its data. An abandoned field never becomes the previous
final field.

While ``CTRL.ENABLE`` is low the estimator abandons its field, forgets the
previous final field and the current field, and takes no schedule.
The frame that takes a cleared ``CTRL.ENABLE`` is therefore refined from the
zero vector, reliable.
``GLOBAL_VEC`` keeps its value until the next field begins.

Errors
~~~~~~

``COARSE_RRESP_ERR`` counts every read of the estimator whose beats include
a SLVERR or DECERR response, quarter lines and field rows alike, in the cycle
after its last beat. The vectors of a field row read with an error are taken
as zero for the temporal candidates, and a port answers them as the zero
vector, not reliable.

A field with a write error runs both passes to their end and does not become
ready. ``COARSE_WRESP_ERR`` counts the first error response of each field,
also when it arrives after the field was abandoned. ``COARSE_UNRELIABLE``
counts the unreliable blocks of pass 2 as they are found, also in a field
that is later abandoned or has a write error.

Coarse-vector port timing
~~~~~~~~~~~~~~~~~~~~~~~~~

Each port queues up to 8 requests and takes them in order. A request is
looked up no earlier than the cycle after it is made, and the field of its
answer is the one in force in the cycle of the lookup, two cycles before the
answer. The current field changes at the end of the cycle of a frame start,
so requests made in or after that cycle are answered from the new field.

Each port keeps the last four field rows it has read. A request whose row is
present is answered two cycles after its lookup, one answer per cycle. A
request whose row is absent waits while the row is read as one burst. The
rows of a slot are dropped when a new field starts writing that slot.

Estimation time
~~~~~~~~~~~~~~~

The following table gives the measured time from the rise of
``next_desc_valid`` to the rise of ``field_ready``, with a memory latency of
250 cycles, scaled from the measured height to the full height. In the row
marked shared, the read latency is 250 to 282 cycles, the coarse limit of
``MEM_LIMIT`` is its default of four reads, so the estimator holds at most
three reads of its own, and 20 bursts of other clients that are always ready
take their share of the read data, as in the top-level pan.

=====================  ==================  =========================================
Picture                Cycles measured     Scaled to the full height
=====================  ==================  =========================================
3840x128               128,364 to 128,421  2.17 million for 3840x2160
3840x256, shared       321,512 to 325,906  2.75 million for 3840x2160
2560x128, gaming       86,021 to 86,190    0.97 million for 2560x1440
=====================  ==================  =========================================

With a shared memory about 38,000 cycles of a field pass before its first
block row, while the first 34 lines of A and of B arrive. That time does not
grow with the height, so the scaled figure overstates a full-height field.

Refinement
----------

The refinement finds one vector per pixel of every interpolated frame, with
A, B and k of the frame being shown. ``Y_A`` and ``Y_B`` are the luma samples
of A and B, and a sample outside the picture takes the value of the nearest
edge sample. For pixel (x, y) in block (bx, by) = (x >> 3, y >> 3) the coarse
vectors of the current field are used doubled, as shown in the following
table. A neighbour block outside the grid is replaced by block (bx, by).

======  ===================================================================
Vector  Block
======  ===================================================================
C       (bx, by)
H       (bx - 1, by) when ``x mod 8 < 4``, otherwise (bx + 1, by)
V       (bx, by - 1) when ``y mod 8 < 4``, otherwise (bx, by + 1)
======  ===================================================================

Each line is split into four segments of ``WIDTH / 4`` pixels. L is the
result of pixel (x - 1, y), and C for the first pixel of each segment. The
twelve candidates are given in the following table.

=======  =========================================================
Index    Candidate
=======  =========================================================
0 to 8   L + (dx, dy), with dy = floor(i / 3) - 1, dx = (i mod 3) - 1
9        C
10       H
11       V
=======  =========================================================

Every candidate is clamped componentwise, x to
``[max(Cx - 8, -SX), min(Cx + 8, SX)]`` and y to
``[max(Cy - 8, -SY), min(Cy + 8, SY)]``, with SX and SY the search range in
full-resolution pixels. The block matching error of candidate U is taken on
the quincunx Q of the 5x3 block, the eight offsets with odd ``dx + dy``.

.. code-block:: text

   Q      = (-1,0) (1,0) (-2,-1) (0,-1) (2,-1) (-2,1) (0,1) (2,1)
   BME(U) = sum over (dx, dy) in Q of
            | Y_A(x - f(ux) + dx, y - f(uy) + dy)
            - Y_B(x + ux - f(ux) + dx, y + uy - f(uy) + dy) |
   WCI(U) = BME(U) * (256 + K * ((ux - px)^2 + (uy - py)^2))

K is ``REFINE_CTRL.K`` in 1/256 from 0 to 64, and the penalty centre P is the
zero vector, or C when ``REFINE_CTRL.CENTER`` is set. The pixel takes the
candidate with the smallest WCI. Of equal WCI it takes the one with the
smallest ``ux^2 + uy^2``, and then the one with the lowest index. It leaves
with that vector, its BME and the reliable flag of C.

The reference paper's weighting ``BME * (1 + K * |U|^2)`` is this index
divided by 256, so its K = 0.05 is programmed as 13.

Refinement unit
---------------

The refinement runs four lanes on four consecutive lines of a block row. The
lines of a frame are taken in groups of four, lines 4g to 4g + 3 for group g,
so every block row is covered by two groups. Each line is split into four
segments of ``WIDTH / 4`` pixels, and the lanes take the segments in turn,
one pixel per cycle. A segment therefore issues its next pixel four cycles
after the last one, which is the length of the loop from the result L of a
pixel to the candidates of its right neighbour.

The unit works through the frame in steps. A step is one block of every
segment for the four lines of a group, and the steps of a group are taken
from the left block of each segment to the right. Every segment has two
windows of A and two of B in registers, one for the step being searched and
one for the step being filled, used by step n from bank n mod 2. A window
holds 32 x 32 luma samples, and sample (p, y) of the picture is placed at
line ``y mod 32`` and column ``p mod 32``. It is filled through the cache
tile ports so that it holds the reach of its block (section "Window fills").
Up to four steps are held in the unit, from the last coarse vector of the
step until its last pixel has read the windows. The block records of up to
D = 16 further steps wait in a queue ahead of them, and the tiles that those
steps will read are touched in the cache while they wait (section
"Touches").

The nine neighbours of L are read from a patch. Clamping moves a vector by
no more than it moves its argument, and f(u) changes by at most one when u
changes by one, so every quincunx sample of the nine clamped neighbours lies
within 7 columns by 5 lines of A centred on the A end of clamp(L), and
within the same patch of B centred on its B end. Each lane extracts these
two patches from the windows of its segment with a rotation of the lines
followed by a rotation of the columns. A neighbour takes its samples from
fixed patch positions, moved by one when f rises between clamp(L) and the
neighbour, so the select is one bit per component.

A neighbour that the clamp moves, that is clamp(L + d) differing from
clamp(L) + d, is masked out of the compare. This happens at the edge of the
box and whenever L lies outside the box of the new block. Such a neighbour
repeats the candidate clamp(L) + d' exactly, where d' equals d in every
component that the clamp leaves alone and is zero in the others, so masking
it leaves the vector and the BME of the result unchanged. The centre
clamp(L) itself is never masked.

C, H and V do not depend on L and are scored ahead of the loop from bands. A
band of a vector U holds, per frame, the 6 lines and 12 columns that the
quincunx of the 8 pixels and 4 lanes of a block reads for U, starting at A
column ``x0 - f(ux) - 2`` and line ``y0 - f(uy) - 1`` and at B column
``x0 + g(ux) - 2`` and line ``y0 + g(uy) - 1``, with x0 and y0 as in section
"Window fills". Pixel p of lane l takes the band from column p and line l, so
the 32 BME values of a band are formed in one cycle. The bands of a segment
are read in the order C, left neighbour, right neighbour and V, one per cycle,
as soon as both windows of the segment are filled. H takes the BME of the
left band for pixels 0 to 3 and of the right band for pixels 4 to 7. The
results are held per window bank until the pixels of the step fetch them.

Unit interface
~~~~~~~~~~~~~~

The ports of the unit are given in the following table. Every signal is on
the core clock.

=======================  ====  ==========================================================
Signal                   Dir   Description
=======================  ====  ==========================================================
cfg_i                    in    Picture, ``SEARCH`` and ``REFINE_CTRL``
frame_start_i            in    Frame start, aborts the frame in progress
desc_i                   in    Descriptor of the frame shown, valid from the next cycle
cvec_req_valid_o         out   Coarse-vector request, at most 8 unanswered
cvec_req_row_o, _col_o   out   Block row and column of the request
cvec_rsp_valid_i, _i     in    Answer, in request order
tile_req_valid_o[1:0]    out   Tile request, 0 for A and 1 for B, held until ready
tile_req_ready_i[1:0]    in    Cache takes the request
tile_req_o[1:0]          out   Tag, op (touch, take or read), rank, way, buffer, tile row
                               and tile column
tile_rsp_valid_i[1:0]    in    Tile answer, in any order per port
tile_rsp_i[1:0]          in    Tag, op, ``err``, way of a touch, luma of a take or read
out_valid_o              out   Refined vectors of one column of a group
out_ready_i              in    The vector median takes them
out_o                    out   x, y = 4g and the result of pixel (x, y + l) in lane l
events_o                 out   ``REFINE_RRESP_ERR`` and ``REFINE_WAIT``
refine_busy_o            out   The unit is working on the frame (section "Busy")
=======================  ====  ==========================================================

Operation
~~~~~~~~~

The unit samples the descriptor, ``WIDTH``, ``HEIGHT``, ``SEARCH`` and
``REFINE_CTRL`` in the cycle after ``frame_start_i`` and keeps them for the
frame. Only an interpolated frame (has A, has B, not a copy, k above zero) is
refined. Any other frame makes no request and delivers nothing.

The output carries the groups in increasing order. Within a group every
column is delivered exactly once, and columns come in step order, that is by
block, then by pixel within the block, then by segment. ``out_valid_o`` is
low in the cycle of ``frame_start_i``, and nothing of a frame is delivered
after its frame start. What a frame start does to the tile ports is given
in section "Touches".

``SEARCH.X`` above 128 and ``SEARCH.Y`` above 64 are taken as 128 and 64.
``REFINE_CTRL.K`` is used as programmed, values above 64 included. When the
search box of a component is empty (the coarse vector lies more than 8
outside the search range), every candidate takes the upper end of the box,
``min(Cx + 8, SX)`` for x and ``min(Cy + 8, SY)`` for y. The coarse estimator
never produces such vectors, but a field can meet a new ``SEARCH`` value
after a register change.

A step is issued once both fills hold every window of it and all its bands
have been scored. ``REFINE_WAIT`` steps by one in every cycle in which the
next step has all its coarse vectors and the output has room (fewer than 8
pixels issued and not yet taken) but the step cannot be issued for its
windows or bands. Output backpressure is not counted.

Coarse vectors
~~~~~~~~~~~~~~

For each step the unit asks for the vectors of its blocks in segment order.
For block b of a segment the requests are the left neighbour, C and the
right neighbour when b is the first block of the segment, and the right
neighbour only otherwise, followed by the vertical neighbour. A neighbour
outside the grid is not requested. The unit keeps at most 8 requests
unanswered, counting answers it has received but not yet used.

Window fills
~~~~~~~~~~~~

For block (bx, by) and group g the reach of each frame is the rectangle of
samples that a candidate in the search box can read. With ``lo`` and ``hi``
the ends of the box of a component (``lo = hi`` for an empty box), x0 = 8 bx,
y0 = 4 g, ``f(u) = (k * u) >>> 4`` and ``g(u) = u - f(u)``, the reach is given
in the following table.

=====  =======================================  =======================================
Frame  Columns                                  Lines
=====  =======================================  =======================================
A      x0 - f(hi_x) - 2 to x0 + 9 - f(lo_x)     y0 - f(hi_y) - 1 to y0 + 4 - f(lo_y)
B      x0 + g(lo_x) - 2 to x0 + 9 + g(hi_x)     y0 + g(lo_y) - 1 to y0 + 4 + g(hi_y)
=====  =======================================  =======================================

Every sample of the reach is held in the window of its segment, frame and
bank at line ``y mod 32`` and column ``x mod 32``. A position outside the
picture holds the sample at column ``clamp(x, 0, WIDTH - 1)`` and line
``clamp(y, 0, HEIGHT - 1)``. A reach spans at most 32 columns and 4 tile rows,
so no two of its positions share a place. Step n of a frame is taken into
bank n mod 2 once that bank is free, that is not yet used in the frame or
released by the search of step n - 2. A window is filled when every sample of
its reach is in place, and from then until its bank is released it is not
written.

A window is filled from the tile port of its frame, one tile at a time. The
reach, clamped into the picture, touches at most 2 tile columns and 4 tile
rows, so at most 8 tiles per segment and 32 per step and port are read. The
fill asks for one tile per cycle, and every tile it asks for has been
touched before (section "Touches"). An answer is written in the second
cycle after it arrives. Tile
line r and column c go to window line ``(8 ty + r) mod 32`` and column c,
and for a tile row or column of the reach outside the picture the first or
last line or column of the edge tile is written instead. All tile rows above
the picture are read with one request per tile column, and likewise the rows
below it and two tile columns on the same side outside the picture. A tile
needed by several segments is read once for each of them.

A window keeps its samples after its bank is released, and the next step of
the same bank reads only what its reach adds. Each window records the tile
rows it holds and one interval of at most 32 columns that every one of those
rows holds. For a new reach, a held tile row whose columns contain the
reach's columns needs no read. A held tile row whose columns overlap the
reach at one end reads only the tile columns of the missing end. Every other
tile row of the reach reads all of its tile columns. The window then holds
the tile rows of the reach. Its columns end at the last column that every
row holds or has read, but at most 31 columns past the first column of the
reach, and they begin 31 columns before that end or at the first column
that every row holds or has read, whichever lies further right. Columns left
of the first tile column of the reach are given up. Because the steps of a
group move to the right, a uniform pan reads about one tile column per
segment and step.

A frame start forgets the held samples and the steps of the frame. Answers
still due are dropped as they arrive, and their tags stay in use until
then.

Touches
~~~~~~~

The tiles of a step are touched in the cache before the window fill asks
for them, so that a miss is filled while the steps before it are searched.
A touch walker takes the block records of each step as they leave the
coarse-vector walk, forms the reach of every block in A and B as in the
table above, and plans the reads of every window with the same rule as the
window fill, including the reuse of what the window of the same segment and
bank will hold. It therefore knows every tile that the fill will ask for,
in the same order, and touches each of them, with one exception. A tile
that an earlier touch has pinned and that the fill has not yet asked for is
not touched again, and the fill's later read of it goes out as a read
without a pin (a shared read). The line is then held by the earlier pin
until at least the fill's earlier request, so the read hits unless the
line is replaced in between. The block records wait
in a queue of D = 16 steps (64 records) before the search takes them, and
the touches of a step can go out as soon as its records have entered that
queue. The walker takes steps through a buffer of two steps, whose ready
comes from a register, and an idle walker therefore starts the plan of a
step one cycle after the step is handed to it. A frame start empties the
buffer. A miss at 250-cycle memory costs about 300 cycles on an idle memory,
but the fills of the full-range pan share a busy read data channel and take
about 540 cycles at the median and 650 at the 90th percentile from their
read to a valid line (``miss_lat`` in the trace of
``dv/tb/run.sh top_throughput_short +TRACE=1``). D = 16 is 640 cycles at
the target rate of 3.2 pixels per cycle, and the four steps held in the
unit add to that distance.

Every touch carries as rank the block row of its step (``g / 2`` for lane
group g). The cache answers a touch with the way of the line once the line
is valid and keeps the line pinned until the take that names it. The fill
then reads the tile by a take with that way, which needs no tag lookup, so a
tile costs one lookup in the cache. The refinement keeps the following
limits per port.

===================================  =======  =========================================
Limit                                Value    Held while
===================================  =======  =========================================
Pins (touches issued, not taken)     128      From the issue of a touch to the issue
                                              of its take
Tiles planned, not yet read          256      From the touch or the decision to share
                                              to the issue of the take or read
Unanswered touches                   32       Tags 0 to 31
Unanswered takes and reads           32       Tags 32 to 63, enough for the 32 tiles
                                              of a step
Pins on tiles of one bucket          7        Tiles (tx, ty) with the same bucket
                                              ``{ty[2:0], tx[4:0] ^ {tx[6:5], 3'b000}}``
===================================  =======  =========================================

The bucket limit keeps the pins on any one tile at 7 or fewer, because a
tile touched twice is in the same bucket. Tiles that only share a bucket
make the limit stricter than needed, and the walker then waits for a take.

Touches leave in step order. The fill asks for its tiles in step order as
well, and a tile is taken as soon as the fill has asked for it and its touch
has been answered, whichever comes last. A shared read goes out as soon as
the fill asks for it. Every answered touch of the step
being filled is therefore taken without waiting for the other touches of
that step, and no pin is released later than in step order. A take and a
touch ready in the same cycle leave in that order, because the take frees a
pin. A take or shared read whose touch was answered before the fill asked
for it is sent in the cycle of the request when no other take is waiting
and the port is free. A touch kept off the port by a take or a stalled port
waits in a register of one entry, and the next touch waits for it. The
fill asks for the tiles of step n + 1 once the search of step n - 1 has
released their window bank, whether or not step n is complete.

A frame start drops every touch that the cache has not answered and every
pin on both ports, and the refinement forgets its touches and pins in the
same cycle. It treats a touch that the cache takes in the cycle of the frame
start as dropped, and it ignores a touch answer in that cycle. A take or
read that the cache takes in that cycle, or before it, is answered, and the
answer is dropped. A request still waiting for ``tile_req_ready_i`` at the
frame start changes in the next cycle: a touch is withdrawn, and a take
becomes a read with the same tag and tile, because the pin it would release
is gone. A tile that the fill had asked for and that was not yet taken is
never requested. Its tag is freed by an answer that the refinement gives
its own fill, in a cycle without an answer from the cache.

Busy
~~~~

``refine_busy_o`` is high while the refinement works on a frame. It rises in
the cycle after every frame start. When the descriptor shows a frame that is
not refined (a copy, k = 0, or a frame without A or B) it falls two cycles
after the frame start. Otherwise it falls in the cycle after the last step
of the last lane group has been issued to the search, when every take of the
frame has been issued. It is low after reset.

Read errors
~~~~~~~~~~~

A pixel is unmatched when a sample of the reach of its block and group, in A
or in B, was written from a tile answered with ``err``. A sample outside the
picture counts as a sample of the edge tile it copies, and a sample kept
from an earlier step counts with the answer that wrote it. When every answer
for a tile carries the same ``err``, as it does for a tile whose fill had a
read error, a checker can take the rule in this form. The pixels of a block
and group are unmatched exactly when its reach in A or in B, clamped into
the picture, touches a tile with a read error.

All 32 pixels of an unmatched block and group are unmatched. An unmatched
pixel leaves with C clamped to its search box, BME 8191 and the reliable flag
of C, and that vector is the L of the next pixel of its line. Every pixel
that is not unmatched matches the refinement of section "Refinement", except
the pixels of its line and segment to the right of an unmatched pixel, whose
L differs.

``REFINE_RRESP_ERR`` steps by the number of unmatched pixels in the output
word, in the cycle in which ``out_valid_o`` and ``out_ready_i`` are high.

Pipeline
~~~~~~~~

A pixel passes the stages in the following table, one cycle each. Stages 1
to 4 form the loop of a segment, so L leaves stage 4 in the cycle before the
next pixel of the segment enters stage 1.

=====  ===========  =============================================================
Stage  Name         Work
=====  ===========  =============================================================
0      Issue        Choose segment and pixel, take an output credit
1      Clamp        Clamp L into the box, mask the moved neighbours, look up f,
                    its rise on either side, ``K (u - p)^2`` and ``u^2`` around
                    clamp(L) in the block's tables, patch origins, fetch the BME
                    of C, H and V
2      Read         Select the segment's windows, rotate lines and columns to
                    the two patches of each lane, quincunx samples of the nine
                    neighbours, absolute differences added in pairs, weights
                    and lengths
3      Match        BME of the nine neighbours, then the WCI of all twelve
                    candidates as one product of BME and weight each
4      Select       All 66 pairs of candidates compared at once on the mask,
                    WCI and length, the winner taken by a one-hot select
5      Output       Result into the 8-entry output queue
=====  ===========  =============================================================

The block's tables are formed while its step waits for its windows. For
every offset o of the box and u = base + o they hold f(u), the rise
``f(u + 1) - f(u)``, ``K (u - p)^2`` and ``u^2``, so the loop has no
multiplier other than the BME by its weight. Stage 3 holds the longest path
of the loop, a four-input sum followed by a 13 x 26 bit multiply. The
window bank of a step is released in the cycle in which its last pixel is in
stage 2.

Throughput
~~~~~~~~~~

The peak is four pixels per cycle, one step every 32 cycles. The fill of
step n + 2 can start once step n has released its bank, so the windows of a
step are filled while the step before it is being issued, and its band
reads take 16 cycles once its windows are filled. A step therefore waits
when its fill and band reads together take longer than the issue of the step
before it.

Every tile that the fill reads costs the tile port a touch and a take, or a
touch of an earlier entry and a shared read, so the port carries up to two
requests per tile. Takes go first and touches use the other cycles. A miss
is hidden when its touch leaves at least the miss latency before the fill
asks for the tile. The lead is bounded by the 16 steps of the record queue
and the four steps in the unit, and by the 128 pins, which last 128 takes.
In the full-range pan about one tile read in four is a take and the others
are shared reads (3,250 takes of 14,340 lookups on port A in
miss_tall_pan4k), and at most 66 pins were held, so the pins did not limit
the lead there.

The rates measured in the unit test with 6-cycle hits, where every touch
hits, are given in the following table. Lookups are touches and reads per
step, on port A and port B.

================  ============  ==  ====================================  =============  ===========
Case              Picture       k   Field                                 Pixels/cycle   Lookups
================  ============  ==  ====================================  =============  ===========
perf_pan4k        3840 x 32     8   Uniform pan (128, 64)                 3.90           5.0, 5.0
perf_pan4k_k15    3840 x 32     15  Uniform pan (128, 64)                 3.82           5.0, 8.0
perf_pan4k_mixed  3840 x 32     7   Pan (128, 64), 37% small vectors      3.75           9.3, 8.8
perf_vary_k1      3840 x 32     1   Pan (128, 64) and small vectors,      3.57           7.8, 12.2
                                    alternating block by block
perf_vary_k15     3840 x 32     15  As perf_vary_k1                       3.58           11.1, 7.9
perf_small_k1     3840 x 16     1   Uniform pan (6, 2)                    3.48           8.0, 16.4
perf_jitter       256 x 32      8   Pan (5, 3), C rounding either way     3.48           13.4, 12.4
random_a          128 x 32      5   Random                                3.40           9.8, 15.3
random_b          128 x 32      1   Random                                3.46           5.1, 11.8
================  ============  ==  ====================================  =============  ===========

The testbench also models a cache behind each port. A touch of a tile that
the port does not hold is answered 300 cycles after it is taken (250-cycle
memory and the fill), a touch of a line being filled waits for that line,
and a port holds 360 lines on the pictures of 32 lines and 600 on those of
64 lines, replacing the least recently used line without a pin. The rates
with this model are given in the following table, with the misses per
port.

===================  ============  ==  ================================  =============  ===========
Case                 Picture       k   Field                             Pixels/cycle   Misses
===================  ============  ==  ================================  =============  ===========
miss_pan4k           3840 x 32     8   Uniform pan (128, 64)             3.86           119, 119
miss_pan4k_k15       3840 x 32     15  Uniform pan (128, 64)             3.78           117, 480
miss_tall_pan4k      3840 x 64     8   Uniform pan (128, 64)             3.73           595, 595
miss_tall_pan4k_k15  3840 x 64     15  Uniform pan (128, 64)             3.76           234, 960
miss_vary_k1         3840 x 32     1   As perf_vary_k1                   3.35           480, 3429
miss_vary_k15        3840 x 32     15  As perf_vary_k15                  3.43           3425, 480
miss_tall_vary_k1    3840 x 64     1   As perf_vary_k1                   2.67           960, 6808
miss_tall_vary_k15   3840 x 64     15  As perf_vary_k15                  2.76           6988, 960
===================  ============  ==  ================================  =============  ===========

On the field that changes on every block, the port of the frame that the
alternating vectors spread over two regions needs more lines than the
model holds, and most of its misses are repeated fetches of tiles
replaced within the frame.

Two-object example
------------------

The refinement is checked against the two-object example of "A Method for
Motion Adaptive Frame Rate Up-Conversion" (Castagno, Haavisto and Ramponi,
section 3.1). A black object with a one-pixel shade on its trailing edge moves
three pixels to the right, and a white object in front of it, as bright as the
background, moves two pixels to the left. The paper's levels 0, 10 and 20 are
multiplied by 50, so black, shade and white are 0, 500 and 1000 in 10 bits.
Every line of the picture is the same, so the motion is horizontal only.

The luma of A and B is given in the following table, by column. Chroma is 512
everywhere.

=======  ===========  =========  ==================
Frame    Shade (500)  Black (0)  White (1000)
=======  ===========  =========  ==================
A        3            4 to 11    0 to 2, 12 to 127
B        6            7 to 9     0 to 5, 10 to 127
=======  ===========  =========  ==================

The registers and inputs of the example are listed in the following table.

=========================  ============  =============================================
Value                      Setting       Note
=========================  ============  =============================================
``PIC_SIZE``               0x00100080    128x16 pixels
``SEARCH``                 0x00000008    X = 8, Y = 0, so every vector has y = 0
``REFINE_CTRL``            0x0000000D    K = 13 (the paper's 0.05), CENTER = 0
k                          8             Half way between A and B
Current field              (c, 0)        Every block, reliable, with c = 0 or c = 1
=========================  ============  =============================================

Paper position p is column p of every line, so positions 0 to 16 lie in the
first segment and the first pixel takes L = C. The refined vectors and their
BME on every line are given in the following table for both fields. The
columns from 17 to 127 have zero BME and the zero vector, except that with
c = 1 the first pixel of each later segment (columns 32, 64 and 96) takes
(1, 0).

========  =================  =========  =================  =========
Position  Vector x (c = 0)   BME        Vector x (c = 1)   BME
========  =================  =========  =================  =========
0         0                  0          1                  0
1         0                  1000       2                  0
2         0                  2500       3                  0
3         1                  3000       3                  0
4         2                  1500       3                  0
5         3                  0          3                  0
6         2                  1500       2                  1500
7         0                  2500       1                  3000
8         0                  3000       0                  3000
9         -1                 1000       -1                 1000
10        -2                 0          -2                 0
11        -2                 0          -2                 0
12        -2                 0          -2                 0
13        -1                 0          -1                 0
14        0                  0          0                  0
15        0                  0          0                  0
16        0                  0          0                  0
========  =================  =========  =================  =========

At position 8 with c = 0, L is the zero vector and the three candidates
(-1, 0), (0, 0) and (1, 0) have the same BME of 3000, so the pixel takes the
one nearest zero. With c = 1 the same happens at position 7, where (1, 0),
(2, 0) and (3, 0) all have BME 3000 and (1, 0) is taken, as in the paper.
With c = 0 the three candidates at position 7 tie in the same way, but C adds
(0, 0) with BME 2500, which is taken instead. In both cases the search locks
onto the white object from position 9 and reaches (-2, 0) with zero BME at
position 10, as in the paper.

Interpolated along the refined vectors of c = 0 without the median, the luma
at positions 3 to 6 is 875, 750, 250 and 0, the paper's 17.5, 15, 5 and 0.
Note that the vectors do not change for any K from 0 to 64, because three
equal BME values give equal WCI and the rule for equal WCI already takes the
shortest vector.

Vector median
-------------

The median replaces each component of every refined vector by the median of
that component over the 3x3 neighbourhood, the fifth of the nine values in
ascending order. Positions outside the picture take the vector of the nearest
edge pixel. The BME and the reliable flag of the centre pixel pass unchanged.

Occlusion and fade
------------------

The occlusion unit takes the filtered field F and forms the divergence over
the 3x3 neighbourhood, with positions outside the picture replaced by the
nearest edge pixel.

.. code-block:: text

   D = sum over j in -1..1 of (Fx(x+1, y+j) - Fx(x-1, y+j))
     + sum over i in -1..1 of (Fy(x+i, y+1) - Fy(x+i, y-1))

With R the BME of the pixel, its fetch mode and fade are given in the
following table and formula. A field that converges (D negative) is being
covered, so the background there is found in A only.

=========================================================  ==============
Condition                                                  Fetch
=========================================================  ==============
``R > OCC_CTRL.BME`` and ``D < -OCC_CTRL.DIV``             Previous only
``R > OCC_CTRL.BME`` and ``D > OCC_CTRL.DIV``              Next only
Otherwise                                                  Bidirectional
=========================================================  ==============

.. code-block:: text

   f = min(16, (R - FADE_CTRL.BME) >> FADE_CTRL.SHIFT)   when R > FADE_CTRL.BME, else 0
   f = max(f, min(16, FADE_CTRL.UNRELIABLE))             when the pixel's block is unreliable

The interpolator receives F(x, y), the fetch mode and f for every pixel, four
pixels per group in raster order. ``OCC_PREV`` and ``OCC_NEXT`` count the
pixels with each single-sided fetch and ``FADE`` the pixels with f above
zero. ``FRAME_UNREL``, ``FRAME_PREV``, ``FRAME_NEXT`` and ``FRAME_FADE``
hold the counts of ``COARSE_UNRELIABLE``, ``OCC_PREV``, ``OCC_NEXT`` and
``FADE`` over the last complete output frame period, from one frame start to
the next.

Motion path timing
------------------

The refinement, the median and the occlusion unit start with every frame
start and produce the motion of the frame being shown when it is
interpolated, and nothing otherwise. A frame start aborts the motion of the
frame before it. The motion of a frame is complete, one group for every group
of every active line, so the interpolator can take motion for a group it
skips. The refinement runs four lanes on four consecutive lines of a block
row, each lane taking its four segments in turn, one pixel per cycle, so the
path peaks at four pixels per core cycle.

Start time
~~~~~~~~~~

The start time T(W) is the number of core cycles from the frame start in the
core to the cycle in which the motion of line 1 is complete. For a picture
``WIDTH`` = W pixels wide it is bounded by::

   T(W) = 2 L + 200 + 5 W / 2

where L is the longest memory read latency in core cycles, from the read
request to its first data beat, including any jitter and stall of the memory.
Line 1 waits for the refinement of lines 0 to 7, which is the first block
row. The occlusion unit completes line 1 with line 2 of the median, and the
median releases the last group of a line only with the first group of the
next line, which reads refined line 4. The width part is these eight lines at
3.2 pixels per core cycle. The fixed part holds one memory read before each
of the two lane groups and the pipeline from the coarse port to the occlusion
output.

The vertical blanking must cover the start time. A raster therefore needs at
least ``T(W) / C`` blanking lines, where C is the number of core cycles in the
``H_TOTAL / 4`` cycles of ``clk_out_i`` of one output line. With L of 250 and
``clk_out_i`` at 297 MHz this gives the figures in the following table.

=================  ===========  ========  ======  ======  ==========
Raster (total)     Picture      Cycles C  T(W)    Lines   Blanking
                                                  needed  lines
=================  ===========  ========  ======  ======  ==========
4400 x 2250        3840 x 2160  1,481.5   10,300  7       90
4400 x 133         3840 x 128   1,481.5   10,300  7       5
592 x 133          256 x 128    199.3     1,340   7       5
296 x 133          256 x 128    99.7      1,340   14      5
=================  ===========  ========  ======  ======  ==========

The 4400 x 2250 raster at 120 Hz leaves 133,333 core cycles of blanking,
about 13 times the start time. The reduced test rasters with ``V_TOTAL`` 133 at
3840 x 128 and 256 x 128 run below the limit. On such a raster the last
groups of line 1 can be late, and they are sent co-sited and counted in
``UNDERFLOW`` as any late group is. On a raster whose vertical total does not
change, every group of such a frame is either the interpolated group or the
co-sited pixels of A, never black, and
``UNDERFLOW`` counts exactly the groups sent co-sited. The vector fields and
every other output follow the same rules as on a raster that meets the limit.
The rule relies on the drain, which sends no word but the first urgently
before ``active_near`` (section "Drain"). The interpolator and the rescue
reader therefore have until 32 core cycles before the first active line start
arrives in the core to deliver the first groups of line 0.

Vector median and occlusion ports
---------------------------------

The vector median and the occlusion unit sit between the refinement and the
interpolator. The median takes the refined field in bands of four lines and
gives the filtered field in raster order, and the occlusion unit turns the
filtered field into the motion that the interpolator takes. Both move four
pixels per core cycle and hold their lines in RAMs behind the RAM wrappers.

Frames
~~~~~~

Both units take ``WIDTH`` and ``HEIGHT`` from the active configuration in the
cycle of ``frame_start``, and the occlusion unit also takes ``OCC_CTRL`` and
``FADE_CTRL`` then. The descriptor is taken in the cycle after. A frame
carries motion when it has A and B, is not a copy and has k above zero. In
any other frame both units keep ``in_ready`` low and deliver nothing.
Configuration changes after the frame start do not affect the frame.

A frame start drops everything of the frame before it: input accepted in the
cycle of the frame start, groups in flight and groups waiting at the output.
A transfer on an output in the cycle of the frame start still belongs to the
frame before, and from the next cycle on no group of that frame is offered.
After a core reset both units are idle until the next frame start.

Median ports
~~~~~~~~~~~~

The fields of the median's ports are used as given in the following table.

===================  =========================================================
Field                Use
===================  =========================================================
``in_i.x``           Column of the four lanes, any order within a band
``in_i.y``           First line of the band, ``4g`` for band g in order
``in_i.pix[l]``      Pixel (x, y + l) with its vector, BME and reliable flag
``out_o.x``          First column of the group, a multiple of 4
``out_o.y``          Line of the group
``out_o.pix[p]``     Pixel (x + p, y), the filtered vector with the BME and
                     reliable flag of the same pixel of the input
===================  =========================================================

Line y leaves once line y + 1 is complete, or once line y is complete when it
is the last line, so the first group of a frame leaves after band 0 and the
last five lines after the last band. The refined lines are kept in a ring of
eleven line slots. Band b is accepted only once the median has started on
output line ``4b - 6``, so a stall of the output reaches ``in_ready`` of the
median after at most about one and a half bands, and a band never waits for
the output while the output keeps pace. No input is accepted after the last
band of the frame.

Occlusion ports
~~~~~~~~~~~~~~~

The occlusion unit takes groups in raster order and counts lines and groups
itself. ``in_i.x`` and ``in_i.y`` must match that order and are checked by
assertions only. No input is accepted after the last line of the frame. Line
y of motion leaves as line y + 1 arrives, and the last line leaves after the
last input group without further input. The motion group holds pixels x to
x + 3 of its line in ``motion_o[0]`` to ``motion_o[3]``.

The pixel counts of ``OCC_PREV``, ``OCC_NEXT`` and ``FADE`` are given on
``events_o`` in the cycle after the interpolator takes the group, as
increments of 0 to 4. Groups that a frame start drops are not counted. A core
reset in the cycle after a transfer loses that transfer's counts.

Line buffers
~~~~~~~~~~~~

The line buffers are listed in the following table for the television build.

==========  ===========================  ===========  ===========
Unit        RAMs                         Word         Bits
==========  ===========================  ===========  ===========
Median      44 single-port, 960 words    31 bits      1,309,440
Occlusion   1 one-read one-write,        192 bits     184,320
            960 words
==========  ===========================  ===========  ===========

The gaming build uses 640 words per RAM. The occlusion word holds the
centre line (124 bits) and the above line (68 bits) of a group, which are
read and written together.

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

Black is sent without a count only in a black frame, whose descriptor has A
clear. In a copy or interpolated frame every group that is shown without
interpolated data is counted: a co-sited group in ``UNDERFLOW`` and a black
group in ``HARD_UNDERFLOW``. This holds for groups drained urgently, for
the groups of a frame that is given up and for those of a frame that
retires without starting (section "Frame retirement").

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
once the output FIFO has held 16 words, or while ``active_near`` is high. The
first word alone is also urgent while ``active_soon`` is high, so it is sent
within four core cycles of the rise and meets the alignment rule of section
"Output words". The FIFO starts every frame empty while the raster is still in
vertical blanking, and an unarmed drain waits for interpolated data instead of
sending black. From ``active_near`` on the drain sends whatever it has, so the
words after the first are in the FIFO before the raster needs them even when
the interpolator has not reached them. Between the two levels line 0 can
still be written by the interpolator or by the rescue reader, which starts at
``active_soon`` or in its early window (section "Rescue reads"), and no word
but the first is sent urgently. An urgent group is sent in the state it has,
co-sited or empty, and is counted as in the table.

A frame whose first word has not been sent four core cycles after
``active_soon`` rose is given up. This happens when the frame begins late,
for example behind the flush of the frame before it or when the vertical
blanking is shorter than the fills of its first rows. The drain then sends no
word of that frame and counts each of its ``WIDTH / 4 * HEIGHT`` groups in
``HARD_UNDERFLOW``, seven per core cycle. The frame ends at once, but it
retires at the next frame start only after the count is complete, which takes
at most 296,229 core cycles at 3840x2160. The raster misses its first active
beat and shows the frame black. The next frame begins at its own frame start
and is not affected.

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
first. The first band of a frame ends at the latest at the last line of its
half tile row, because line 0 waits for its reads. A band is started only
when the last line of its half tile row (lines ``4j`` to ``4j + 3``) is at
most the drain's line plus five, so that a read covers the rest of a half
tile row in one burst of up to ten beats. Every
read costs a whole memory latency however short it is, and this rule keeps
the rows per read high. A band that waits starts two line periods or more
before the drain reaches its first line. The reader makes one read per tile
column of the band, starting at the column of the first group still needed
and wrapping to column 0, so the drain's own line is read first. Each read
covers the rows of its tile from the first row still needed to the end of the
band.
The reader stops issuing when the lead reaches the mark. In the vertical
blanking of a frame the lead only shows how far the interpolator has got, so
no rescue read (band or hole) is started before ``active_soon`` is high,
except in the early window of the first band given below. This leaves the
memory to the cache fills of the first rows while the frame starts. From
``active_soon`` on the rules above apply, and because the lead may still be
short then, the reader may read the first band of the frame until the
interpolator is ``RESCUE.MARK`` lines ahead (at most 120 reads of 10 beats at
3840 wide). Holes found before ``active_soon`` wait in their queue.

A read issued at ``active_soon`` returns after line 0 has been drained when
its latency exceeds one line period less 32 core cycles, as on the 256-wide
test rasters with ``H_TOTAL`` 592 (199 core cycles per line). The first band
of a copy or interpolated frame may therefore start 512 core cycles before
``active_soon`` is expected, if the lead is short at that time. The reader
sees a frame start as the fall of ``active_soon``, and the expected rise is
the number of core cycles from that fall to the next rise in the last frame
seen this way. A frame whose start does not lower ``active_soon`` (the first
after a reset, or one that follows a frame in which
``active_soon`` did not rise) has no early window. The window closes when the
first band has been swept once, and the next band waits for ``active_soon``.
A band that was complete when the window closed is not read again.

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
than that leaves groups black. At the frame start the reader starts at
``active_soon`` and the drain needs the groups of line 0 after group 0 only
from ``active_near`` on, so the first reads of the frame have one line period
less 32 core cycles before line 0 is drained, and 512 core cycles more when
they start in the early window. While the interpolator stays stalled the
reader keeps pace with the drain when every tile column of a band arrives
before the drain reaches it:

.. code-block:: text

   lambda + c * lambda / N  <=  D * T_line + c * T_line / (WIDTH / 32)

for every column c of the band, with N the reads in flight, lambda the read
latency, T_line the output line period, both in core cycles, and D the line
periods between the start of the band and the drain's arrival at its first
line (at least ``RESCUE.MARK - 1`` for the first band and 2 for the others).
A 3840-wide picture at 120 Hz needs 9,600 bytes of rescue data per line
period of 1,481.5 core cycles, about 6.5 bytes per cycle. With the default
limit of 16 reads, a latency of 250 to 290 cycles and the default mark of 2,
every column arrives in time, so an interpolator that delivers nothing for
any number of lines shows every group co-sited and none black. A limit of
8 reads falls about one column short at the end of each band.

The latency lambda is that of the rescue reads alone. The memory returns the
beats of every read alike, so a rescue read that follows a full cache limit
of fills also waits for their beats. At a frame start the cache fills the
first rows of the frame at its limit just when line 0 is due. The reader
therefore marks the first band of each frame. Its ``rescue_first`` level is
high from the start of that band's sweep until the last read of the band has
returned, and the memory port then holds the cache to 4 reads outstanding
(section "Reads" of the memory port). Hole reads are never marked. The first
band has at most ``WIDTH / 32`` reads, so the cache gives up at most one band
of read data per frame.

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
then latches the descriptor from ``desc`` and the picture size and
``RESCUE.MARK`` from the active configuration, and treats the frame as in
the following table. A and B are read with the layout with which each was
captured (section "Layout and size changes").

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

The raster shows a frame that retires without starting black. A frame whose
descriptor has A owes each of its ``WIDTH / 4 * HEIGHT`` groups once to
``HARD_UNDERFLOW``. The descriptor of a waiting frame is the one on ``desc``
in the cycle in which the next frame start arrives. The interpolator holds
the number of waiting frame starts and the number of waiting frames with A
other than the newest in two counts of 64 bits. The shortest frame that the
raster allows (section "Output raster") is 289 ``clk_out_i`` cycles, so 2^64 frames
take about 569,000 years at 297 MHz. Only the number of frames with A is kept, not their
places, so they are counted first. As long as frames with A are owed, the
drain counts the groups of one frame before each retire pulse of a frame
that retires without starting, seven per core cycle as for a frame that is
given up, and the pulse comes when the count is complete. The frames after
that retire at once. When n of the frames that retire without starting have
A, the first n of their retire pulses each follow one count, so every frame
with A is counted before its own retire pulse. The picture size of a count
is taken from the active configuration when the count begins. A frame with A
that a frame start aborts before the drain has sent its first word or given
it up is shown black as well and is counted in the same way before it
retires. A frame without A, such as frame 0, is black by rule and counts
nothing.

An output reset flushes the word crossing, so the words of the running frame
that were in it are lost, and the core ignores the first frame start after
the raster restarts, so the descriptor on ``desc`` does not change. The
interpolator sees the reset as a fall of the word FIFO's live level (section
"Derived resets"). It then aborts the frame it holds, whether running or
finished, and once nothing of it is left it begins the same frame again from
its first word, with the descriptor and configuration it latched, four core
cycles later. No retire pulse is sent for the replay. The motion input starts
again from the first group of the frame, and the refinement, the vector
median and the occlusion unit restart with the replay as they do at a frame
start. The drain empties its two-word output queue while the word FIFO's
live level is low and sends no word then, so no word of the aborted frame
reaches the crossing once it is live again. A first word left in the queue
would otherwise be kept by the raster ahead of the replay's. The first word of
the replay then waits for the first active beat of the restarted raster. The
replay has the ``active_soon`` and ``active_near`` of the restarted raster
(section "Output words") and is drained as any other frame. A replay whose
first word has not been sent four core cycles after ``active_soon`` rises is
given up, so the raster frame of the restart shows it black and its groups
are counted in ``HARD_UNDERFLOW`` (section "Drain"). It sends no word, and
the frame retires at the next frame start. When
a frame start arrives during the replay's flush, the frame retires instead
and the new frame begins as usual. The raster frame of the restart has then
shown it black, and a frame with A counts its groups as a frame that retires
without starting. A replay that a frame start aborts before its first word is
sent is counted in the same way. A frame that the interpolator began or held
while the active ``CTRL.ENABLE`` was clear is not replayed, because the raster
shows nothing of it after the reset, and it retires at the next frame start as
a frame that a frame start aborts.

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
interpolator and the refinement. The interpolator has two window ports, port 0
for A and port 1 for B, each taking one window of 2 rows by 8 pixels per cycle
and answering in request order. The refinement has two tile ports, port 0 for
A and port 1 for B. A tile port reads the luma of a whole tile, or touches a
tile ahead of its use so that the line is filled and pinned until a later
take reads it, and answers in any order. A missing tile is read from memory as one 20-beat burst and written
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
in four different data banks. A tile sits in one tag bank and in the eight
data banks of its side and column parity. A and B always have opposite bank
bits, so the clients of A never compete with those of B for a bank whatever
the vectors. The window ports and the tile ports read separate copies of the
tags, so a tile lookup never delays a window.

Data bank arbitration
---------------------

Each data bank takes one access per cycle. The clients are served in the
order of the following table, and a client takes only banks that no client
above it holds in that cycle.

=====  ===================  ====================================================
Order  Client               Rule
=====  ===================  ====================================================
1      Window ports         Up to 4 banks per window. The ports take turns when
                            their windows need the same bank.
2      Fill row write       One row per cycle. A row waits for its bank at most
                            16 cycles, then takes it and holds the window that
                            needs it for two cycles.
3      Tile ports           Any rows of the tiles in assembly whose banks are
                            still free, the oldest tile of a port first. The two
                            ports take turns when they meet on a bank.
=====  ===================  ====================================================

A tile read never makes a fill wait. A fill writes the rows of one tile in
order and never writes one bank in two consecutive cycles, so fills alone
never hold a tile row back for more than one cycle, and a tile whose banks
no window reads is complete within two cycles. Window reads can hold a row
for as long as the windows keep its bank busy, because the interpolator
works against the raster. A window reads at most two rows of a column
parity, and the windows of a raster move to the other parity every 32
pixels.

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
again every second cycle. A port queues up to 8 more requests behind it. In
the cycles between those compares, a probe reads the tags of the queued
requests in order and hands their absent tiles to the allocator after those
of the waiting request, so the misses of several requests of one port are
filled at the same time. The probe never answers a request, and responses
still leave in request order. The ``err`` flag of a response is set when any tile
the window touches had a read response error on its fill.

Tile ports
----------

A tile port request carries a tag of 6 bits, an operation, a rank, a way and
a tile (a buffer, a tile row and a tile column inside the programmed
picture). It is accepted when ``tile_req_ready`` is high, which is low during
reset and in the first cycle after it. The requester never has two
unanswered requests with the same tag on one port, so at most 64 are
unanswered. A request takes the entry of its tag, so the port accepts a
request in every cycle after the first cycle following reset. An answer has
no backpressure. A port gives at most one answer per cycle, never in the
cycle in which the request is accepted, and answers leave in any order, so a
hit can be answered behind a miss. The three operations are given in the
following table.

=========  ==============================================  ===============================
Operation  Effect                                          Answer
=========  ==============================================  ===============================
Read       Looks the tile up and fills it on a miss        tag, op, luma, err
Touch      Looks the tile up, fills it on a miss, pins     tag, op, way, err (no luma)
           its line and raises its reservation to rank
Take       Reads the line of a pinned tile by its way,     tag, op, luma, err
           with no tag lookup, and releases one pin
=========  ==============================================  ===============================

The luma of an answer holds the eight rows of 32 luma samples of the tile
(row r, sample c is pixel (32 tx + c, 8 ty + r)). ``err`` is set when the
fill that wrote the line had a read response error. The ``way`` field of a
read or take answer and the luma of a touch answer are undefined. The rank
and way of a request are used only by touches and takes.

Reads
~~~~~

A read whose line is valid is answered 5 cycles after the cycle in which it
is accepted when no earlier tile of the port waits for banks and the eight
banks are free, and a port then answers one tile per cycle. After its first
tag lookup a read takes one of the following paths.

* A tile that is valid is placed in assembly (section "Tile assembly").
* A tile that is being filled waits until a fill lands in its set, then
  looks up its tag again.
* A tile that is absent is handed to the allocator as a miss of the current
  row, then looked up again. A miss that the allocator could not place is
  handed over again.

A read does not pin its line. A valid tile whose line is chosen as a victim
before all its rows are read is looked up again from the start, because the
new fill will overwrite the line. A frame start does not cancel a read.

Touches
~~~~~~~

The rank of a touch is the block row served by the refinement step that the
touch is for. After its first tag lookup a touch takes one of the following
paths.

* A line that holds the tile, valid or being filled, and whose reservation
  is of the current frame and not below the rank, is pinned at once.
* A line that holds the tile with a lower reservation, or one of another
  frame, is handed to the allocator, which pins it and raises its
  reservation to the rank of the current frame. A line reserved for the
  frame scheduled next keeps its reservation (section "Allocation and
  replacement").
* A tile that is absent is handed to the allocator, which compares its tag
  again, allocates a way by the touch victim rule, pins the line and starts
  its fill.

Once its line is pinned and valid, the touch is answered with the way of the
line and the ``err`` flag of its fill. A touch of a valid line whose
reservation it does not raise is answered 4 cycles after acceptance unless
the port answers another request in that cycle.

At most three lines of a set are pinned at any time, so a window or read miss
always finds a way that no pin holds. A touch that would pin a line of its set
that is not yet pinned waits while three lines of the set are pinned. A touch
that finds its tile in a pinned line adds its pin whatever the count.

Touches of one port keep their order per set. A touch that has not yet pinned
its line holds back every later touch of the same port and set, hits on
pinned lines included, until it has pinned its line. A waiting touch is
looked up and handed to the allocator again until it can pin. A touch never
waits for the interpolator. It waits only for a fill, for a pin of its set to
be released and for older touches of its set.

Takes
~~~~~

A take names the tile and the way from a touch answer of the same port. The
port releases one pin of the line when the take is accepted and reads the
eight rows of that line with no tag lookup, in assembly like a valid read.
A take of a line whose pins were dropped at a frame start, and whose line is
then chosen as a victim before all its rows are read, is looked up again as
a read. A take is never answered with another tile's rows.

Pins and credits
~~~~~~~~~~~~~~~~

Every line counts its pins exactly, from 0 to 7, and at most three lines of a
set are pinned. A pinned line is never chosen as a victim by any request.
The requester holds at most 128 pins per port (``TilePinCredit``), counted from
the issue of a touch until the issue of its take, and never more than 7 pins
of one port on one tile. The two ports never touch the same tile, because
port 0 names tiles of A and port 1 tiles of B. A take for a line with no pin,
or a touch that would raise a count above 7, is a requester error, flagged
by an assertion.

A frame start of the motion path (``motion_start_i``, a frame start or the
replay of a frame after an output reset) drops every unanswered touch and
every pin of both ports without an answer, a touch accepted in the same cycle
included. An answer shown in that cycle stands. The requester forgets its
touches and pins at the same event and issues no take for a touch issued
before it. Reads and takes accepted before it, or in the same cycle, are still
answered.

Tile assembly
~~~~~~~~~~~~~

A port keeps up to 6 tiles in assembly. In every cycle each tile in assembly
reads every missing row whose bank is free (section "Data bank
arbitration"), the oldest tile first, so a tile whose banks no window reads
is complete in one cycle and a tile held up by a window does not hold up the
tiles behind it. A complete tile is answered in the first cycle in which the
port's answer is free, the oldest first, and a touch answer waits behind
complete tiles. Among valid reads and takes waiting for a free assembly
place, one whose side and column parity no window is about to read is placed
first. The interpolator's window ports have priority at the data banks, and a
tile port never waits for all eight banks to be free at once.

Unit interface for the tile ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Besides the request and answer buses, the cache takes the signals in the
following table from the motion path.

====================  ====  ======================================================
Signal                Dir   Description
====================  ====  ======================================================
``motion_start_i``    in    Frame start or replay of the motion path, one cycle
``refine_busy_i``     in    The refinement works on the frame being shown, from a
                            frame start at which it starts refining until it has
                            left the last block row. Low in copy frames and after
                            a reset
====================  ====  ======================================================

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

An allocator takes one request per cycle, a miss of a window or tile port
(reads and touches) before a prefetch, and the ports with misses in turn. A
waiting request of the walk of the next frame is offered again in every cycle
in which no miss is offered, ahead of any new prefetch. Each line records the
block row and the frame for which it was last requested (its reservation).
The current row is ``consume_row`` of the interpolator, taken as 0 from a
frame start until ``consume_row`` reads 0. Frames are told apart modulo 4.

Every request compares its tag again in the cycle in which the allocator
decides on it, after any earlier decision on the same set, so a tile that
another request allocated or filled while this one waited is found there and
is never allocated twice. A pinned line and a line that is being filled are
never chosen. The other lines of a set fall into the classes of the
following table, where the rank is that of the touch being decided. A request
takes its victim from the class with the lowest number in its column that
holds a line, and never from a class marked never. A miss and a prefetch have
no rank, so for them Past rank and Later form one class, the lines reserved
for a row after the current row.

===========  ====================================================  ====  =====  ========
Class        Line                                                  Miss  Touch  Prefetch
===========  ====================================================  ====  =====  ========
Empty        Not valid                                             1     1      1
Consumed     Reserved for a row below the current row, or in a     2     2      2
             frame other than the one shown and the one whose
             walk is open
Past rank    Reserved for a row after the current row and after    3     3      never
             the rank, or for the frame whose walk is open
Later        Reserved for a row after the current row, up to the   3     4      never
             rank
Current      Reserved for the current row                          4     4      never
===========  ====================================================  ====  =====  ========

Within a class the search starts at a way that advances with every allocation.
Class 4 of a touch is the exception, and from it a touch takes the oldest
line, which is the line reserved for the lowest row, because the reservation
of a line is only ever raised while it holds its tile. Rows are compared by
their distance after the current row modulo 16, so the line taken is the
oldest whenever the rank is less than 16 rows after the current row. Of lines
reserved for the same row, the one in the lowest way is taken. A touch
therefore takes a line that the interpolator has yet to read only when no
unpinned line of another class is left, and the interpolator then misses on
it.

A line of the walk of the next frame is reserved for a row of a frame that
is shown after every row of the current one, so a touch takes it before the
lines that the interpolator reads in the current frame. The walk opens only
after the refinement has left the last block row, so only touches issued
before that meet such a line, and a tile lost this way is fetched again by a
miss or touch of the next frame.

A miss whose set has every way pinned or being filled takes no way and is
handed over again by its port. A touch takes no way, and pins no unpinned
line that holds its tile, while three lines of its set are pinned. It is then
handed over again. A touch whose tag compare falls in the cycle in which the
allocator decides on the same set pins nothing and looks its tile up again,
so the allocator never claims a line that a compare pins in the same cycle. A prefetch of the frame being shown
that finds no empty or consumed way is dropped, and so is such a prefetch
when 4 or fewer fill tags are free, so prefetches never hold up a miss. A
prefetch of the walk of the next frame that finds no way, or too few fill
tags, waits in the allocator instead and is offered again. While it waits the
prefetcher sends nothing else.

A request for a tile that is present or being filled does not allocate. A
miss or a prefetch raises the reservation of that line to its own row, and a
touch raises it to its rank in the current frame and pins the line. A request
of the frame being shown leaves the reservation of a line of the frame
scheduled next as it is, while the walk of that frame is open.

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
which covers the bilinear neighbour and the 8-pixel windows. When the frame is
refined (it has B, is not a copy and k is not 0), each footprint is widened to
the bounding box of itself and the reach of the refinement's windows for the
block, over both lane groups of the block row. With C the doubled coarse
vector, ``f(u) = (k * u) >>> 4`` and ``g(u) = u - f(u)``, the reach is given in
the following table.

=====  ==========================================  ==========================================
Frame  Columns                                     Lines
=====  ==========================================  ==========================================
A      ``8b - f(Cx + 8) - 3`` to                   ``8r - f(Cy + 8) - 2`` to
       ``8b + 10 - f(Cx - 8)``                     ``8r + 9 - f(Cy - 8)``
B      ``8b + g(Cx - 8) - 3`` to                   ``8r + g(Cy - 8) - 2`` to
       ``8b + 10 + g(Cx + 8)``                     ``8r + 9 + g(Cy + 8)``
=====  ==========================================  ==========================================

The box is clamped into the picture. It spans at most 30 columns and 28 lines,
so at most 2 tile columns by 5 tile rows, and its tiles are requested for row
r. A is requested when the frame has A. B is requested when the frame has B,
is not a copy and k is not 0. For a block whose vector is not reliable, the
co-sited tiles (d = 0) of the nearer frame (A for k up to 8, B above) are
requested as well. A tile requested among the last 16 of its frame is
skipped. The prefetcher hands the allocator at most one tile per cycle and
only when the allocator takes it, after any miss.

The first active line follows a frame start after the vertical blanking only,
which on a small raster is shorter than the fills of two block rows. Rows 0
and 1 of the frame scheduled next are therefore walked before its frame
start. This walk begins when all of the following hold:

* the walk of the current frame has requested its last block row, or the
  current frame has no A
* ``next_desc_valid`` is high
* ``refine_busy_i`` is low, so the refinement has left the last block row of
  the current frame or does not run in it (a copy frame)

It samples A, B, k and copy from ``next_desc`` when it begins and applies the
rules above to that frame. Its coarse vectors are asked for rows 0 and 1. A
next frame without A requests nothing, and a copy requests only the co-sited
tiles of A.

The tiles of the next frame are reserved for its rows 0 and 1 under the frame
number that follows the current one. From the start of this walk until the
next frame start, the allocator ranks such lines in the Past rank class, so
prefetches never take them and a miss or a touch takes them only when no
empty or consumed way is left. Its own prefetches wait for ways (section "Allocation
and replacement") and take them as the lines of the last rows are consumed
and, at the latest, at the frame start, when every line of the frame before
becomes Consumed.

The walk is for the frame that starts, so it survives that frame start when
the descriptor of the new frame names the A, B, k and copy that the walk
sampled. Its queued and waiting tiles are then kept as requests of the new
frame for rows 0 and 1. Blocks whose coarse vector the walk has not taken in
before the frame start are asked for again from the current field, and their
earlier answers are dropped. The walk then goes on where it stopped, and block row r is
walked once ``consume_row`` has reached r - 1. When the new descriptor differs,
the walk is dropped and the new frame walks from row 0.

At a frame start the prefetches of the frame that ends are dropped, queued or
waiting. When ``next_desc_valid`` falls without a frame start (the schedule is
withdrawn, for example after an output reset), the walk of the next frame is
dropped with its queued and waiting tiles, and it begins again once the
conditions above hold. Fills already issued complete normally.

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
vector component over the block row, rounded up to whole lines. Each half
holds 8 tile rows of a 3840-pixel picture and each set takes one tile per tile
row of its row parity class, so the working set fits while T(A) and T(B) are
each at most 8. A uniform pan of any vector has S = 0 and T = 3, so at
3840x2160 W is 720 of 2048 tiles.

A refined frame holds the reach of rows r and r + 1 as well. Because
``f(C + 8) - f(C - 8) = k``, the reach of one block row spans 12 + k lines of
A and 28 - k lines of B, and rows r and r + 1 together span 20 + k lines of A
and 36 - k lines of B, which contain the footprints. There

.. code-block:: text

   T(A) = floor((26 + k + S(A)) / 8) + 1
   T(B) = floor((42 - k + S(B)) / 8) + 1

The full-range pan (128, 64) at k = 8 is uniform, so S = 0 and T = 5 for both
frames, and at 3840x2160 W is 120 * 10 = 1200 of 2048 tiles, with at most 3
tiles of one frame in a set. At k = 1 or k = 15 one frame has T = 6 and the
other T = 4, which also gives 1200 tiles. The working set fits while T(A) and
T(B) are each at most 8, that is while S(A) is at most 37 - k lines and S(B)
at most 21 + k lines.

Requests meeting on one line or set
-----------------------------------

The outcome where requests meet is given in the following table.

=======================================================  ============================================
Case                                                     Outcome
=======================================================  ============================================
Two ports, or a port and the prefetcher, miss the same   One fill. Every request waits for it.
tile
Requests to a line being filled                          Wait until the line is valid
Two allocations in one set in consecutive cycles         Taken in turn. The second is decided one
                                                         cycle later and sees the first
A window hits a line chosen as victim in the same cycle  The window reads the old tile, which stays
                                                         intact until the new fill writes it
Fill lands in the cycle a window compares its tags       The window sees the line pending and
                                                         compares again
Fill lands in the set in the cycle a tile compares       The tile looks up its tag again
A tile's line is chosen as victim before its rows are    The tile looks up its tag again
read
Invalidation while fills of other buffers land           Independent
A touch and a window or read miss of the same tile       One fill. The touch pins the line and is
                                                         answered when it lands
A touch and a prefetch of the same tile                  One fill. The touch pins the line and
                                                         raises its reservation to its rank
A touch in a set full of lines the interpolator has yet  The touch takes the unpinned line reserved
to read                                                  for the lowest row, and the interpolator
                                                         refetches the tile when it reads it
A touch in a set that holds lines of rows after its      The touch takes a line of a row after its
rank and lines the interpolator has yet to read          rank
A touch in a set that holds a line of the walk of the    The touch takes the line of the walk before
next frame                                               any line of the current row or of a row up
                                                         to its rank
A touch that would pin a fourth line of its set          The touch waits and is handed over again
                                                         until a take releases a line of the set
A touch behind an older unpinned touch of the same set   The later touch waits until the older one
                                                         has pinned its line, even if its own tile
                                                         is in a pinned line
A waiting walk request and a touch of the same tile      One fill. Whichever the allocator decides
                                                         on first allocates, and the other finds
                                                         the line on its own compare
A waiting walk request and a touch of the same set       The touch is decided first (misses before
                                                         prefetches) and may take a way that the
                                                         walk then does not get
A read response error on a touched tile                  The touch is answered with ``err`` set, the
                                                         line stays pinned and bad, and its take is
                                                         answered with ``err`` set
A take whose line was unpinned at a frame start and is   The take looks its tile up again as a read
then chosen as a victim
A frame start with touches waiting or in flight          Unanswered touches are dropped and every pin
                                                         is released. Their fills land, and the lines
                                                         become valid and unpinned. Reads and takes
                                                         are answered
``CTRL.STOP`` with touches waiting or in flight          Nothing is dropped. Touches of valid lines
                                                         are answered and takes go on, and touches
                                                         waiting for a fill wait until its read is
                                                         granted and lands
A core reset with touches waiting or in flight           Every line, pin, touch and take is dropped
                                                         without an answer (section "Cache reset")
An output reset with touches waiting or in flight        The replay raises ``motion_start_i``, which
                                                         drops touches and pins as a frame start
                                                         does. A withdrawn schedule drops the walk
                                                         of the next frame
=======================================================  ============================================

Waits and progress
------------------

Every wait in the cache is listed in the following table with the event that
ends it.

=============================  ==============================================  ==================================
Requester                      Waits for                                       Ended by
=============================  ==============================================  ==================================
Window request                 Its tiles to be valid                           Fills landing
Window or read miss            A way, while every way of the set is pinned     A fill landing
                               or being filled (at most three are pinned)
Touch                          A fill, a line while three lines of its set     A fill landing, a take, the older
                               are pinned, and older touches of its set        touch pinning its line
Read or take in assembly       Free row banks                                  Windows moving on, fill writes
                                                                               (at most 16 cycles)
Fill row write                 Its bank, at most 16 cycles                     Forced write
Walk of the next frame         An empty or consumed way and a fifth free       Rows consumed, the frame start, a
                               fill tag                                        fill completing
Invalidation                   Fills of the buffer, tile requests of the       Fills landing, the tile requests
                               buffer and requests of the buffer waiting in    being answered or dropped, the
                               the allocator or prefetcher                     requests being placed or dropped
=============================  ==============================================  ==================================

No wait can deadlock, because every chain of waits ends at an event that
needs no further wait:

1. A fill lands within a bounded time of its read data, because its row
   writes wait at most 16 cycles each. A memory read is always answered.
2. A take releases its pin when it is accepted, and its row reads wait only
   for window reads, which end as the windows move on or stop.
3. A window or read miss never waits for a pin, because at most three lines
   of a set are pinned. It waits only for fills, so by 1 it always gets a way.
   The interpolator therefore never waits on the refinement through the
   cache, whatever holds the refinement's output.
4. A touch waits only for fills, for pins of its set and for older touches of
   its set. It never waits for a line of the interpolator, because it takes
   the oldest unpinned line of the Later or Current class when no other is
   free. Because touches
   of a set pin in order, the pins that the oldest waiting touch of a set
   waits for belong to touches of its own step or of earlier steps, which the
   window fill takes without waiting for that touch (the requester rules
   below).
5. The walk of the next frame waits for lines to be consumed, which the
   interpolator does without it, and at the latest for the frame start.
6. An invalidation waits for fills, for tile requests and for requests
   that are placed or dropped at a frame start. Of the tile requests,
   touches are dropped at a frame start, and reads and takes wait only for
   fills.

Item 4 rests on the following rules of the requester: it issues touches in
step order, it issues takes no later than step order, and the window fill
takes each answered touch of the step being filled without waiting for the
other touches of that step.

The case in which the interpolator's last line of a block row waits for the
refinement's first lines of the next one (the 3x3 median and the divergence
need them) is covered by items 3 and 4. The refinement's touches for the next
block row may find their sets full of lines of the current row that the
interpolator has yet to read. They take those lines instead of waiting, so
the refinement reaches the lines that the interpolator waits for, and the
interpolator refetches whatever it lost.

Fill read errors
----------------

A fill with a SLVERR or DECERR response on any beat is written like any other
and its line is marked bad. Windows touching a bad line, and reads, touches
and takes of one, are answered with ``err`` set. The line stays bad until it is replaced or invalidated, and a
later fill of the tile is judged on its own responses.

Invalidation
------------

The sequencer asks for the invalidation of a buffer with ``inval_valid`` and
``inval_buf``, held until ``inval_ready``. The cache first waits until no
fill of that buffer is outstanding, no tile request of it is open and no
request for it waits in the allocator or in the prefetcher's queue. A tile
read accepted before a frame start is still answered after it, and while the
memory holds every fill tag it waits for one, so the invalidation waits with
it. The cache then holds the allocator and reads every set of every tag
bank once, clearing each line of the buffer. ``inval_ready`` is high for one
cycle when the sweep is complete, 68 cycles after the first cycle of the
request when no fill or tile request of the buffer is outstanding. Window and
tile hits go on during the sweep, and misses wait for it. Lines of other
buffers are untouched. A buffer is invalidated only on its way to
FREE, never when a frame drops its reference, so consecutive frames of one
pair keep their lines.

Cache counters
--------------

The cache drives the counters in the following table. The window and tile
counters may step by one per port in a cycle, the others by one.

==================  ========================================================================
Counter             Steps on
==================  ========================================================================
TILE_HIT            A read or touch whose first tag compare finds its tile valid. Takes are
                    not counted
TILE_MISS           A read or touch whose first tag compare finds its tile absent or being
                    filled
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

A core reset makes every line invalid and unpinned and drops every window
and tile request, fill, prefetch and invalidation in progress. Read data of fills issued before the reset must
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
* While ``rescue_first_i`` is high, a cache read is granted only while the
  cache has fewer than 4 reads outstanding. Cache reads granted before the
  level rose stay outstanding.
* A client at its limit, the cache held in this way, or any client while 32
  reads are outstanding, waits with ``rd_req_ready_o`` low.

``rescue_first_i`` comes from the rescue reader, which holds it high while a
read of the first band of its frame waits or is outstanding (section "Rescue
reads"). The port uses the level in the cycle in which it is seen.

The port registers ``MEM_QOS`` and ``MEM_LIMIT`` on entry, so a new QoS value
or limit is applied from the second cycle after its register write completes,
without waiting for a frame start. A client above a lowered limit waits until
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
Cache reads while ``rescue_first_i`` is high          The cache waits at 4 reads outstanding,
                                                     whatever its QoS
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

``CTRL.STOP`` brings the memory traffic to rest, for example before a core
reset that must leave the interconnect running. While it is set no client
starts new work, and the work that the port has already accepted drains. A
read request is accepted in the cycle of its grant. A write request and a
write data beat are accepted at their handshakes (``wr_req_ready``,
``wr_data_ready``). The port takes write requests and data beats whenever its
queues have space, whether ``CTRL.STOP`` is set or not.

Each client stops at the point given in the following table.

=====================  ==========================================================
Client                 Behaviour while ``CTRL.STOP`` is set
=====================  ==========================================================
Cache, rescue reader,  The port grants no read, so ``rd_req_ready`` stays low and
coarse reads           the request waits at its client.
Coarse writes          The estimator begins no field row burst. A row burst that
                       has begun hands its request and every data beat to the
                       port.
Capture                No new frame is taken. ``CTRL.STOP`` travels with
                       ``CTRL.ENABLE`` to the input domain, and a start of frame
                       that finds it there is ignored as with ``CTRL.ENABLE``
                       clear. A frame taken before is captured to its end and
                       every burst of it is written, unless it is discarded.
=====================  ==========================================================

Accepted work runs on as without ``CTRL.STOP``. An AR or AW already presented
stays until its handshake, every write burst whose request and data beats are
all in the port is arbitrated and issued on AW and W, and R and B responses
are accepted and delivered.

``STATUS.IDLE`` is high in a cycle in which all of the following hold, and
low otherwise. The rule does not depend on ``CTRL.STOP``.

* No read is outstanding.
* No write request or data beat is queued in the port, and no AW or W is
  presented.
* No write awaits its B response, and no response is being delivered to a
  client.
* Capture holds no frame that can still write. A taken frame can write from
  the core cycle after its start of frame is read from the capture FIFO until
  its last beat has passed the band and quarter-line buffers and every burst it
  requested has had its response. A frame that is discarded (section
  "Discards") can write only until every burst it requested before the
  discard has had its response, even while the rest of it is still arriving.
  A start of frame that is not taken does not lower IDLE.

The capture condition reaches IDLE one core cycle late. After ``CTRL.STOP``
is set, IDLE rises once the accepted work and the frame being captured, if
any, have been written and answered, and it stays high until ``CTRL.STOP`` is
cleared. IDLE can rise while a discarded frame is still arriving, for
example after a quarter line buffer overflow because the memory did not
accept the writes within the time given in section "Frame memory writes".
The one exception to a steady IDLE is a start of frame that the input domain
accepts before ``CTRL.STOP`` has reached it. Its frame is taken and lowers
IDLE again until it has been written.
``CTRL.STOP`` reaches the input domain, and such a start of frame lowers IDLE,
within 16 ``clk_in_i`` cycles plus 24 core cycles after the write that sets
the bit. Software that waits for IDLE before a core reset therefore takes a
value read after this time as final.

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
address above ``0x2B8``. Bits that the map does not list read as zero and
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

Only a frame start that the core does not ignore makes the copy (section
"Output frame start"). A value written after ``CTRL.ENABLE`` is set and before
the first such frame start, which is the second frame start of a raster that
was stopped, therefore becomes active at S(0).

``PIC_SIZE`` and the four layout registers follow the copy as well, and
section "Layout and size changes" gives when the units take them.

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
0x008    STATUS           RO    [0] IDLE, [1] RUNNING, the active CTRL.ENABLE       0x1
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
0x040    SEQ_LATENCY      S     [31:0] CYCLES, L in core cycles                     0
0x044    SEQ_CTRL         S     [1:0] STEP, 0 to 3 for 1/2, 1/4, 1/8, 1/16          3
0x048    CUT_THRESH       S     [31:0] scene-cut threshold                          0xFFFFFFFF
0x050    H_TOTAL          S     [12:0] pixels per line, multiple of 4               4400
0x054    H_SYNC           S     [12:0] START, [28:16] END                           4016, 4104
0x058    V_TOTAL          S     [11:0] lines per frame                              2250
0x05C    V_SYNC           S     [11:0] START, [27:16] END                           8, 18
0x060    SYNC_POL         S     [0] HSYNC high, [1] VSYNC high                      0x3
0x064    SERVO_CTRL       S     [0] ENABLE, [1] VRR, [7:4] N, [11:8] M,             0
                                [14:12] BOOST, [23:16] TRIM
0x068    SERVO_GAIN       S     [15:0] KP, [31:16] KI                               0
0x06C    SERVO_OFFSET     S     [31:0] CYCLES, offset in core cycles, signed        0
0x070    RESCUE           S     [2:0] MARK, rescue read lead in output lines        2
0x074    LOCK_THRESH      S     [15:0] LOCK, [31:16] UNLOCK, core cycles            0
0x078    VRR_LIMITS       S     [11:0] V_MIN, [27:16] V_MAX, lines                  0
0x080    MEM_QOS          RW    [3:0] capture, [7:4] cache, [11:8] rescue,          0x44E8F
                                [15:12] coarse read, [19:16] coarse write
0x084    MEM_LIMIT        RW    [5:0] cache, [13:8] rescue, [21:16] coarse          0x041014
0x088    SEARCH           S     [7:0] X, [22:16] Y, full-resolution pixels          0x400080
0x08C    COARSE_CTRL      S     [11:0] THRESH, [23:16] PENALTY                      0xFFF
0x090    COARSE_SEED      S     [31:0] VALUE, seed of the random updates            1
0x094    REFINE_CTRL      S     [6:0] K, [8] CENTER                                 0
0x098    OCC_CTRL         S     [12:0] BME, [26:16] DIV                             0x1FFF
0x09C    FADE_CTRL        S     [12:0] BME, [19:16] SHIFT, [28:24] UNRELIABLE       0x1FFF
0x0A0    CAD_CTRL         S     [3:0] LOCK_PERIODS                                  4
0x0A4    CAD_THRESH       S     [31:0] VALUE, highest difference of a repeat        0
0x0A8    COARSE_PENALTY   S     [7:0] SPATIAL, [15:8] TEMPORAL, [23:16] ZERO,       0x00C01804
                                [31:24] GLOBAL
0x0C0    GLOBAL_VEC       RO    [8:0] X, [23:16] Y, signed, full-resolution pixels  0
0x0C4    CAD_STATUS       RO    [1:0] CADENCE, [4] LOCKED, [11:8] POSITION          0
0x0C8    LOCK_STATUS      RO    [0] LOCKED                                          0
0x0CC    LOCK_ERROR       RO    [31:0] CYCLES, last servo error, signed             0
0x0D0    FRAME_UNREL      RO    [31:0] COUNT, unreliable blocks                     0
0x0D4    FRAME_PREV       RO    [31:0] COUNT, previous-only pixels                  0
0x0D8    FRAME_NEXT       RO    [31:0] COUNT, next-only pixels                      0
0x0DC    FRAME_FADE       RO    [31:0] COUNT, faded pixels                          0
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

The register block stores every shadowed field as written and delivers it to
its unit. Limits, such as those of ``SEARCH``, are applied by the unit that
uses the field. ``SEARCH`` resets to the full range of 128 and 64 pixels,
``COARSE_CTRL``, ``OCC_CTRL`` and ``FADE_CTRL`` reset to values that mark
every block reliable and no pixel occluded or faded, and ``CAD_CTRL`` resets
to four cadence periods. ``GLOBAL_VEC`` holds each component as a two's
complement field without sign extension.

``FRAME_UNREL``, ``FRAME_PREV``, ``FRAME_NEXT`` and ``FRAME_FADE`` count the
events ``COARSE_UNRELIABLE``, ``OCC_PREV``, ``OCC_NEXT`` and ``FADE`` over
one output frame period. A period begins in the core cycle in which a frame
start reaches the units and ends in the cycle before the next one, which is
the cycle of the shadow copy. The four registers are loaded at the end of
that cycle, also when ``CTRL.HOLD`` holds the copy back, and keep their
values until the end of the next period. A frame start that the core ignores
does not end a period. The registers read zero after a core reset and are
not cleared by ``STAT_CLEAR``.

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
4    WRESP_ERR         an ``IN_DROP_WRESP`` or ``COARSE_WRESP_ERR`` event
5    RRESP_ERR         a ``CACHE_RRESP_ERR``, ``RESCUE_RRESP_ERR``,
                       ``COARSE_RRESP_ERR`` or ``REFINE_RRESP_ERR`` event
6    UNDERFLOW         an ``UNDERFLOW`` event
7    HARD_UNDERFLOW    a ``HARD_UNDERFLOW`` event
8    SOURCE_LATE       a ``SOURCE_LATE`` event
9    ESTIMATOR_LATE    an ``ESTIMATOR_LATE`` event
10   IDLE              ``STATUS.IDLE`` and ``CTRL.STOP`` both set, when
                       they were not both set in the cycle before
11   CADENCE           a ``CADENCE_LOCK`` or ``CADENCE_RELEASE`` event
12   LOCK              a ``SERVO_LOCK``, ``SERVO_UNLOCK`` or ``INPUT_LOSS``
                       event
===  ================  ==================================================

Setting ``CTRL.STOP`` while the block is idle therefore raises ``IDLE`` as
well. A bit that is raised in the cycle of a write that clears it stays set.
``irq_o`` leaves a register and changes in the same cycle as
``IRQ_STATUS``.

A counter adds the events of every core cycle, and a unit adds at most 7 to
one counter in a cycle. Writing 1 to bit 0 of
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
29     COARSE_RRESP_ERR      Quarter-line reads of the coarse estimator with a
                             read response error
30     COARSE_WRESP_ERR      Fields with a write response error, once per field
31     COARSE_FIELD          Final fields whose last write response arrived
                             without error
32     COARSE_UNRELIABLE     Unreliable blocks of every final field
33     REFINE_RRESP_ERR      Reads of the refinement with a read response error
34     OCC_PREV              Pixels fetched from the previous frame only
35     OCC_NEXT              Pixels fetched from the next frame only
36     FADE                  Pixels with a fade above zero
37     CADENCE_LOCK          Locks of the cadence detector
38     CADENCE_RELEASE       Releases of the cadence detector
39     CADENCE_REPEAT        Repeated copies discarded by the cadence detector
40     SERVO_LOCK            Servo lock declared
41     SERVO_UNLOCK          Servo lock lost, for any reason
42     INPUT_LOSS            Input lost while the servo or variable refresh ran
43     VRR_INSERT            Frames commanded at V_MAX between two sources
44     TILE_HIT              Tile port requests whose tile was valid when first looked up
45     TILE_MISS             Tile port requests whose tile was absent or being filled
46     REFINE_WAIT           Cycles the refinement had a step to search and output
                             room but waited for its windows
=====  ====================  =====================================================

Register header
---------------

The C header ``sw/frc_regs.h`` describes the map for software with the
macros in the following table. A unit test checks every value in it against
the tables of this specification and against the RTL.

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
``FRC_CADENCE_<name>``                   Code of ``CAD_STATUS.CADENCE``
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
                       holds the word until the next transfer. The raster's
                       line start is one such transfer, whose data bits mark
                       the frame start and the first frame start after the
                       raster starts.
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
or asynchronous FIFO flushes both halves of the crossing. The half in the
domain that is reset enters reset at once. The other half learns of the reset
through a two-flop synchronizer and enters reset on the third rising edge of
its own clock after the reset asserts, so every output it drives into its own
domain changes only on an edge of that domain's clock. Until then it runs on,
and what was already in flight towards it can still arrive. The reset is held
inside the crossing until the other half has been seen in reset, so a reset of
any length flushes both halves. The state that crosses between the halves
(pointers, toggles, request, acknowledge and the word in flight) is cleared
only while the other half is in reset, so no half sees it jump.

Each half stays idle until both resets have been released and both halves
have been in reset together. It takes transfers again within seven cycles of
each clock after the later release. A half whose clock is stopped enters and
leaves reset only once that clock runs again, and the other half waits for it
in reset. For example, a core reset while ``clk_in_i`` is stopped between
frames holds the core half of the setup crossing in reset until ``clk_in_i``
runs. The effect of a reset on each crossing is
given in the following table.

=====================  ==========================================================
Crossing               Effect of a reset
=====================  ==========================================================
Level synchronizer     A destination reset returns both flops to their reset
                       value. A source reset reaches the destination only as a
                       change of the level, two edges later.
Pulse synchronizer     A pulse in flight arrives if it reaches the destination
                       before that half enters reset, and is lost otherwise. The
                       reset produces no pulse. ``busy`` is high while the
                       source half is in reset, and a pulse given then is
                       dropped without error.
Request/acknowledge    A word in flight arrives if it reaches the destination
                       before that half enters reset, and is lost otherwise. The
                       reset produces no transfer. The source is not ready while
                       its half is in reset, and the destination word returns
                       to zero when its half enters reset.
Asynchronous FIFO      Entries written before a write reset can be read until
                       the read half enters reset. Every other entry is lost,
                       and both pointers return to zero. The write side is not
                       ready and reports a level of zero, and the read side has
                       no valid entry, while its half is in reset, so the reset
                       creates no entry.
=====================  ==========================================================

A word offered to a crossing in the first cycle after a reset ends waits
until the crossing is live again and is then transferred normally.

Resets
======



Each domain has its own asynchronous active-low reset, released through a
synchronizer. Every crossing between domains flushes both of its halves when
either side is reset, the far half on an edge of its own clock, and stays idle
until both are out of reset, so a reset of one domain creates no event, FIFO
entry or pulse in another. The following table gives the effect of each reset
alone.

=============  ==============================================================
Reset          Effect
=============  ==============================================================
rst_in_ni      TREADY is low. The frame being captured is discarded as a
               format error and capture resumes at the first start of frame
               after the reset ends.
rst_core_ni    Every register, buffer, count and frame in flight is cleared.
               PREADY is low, and TREADY falls when the setup crossing's
               input half enters reset. The AXI4 interface resets with it,
               so no transaction survives. The raster keeps its timing and
               its configuration. It shows the words already in the word
               FIFO until the FIFO's output half enters reset, and black
               after that. After the reset the
               block is disabled, and the raster keeps the configuration it
               had until software sets ``CTRL.ENABLE`` again. The new
               configuration then takes effect at the next frame start of the
               raster. The servo and variable refresh restart and
               send no release, so the raster runs at the vertical total of
               its configuration.
rst_out_ni     The raster stops at once and creates no frame start. DE, HSYNC,
               VSYNC and the data are low, whatever the programmed polarity,
               until the raster starts again. The word FIFO and the crossings
               of the output domain are flushed, so words in flight are lost.
               After the reset the core sends the active raster configuration
               again if ``CTRL.ENABLE`` is set, and the raster starts from it at
               ``h = 0``, ``v = 0``. The first frame start after this start is
               ignored, and the core begins its next output frame at the
               second. The release crossing is flushed, and the
               servo and variable refresh restart without ``INPUT_LOSS``.
               The interpolator replays the frame it holds from its first
               word for the raster frame that starts the restart (section
               "Frame retirement"). The sequencer
               schedules the next frame again from the ignored frame start
               (section "Restart after an output reset").
=============  ==============================================================

For a core reset that must leave the interconnect running, software sets
``CTRL.STOP`` and waits for ``STATUS.IDLE`` as described in section "Stop and
idle". No AXI transaction is then outstanding, and none starts before the
reset.

Derived resets
--------------

Some flops are reset by more than one domain reset. Such a reset is formed
as the halves of a crossing are (section "Reset of one domain"). It takes hold
at once for the reset of its own domain and on an edge of its clock for the
other, and it is released on an edge of its clock once both resets have ended
and the other side has been seen in reset. The derived resets are
listed in the following table.

=========================  ===========  ======================  ==============================
Reset                      Clock        Formed from             Flops reset
=========================  ===========  ======================  ==============================
Source half of a crossing  source       both resets of the      Every flop of the half, its
                                        crossing                synchronizers included, but
                                                                the state that crosses to the
                                                                other half
Destination half of a      destination  both resets of the      Every flop of the half, its
crossing                                crossing                synchronizers included, but
                                                                the state that crosses to the
                                                                other half
Output link                clk_core     rst_core_ni and         Raster configuration sent,
                                        rst_out_ni              frame release, line period
                                                                window, line count and active
                                                                levels of the frame timer, lock
                                                                servo and variable refresh
=========================  ===========  ======================  ==============================

The crossings with two resets are the picture setup to the input domain and
the capture FIFO in capture, and the line starts with their frame flags, the
raster configuration, the frame release and the word FIFO in the output unit.

The timebase, ``P64`` and the stages of a frame start already taken are
reset by ``rst_core_ni`` alone, so a frame start taken before an output reset
is still applied. A frame start that arrives while the output link is in
reset is dropped, as a crossing drops a word in flight, because the line start
crossing may follow the reset a cycle after the link.

The interpolator learns of an output reset from the word FIFO. Its write side
reports a live level in clk_core, which is low while the write half is in
reset and in the first cycle after its release. A fall of this level while a
frame is in progress makes the interpolator replay the frame (section "Frame
retirement"). The interpolator takes the fall four core cycles late, so a
frame start that was taken before the reset reaches it first, in the order
in which the raster sent them.

Capture learns of an input reset in the same way from the read side of the
capture FIFO, whose live level falls on the core edge at which the read half
enters reset. No entry is read from then until the FIFO is live again, so
every entry handed out before the reset is processed before the open frame is
discarded.

