==========================
Bingol-FRC Test Plan
==========================

.. sectnum::

Verification Environment
========================

Bingol-FRC is verified at two levels. The hardest units have testbenches of
their own under ``dv/unit``, and the whole block runs in one top-level
testbench (``dv/tb``) with a stream source, a panel model, an AXI4 DRAM model
and an APB4 driver. Expected values come from the NumPy model of the whole
pipeline in ``dv/model``, which is written from the interface specification.
After a top-level run the checkers that its case names compare the captured
frames, the descriptors, the vector fields, every output pixel, buffer
ownership and the status registers with the model bit for bit. Every RTL
assertion is on in every run.
A monitor in the testbench (``frc_tb_drain_log``) logs every group that the
drain sends co-sited or black to ``drain.log`` in the run folder.
``check_pixels`` holds each such group to the co-sited pixels of A or to black,
every other group to the model, and ``UNDERFLOW`` and ``HARD_UNDERFLOW`` to the
number of logged groups. A frame that retires without starting sends no word
and may flag nothing, so in the cases that hold reads ``check_pixels
--black-from-panel`` holds ``HARD_UNDERFLOW`` instead to the black groups that
the panel shows in the frames whose descriptor has A.

Each top-level case is a file in ``dv/tests/cases`` that names its picture,
clip, seed, plusargs and checkers. All cases of one build share one
testbench build. The television build runs by default, and a case that names
``build gaming`` runs on the gaming build.

The make targets that run the plan are listed in the following table.

.. list-table:: Make targets
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it runs
   * - ``make lint``
     - Verilator -Wall and slang on both builds
   * - ``make elab``
     - Yosys elaboration of both builds, checked for latches, combinational
       loops, undriven and multiply driven nets
   * - ``make test``
     - Unit tests, model self-tests and top-level cases of ``dv/tests.list``
   * - ``make coverage``
     - ``make test`` built with line, branch and cover-point coverage, and
       the check of section 8
   * - ``make formal``
     - The SymbiYosys proofs of section 5, each with its Verilator twin
   * - ``make mutants``
     - The one-line faults of ``dv/mutants/mutants.tsv``, each on a copy of
       the RTL against its named test
   * - ``make lock``, ``make quality``, ``make throughput``
     - The long measurements of the targets, outside CI

A test passes only when its command exits with zero and its last summary line
reports no failure. A test that fails on the current design stays in the list
and is named in ``dv/known_failures.txt`` and in the README's known issues.

Features
========

Every feature of the requirements and of the interface specification is
listed below with the tests that check it and the cover points that show it
was exercised. Cover points are named as module and label, and section 7
gives each one's condition. The features that the requirements leave to later work
(forward-backward estimation, static-overlay protection, frame-buffer
compression, the 8K mode and the chroma-consistency check) are not built and
have no tests.

Video path
----------

The following table covers the units of the picture path in build order.

