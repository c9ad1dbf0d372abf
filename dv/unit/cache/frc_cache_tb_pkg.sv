// ============================================================================
// frc_cache_tb_pkg.sv : memory image and tile layout for the cache tests
// ============================================================================

package frc_cache_tb_pkg;

  typedef struct {
    int     width;
    int     height;
    longint fb_base;
    longint fb_stride;
  } layout_t;

  // ==========================================================================
  // Memory image
  // ==========================================================================
  // Every 32-bit word of memory is a hash of its address and of the
  // generation of the buffer holding it. A new generation stands for a new
  // frame written into the buffer.
  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h85eb_ca6b;
    value = value ^ (value >> 13);
    value = value * 32'hc2b2_ae35;
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic int unsigned mem_word(longint unsigned addr, int unsigned gen);
    return mix(32'(addr >> 2) ^ mix(gen + 32'h0123_4567));
  endfunction

  function automatic logic [7:0] mem_byte(longint unsigned addr, int unsigned gen);
    int unsigned word;
    word = mem_word(addr & ~64'd3, gen);
    return 8'(word >> (8 * (addr & 64'd3)));
  endfunction

  // ==========================================================================
  // Frame layout, as in the specification's tile formula
  // ==========================================================================
  function automatic int row_pages(layout_t layout);
    return (layout.width / 32 + 5) / 6;
  endfunction

  function automatic longint unsigned tile_addr(layout_t layout, int buf_idx, int tx, int ty);
    longint unsigned base;
    base = (layout.fb_base + longint'(buf_idx) * layout.fb_stride) * 4096;
    return base + longint'(ty * row_pages(layout) + tx / 6) * 4096 + longint'((tx % 6) * 640);
  endfunction

  // Pixel p of a tile row sits at bits [20p+19:20p] of the row's 80 bytes.
  function automatic logic [19:0] pixel(layout_t layout, int buf_idx, int x, int y,
                                        int unsigned gen);
    longint unsigned        row_addr;
    int                     bit_pos;
    logic            [23:0] bytes;

    row_addr = tile_addr(layout, buf_idx, x / 32, y / 8) + longint'((y % 8) * 80);
    bit_pos  = 20 * (x % 32);
    for (int b = 0; b < 3; b++) begin
      bytes[8*b+:8] = mem_byte(row_addr + longint'(bit_pos / 8 + b), gen);
    end
    return 20'(bytes >> (bit_pos % 8));
  endfunction

  function automatic int buffer_of(layout_t layout, longint unsigned addr);
    return int'(((addr >> 12) - layout.fb_base) / layout.fb_stride);
  endfunction

  function automatic longint unsigned buffer_pages(layout_t layout);
    return longint'(row_pages(layout) * ((layout.height + 7) / 8));
  endfunction

endpackage
