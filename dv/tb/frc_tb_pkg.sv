// ============================================================================
// frc_tb_pkg.sv : testbench random generator and shared helpers
// ============================================================================

package frc_tb_pkg;

  // ==========================================================================
  // Seeded generator
  // ==========================================================================
  // Each model owns a generator seeded from +SEED and its own salt, so the
  // draws of one model do not depend on how often another one draws.
  class frc_tb_rng;
    local longint unsigned state;

    function new(int unsigned seed, int unsigned salt);
      state = {32'(seed), 32'(salt)} ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next());
      void'(next());
    endfunction

    // xorshift64*
    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned next();
      longint unsigned value;
      value = next64();
      return value[63:32];
    endfunction

    // Uniform in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + (next() % (high - low + 1));
    endfunction

    // True with a probability of permille/1000
    function bit chance(int unsigned permille);
      return (next() % 1000) < permille;
    endfunction
  endclass

  // ==========================================================================
  // Source format errors
  // ==========================================================================
  typedef enum int {
    FRC_TB_ERR_NONE,
    FRC_TB_ERR_EARLY_SOF,
    FRC_TB_ERR_SHORT_LINE,
    FRC_TB_ERR_LONG_LINE,
    FRC_TB_ERR_MISSING_LINES,
    FRC_TB_ERR_EXTRA_LINES
  } frc_tb_err_e;

  // Displacement of each input start of frame from its ideal instant
  typedef enum int {
    FRC_TB_JITTER_NONE,
    FRC_TB_JITTER_UNIFORM,
    FRC_TB_JITTER_EXTREMES
  } frc_tb_jitter_e;

  function automatic string frc_tb_err_name(frc_tb_err_e err);
    case (err)
      FRC_TB_ERR_NONE:          return "none";
      FRC_TB_ERR_EARLY_SOF:     return "early_sof";
      FRC_TB_ERR_SHORT_LINE:    return "short_line";
      FRC_TB_ERR_LONG_LINE:     return "long_line";
      FRC_TB_ERR_MISSING_LINES: return "missing_lines";
      FRC_TB_ERR_EXTRA_LINES:   return "extra_lines";
      default:                  return "unknown";
    endcase
  endfunction

  function automatic frc_tb_err_e frc_tb_err_from_name(string name);
    case (name)
      "early_sof":     return FRC_TB_ERR_EARLY_SOF;
      "short_line":    return FRC_TB_ERR_SHORT_LINE;
      "long_line":     return FRC_TB_ERR_LONG_LINE;
      "missing_lines": return FRC_TB_ERR_MISSING_LINES;
      "extra_lines":   return FRC_TB_ERR_EXTRA_LINES;
      default:         return FRC_TB_ERR_NONE;
    endcase
  endfunction

  // ==========================================================================
  // Captured output frame
  // ==========================================================================
  class frc_tb_frame;
    int unsigned         index;
    int                  tag;
    longint unsigned     first_cycle;
    realtime             first_time;
    int unsigned         v_total;
    bit                  complete;
    int unsigned         errors;
    int unsigned         width;
    int unsigned         height;
    frc_pkg::frc_group_t pix         [];

    function new(int unsigned frame_width, int unsigned frame_height);
      width  = frame_width;
      height = frame_height;
      pix    = new[frame_width / frc_pkg::GroupPixels * frame_height];
      foreach (pix[i]) pix[i] = '0;
    endfunction
  endclass

  // ==========================================================================
  // Plusarg helpers
  // ==========================================================================
  // Names may be given with or without the leading plus.
  function automatic string frc_tb_arg_key(string name);
    if (name.len() > 0 && name[0] == "+") return name.substr(1, name.len() - 1);
    return name;
  endfunction

  function automatic int unsigned frc_tb_arg_int(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({frc_tb_arg_key(name), "=%d"}, value)) return value;
    return fallback;
  endfunction

  function automatic real frc_tb_arg_real(string name, real fallback);
    real value;
    if ($value$plusargs({frc_tb_arg_key(name), "=%f"}, value)) return value;
    return fallback;
  endfunction

  function automatic string frc_tb_arg_str(string name, string fallback);
    string value;
    if ($value$plusargs({frc_tb_arg_key(name), "=%s"}, value)) return value;
    return fallback;
  endfunction

endpackage
