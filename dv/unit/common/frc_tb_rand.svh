// ============================================================================
// frc_tb_rand.svh : seeded xorshift generator for unit testbenches
// ============================================================================

`ifndef FRC_TB_RAND_SVH
`define FRC_TB_RAND_SVH

// Include inside a module that declares int unsigned rng_state. Each module
// keeps its own stream, so the draws do not depend on process order.
`define TB_RAND_FUNCTIONS \
  function automatic int unsigned rnd(); \
    rng_state ^= rng_state << 13; \
    rng_state ^= rng_state >> 17; \
    rng_state ^= rng_state << 5; \
    return rng_state; \
  endfunction \
  function automatic bit chance(int unsigned percent); \
    return (rnd() % 100) < percent; \
  endfunction \
  function automatic int unsigned pick(int unsigned low, int unsigned high); \
    return low + rnd() % (high - low + 1); \
  endfunction

`endif
