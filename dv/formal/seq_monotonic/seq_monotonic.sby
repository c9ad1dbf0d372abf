# ============================================================================
# seq_monotonic.sby : displayed source frame and phase proofs
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top frc_seq_sched_fv frc_pkg.sv frc_seq_pkg.sv frc_seq_divider.sv frc_seq_sched.sv frc_seq_sched_fv.sv
prep -top frc_seq_sched_fv

[files]
../../../rtl/common/frc_assert.svh
../../../rtl/pkg/frc_pkg.sv
../../../rtl/seq/frc_seq_pkg.sv
../../../rtl/seq/frc_seq_divider.sv
../../../rtl/seq/frc_seq_sched.sv
frc_seq_sched_fv.sv
