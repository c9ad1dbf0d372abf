# ============================================================================
# raster.sby : raster counter bound and vertical step proofs
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top frc_raster_fv frc_pkg.sv frc_raster.sv frc_raster_fv.sv
prep -top frc_raster_fv

[files]
../../../rtl/common/frc_assert.svh
../../../rtl/pkg/frc_pkg.sv
../../../rtl/timing/frc_raster.sv
frc_raster_fv.sv
