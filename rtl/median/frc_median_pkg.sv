// ============================================================================
// frc_median_pkg.sv : vector median and occlusion internal types
// ============================================================================

package frc_median_pkg;

  import frc_pkg::*;

  // Constants serve both units, so each leaves some unused.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Neighbourhood of a group
  // ==========================================================================
  // A group of four pixels sees columns x - 1 to x + 4 on lines y - 1 to
  // y + 1. Column c of a neighbourhood row is picture column x - 1 + c.
  localparam int unsigned NbCols = GroupPixels + 2;

  // Line slots of the median ring and output queue depth of both units. Ten
  // slots hold every line the filter needs. The eleventh lets a band be
  // written while the last line of the band before it is still read, so the
  // hand-over between bands costs no input cycle.
  localparam int unsigned MedianSlots = 11;
  localparam int unsigned SlotBits = 4;
  localparam int unsigned QueueDepth = 8;

  // Residual and reliability of a pixel, carried for the centre line only
  typedef struct packed {
    logic [BmeBits-1:0] bme;
    logic               reliable;
  } frc_pix_info_t;

  typedef frc_vec_t [GroupPixels-1:0] frc_vec_row_t;
  typedef frc_vec_t [NbCols-1:0] frc_nb_row_t;
  typedef frc_pix_info_t [GroupPixels-1:0] frc_info_row_t;
  typedef logic [GroupIdxBits-1:0] frc_group_index_t;

  // One group of three lines, in picture order, for output line y
  typedef struct packed {
    frc_coord_t       y;
    frc_group_index_t group;
    logic             last;
    frc_vec_row_t     above;
    frc_vec_row_t     centre;
    frc_vec_row_t     below;
    frc_info_row_t    info;
  } frc_vec_step_t;

  // Neighbourhood of the output group at (x, y)
  typedef struct packed {
    frc_coord_t    y;
    frc_coord_t    x;
    frc_nb_row_t   above;
    frc_nb_row_t   centre;
    frc_nb_row_t   below;
    frc_info_row_t info;
  } frc_nbhd_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
