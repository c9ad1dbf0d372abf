# ============================================================================
# M06.eqy : prefetch clamp fault against the unchanged footprints
# ============================================================================
# The fault moves the clamped right and bottom edges by 4096 pixels, which is
# exactly 128 tile columns and 512 tile rows, so the truncated tile indices
# do not change. gold/ is the unchanged rtl/ and rtl/ the mutated copy.

[gold]
read_slang -DSYNTHESIS --top frc_cache_footprint -I gold/common gold/pkg/frc_pkg.sv gold/pkg/frc_mem_pkg.sv gold/cache/frc_cache_pkg.sv gold/common/frc_ram_1r1w.sv gold/common/frc_fifo.sv gold/cache/frc_cache_footprint.sv
prep -top frc_cache_footprint
memory_map

[gate]
read_slang -DSYNTHESIS --top frc_cache_footprint -I rtl/common rtl/pkg/frc_pkg.sv rtl/pkg/frc_mem_pkg.sv rtl/cache/frc_cache_pkg.sv rtl/common/frc_ram_1r1w.sv rtl/common/frc_fifo.sv rtl/cache/frc_cache_footprint.sv
prep -top frc_cache_footprint
memory_map

[strategy pdr]
use sby
engine abc pdr
