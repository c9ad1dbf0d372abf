# ============================================================================
# memport_rd.sby : read limit and response routing proofs
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top frc_memport_rd_fv frc_pkg.sv frc_mem_pkg.sv frc_memport_arb.sv frc_memport_rd.sv frc_memport_rd_fv.sv
prep -top frc_memport_rd_fv

[files]
../../../rtl/common/frc_assert.svh
../../../rtl/pkg/frc_pkg.sv
../../../rtl/pkg/frc_mem_pkg.sv
../../../rtl/memport/frc_memport_arb.sv
../../../rtl/memport/frc_memport_rd.sv
frc_memport_rd_fv.sv
