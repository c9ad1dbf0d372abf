+incdir+common
pkg/frc_pkg.sv
pkg/frc_mem_pkg.sv
pkg/frc_reg_pkg.sv
cache/frc_cache_pkg.sv
coarse/frc_coarse_pkg.sv
capture/frc_cap_pkg.sv
interp/frc_interp_pkg.sv
seq/frc_seq_pkg.sv
median/frc_median_pkg.sv
refine/frc_refine_pkg.sv
timing/frc_timing_pkg.sv
common/frc_async_fifo.sv
common/frc_fifo.sv
common/frc_joint_reset.sv
common/frc_pulse_sync.sv
common/frc_ram_1p.sv
common/frc_ram_1r1w.sv
common/frc_reqack_sync.sv
common/frc_reset_sync.sv
common/frc_sync_2ff.sv
cache/frc_cache.sv
cache/frc_cache_alloc.sv
cache/frc_cache_assembly.sv
cache/frc_cache_banks.sv
cache/frc_cache_compare.sv
cache/frc_cache_fill.sv
cache/frc_cache_footprint.sv
cache/frc_cache_port.sv
cache/frc_cache_prefetch.sv
cache/frc_cache_refetch.sv
cache/frc_cache_tags.sv
cache/frc_cache_tport.sv
capture/frc_cap_band.sv
capture/frc_cap_frame.sv
capture/frc_cap_quarter.sv
capture/frc_cap_signature.sv
capture/frc_cap_stream.sv
capture/frc_cap_tiles.sv
capture/frc_cap_writer.sv
capture/frc_capture.sv
coarse/frc_coarse.sv
coarse/frc_coarse_field.sv
coarse/frc_coarse_fill.sv
coarse/frc_coarse_lines.sv
coarse/frc_coarse_median.sv
coarse/frc_coarse_search.sv
coarse/frc_coarse_vport.sv
cadence/frc_cadence.sv
interp/frc_drain.sv
interp/frc_interp.sv
interp/frc_interp_blend.sv
interp/frc_interp_fetch.sv
interp/frc_interp_gather.sv
interp/frc_interp_geom.sv
interp/frc_outbuf.sv
interp/frc_rescue.sv
refine/frc_refine.sv
refine/frc_refine_ahead.sv
refine/frc_refine_band.sv
refine/frc_refine_band_cut.sv
refine/frc_refine_fill.sv
refine/frc_refine_lane.sv
refine/frc_refine_loop.sv
refine/frc_refine_patch.sv
refine/frc_refine_plan.sv
refine/frc_refine_touch.sv
refine/frc_refine_prep.sv
refine/frc_refine_walk.sv
refine/frc_refine_win.sv
refine/frc_refine_win_select.sv
median/frc_vec_window.sv
median/frc_median_filter.sv
median/frc_median.sv
median/frc_occ_decide.sv
median/frc_occlusion.sv
memport/frc_memport.sv
memport/frc_memport_arb.sv
memport/frc_memport_rd.sv
memport/frc_memport_wr.sv
regs/frc_regs_stat.sv
regs/frc_regs_bus.sv
regs/frc_regs_shadow.sv
regs/frc_regs_irq.sv
regs/frc_regs.sv
seq/frc_seq_bufmgr.sv
seq/frc_seq_divider.sv
seq/frc_seq_list.sv
seq/frc_seq_sched.sv
seq/frc_sequencer.sv
timing/frc_frame_timer.sv
timing/frc_input_loss.sv
timing/frc_lock_servo.sv
timing/frc_vrr.sv
timing/frc_output.sv
timing/frc_raster.sv
top/frc_buf_pages.sv
top/frc_top.sv
