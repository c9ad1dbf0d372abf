# ============================================================================
# seq_ownership.sby : buffer ownership and frame reference proofs
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top frc_seq_bufmgr_fv frc_pkg.sv frc_seq_pkg.sv frc_seq_bufmgr.sv frc_seq_bufmgr_fv.sv
prep -top frc_seq_bufmgr_fv

[files]
../../../rtl/common/frc_assert.svh
../../../rtl/pkg/frc_pkg.sv
../../../rtl/seq/frc_seq_pkg.sv
../../../rtl/seq/frc_seq_bufmgr.sv
frc_seq_bufmgr_fv.sv
