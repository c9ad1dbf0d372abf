# ============================================================================
# cache_alloc.sby : allocator victim, set and progress proofs
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 4
cover: mode cover
cover: depth 6

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top frc_cache_alloc_fv frc_pkg.sv frc_mem_pkg.sv frc_cache_pkg.sv frc_cache_alloc.sv frc_cache_alloc_fv.sv
prep -top frc_cache_alloc_fv

[files]
../../../rtl/common/frc_assert.svh
../../../rtl/pkg/frc_pkg.sv
../../../rtl/pkg/frc_mem_pkg.sv
../../../rtl/cache/frc_cache_pkg.sv
../../../rtl/cache/frc_cache_alloc.sv
frc_cache_alloc_fv.sv
