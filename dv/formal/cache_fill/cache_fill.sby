# ============================================================================
# cache_fill.sby : fill tag, beat placement and completion proofs
# ============================================================================

# prove: control properties
# data:  the same with the beat placement in the row data
# cover: an interleaved completion is reachable

[tasks]
prove
data
cover

[options]
prove: mode prove
prove: depth 4
data: mode prove
data: depth 4
cover: mode cover
cover: depth 50
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
~data: read_slang -DSYNTHESIS -DFORMAL --top frc_cache_fill_fv frc_pkg.sv frc_mem_pkg.sv frc_cache_pkg.sv frc_ram_1r1w.sv frc_fifo.sv frc_cache_fill.sv frc_cache_fill_fv.sv
data: read_slang -DSYNTHESIS -DFORMAL -DFRC_FV_DATA --top frc_cache_fill_fv frc_pkg.sv frc_mem_pkg.sv frc_cache_pkg.sv frc_ram_1r1w.sv frc_fifo.sv frc_cache_fill.sv frc_cache_fill_fv.sv
prep -top frc_cache_fill_fv
# The control proofs do not read the pixel data. Queue storage is mapped to
# flops and split, so the data bits and the staging RAM drop out. The data
# check reads ten bits of each beat, so every other bit drops out there.
~data: memory_map */t:$mem_v2 */u_fill.u_stage.* %d
data: memory_map
opt_clean
splitcells
opt_clean
opt_mem
opt_clean

[files]
../../../rtl/common/frc_assert.svh
../../../rtl/pkg/frc_pkg.sv
../../../rtl/pkg/frc_mem_pkg.sv
../../../rtl/cache/frc_cache_pkg.sv
../../../rtl/common/frc_ram_1r1w.sv
../../../rtl/common/frc_fifo.sv
../../../rtl/cache/frc_cache_fill.sv
frc_cache_fill_fv.sv
