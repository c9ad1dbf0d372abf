# ============================================================================
# cache_set.sby : one line per tile, fills, pins and freed buffers
# ============================================================================

# The tag store is kept at full size, so the proof is bounded. A sweep takes
# 68 cycles, more than the depth, so FreedStaysFree is reached only by the
# simulation twin.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --unroll-limit=100000 --top frc_cache_set_fv frc_pkg.sv frc_mem_pkg.sv frc_cache_pkg.sv frc_ram_1p.sv frc_ram_1r1w.sv frc_fifo.sv frc_cache_alloc.sv frc_cache_tags.sv frc_cache_set_fv.sv
prep -top frc_cache_set_fv

[files]
../../../rtl/common/frc_assert.svh
../../../rtl/pkg/frc_pkg.sv
../../../rtl/pkg/frc_mem_pkg.sv
../../../rtl/cache/frc_cache_pkg.sv
../../../rtl/common/frc_ram_1p.sv
../../../rtl/common/frc_ram_1r1w.sv
../../../rtl/common/frc_fifo.sv
../../../rtl/cache/frc_cache_alloc.sv
../../../rtl/cache/frc_cache_tags.sv
frc_cache_set_fv.sv
