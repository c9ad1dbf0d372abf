// ============================================================================
// frc_interp_tb_pkg.sv : interpolator testbench reference model
// ============================================================================

package frc_interp_tb_pkg;

  import frc_pkg::*;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  class frc_rand;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    // uniform in lo..hi
    function int range(int lo, int hi);
      int unsigned span;
      span = hi - lo + 1;
      return lo + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Pictures and motion
  // ==========================================================================
  localparam int Black = (512 << 10) | 64;

  typedef struct {
    int wx;
    int wy;
    int fetch;
    int fade;
  } motion_t;

  // One stored source frame, pixels as {chroma, luma}
  class frc_picture;
    int       width;
    int       height;
    frc_pix_t pix    [];

    function new(int w, int h);
      width  = w;
      height = h;
      pix    = new[w * h];
    endfunction

    function frc_pix_t at(int x, int y);
      return pix[y*width+x];
    endfunction
  endclass

  // One output frame as the sequencer would describe it
  class frc_frame_spec;
    bit      has_a;
    bit      has_b;
    bit      copy;
    int      k;
    int      buf_a;
    int      buf_b;
    motion_t field [];

    function new(int w, int h);
      field = new[w * h];
      foreach (field[i]) begin
        field[i] = '{wx: 0, wy: 0, fetch: 0, fade: 0};
      end
    endfunction
  endclass

  // ==========================================================================
  // Specification arithmetic
  // ==========================================================================
  function automatic int clampi(int value, int lo, int hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  function automatic int luma_tap(frc_picture p, int i, int j);
    return int'(p.at(clampi(i, 0, p.width - 1), clampi(j, 0, p.height - 1)).y);
  endfunction

  // Chroma sample i of the component of column parity odd
  function automatic int chroma_tap(frc_picture p, int i, int j, int odd);
    return int'(p.at(2 * clampi(i, 0, p.width / 2 - 1) + odd, clampi(j, 0, p.height - 1)).c);
  endfunction

  // Bilinear sum at integer (ix, iy) and eighths (fx, fy)
  function automatic int bilinear(frc_picture p, bit chroma, int odd, int ix, int fx, int iy,
                                  int fy);
    int p00;
    int p10;
    int p01;
    int p11;
    if (chroma) begin
      p00 = chroma_tap(p, ix, iy, odd);
      p10 = chroma_tap(p, ix + 1, iy, odd);
      p01 = chroma_tap(p, ix, iy + 1, odd);
      p11 = chroma_tap(p, ix + 1, iy + 1, odd);
    end else begin
      p00 = luma_tap(p, ix, iy);
      p10 = luma_tap(p, ix + 1, iy);
      p01 = luma_tap(p, ix, iy + 1);
      p11 = luma_tap(p, ix + 1, iy + 1);
    end
    return (8 - fx) * (8 - fy) * p00 + fx * (8 - fy) * p10 + (8 - fx) * fy * p01 + fx * fy * p11;
  endfunction

  // Sums of one source frame for output pixel (x, y) at 1/16 offsets
  // (dx16, dy16) of luma, which are also 1/32 chroma-sample offsets.
  function automatic void source_sums(frc_picture p, int x, int y, int dx16, int dy16,
                                      output int luma, output int chroma);
    int pos;
    int p8;
    int ix;
    int fx;
    int iy;
    int fy;
    int icx;
    int fcx;
    pos = 16 * y + dy16;
    p8 = (pos + 1) >>> 1;
    iy = p8 >>> 3;
    fy = p8 & 7;
    pos = 16 * x + dx16;
    p8 = (pos + 1) >>> 1;
    ix = p8 >>> 3;
    fx = p8 & 7;
    pos = 32 * (x >> 1) + dx16;
    p8 = (pos + 2) >>> 2;
    icx = p8 >>> 3;
    fcx = p8 & 7;
    luma = bilinear(p, 1'b0, 0, ix, fx, iy, fy);
    chroma = bilinear(p, 1'b1, x & 1, icx, fcx, iy, fy);
  endfunction

  function automatic frc_pix_t reference_pixel(frc_frame_spec spec, frc_picture a, frc_picture b,
                                               int x, int y);
    motion_t  m;
    int       k;
    int       wa;
    int       wb;
    int       fade;
    int       sa_luma;
    int       sa_chroma;
    int       sb_luma;
    int       sb_chroma;
    frc_pix_t near;
    frc_pix_t result;
    longint   mix;

    if (!spec.has_a) begin
      return frc_pix_t'(Black);
    end
    if (spec.copy || spec.k == 0 || !spec.has_b) begin
      return a.at(x, y);
    end

    m = spec.field[y*a.width+x];
    k = spec.k;
    unique case (m.fetch)
      1: begin
        wa = 16;
        wb = 0;
      end
      2: begin
        wa = 0;
        wb = 16;
      end
      default: begin
        wa = 16 - k;
        wb = k;
      end
    endcase
    fade = m.fade;

    source_sums(a, x, y, -k * m.wx, -k * m.wy, sa_luma, sa_chroma);
    source_sums(b, x, y, (16 - k) * m.wx, (16 - k) * m.wy, sb_luma, sb_chroma);
    near = (k <= 8) ? a.at(x, y) : b.at(x, y);

    mix = longint'(wa) * sa_luma + longint'(wb) * sb_luma;
    result.y = frc_sample_t'(((16 - fade) * mix + fade * 1024 * longint'(near.y) + 8192) >>> 14);
    mix = longint'(wa) * sa_chroma + longint'(wb) * sb_chroma;
    result.c = frc_sample_t'(((16 - fade) * mix + fade * 1024 * longint'(near.c) + 8192) >>> 14);
    return result;
  endfunction

  // ==========================================================================
  // Tile layout of a buffer in memory
  // ==========================================================================
  function automatic longint tile_address(longint fb_base, longint fb_stride, int buffer, int width,
                                          int tx, int ty);
    int row_pages;
    row_pages = (width / 32 + 5) / 6;
    return (fb_base + buffer * fb_stride) * 4096 + longint'(ty * row_pages + tx / 6) * 4096 +
        longint'(tx % 6) * 640;
  endfunction

endpackage
