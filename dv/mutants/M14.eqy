# ============================================================================
# M14.eqy : pending flag fault against the unchanged buffer manager
# ============================================================================
# Start and cancel also clear the pending references, so a pending flag left
# set meets only empty references. It then holds no buffer and names none at
# the next frame start. The pending registers are left unmatched and start
# from their reset values.
# gold/ is the unchanged rtl/ and rtl/ the mutated copy.

[gold]
read_slang -DSYNTHESIS --top frc_seq_bufmgr -I gold/common gold/pkg/frc_pkg.sv gold/seq/frc_seq_pkg.sv gold/seq/frc_seq_bufmgr.sv
prep -top frc_seq_bufmgr
flatten
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_slang -DSYNTHESIS --top frc_seq_bufmgr -I rtl/common rtl/pkg/frc_pkg.sv rtl/seq/frc_seq_pkg.sv rtl/seq/frc_seq_bufmgr.sv
prep -top frc_seq_bufmgr
flatten
memory_map
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[match frc_seq_bufmgr]
gold-nomatch pending_*
gate-nomatch pending_*

[strategy pdr]
use sby
engine abc pdr