.. list-table:: Picture path
   :header-rows: 1
   :widths: 24 16 30 30

   * - Feature
     - Specification
     - Tests
     - Cover points
   * - AXI4-Stream input, four pixels a beat, TUSER start of frame, TLAST end
       of line, no backpressure in a frame
     - Video Formats, Capture
     - ``unit_capture``, ``check_capture`` in every top-level case except
       ``top_registers``, ``top_stop_idle`` and the throughput cases,
       ``top_backpressure``
     - ``frc_cap_writer.BothRequest``, ``frc_cap_band.BothHalvesBusy``
   * - Stream format errors (early start of frame, wrong line length or
       count), discard and resynchronization
     - Stream checks, Discards
     - ``unit_capture``, ``top_format_errors``, ``tb_selftest``
     - ``frc_cap_stream.EarlyStart``, ``frc_cap_stream.ExtraBeat``,
       ``frc_cap_stream.FormatError``, ``frc_cap_frame.Discard``,
       ``frc_tb_cover.FormatDrop``
   * - Tile writes of 32x8 pixels in 4 KiB pages at top QoS, quarter-
       resolution luma copy
     - Frame Memory Layout, Frame memory writes
     - ``unit_capture``, ``check_capture``
     - ``frc_cap_tiles.KilledJob``, ``frc_cap_writer.TagsExhausted``,
       ``frc_cap_quarter.QuarterOverflow``, ``frc_cap_band.BandOverflow``
   * - Frame stamp in core-clock time and frame-difference sum
     - Frame start in the core, Frame difference
     - ``unit_capture``, ``check_capture``, ``check_phase``
     - ``frc_cap_signature.FrameDone``, ``frc_capture.SetupArrived``
   * - Discard on no free buffer, capture FIFO overflow and write response
       error
     - Discards
     - ``unit_capture``, ``top_no_buffer``, ``top_wresp_error``
     - ``frc_cap_frame.NoBuffer``, ``frc_cap_frame.NoSlot``,
       ``frc_cap_frame.InputDrop``, ``frc_tb_cover.NoBufferDrop``,
       ``frc_tb_cover.WriteErrorDrop``
   * - Source list, pair choice and exact phase from the timestamps by a
       sequential divider
     - Frame Schedule and Phase, Pair and phase rules
     - ``unit_seq_divider``, ``unit_seq_phase``, ``check_phase`` in every
       top-level case except ``top_registers``, the core reset and stop
       cases and the throughput cases
     - ``frc_seq_divider.FullQuotient``, ``frc_seq_sched.ShiftToB``,
       ``frc_seq_sched.Held``, ``frc_seq_sched.Clamped``,
       ``frc_seq_sched.Abandoned``, ``frc_seq_sched.Restarted``,
       ``frc_sequencer.RestartScheduled``, ``frc_seq_list.Full``,
       ``frc_seq_list.Wrapped``, ``frc_tb_cover.InterpolatedFrame``
   * - Phase quantized to a step of 1/2, 1/4, 1/8 or 1/16
     - Pair and phase
     - ``unit_seq_phase``, ``top_conv_50_75`` (1/2), ``top_conv_60_120``,
       ``top_conv_50_62p5`` (1/8), ``top_motion_random_24_60`` (1/16)
     - ``frc_tb_cover.HalfPhase``, ``frc_tb_cover.QuarterPhase``,
       ``frc_tb_cover.EighthPhase``, ``frc_tb_cover.SixteenthPhase``
   * - Copy frames at phase zero, source late, scene cut
     - Special cases
     - ``unit_seq_phase``, ``top_conv_24_120``, ``top_motion_scene_cut``,
       ``check_phase``
     - ``frc_tb_cover.CopyFrame``, ``frc_tb_cover.SourceLateCopy``,
       ``frc_tb_cover.SceneCutCopy``, ``frc_sequencer.LateSchedule``
   * - Estimator-late rule: reuse, copy of A, copy of B
     - Estimator-late rule
     - ``unit_seq_phase``, ``top_motion_late``, ``top_motion_field_wresp``
     - ``frc_sequencer.EstimatorReuse``, ``frc_sequencer.EstimatorCopyA``,
       ``frc_sequencer.EstimatorCopyB``, ``frc_tb_cover.EstimatorLateFrame``
   * - Buffer table with the references of every started frame and bank
       bits, invalidation on return to FREE
     - Buffer Ownership, Buffer table
     - ``unit_seq_bufmgr``, ``check_ownership`` in every top-level case
       except ``top_registers``, ``top_throughput`` and
       ``top_throughput_short``, ``seq_ownership`` proof
     - ``frc_seq_bufmgr.NamedTwice``, ``frc_seq_bufmgr.ManyInFlight``,
       ``frc_seq_bufmgr.InvalWait``
   * - Programmable raster with sync polarity, frame start at the end of the
       last active line, black while the core is in reset
     - Output raster, Output frame start
     - ``unit_output``, panel model checks in every top-level case,
       ``raster`` proof
     - ``frc_raster.ReleaseTaken``, ``frc_raster.ReleaseIgnored``,
       ``frc_raster.ConfigAtFrameEnd``, ``frc_raster.FirstWordInFrame``,
       ``frc_raster.MissAtFirstBeat``, ``frc_raster.MissInFrame``,
       ``frc_raster.WordDropped``, ``frc_output.WordLow``,
       ``frc_output.WordFull``
   * - Frame timer, expected frame length and start window
     - Expected frame length, Schedule timing
     - ``unit_output``, ``unit_lock``, ``check_phase``
     - ``frc_frame_timer.SoonAtStart``, ``frc_frame_timer.NearAfterSoon``,
       ``frc_frame_timer.FrameDroppedInFlight``,
       ``frc_frame_timer.WindowDone``, ``frc_frame_timer.WindowSaturated``
   * - PI lock servo measured at every input frame, gain schedule,
       fractional line accumulator, bounded trim, input loss and restart
       (television build)
     - Frame Lock, Input loss and restart
     - ``unit_lock`` (loss, ratio_same and ratio_new among its runs),
       ``unit_output``, ``model_lock``, ``top_lock_plus100``,
       ``top_lock_minus100``, ``top_lock_extremes``, ``make lock``,
       ``top_servo_ratio_change`` (restart on a new N or M, with the same
       ratio and with a new one, and lock again)
     - ``frc_lock_servo.Locked``, ``frc_lock_servo.Unlocked``,
       ``frc_lock_servo.Lost``, ``frc_lock_servo.IntegratorHeld``,
       ``frc_lock_servo.Slewing``, ``frc_lock_servo.LateTarget``,
       ``frc_lock_servo.RatioRestart``,
       ``frc_input_loss.LossDeclared``, ``frc_tb_cover.ServoLock``
   * - Variable refresh between the panel limits, inserted frames below the
       minimum (gaming build)
     - Variable Refresh
     - ``unit_lock`` (vrr, vrr_burst), ``top_vrr_240``, ``top_vrr_drop``,
       ``top_vrr_below_min``, ``top_vrr_jitter``, ``top_vrr_rule``,
       ``top_gaming_240``. Each ``top_vrr_*`` case runs on 592-pixel lines,
       on which a field fits in the shortest frame, and ``check_vrr`` holds
       every frame length to the rules, ``VRR_INSERT`` to the inserted
       frames, and each frame after an inserted one to an interpolated frame
       that is not estimator-late
     - ``frc_vrr.DivideDone``, ``frc_vrr.Inserted``, ``frc_vrr.Trimmed``,
       ``frc_vrr.Restarted``, ``frc_tb_cover.VrrInsert``
   * - Reference cache of 2,048 tiles in 4 ways, window and tile ports, fills
       by AXI ID in any order, allocation rule, prefetch along coarse vectors,
       invalidation
     - Reference Cache
     - ``unit_cache`` (tile_clash for ``frc_cache_tags.TileClash``,
       tile_pending for ``frc_cache_alloc.DemandWaitsPending``),
       ``unit_cache_touch``, ``cache_fill``, ``cache_alloc`` and ``cache_set``
       proofs, every top-level motion case
     - every ``frc_cache*`` point of section 7, ``frc_tb_cover.CacheRefetch``
   * - Touch walker ahead of the window fill, next-frame walk across the frame
       start and formed again after a withdrawn schedule, several tiles in
       assembly per tile port
     - Reference Cache, Prefetch
     - ``unit_cache`` (ahead_withdrawn and ahead_withdrawn_same for
       ``frc_cache_prefetch.WalkWithdrawn``), ``unit_cache_touch``
       (touch_claimed for ``frc_cache_tport.SlotDropped``, read_claimed for
       ``frc_cache_tport.ReadClaimed``), ``unit_cache_rate``, ``unit_refine``
       (miss_*), ``top_walk_after_copy``, ``top_throughput``,
       ``top_throughput_long``
     - ``frc_cache_assembly.RowsOverCycles``, ``frc_cache_tport.HitBehindMiss``
   * - Bilinear 1/8-pixel fetch from A and B, phase and mode weighting,
       chroma on the luma vector, so that an odd vector at half phase
       averages two, four or eight pixels
     - Pixel arithmetic
     - ``unit_interp``, ``top_motion_pan_odd`` (odd vector at phases 0 and
       1/2), ``check_pixels`` in every top-level case except
       ``top_registers``
     - ``frc_interp_fetch.SplitGroup``, ``frc_interp_fetch.CositedWindow``,
       ``frc_interp_gather.MultiWindow``, ``frc_interp_gather.HoleGroup``
   * - Output line buffer of six tagged slots, drain, co-sited rescue,
       underflow and hard underflow counts, late writes dropped
     - Output line buffer and underflow, Rescue reads, Miss-burst bound
     - ``unit_interp`` (lead_ok, lead_over, rescue_stall, wide_stall, and
       hole_queue for ``frc_outbuf.HoleQueueFull``), ``top_rresp_error``,
       ``top_interp_fill_rresp``, ``top_retire_unstarted``,
       ``top_retire_stop``
     - ``frc_drain.Underflow``, ``frc_drain.HardUnderflow``,
       ``frc_drain.GiveUp``, ``frc_drain.UrgentFromSoon``,
       ``frc_drain.UrgentFromNear``,
       ``frc_outbuf.HoleQueueFull``, ``frc_outbuf.RescueBlocksWrite``,
       ``frc_outbuf.HoleSkipped``, ``frc_rescue.SweepWraps``,
       ``frc_rescue.AllTagsBusy``, ``frc_rescue.ReadError``,
       ``frc_tb_cover.OutputUnderflow``, ``frc_tb_cover.LateWrite``,
       ``frc_tb_cover.RescueRead``
   * - Vertical blanking that covers the start time, and on a shorter
       blanking every group either interpolated or co-sited, never black,
       with ``UNDERFLOW`` counting exactly the co-sited groups and the fields
       unchanged
     - Start time, Drain
     - every top-level motion case at the blanking of the start time,
       ``top_below_start_256`` and ``top_below_start_3840`` (5 blanking
       lines) with ``check_fields`` and ``check_pixels``
     - ``frc_drain.UrgentFromNear``, ``frc_drain.Underflow``,
       ``frc_tb_cover.OutputUnderflow``
   * - Frame retirement after the last drained group, replay after an output
       reset but not while disabled, the groups of a frame with A that
       retires without starting counted black exactly once
     - Frame retirement, Restart after an output reset
     - ``unit_interp`` (abort, replay, replay_queued (the link lost as the
       first word is queued in the drain), replay_cut, lost_counting,
       lost_after_start, lost_disabled, skip_count), ``unit_seq_phase``,
       ``top_reset_out``, ``top_late_reset_out``,
       ``top_reset_out_late_replay`` (read data held until two lines after
       the first active beat of the restarted raster, so that the replay
       misses it and its black groups are counted),
       ``top_reset_out_at_start`` (output resets 0.8 to 3.3 clk_out cycles
       after a frame start, which count no group),
       ``top_reset_out_after_start`` (the same resets on to 6.3 cycles, where
       the frame has begun and is replayed whole),
       ``top_reset_out_ready_field`` (an output reset late in an interpolated
       frame whose successor's field is complete, so the replay and the
       successor must each be interpolated with their own field),
       ``top_reset_out_ready_field_gaming`` (gaming build, an output reset
       after the field of the next frame is complete, so that the dropped
       schedule's field must not become the previous final field),
       ``top_retire_unstarted``
       and ``top_retire_stop`` (read data held by the memory or by
       ``CTRL.STOP``, so that frames retire without starting and their black
       groups are counted)
     - ``frc_interp.AbortRun``, ``frc_interp.Replay``,
       ``frc_interp.HoldDisabled``, ``frc_interp.LostAfterCount``,
       ``frc_interp.SkipFrame``, ``frc_seq_sched.Abandoned``,
       ``frc_seq_sched.Restarted``, ``frc_sequencer.RestartScheduled``
   * - Frames that wait behind a frame whose reads are held, for many output
       frames, by ``CTRL.STOP`` with the block enabled or by the memory, each
       retired in turn and shown black and counted when it has A, no buffer
       written while a frame names it, and capture and the picture back on the
       source after the release without a reset
     - Frame retirement, Buffer Ownership, Stop and idle
     - ``top_stop_held`` and ``top_stop_held_long`` (``CTRL.STOP`` held for
       8 and 12 output frames), ``top_read_held`` and ``top_read_held_long``
       (read data held for 17.3 and 20.6 output frames), each with
       ``check_pixels --black-from-panel`` and ``check_ownership``, and with
       no frame dropped for want of a buffer from two output frames after
       the release
     - ``frc_interp.AbortRun``, ``frc_interp.ManyWaiting``,
       ``frc_interp.SkipPlainWhileOwed``, ``frc_memport_rd.StoppedWithRequest``,
       ``frc_tb_cover.NoBufferDrop``
   * - The last frame before a disable drained as any other frame, its late
       groups co-sited or black and counted, and none of its words shown
       after the next enable
     - Output frame start, Output words, Rescue reads
     - ``top_disable_late_fills`` (the cache fills of the last frame held
       until 150 core cycles before the next frame start would have come),
       ``top_disable_fill_errors`` (SLVERR on the fills of three tiles),
       ``top_enable_restart``
     - ``frc_drain.UrgentFromSoon``, ``frc_drain.UrgentFromNear``,
       ``frc_drain.HardUnderflow``, ``frc_tb_cover.RescueRead``
   * - Coarse 3D recursive search on 4x4 quarter-resolution blocks, eight
       candidates with a penalty per kind, two passes, symmetric about the
       phase, global candidate
     - Coarse search, Coarse estimator operation
     - ``unit_coarse``, ``check_fields`` in every top-level motion case
     - ``frc_coarse_search.RandomWins``, ``frc_coarse_search.UnmatchedCost``,
       ``frc_coarse.FieldReady``, ``frc_coarse_fill.TurnAround``,
       ``frc_coarse_vport.Miss``, ``frc_coarse_vport.StaleFetch``,
       ``frc_tb_cover.UnreliableBlock``
   * - Vector fields in memory, read only after their write responses, field
       abandoned at a frame start or with a schedule withdrawn by an output
       reset, no field written over the current field
     - Vector fields, Estimation schedule, Restart after an output reset
     - ``unit_coarse`` (abandon, late, and abandon_write for
       ``frc_coarse_field.WriteAbandoned``, withdraw_ready, withdraw_twice,
       withdraw_run and withdraw_gaming for ``frc_coarse.ReadyWithdrawn``,
       median_late for ``frc_coarse.MedianLate``), ``unit_memport``,
       ``top_motion_backpressure``, ``top_motion_field_wresp``,
       ``top_reset_out_ready_field``, ``top_reset_out_ready_field_gaming``,
       ``model_checkers`` (output_restart, the frame start of a replayed
       frame and the withdrawn rows of its successor), and ``check_fields``,
       which keeps the writes of a withdrawn schedule apart and fails on any
       row written into the slot of the field that the frame being shown
       reads
     - ``frc_coarse.FieldAbandoned``, ``frc_coarse.ReadyWithdrawn``,
       ``frc_coarse.MedianLate``, ``frc_coarse_field.WriteAbandoned``,
       ``frc_memport_rd.CoarseWaitsForWrite``,
       ``frc_tb_cover.CoarseWriteError``
   * - Per-pixel refinement: nine neighbours of the left result, coarse and
       neighbour-block candidates, 8-pixel quincunx match on original pixels,
       weighted index with K from 0 to 0.25 in steps of 1/256 and penalty
       centre, clamp to C +/- 8, four lanes of four segments
     - Refinement, Refinement unit
     - ``unit_refine`` (k_zero, k_max among its cases), ``unit_refine_fill``,
       ``check_fields``, ``check_pixels``
     - ``frc_tb_cover.RefineWait``
   * - 3x3 componentwise vector median with its vector line buffers and edge
       replication
     - Vector median
     - ``unit_median``, ``check_pixels``
     - ``frc_median.WriterWaits``
   * - Occlusion by divergence and residual (previous only, next only,
       bidirectional) and fade toward the nearer original
     - Occlusion and fade
     - ``unit_median`` (crossing, thresholds, fade_unreliable),
       ``top_motion_crossing``, ``check_pixels``
     - ``frc_tb_cover.OcclusionPrevious``, ``frc_tb_cover.OcclusionNext``,
       ``frc_tb_cover.Fade``
   * - Cadence detector: 3:2 and 2:2 lock, unique film frames and their
       times, repeats freed at once, release within one frame at an edit
       (television build)
     - Cadence Detector
     - ``unit_cadence``, ``top_film_32``, ``top_film_22_25``,
       ``top_film_22_30``, ``top_film_32_break``, ``top_film_32_repeat``,
       ``top_film_video``, ``top_film_still``
     - ``frc_cadence.Lock32``, ``frc_cadence.Lock22``,
       ``frc_cadence.ReleaseOnBreak``, ``frc_cadence.MiddleTime``,
       ``frc_cadence.SequencerStall``, ``frc_tb_cover.CadenceLock``,
       ``frc_tb_cover.CadenceRelease``, ``frc_tb_cover.CadenceRepeat``

Memory, registers and clocking
------------------------------

The following table covers the memory port, the registers, the crossings
and the resets.

.. list-table:: Memory, registers and clocking
   :header-rows: 1
   :widths: 24 16 30 30

   * - Feature
     - Specification
     - Tests
     - Cover points
   * - One AXI4 master, 256-bit data, per-client limits, 32 reads in
       flight, QoS, write address only when its data is buffered,
       read-after-write ordering
     - Memory Port, Read-after-write ordering
     - ``unit_memport``, ``memport_rd`` proof, ``top_backpressure``,
       DRAM model checks in every top-level case
     - ``frc_memport_rd.ReadsAtLimit``, ``frc_memport_rd.ClientAtLimit``,
       ``frc_memport_rd.CoarseWaitsForWrite``
   * - Cache held to 4 reads while a first-band rescue read is on its way
     - Reads, Rescue reads
     - ``unit_memport``, ``memport_rd`` proof, ``unit_interp`` (wide_stall),
       ``top_throughput_short``
     - ``frc_memport_rd.CacheWaitsForRescue``
   * - Stop bit and idle status
     - Stop and idle
     - ``unit_memport``, ``top_stop_idle``, ``top_quiesce``,
       ``top_retire_stop``, ``top_stop_held``, ``top_stop_held_long``
     - ``frc_memport_rd.StoppedWithRequest``
   * - Read response errors on fills, coarse reads and rescue reads
     - Fill read errors, Rescue reads
     - ``unit_cache`` (rresp), ``unit_coarse`` (read_error),
       ``unit_refine`` (rresp_err), ``top_motion_fill_rresp``,
       ``top_motion_coarse_rresp``, ``top_rresp_error``
     - ``frc_coarse_fill.BadLine``, ``frc_tb_cover.CacheReadError``,
       ``frc_tb_cover.CoarseReadError``, ``frc_tb_cover.RefineReadError``
   * - APB4 registers, byte strobes, PSLVERR on unmapped addresses, read-only
       fields, C header
     - Access, Register map, Register header
     - ``unit_regs``, ``unit_regs_gaming``, ``unit_regs_header`` (the
       header against the specification's tables and the RTL),
       ``top_registers``
     - ``frc_regs.WriteReadOnly``
   * - Shadow registers applied at the output frame start, CTRL.HOLD, each
       frame kept at the buffer layout it was captured with
     - Shadowing, Layout and size changes
     - ``unit_regs``, ``top_shadow_midframe``, ``top_shadow_hold``,
       ``top_shadow_frame_start``, ``top_shadow_random``,
       ``top_shadow_random_all``, ``top_shadow_raster``,
       ``top_shadow_servo``, ``top_shadow_layout``,
       ``top_enable_restart``, ``top_enable_restart_layout``, with every
       field and pixel compared under the registers active in its frame, and
       the ``ScheduledBuffersHavePages`` assertion of ``frc_top`` in every
       top-level case
     - ``frc_regs_shadow.ApplyWhileHeld``
   * - Counters, per-frame statistics and interrupts
     - Interrupts and counters
     - ``unit_regs``, ``check_status`` in 47 of the 83 top-level cases,
       among them the film, lock, quality and shadow cases
     - ``frc_regs_stat.CounterWraps``, ``frc_regs_stat.FrameEventAtApply``,
       ``frc_regs_irq.ClearAndSetTogether``
   * - Crossings that flush both halves on a one-sided reset, a reset
       synchronizer per clock domain
     - Clock Domain Crossings, Reset synchronizers
     - ``unit_common``, ``top_reset_in``, ``top_reset_core``,
       ``top_reset_out``
     - ``frc_async_fifo.WrFull``, ``frc_pulse_sync.PulseSent``,
       ``frc_pulse_sync.PulseSeen``, ``frc_reqack_sync.Transfer``,
       ``frc_joint_reset.SrcAloneReset``, ``frc_joint_reset.DstAloneReset``,
       ``frc_fifo.Full``
   * - Reset of each domain alone in mid-traffic
     - Reset of one domain, Capture resets, Memory port reset, Cache reset
     - ``top_reset_in``, ``top_reset_in_sof`` (an input reset while the
       entry of a start of frame crosses the capture FIFO),
       ``top_reset_core``, ``top_reset_out``, ``top_reset_out_start`` and
       ``top_reset_out_start_late`` (the output reset 4 and 12 ns after the
       edge that sends a frame start), ``top_motion_reset_core``,
       ``top_quiesce``, the reset cases of every unit testbench
     - ``frc_tb_cover.InputResetInLine``, ``frc_tb_cover.CoreResetWithReads``,
       ``frc_tb_cover.OutputResetInFrame``
   * - A transfer in the first cycle after each reset ends, and no port
       accepting while its logic is in reset
     - Resets
     - ``top_reset_in``, ``top_reset_core``, ``top_reset_out``, port checks
       of the top-level testbench in every case
     - ``frc_tb_cover.BeatAfterInputReset``,
       ``frc_tb_cover.AccessAfterInputReset``,
       ``frc_tb_cover.AccessAfterCoreReset``,
       ``frc_tb_cover.AccessAfterOutputReset``
   * - Two builds from one source
     - Design
     - ``make lint``, ``make elab``, ``top_gaming_240`` and every
       ``top_vrr_*`` case on the gaming build, ``unit_regs_gaming``
     - the gaming points above (``frc_vrr.*``, ``frc_tb_cover.VrrInsert``)

Targets
-------

The measured targets of the requirements are checked by the tests below. A
short version runs in ``make test`` and the full measurement in its own make
target.

.. list-table:: Targets
   :header-rows: 1
   :widths: 30 35 35

   * - Target
     - Short version in ``make test``
     - Full measurement
   * - Lock within 16 input frames, then no slip and every frame start within
       one line over 2,000 output frames, at +/-100 ppm with one input line of
       jitter
     - ``unit_lock`` (short), ``model_lock``, ``top_lock_plus100``,
       ``top_lock_minus100``, ``top_lock_extremes``
     - ``make lock``
   * - 3.2 pixels per core clock over active lines of a full-range pan at
       250-cycle DRAM latency
     - ``top_throughput_short``, ``unit_interp`` (throughput),
       ``unit_refine`` (perf cases)
     - ``make throughput`` (``top_throughput``,
       ``top_throughput_long``)
   * - 97% true vectors after the median, 38 dB PSNR, within 1 dB of
       minterpolate
     - ``quality_short``, ``top_quality_pan``, ``top_quality_cross``
     - ``make quality``

Corner Cases
============

The five corner cases that the requirements name, and the odd vectors and
scene cuts of the pixel arithmetic and the special cases, are run by the tests
in the following table.

.. list-table:: Corner cases
   :header-rows: 1
   :widths: 34 30 36

   * - Corner case
     - Tests
     - What is checked
   * - The reference paper's two-object example at K = 0.05 with vertical
       range zero
     - ``unit_refine`` (paper, paper_coarse), ``top_motion_paper``
     - Vectors bit for bit against the model, the three-way tie broken toward
       zero and the lock onto (-2, 0)
   * - 50 to 75 with half-step quantization
     - ``unit_seq_phase``, ``top_conv_50_75``,
       ``top_motion_random_50_75``
     - The phase pattern copy, copy, midpoint in ``check_phase``
   * - A break in 3:2 cadence
     - ``unit_cadence`` (edit_drop, edit_repeat), ``top_film_32_break``,
       ``top_film_32_repeat``
     - Release within one frame and lock again at the new position
   * - A thin vertical line on a flat background
     - ``unit_refine`` (thin_line_still, thin_line_moving),
       ``top_motion_thin_line``
     - Vectors and pixels against the model
   * - Vectors whose ends leave the picture
     - ``unit_refine`` (edges), ``unit_median`` (edges), ``top_motion_edges``,
       ``top_motion_random_pan_leave``
     - Vectors and pixels against the model at every border
   * - Odd vectors, whose fetch at half phase averages two, four or eight
       pixels
     - ``unit_interp``, ``top_motion_pan_odd``, ``top_below_start_256``
     - Vectors and pixels against the model, at half phase among others
   * - A scene cut between A and B
     - ``unit_seq_phase``, ``top_motion_scene_cut``, ``model_checkers``
       (scene_cuts)
     - A copy of the nearer frame that counts ``SCENE_CUT`` in
       ``check_phase``, and its pixels against the model

Invariants
==========

The three invariants that the design rests on, and the two properties of
every run that the requirements ask for, are checked in the following places.

.. list-table:: Invariants
   :header-rows: 1
   :widths: 34 66

   * - Invariant
     - Checks
   * - No buffer is overwritten while an in-flight frame names it or reads it
     - ``seq_ownership`` proof, ``unit_seq_bufmgr``, and ``check_ownership``
       after the top-level cases named in section 2, which finds from the
       recorded AXI traffic that no buffer is written while a frame in flight
       names it
   * - Each frame's phase is the exact rational, quantized as specified
     - ``unit_seq_divider`` against an integer model at every step,
       ``unit_seq_phase``, and ``check_phase`` after the top-level cases
       named in section 2, which recomputes each phase from the recorded
       stamps in exact integer arithmetic
   * - An even-vector pan at half phase reproduces the shifted original
       exactly, away from the borders
     - ``top_motion_half_phase``, which compares the output with the shifted
       input frame without the model, and ``unit_interp`` (pan)
   * - Every vector field and every output pixel bit for bit against the
       model
     - ``check_pixels`` after every top-level case but ``top_registers``,
       which shows no picture, holding each group either to the model or to
       the co-sited or black group that ``drain.log`` names and counts, and
       ``check_fields`` after every ``top_motion_*``, ``top_quality_*``,
       ``top_vrr_*`` and ``top_below_start_*`` case
   * - The output raster locked to the input
     - In the television build ``unit_lock``, ``model_lock``, ``make lock``
       and ``top_lock_plus100``, ``top_lock_minus100`` and
       ``top_lock_extremes``, whose ``check_status`` holds the lock time and
       every later frame start to within one output line of its ideal
       instant. In the gaming build ``check_vrr`` in every ``top_vrr_*``
       case, which holds each frame length to the rules of variable refresh

Proofs
======

The four proofs that the requirements ask for, and three more, run in
``make formal``. Each property is also written as concurrent SVA and
simulated in Verilator with the RTL's own assertions. The following table
gives each proof with its task.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 34 16 50

   * - Property
     - Task
     - Scope
   * - Buffer ownership
     - ``seq_ownership``
     - The buffer manager against a reference model of the buffer table:
       capture takes only a FREE buffer with no reference, no buffer is FREE
       while referenced, listed or read
   * - Every cache request filled exactly once, into the set that asked
     - ``cache_fill``
     - The fill engine with three fills in flight and beats in any order
   * - Raster counters within their programmed bounds, each vertical-total
       step within its limit
     - ``raster``
     - The raster generator with a configuration source that steps as the
       servo must
   * - Monotonic source index
     - ``seq_monotonic``
     - The schedule, with the displayed instant and the index of A never
       decreasing
   * - Demand miss progress, no pinned or pending way claimed, at most
       three pinned lines per set, a waiting walk request compares again
     - ``cache_alloc``
     - The allocator with reserved, pending and pinned ways, bounded at
       depth 4
   * - A tile never valid in two ways of a set, every fill into the set of
       its tile, no fill of a buffer after its invalidation
     - ``cache_set``
     - The allocator and the tag store together, bounded at depth 8
   * - At most 32 reads in flight and every client within its limit
     - ``memport_rd``
     - The read side of the memory port

Design Review
=============

Every row of the design review is covered by the tests below. A test named
in ``dv/known_failures.txt`` is listed, and Pass means that no test of the row
is listed. A row that rests on ``make throughput``, ``make lock`` or
``make synth`` says so when that target was not run in this release.


.. list-table:: Design review rows
   :header-rows: 1
   :widths: 8 52 40

   * - Id
     - Tests
     - State
   * - DR-01
     - ``unit_cache`` (pan4k), ``top_throughput_short``, ``top_throughput``
       (``make throughput``)
     - ``top_throughput_short`` listed, ``top_throughput`` listed and not run
       in this release
   * - DR-02
     - ``unit_cache`` (dr02_valid, dr02_pending, dr02_current),
       ``cache_alloc`` proof (bounded, depth 4)
     - Pass
   * - DR-03
     - ``unit_cache`` (perf4k, pan4k), ``unit_refine`` (perf_pan4k),
       ``top_throughput`` (``make throughput``)
     - ``top_throughput`` listed and not run in this release
   * - DR-04
     - ``unit_memport`` beat counters, per-client beats of
       ``top_throughput_short`` and ``top_throughput``
     - ``top_throughput_short`` listed, ``top_throughput`` listed and not run
       in this release
   * - DR-05
     - ``unit_refine`` bit for bit, ``make synth`` timing of the loop
     - ``unit_refine`` passes, ``make synth`` not run in this release
   * - DR-06
     - ``unit_memport``, ``top_reset_core``, ``top_motion_reset_core``,
       ``top_stop_idle``, ``top_quiesce``
     - Pass
   * - DR-07
     - ``unit_common``, ``unit_output``, ``unit_interp`` (replay),
       ``top_reset_in``, ``top_reset_core``, ``top_reset_out``
     - Pass
   * - DR-08
     - ``unit_interp`` (lead_ok, lead_over, rescue_stall), ``unit_memport``,
       ``memport_rd`` proof
     - Pass
   * - DR-09
     - ``unit_interp`` (rescue_stall)
     - Pass
   * - DR-10
     - ``unit_memport``, DRAM model of every top-level case
     - Pass
   * - DR-11
     - ``unit_cache`` (frames), ``top_conv_60_120``, ``cache_fill`` proof
     - Pass
   * - DR-12
     - ``unit_seq_phase``, ``top_motion_late``, ``seq_monotonic`` proof
     - Pass
   * - DR-13
     - ``make lint`` and ``make elab`` of the gaming build,
       ``top_gaming_240``, ``top_vrr_240``, ``make synth`` of the gaming build
     - Pass, ``make synth`` not run in this release
   * - R2-1
     - ``unit_interp`` (retire checks), ``unit_seq_bufmgr``
     - Pass
   * - R2-2
     - ``unit_seq_phase``, ``unit_seq_divider``
     - Pass
   * - R2-3
     - ``unit_seq_bufmgr``, ``unit_cache``, ``unit_cadence``, ``top_film_*``
     - Pass
   * - R2-4
     - ``unit_interp`` (wide_stall), ``unit_memport``, ``memport_rd`` proof
     - Pass
   * - R2-5
     - ``top_vrr_below_min``, ``top_vrr_rule``, ``top_vrr_drop``
     - Pass
   * - R3-1
     - Tests of R2-3, ``top_film_32`` (interpolator rate in 3:2 film)
     - Pass
   * - R3-2
     - ``unit_lock``, ``make lock``, ``top_lock_extremes``
     - Pass, ``make lock`` not run in this release
   * - R3-3
     - ``model_lock``, ``make lock``
     - ``model_lock`` listed, ``make lock`` not run in this release
   * - R3-4
     - ``unit_refine`` (clamp_boundary_k7, clamp_boundary_k8,
       clamp_boundary_y, clamp_boundary_xy, clamp_limit_x, clamp_limit_y,
       clamp_limit_xy)
     - Pass
   * - R3-5
     - ``unit_cache`` (tile_pressure, tile_pressure_80), ``unit_refine``
       (perf_vary_k1, perf_vary_k15), ``top_throughput`` (``make throughput``)
     - ``top_throughput`` listed and not run in this release
   * - R4-1
     - ``unit_cache_touch`` (touch_unread, touch_later, touch_oldest,
       touch_ahead, touch_pinned), ``cache_alloc`` and ``cache_set`` proofs
       (bounded, at most three pinned lines per set), ``top_throughput`` at
       3840x128 completing with its figures
     - ``top_throughput`` listed and not run in this release
   * - R4-2
     - ``unit_cache_touch`` (touch_frame, touch_replay, touch_reset,
       touch_inval), ``unit_cache`` (tile_inval), ``cache_set`` proof (no
       fill or line of a buffer after its invalidation),
       ``top_late_reset_out`` for the estimator-late frame and the output
       reset at the top level
     - Pass
   * - R4-3
     - ``unit_cache_touch`` (touch_hit, touch_take), ``unit_refine``
       (perf_vary_k1, perf_vary_k15) reporting lookups per step
     - Pass
   * - R4-4
     - ``unit_refine`` (rank checked by its tile-port model), refetch count
       (``frc_tb_cover.CacheRefetch``) in ``top_throughput`` and
       ``top_throughput_long``
     - ``top_throughput`` listed and not run in this release
   * - R4-5
     - ``unit_cache_touch`` (touch_window, touch_prefetch, touch_walk),
       ``cache_set`` proof (a tile never valid in two ways of a set)
     - Pass
   * - R4-6
     - ``top_walk_after_copy``, reporting the misses of the first block rows
       after each copy frame
     - Pass

Cover Points
============

Every cover point below is an SVA cover in the RTL or in the top-level
testbench's bind file (``dv/tb/frc_tb_cover.sv``). ``make coverage`` fails
when one of them is not reached, or when the RTL holds a cover point that
this section does not name. A point inside a generate loop counts as reached
when any of its instances is.

Capture and cadence
-------------------

The cover points of capture and the cadence detector are listed in the
following table.

.. list-table:: Capture and cadence
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reached when
   * - ``frc_cap_stream.EarlyStart``
     - A start of frame arrives inside a frame
   * - ``frc_cap_stream.ExtraBeat``
     - A beat arrives after the last line of a frame
   * - ``frc_cap_stream.FormatError``
     - A line ends at the wrong length
   * - ``frc_cap_band.BandOverflow``
     - The band buffer reports an overflow
   * - ``frc_cap_band.BothHalvesBusy``
     - Both halves of the band buffer hold lines
   * - ``frc_cap_tiles.KilledJob``
     - A tile job ends with tiles left, because its frame was discarded
   * - ``frc_cap_writer.TagsExhausted``
     - A write request finds no free tag
   * - ``frc_cap_writer.BothRequest``
     - Tile and quarter-resolution writers request together
   * - ``frc_cap_quarter.QuarterOverflow``
     - The quarter-resolution path reports an overflow
   * - ``frc_cap_signature.FrameDone``
     - The frame-difference sum of a frame is complete
   * - ``frc_cap_frame.NoBuffer``
     - A start of frame finds no free buffer
   * - ``frc_cap_frame.NoSlot``
     - A start of frame finds no frame slot
   * - ``frc_cap_frame.Discard``
     - A discarded frame is handed to the sequencer
   * - ``frc_cap_frame.InputDrop``
     - The input side drops a frame that owns a buffer
   * - ``frc_capture.SetupArrived``
     - The frame setup reaches the input domain
   * - ``frc_cadence.Lock32``
     - The detector locks to 3:2
   * - ``frc_cadence.Lock22``
     - The detector locks to 2:2
   * - ``frc_cadence.ReleaseOnBreak``
     - A locked detector releases at a break
   * - ``frc_cadence.MiddleTime``
     - A film frame is sent with the middle time of its copies
   * - ``frc_cadence.SequencerStall``
     - The sequencer holds a film frame back

Sequencer and timing
--------------------

The cover points of the sequencer and the output timing are listed in the
following table.

.. list-table:: Sequencer and timing
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reached when
   * - ``frc_seq_list.Full``
     - The source list is full (``unit_seq_phase``, scenario "full list")
   * - ``frc_seq_list.Wrapped``
     - The source list wraps around its storage
   * - ``frc_seq_divider.FullQuotient``
     - The divider's quotient reaches one
   * - ``frc_seq_sched.ShiftToB``
     - A schedule moves A forward in the list
   * - ``frc_seq_sched.Held``
     - A schedule keeps the previous A
   * - ``frc_seq_sched.Clamped``
     - The source instant is clamped to the last shown one
   * - ``frc_seq_sched.Abandoned``
     - A frame start meets a schedule in progress
   * - ``frc_seq_sched.Restarted``
     - A restart meets a finished schedule
   * - ``frc_seq_bufmgr.ManyInFlight``
     - More frames are started and not yet retired than there are buffers
   * - ``frc_seq_bufmgr.InvalWait``
     - An invalidation waits for the cache
   * - ``frc_seq_bufmgr.NamedTwice``
     - A frame start names a buffer that a started frame still names
   * - ``frc_sequencer.EstimatorReuse``
     - A late field is replaced by the newest field of the pair
   * - ``frc_sequencer.EstimatorCopyA``
     - A late field gives a copy of A
   * - ``frc_sequencer.EstimatorCopyB``
     - A late field gives a copy of B
   * - ``frc_sequencer.LateSchedule``
     - A frame starts before its schedule is ready
   * - ``frc_sequencer.RestartScheduled``
     - A restart arrives with a schedule ready
   * - ``frc_raster.MissAtFirstBeat``
     - The raster finds no word at the first beat of a frame
   * - ``frc_raster.MissInFrame``
     - The raster finds no word inside a frame
   * - ``frc_raster.FirstWordInFrame``
     - A first-of-frame word arrives in mid-frame
   * - ``frc_raster.WordDropped``
     - A word is discarded while the raster realigns
   * - ``frc_raster.ReleaseTaken``
     - A new vertical total is taken
   * - ``frc_raster.ReleaseIgnored``
     - A release arrives too late in its frame and is ignored (``unit_output``,
       servo on one blanking line)
   * - ``frc_raster.ConfigAtFrameEnd``
     - A configuration arrives in the last cycle of a frame (``unit_output``,
       ENABLE in the last cycle of a frame)
   * - ``frc_output.WordLow``
     - The output FIFO runs low
   * - ``frc_output.WordFull``
     - The output FIFO is full
   * - ``frc_frame_timer.SoonAtStart``
     - The start window is open at a frame start (``unit_output``, one
       blanking line)
   * - ``frc_frame_timer.NearAfterSoon``
     - The near window opens after the start window (``unit_output``, lines
       of 200 pixels)
   * - ``frc_frame_timer.FrameDroppedInFlight``
     - An input frame arrives while one is in flight
   * - ``frc_frame_timer.WindowDone``
     - A measurement window closes
   * - ``frc_frame_timer.WindowSaturated``
     - A measurement window saturates (``unit_output``, output clock held)
   * - ``frc_lock_servo.Locked``
     - The servo reports lock
   * - ``frc_lock_servo.Unlocked``
     - The servo reports loss of lock
   * - ``frc_lock_servo.Lost``
     - The input is lost
   * - ``frc_lock_servo.IntegratorHeld``
     - The integrator would leave its range and is held (``unit_lock``, loss)
   * - ``frc_lock_servo.Slewing``
     - A correction is held at its bound
   * - ``frc_lock_servo.LateTarget``
     - A target arrives late (``unit_output``, servo offset short of the
       listing delay)
   * - ``frc_lock_servo.RatioRestart``
     - A new N or M restarts the locked servo (``unit_lock``, ratio_same and
       ratio_new)
   * - ``frc_input_loss.LossDeclared``
     - The lock servo or variable refresh declares the input lost
   * - ``frc_vrr.DivideDone``
     - A commanded length is divided out
   * - ``frc_vrr.Inserted``
     - A frame is inserted below the panel minimum
   * - ``frc_vrr.Trimmed``
     - A commanded length is trimmed (``unit_lock``, vrr_burst)
   * - ``frc_vrr.Restarted``
     - A new source arrives while a decision is in progress (``unit_lock``,
       vrr_burst)

``unit_output`` runs with a model of the two-flop synchronizer in place of the
RTL one. Its first stage takes a changed input one destination cycle late at
random, on a generator seeded by ``SEED``, as a first stage that resolves to
the old value would. The test checks the frame timer's line count at every
line start of a frame whose start was accepted, so a frame start and a line
start that resolve apart show as a wrong count. Frame periods and E(n) are
allowed one core cycle more either way for the model. Output resets are swept
in 24 steps of 0.25 ns after the ``clk_out_i`` edge that sends a frame start.
The frame starts of a raster that starts again are recorded only at its first
DE, after the core has applied them, so each is matched with the applies
already seen, and the first one must have been ignored. A further phase clears
``CTRL.ENABLE`` on 200-pixel lines and holds the words of the last frame until
the raster has stopped. It checks that this frame has ``active_soon`` and
``active_near`` at the lines of an enabled frame, that the first raster frame
after the next enable is black, and that no word pushed while the raster was
stopped is shown in the four frames after the start.

Two phases of ``unit_output`` leave the raster rules of the interface
specification on purpose. With the servo on one blanking line the rule
``V_TOTAL - TRIM - HEIGHT >= 4`` does not hold, so every release comes after
line 0 and is ignored. There E(n) is checked with the released total, as the
specification defines it, and ``active_soon`` is not judged, because it
follows the commanded total. The held output clock stops the line starts for
more than 2^24 core cycles, so ``P64`` saturates, and the frames that start
while it is held must have the saturated length.

Cache, estimation and interpolation
-----------------------------------

The cover points of the cache, the motion path and the interpolator are
listed in the following table. The refinement carries no cover point of its
own, and its behaviour is shown by the top-level points of section 7.5.

.. list-table:: Cache, estimation and interpolation
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reached when
   * - ``frc_cache.DataConflict``
     - Two clients want one data bank in a cycle
   * - ``frc_cache.TileRowRefused``
     - A tile port is refused a row bank
   * - ``frc_cache_port.MissWaited``
     - A window port request advances after waiting on a miss
   * - ``frc_cache_port.CrossBoth``
     - A window crosses tiles in both directions
   * - ``frc_cache_tport.HitBehindMiss``
     - A tile hit is answered while a miss waits
   * - ``frc_cache_assembly.RowsOverCycles``
     - A tile is assembled over several cycles
   * - ``frc_cache_tport.ReadClaimed``
     - A tile read that waits for an assembly slot loses its line to a claim
       of another client (``unit_cache_touch``, read_claimed)
   * - ``frc_cache_tport.SlotDropped``
     - A tile read in assembly loses its line to a claim of another client
       (``unit_cache_touch``, touch_claimed)
   * - ``frc_cache_tport.TouchDropped``
     - A touch in flight is dropped at the motion start
   * - ``frc_cache_assembly.TwoSlotsRead``
     - Two assembly slots read the banks in one cycle
   * - ``frc_cache_compare.TouchPinnedAtOnce``
     - A touch of a valid line pins it in the compare cycle
   * - ``frc_cache_compare.TouchRaised``
     - A touch raises the reservation of a present line
   * - ``frc_cache_tags.SweepDone``
     - An invalidation sweep ends
   * - ``frc_cache_tags.TileClash``
     - Two lookups name one tile
   * - ``frc_cache_tags.LookupConflict``
     - A lookup is refused in a cycle
   * - ``frc_cache_alloc.DemandTakesLater``
     - A demand miss takes a way of a later row
   * - ``frc_cache_alloc.DemandTakesCurrent``
     - A demand miss takes a way of the current row
   * - ``frc_cache_alloc.DemandTakesAhead``
     - A demand miss takes a way of the next frame's walk
   * - ``frc_cache_alloc.AheadPresent``
     - A next-frame walk request finds its tile present
   * - ``frc_cache_alloc.PrefetchDropped``
     - A prefetch finds no victim and is dropped
   * - ``frc_cache_alloc.DemandWaitsPending``
     - A demand miss finds every way pending
   * - ``frc_cache_alloc.TouchTakesCurrent``
     - A touch miss takes a way of the current row
   * - ``frc_cache_alloc.TouchTakesPastRank``
     - A touch miss takes a way of a row after the touch's rank while
       unread lines remain
   * - ``frc_cache_alloc.TouchTakesAhead``
     - A touch miss takes a way of the next frame's walk
   * - ``frc_cache_alloc.TouchFindsLine``
     - A touch finds its tile present and pins it
   * - ``frc_cache_alloc.WalkParked``
     - A next-frame walk request finds no way and is parked
   * - ``frc_cache_alloc.ThreePinned``
     - A touch miss finds three lines of its set pinned
   * - ``frc_cache_fill.ForcedRow``
     - A fill row is written although a reader holds its bank
   * - ``frc_cache_fill.DemandOvertakes``
     - A demand fill overtakes a waiting prefetch
   * - ``frc_cache_fill.InterleavedBeats``
     - Beats of two fills interleave
   * - ``frc_cache_footprint.UnreliableBlock``
     - A prefetch covers an unreliable block
   * - ``frc_cache_prefetch.StaleAnswer``
     - A coarse-vector answer of an earlier request is dropped
   * - ``frc_cache_prefetch.WalkCarried``
     - The next-frame walk goes on after the frame start
   * - ``frc_cache_prefetch.WalkWithdrawn``
     - The next-frame walk is withdrawn with its schedule
   * - ``frc_cache_footprint.AheadTile``
     - A tile of the next frame's walk is requested
   * - ``frc_cache_footprint.AheadStale``
     - A request of the next frame's walk is stale
   * - ``frc_coarse.FieldAbandoned``
     - A frame start meets a field in progress
   * - ``frc_coarse.FieldReady``
     - A field is complete with its write responses
   * - ``frc_coarse.ReadyWithdrawn``
     - The schedule of a complete field is withdrawn without a frame start
   * - ``frc_coarse.MedianLate``
     - A field becomes current while its median is still being formed
   * - ``frc_coarse_field.WriteAbandoned``
     - A field write is abandoned
   * - ``frc_coarse_fill.TurnAround``
     - The line fill turns for the second pass
   * - ``frc_coarse_fill.BadLine``
     - A search line returns with a read error
   * - ``frc_coarse_search.UnmatchedCost``
     - A candidate has no match
   * - ``frc_coarse_search.RandomWins``
     - A candidate other than the last wins
   * - ``frc_coarse_vport.Miss``
     - A coarse-vector port fetches a field row
   * - ``frc_coarse_vport.StaleFetch``
     - A field row fetch ends stale
   * - ``frc_median.WriterWaits``
     - The vector line writer waits for room
   * - ``frc_interp.AbortRun``
     - A frame start meets a running frame
   * - ``frc_interp.Replay``
     - A frame is replayed after an output reset
   * - ``frc_interp.HoldDisabled``
     - A frame held while disabled waits for a frame start after an output
       reset
   * - ``frc_interp.LostAfterCount``
     - The link is lost after a cut-off frame has begun its count
   * - ``frc_interp.SkipFrame``
     - A frame is skipped
   * - ``frc_interp.ManyWaiting``
     - More than 16 frame starts wait behind a frame that has not retired
   * - ``frc_interp.SkipPlainWhileOwed``
     - A count for a frame with A is taken while frames without A also wait
       to retire unstarted
   * - ``frc_interp_fetch.SplitGroup``
     - A group needs several windows
   * - ``frc_interp_fetch.CositedWindow``
     - A group needs a co-sited window
   * - ``frc_interp_gather.MultiWindow``
     - A group is gathered from several windows
   * - ``frc_interp_gather.HoleGroup``
     - A group is emitted as a hole
   * - ``frc_outbuf.HoleQueueFull``
     - The hole queue is full
   * - ``frc_outbuf.RescueBlocksWrite``
     - A rescue write blocks an interpolator write
   * - ``frc_outbuf.HoleSkipped``
     - A hole is skipped
   * - ``frc_drain.GiveUp``
     - The drain gives up a frame that is late before any group was sent
   * - ``frc_drain.UrgentFromSoon``
     - The drain turns urgent from the start window
   * - ``frc_drain.UrgentFromNear``
     - The drain turns urgent from the near window
   * - ``frc_drain.Underflow``
     - A group is sent co-sited
   * - ``frc_drain.HardUnderflow``
     - A group is sent black
   * - ``frc_rescue.SweepWraps``
     - The rescue sweep wraps
   * - ``frc_rescue.AllTagsBusy``
     - Every rescue tag is busy
   * - ``frc_rescue.ReadError``
     - A rescue read returns an error

Memory, registers and crossings
-------------------------------

The cover points of the memory port, the registers and the common wrappers
are listed in the following table.

.. list-table:: Memory, registers and crossings
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reached when
   * - ``frc_memport_rd.ReadsAtLimit``
     - 32 reads are in flight
   * - ``frc_memport_rd.ClientAtLimit``
     - A client requests at its own limit
   * - ``frc_memport_rd.CoarseWaitsForWrite``
     - A coarse read waits for the write responses of its page
   * - ``frc_memport_rd.StoppedWithRequest``
     - A read is requested while the stop bit is set
   * - ``frc_memport_rd.CacheWaitsForRescue``
     - A cache read waits while the rescue reader reads its first band
   * - ``frc_regs.WriteReadOnly``
     - A write reaches a read-only register
   * - ``frc_regs_shadow.ApplyWhileHeld``
     - A frame start arrives under CTRL.HOLD
   * - ``frc_regs_irq.ClearAndSetTogether``
     - An interrupt is cleared and raised in one cycle
   * - ``frc_regs_stat.CounterWraps``
     - A counter wraps (``unit_regs``, counter 0 loaded in reset)
   * - ``frc_regs_stat.FrameEventAtApply``
     - A frame event meets the statistics copy
   * - ``frc_async_fifo.WrFull``
     - An asynchronous FIFO is full
   * - ``frc_fifo.Full``
     - A FIFO is full
   * - ``frc_pulse_sync.PulseSent``
     - A pulse is sent across a crossing
   * - ``frc_pulse_sync.PulseSeen``
     - A pulse arrives across a crossing
   * - ``frc_reqack_sync.Transfer``
     - A bundle is sent across a crossing
   * - ``frc_joint_reset.SrcAloneReset``
     - The source side of a crossing is in reset while the destination is not
   * - ``frc_joint_reset.DstAloneReset``
     - The destination side of a crossing is in reset while the source is not

Top level
---------

The cover points of the top-level testbench watch the ports, the output
frame descriptor and the event lines of the counters. They are listed in the
following table.

.. list-table:: Top level
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Reached when
   * - ``frc_tb_cover.CopyFrame``
     - A frame is shown as a copy at phase zero
   * - ``frc_tb_cover.InterpolatedFrame``
     - A frame is interpolated
   * - ``frc_tb_cover.HalfPhase``
     - A frame is interpolated at k = 8
   * - ``frc_tb_cover.QuarterPhase``
     - A frame is interpolated at k = 4 or 12
   * - ``frc_tb_cover.EighthPhase``
     - A frame is interpolated at an odd multiple of 2
   * - ``frc_tb_cover.SixteenthPhase``
     - A frame is interpolated at an odd k
   * - ``frc_tb_cover.SourceLateCopy``
     - A frame is a copy because B is not yet listed
   * - ``frc_tb_cover.EstimatorLateFrame``
     - A frame falls under the estimator-late rule
   * - ``frc_tb_cover.SceneCutCopy``
     - A frame is a copy because of a scene cut
   * - ``frc_tb_cover.FormatDrop``
     - A frame is discarded for a format error
   * - ``frc_tb_cover.NoBufferDrop``
     - A frame is discarded for want of a buffer
   * - ``frc_tb_cover.WriteErrorDrop``
     - A frame is discarded for a write response error
   * - ``frc_tb_cover.OutputUnderflow``
     - An output group underflows
   * - ``frc_tb_cover.LateWrite``
     - An interpolator write to a drained group is dropped
   * - ``frc_tb_cover.CacheReadError``
     - A cache fill returns a read error
   * - ``frc_tb_cover.RescueRead``
     - The rescue reader issues a read
   * - ``frc_tb_cover.CoarseReadError``
     - A coarse read returns an error
   * - ``frc_tb_cover.CoarseWriteError``
     - A field write returns an error
   * - ``frc_tb_cover.UnreliableBlock``
     - A coarse block is flagged unreliable
   * - ``frc_tb_cover.RefineReadError``
     - The refinement receives a tile with a read error
   * - ``frc_tb_cover.RefineWait``
     - The refinement waits for its windows
   * - ``frc_tb_cover.OcclusionPrevious``
     - A pixel is fetched from the previous frame only
   * - ``frc_tb_cover.OcclusionNext``
     - A pixel is fetched from the next frame only
   * - ``frc_tb_cover.Fade``
     - A pixel is faded toward the nearer original
   * - ``frc_tb_cover.CadenceLock``
     - The cadence detector locks at the top level
   * - ``frc_tb_cover.CadenceRelease``
     - The cadence detector releases at the top level
   * - ``frc_tb_cover.CadenceRepeat``
     - A repeated film frame is unlisted
   * - ``frc_tb_cover.ServoLock``
     - The lock servo locks at the top level
   * - ``frc_tb_cover.VrrInsert``
     - A frame is inserted in the gaming build
   * - ``frc_tb_cover.CacheRefetch``
     - A tile is fetched again in one frame
   * - ``frc_tb_cover.CoreResetWithReads``
     - The core alone is reset with reads in flight
   * - ``frc_tb_cover.InputResetInLine``
     - The input domain alone is reset in mid-line
   * - ``frc_tb_cover.OutputResetInFrame``
     - The output domain alone is reset while the raster sends active lines
   * - ``frc_tb_cover.BeatAfterInputReset``
     - A beat is offered in the first clk_in cycle after an input reset
   * - ``frc_tb_cover.AccessAfterInputReset``
     - An APB access starts in the first core cycle after an input reset
   * - ``frc_tb_cover.AccessAfterCoreReset``
     - An APB access starts in the first core cycle after a core reset
   * - ``frc_tb_cover.AccessAfterOutputReset``
     - An APB access starts in the first core cycle after an output reset

Coverage
========

``make coverage`` builds every simulation of ``make test`` with Verilator's
line, branch and cover-point coverage on the RTL, runs the suite once with
every assertion on, and then checks the data with
``dv/coverage/report.py``. Testbench code is not counted. ``.ci/run`` runs
``make coverage`` in place of ``make test``, so the suite runs once per CI
run.

The unit tests are built with full coverage. The television and gaming
testbenches are built without line and branch coverage of the files named in
``dv/coverage/top_unit_only.txt``, and with every cover point. The counters
of those files sit in loops that run on every core clock, and with them a
top-level case ran about four times as long as without coverage. Their
lines and branches are counted from the unit tests alone.

Each build is measured over the RTL files of its own file list
(``rtl/frc_tv.f`` or ``rtl/frc_gaming.f``), with the data of the unit tests
and of the top-level runs of that build. A file of the list that no run
reaches counts as wholly missed. The following table gives the figures that
the check requires.

.. list-table:: Coverage targets
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Required
   * - Lines of each build
     - At least 90%
   * - Branches of each build
     - At least 90%
   * - Cover points of section 7
     - Every one reached in either build
   * - Exclusions
     - Every row of ``dv/coverage/exclusions.txt`` gives a reason and
       matches something
   * - Data
     - Every listed test that runs RTL leaves data, and every RTL file of a
       file list is reached

A test stopped by its time-out leaves no data, so the check fails on it. A
shortfall is met with tests, never with exclusions. The cover-point check is
listed in ``dv/known_failures.txt`` (``coverage: cover points``).
