=========================
Bingol-FRC Design Review
=========================

.. sectnum::

Findings
========

The block plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second reading of the plan added the cases
marked R2. Each row gives the failing case, its severity, the change made,
the test or run that covers it and the state of that test on this release.
A test named in ``dv/known_failures.txt`` is listed, which means that it fails
and is among the README's known issues. Pass means that no test of the row is
listed, so ``make test`` and ``make formal`` require them to pass.
``make lock``, ``make throughput`` and ``make synth`` run outside CI, and a
row that rests on one of them says so when that target was not run in this
release.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 32 8 24 20 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - DR-01
     - Full-range pan (128, 64) at phase 1/2 on a 3840 line needs about 1,200
       to 1,440 tiles for the refined, prefetched and interpolated block rows.
       A 1,024-tile cache evicts tiles between uses and roughly triples the A
       and B stream.
     - High
     - Cache of 4 ways x 512 sets (2,048 tiles). The working-set formula is in
       the specification.
     - ``unit_cache`` (pan4k, hit rate and refetches at unit level), and the
       fills, refetches and hit rate of a full-range pan at 3840x128 in
       ``top_throughput`` (``make throughput``) and its short version
       ``top_throughput_short`` (``make test``). ``top_throughput_short``
       misses the interpolator's rate target.
     - ``top_throughput_short`` listed, ``top_throughput`` listed and not run
       in this release, ``unit_cache`` passes
   * - DR-02
     - Prefetch reservations for row r+1 fill every way of a set while row r
       still misses. The demand miss waits for row r to finish, which it
       cannot.
     - High
     - A demand miss of the current row may take a way reserved for a later
       row, never the reverse. Allocation prefers lines of consumed rows.
     - ``unit_cache`` (dr02_valid, dr02_pending, dr02_current), and the
       progress properties of the ``cache_alloc`` proof, which is bounded at
       depth 4.
     - Pass
   * - DR-03
     - With the bank taken from the row index alone, the A and B footprints of
       a four-pixel group hit the same banks in static and horizontal pans, and
       the interpolator falls to about 2 pixels per clock.
     - High
     - Bank from row index, tile-column parity and the buffer's bank bit.
     - ``unit_cache`` (perf4k, pan4k), ``unit_refine`` (perf_pan4k) and
       ``top_throughput`` (``make throughput``), which missed its rate target
       on earlier RTL.
     - ``top_throughput`` listed and not run in this release, unit tests pass
   * - DR-04
     - The DRAM budget averaged copy frames in, and fetching co-sited pixels for
       every frame needed 13.3 GB/s against a 12.8 GB/s port.
     - High
     - Co-sited pixels are fetched only by the rescue path. The budget is per
       interpolated frame.
     - Beat counters in ``unit_memport``, and the per-client beats of
       ``top_throughput`` (``make throughput``) and ``top_throughput_short``
       scaled to a 4K frame. Those of ``top_throughput_short`` are above the
       7.3 GB/s budget. The 24 to 120 and 3:2 film cases do not report the
       traffic per stream.
     - ``top_throughput_short`` listed, ``top_throughput`` listed and not run
       in this release, ``unit_memport`` passes
   * - DR-05
     - The refinement's left-neighbour loop adds to about 12 ns against four
       cycles.
     - High
     - Register windows, per-block floor table, weights beside the SAD, flat
       all-pairs compare.
     - The stage split is in the specification and ``unit_refine`` checks the
       loop bit for bit. The full-size television build of ``make synth`` met
       400 MHz at the slow corner before placement on the RTL before the touch
       change of the refinement and the cache, and it was not run again on
       this release. Its worst clk_core path is in the loop, from the
       registered window select through the patch cut and the sample
       differences to stage 3, at +194.9 ps. The left-neighbour recurrence is
       not among the 20 worst endpoints.
     - ``unit_refine`` passes, ``make synth`` not run in this release
   * - DR-06
     - A core-only reset in mid-burst leaves the interconnect with half a write
       burst and outstanding reads that land in reused IDs.
     - High
     - rst_core_ni is the AXI ARESETn, and a stop bit with an idle status lets
       software quiesce first.
     - ``unit_memport``, ``top_reset_core`` (core reset alone with DRAM
       traffic in flight), ``top_motion_reset_core`` (core reset with coarse
       reads in flight), ``top_stop_idle`` and ``top_quiesce``.
     - Pass
   * - DR-07
     - A one-sided reset of a crossing leaves a shifted output FIFO, a false
       start of frame or a false output frame start.
     - High
     - Every crossing flushes both halves until both sides are out of reset,
       the far half entering reset on an edge of its own clock. The raster
       realigns at a frame boundary.
     - ``unit_common`` (the far half of each crossing holds its outputs
       until its own clock's edge), ``unit_output``, ``unit_interp``
       (replay, lost_counting, lost_after_start, lost_disabled),
       ``top_reset_in``, ``top_reset_core`` and ``top_reset_out``.
     - Pass
   * - DR-08
     - Underflow fallback depended on a pre-fill through the cache, so an error
       on the same path left a stale line in the slot.
     - High
     - Six tagged line slots with per-group state and a rescue reader straight
       from DRAM. A group with no data is black and counted.
     - ``unit_interp`` (lead_ok, lead_over, rescue_stall). The rescue reader's
       top QoS and its limit are applied by the memory port's arbiter, whose
       QoS order, round robin and per-client limits are checked on every grant
       in ``unit_memport`` and proved in the ``memport_rd`` task of ``make
       formal``.
     - Pass
   * - DR-09
     - A late interpolator write lands in line y+4 and clears its underflow
       state.
     - Medium
     - Slots carry their line number, and writes to drained groups are dropped
       and counted.
     - ``unit_interp`` (rescue_stall checks the line six below).
     - Pass
   * - DR-10
     - A field row read overtakes its unacknowledged write and returns the old
       field.
     - Medium
     - A client that reads what it wrote waits for that page's write responses.
     - ``unit_memport``, and the DRAM model of every top-level case, which
       returns the old contents to a read that overtakes an unanswered write
       and fails the run on a coarse read that overtakes one. ``unit_coarse``
       runs against a memory model that orders reads as the memory port does.
     - Pass
   * - DR-11
     - Invalidating a buffer's lines at a reference drop also invalidates lines
       the next frame uses, including pending ones.
     - Medium
     - A buffer's lines are invalidated only when it returns to FREE.
     - ``unit_cache`` (frames), ``top_conv_60_120`` and the ``cache_fill``
       proof (every fill lands once, in the set and way recorded for its tag).
     - Pass
   * - DR-12
     - A late field in mid-pair turned a k = 10 frame into a copy of B and the
       next frame went back to 13/16.
     - Medium
     - Reuse the pair's newest complete field, or copy A before any k > 0 frame
       of the pair and B after. The displayed instant never decreases.
     - ``unit_seq_phase``, ``top_motion_late`` (slow estimator reads, all
       three outcomes checked by ``check_phase``, with the schedule, the
       fields and every output pixel matching the model) and the
       ``seq_monotonic`` proof of the displayed instant.
     - Pass
   * - DR-13
     - A 2560x1440 240 Hz input carries 885 Mpx/s, more than 594 Mpx/s at
       148.5 MHz and four pixels a clock.
     - Medium
     - The gaming build runs clk_in at 297 MHz.
     - Gaming-build ``make lint elab``, ``top_gaming_240`` and
       ``top_vrr_240``. The whole gaming build of ``make synth``, on the RTL
       before the touch change, met 297 MHz on clk_in with +1,703.2 ps of
       setup slack at the slow corner before placement.
     - ``top_gaming_240`` and ``top_vrr_240`` pass, ``make synth`` not run in
       this release
   * - R2-1
     - A late interpolator misses on a tile of a buffer that was freed when
       the frame's last group drained, refetches it, and the stale line later
       hits for a new frame in that buffer.
     - High
     - A frame retires only when its last group has drained, the next frame
       has started and no request of the frame is outstanding.
     - ``unit_interp`` (retire checks) and ``unit_seq_bufmgr``.
     - Pass
   * - R2-2
     - After a phase rounds up to B, the next T lies before B, so no listed
       frame is at or before T.
     - Medium
     - The previous A stays and the frame is a copy of it.
     - ``unit_seq_phase``, and ``unit_seq_divider``, which checks the
       divider's rounding, exact ties and full quotient against an integer
       model at every step.
     - Pass
   * - R2-3
     - A bank parity taken from the list position either collides in 3:2 film
       or changes under tiles already cached.
     - Medium
     - A bank bit per buffer, set at first scheduling opposite to its partner
       and held until the buffer is freed.
     - ``unit_seq_bufmgr`` and ``unit_cache``. The cadence detector frees
       repeated copies at hand-off and never unlists a frame from the middle
       of the list (``unit_cadence``, ``top_film_*``).
     - Pass
   * - R2-4
     - A rescue reader with four 80-byte reads outstanding delivers about 0.5
       pixels per clock against 2.6 needed, so underflows show black.
     - High
     - Several rows of a tile in one burst, and a rescue limit of 8 with 20 for
       the cache by default.
     - ``unit_interp`` (wide_stall: 3840 wide, 72 stalled lines, no black
       group with a rescue limit of 16). The limits themselves are enforced by
       the memory port, checked in ``unit_memport`` (no grant above a limit,
       limits above 32 in sum) and proved in ``memport_rd``.
     - Pass
   * - R2-5
     - A gaming panel with a 30 frames per second game needs a latency of
       about 37 ms, which at 240 frames per second spans nine source frames,
       more than eight buffers hold.
     - Medium
     - The gaming build has 16 buffers, and the specification gives the
       minimum latency and buffer count. With the ``V_MAX`` lines that
       variable refresh adds to the latency, a 30 frames per second game on
       a 48 Hz panel needs about 58 ms and 17 buffers at 240 frames per
       second, so the specification states the range of rates that 16
       buffers cover.
     - ``top_vrr_below_min`` and ``top_vrr_rule`` follow both rules.
       ``top_vrr_drop`` runs its 30 frames per second stretch with a latency
       below the minimum. All three compare interpolated pixels with the
       model.
     - Pass

Review of the refinement change
===============================

The refinement's structure, its window fills, the frame-start time and the
lock target's jitter were changed after the first units had landed. A
reviewer with only the requirements and the changed plan worked the change,
and the findings below were fixed in the plan before the RTL followed it.

.. list-table:: Findings on the refinement change
   :header-rows: 1
   :widths: 6 32 8 24 20 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - R3-1
     - A bank parity taken from a frame's list position changes under cached
       tiles when the list advances, and in 3:2 film with repeats unlisted a
       pair can take two odd positions, so the A and B footprints meet in the
       same banks.
     - High
     - A bank bit per buffer, set at first scheduling opposite to its partner
       and held until the buffer is freed, as in R2-3.
     - The tests of R2-3, and ``top_film_32``, which reports the
       interpolator's rate in 3:2 film (2.921 pixels per clock over active
       lines of 40 interpolated frames and 2.908 over the 14 whose pair skips
       source frames) with every output pixel matching the model.
     - Pass
   * - R3-2
     - A servo that measures once per conversion cycle sees the same half-line
       displacement every time under jitter that alternates frame by frame at
       24 to 60 or 50 to 75, and the integrator holds it as a standing error.
     - High
     - The servo measures every input frame with equal weight against the
       position that its accumulator expects.
     - ``unit_lock`` and ``make lock`` with the alternating pattern at 50 to
       75 and 24 to 60, and ``top_lock_extremes``. ``make lock`` met the
       target with that pattern on the servo before its input-loss count
       moved into a module of its own.
     - ``unit_lock`` and ``top_lock_extremes`` pass, ``make lock`` not run in
       this release
   * - R3-3
     - One input line of uniform jitter at 24 to 120 is 2.5 output lines
       either way. A gain that locks within 16 input frames passes too much of
       it to the output, and a gain that holds one line settles too slowly.
     - Medium
     - A gain schedule shown on a bit-true loop model against both patterns
       before the RTL followed it.
     - ``model_lock`` and ``make lock``. Both missed the one-line target at 24
       to 120 with uniform jitter after two schedules (README, known issues).
     - ``model_lock`` listed, ``make lock`` not run in this release
   * - R3-4
     - At a block boundary the left result L can lie outside the new block's
       box (C' = (0, 0), L = (-7, 0), new C = (-16, 0), box [-24, -8]). All nine
       neighbours clamp to x = -8, and fixed patch positions per nominal
       offset would read samples of no candidate.
     - Medium
     - The patch is centred on clamp(L), and a neighbour that the clamp moves
       is an exact duplicate and is masked out of the compare.
     - ``unit_refine`` (clamp_boundary_k7, clamp_boundary_k8,
       clamp_boundary_y, clamp_boundary_xy, clamp_limit_x, clamp_limit_y,
       clamp_limit_xy), each checked bit for bit against the model, with the
       case generator asserting that the situation occurs.
     - Pass
   * - R3-5
     - Whole-tile window reads with the interpolator holding bank priority
       leave too few cycles for 16 tiles of one column parity per step.
     - Medium
     - The tile port reads any free subset of a tile's eight row banks and
       assembles the tile over several cycles, and windows reuse what the
       previous step holds.
     - ``unit_cache`` (tile_pressure, tile_pressure_80), ``unit_refine``
       (perf_vary_k1 and perf_vary_k15 on a field that changes on every block,
       with their tile requests per step and window waits), and the tile hit
       rate and window waits of ``top_throughput`` (``make throughput``).
     - ``top_throughput`` listed and not run in this release, unit tests pass

Review of the throughput change
===============================

At the top level the full-range pan reached about one pixel per clock,
because the refinement's window fills met tile misses after the block-row
prefetches had been dropped in full sets. The plan added tile touches ahead of
the window fill, a walk of the next frame's first rows that survives the frame
start, and several tiles in assembly per tile port. A reviewer with only the
requirements and the changed plan worked the change, and the findings below
were fixed in the plan before the RTL followed it.

.. list-table:: Findings on the throughput change
   :header-rows: 1
   :widths: 6 32 8 24 20 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - R4-1
     - 3840x128 pan at k = 8 in the uncovered band. A set of A holds four
       lines that the interpolator has yet to read, a touch waits for a way,
       the window fill stops, the interpolator waits for refined lines, and
       the set is never freed.
     - High
     - A touch never waits on the interpolator. With no free, other-buffer,
       consumed-row or later-row line it takes the unpinned line reserved for
       the lowest row among those the interpolator has yet to read. At most
       three lines of a set are pinned, so a window miss always finds an
       unpinned way, and touches of one port keep their order per set.
     - ``unit_cache_touch`` (touch_unread, touch_later, touch_oldest,
       touch_ahead, touch_pinned), and the ``cache_alloc`` and ``cache_set``
       proofs, bounded at depth 4 and 8. The top-level pan ``top_throughput``
       ran to its end with the trace monitor on earlier RTL and missed its
       rate target.
     - ``top_throughput`` listed and not run in this release, the others
       pass
   * - R4-2
     - 24 to 120 film. A touch of frame n is parked at S(n+1), A goes FREE
       and is written by capture, and the touch then fills a line with torn
       data.
     - High
     - Touches and walks of the frame that ends, or that an output reset
       abandons, are dropped. Invalidation waits for every queued or parked
       request of its buffer.
     - ``cache_set`` (no line or fill of a buffer after its invalidation,
       bounded at depth 8), ``unit_cache_touch`` (touch_frame, touch_replay,
       touch_inval) and ``top_late_reset_out``.
     - Pass
   * - R4-3
     - A touch plus a fill read per tile is 1.6 lookups per cycle on a port
       budgeted at one.
     - Medium
     - A touch returns its way and pins the line, and the window fill reads
       it by that way with no lookup.
     - ``unit_refine`` (lookups per step and frame on the field that changes
       on every block at k = 1 and 15) and ``unit_cache_touch`` (touch_take).
     - Pass
   * - R4-4
     - Touches of row r issued during the last steps of row r - 1 take rank
       r - 1 and are refetched at every row boundary.
     - Medium
     - A touch carries the block row that its step serves, and a touch hit
       raises the line to that rank.
     - ``unit_refine`` (rank checked by the tile-port model) and the refetch
       count of ``top_throughput``.
     - ``top_throughput`` listed and not run in this release, ``unit_refine``
       passes
   * - R4-5
     - A waiting next-frame walk request and a touch of the new frame
       allocate the same tile in two ways.
     - Medium
     - Every waiting request compares its tag again in the cycle it takes a
       way.
     - ``cache_set`` proof (a tile is never valid in two ways of one set,
       bounded at depth 8) and ``unit_cache_touch`` (touch_walk).
     - Pass
   * - R4-6
     - The next-frame walk waits for the refinement to leave the last block
       row, which never happens in a copy frame.
     - Medium
     - The walk starts once the next field is complete and the refinement is
       not busy with the current frame, copy frames included.
     - ``top_walk_after_copy``, which reports the misses of the first block
       rows after each copy frame.
     - Pass
