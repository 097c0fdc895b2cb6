// Concealment mode, detection rows and rows in use of one exposure lane for the line being read.
module ant_dpc_mode (
    unt_cur,
    unt_above,
    unt_below,
    above_exists,
    below_exists,
    mode_line,
    top_line,
    bottom_line,
    rows_line
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_dpc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire unt_cur;
  input wire unt_above;
  input wire unt_below;
  input wire above_exists;
  input wire below_exists;
  output wire [ANT_DPC_MODE_W-1:0] mode_line;
  output wire [ANT_DPC_ROW_W-1:0] top_line;
  output wire [ANT_DPC_ROW_W-1:0] bottom_line;
  output wire [ANT_DPC_ROWS_W-1:0] rows_line;

  // CONCEALMENT
  wire above_ok;
  wire below_ok;

  assign above_ok = above_exists && !unt_above;
  assign below_ok = below_exists && !unt_below;
  assign mode_line = !unt_cur ? ANT_DPC_MODE_RAW
      : (above_ok && below_ok) ? ANT_DPC_MODE_MEAN
      : above_ok ? ANT_DPC_MODE_ABOVE
      : below_ok ? ANT_DPC_MODE_BELOW
      : above_exists ? ANT_DPC_MODE_ABOVE : ANT_DPC_MODE_ZERO;

  // DETECTION ROWS
  // Line y+2 is used only when trusted, because its concealment would need
  // line y+4. Lines 0 and 1 reflect it upwards, and the last two lines
  // reflect line y-2 downwards, so there the two outer rows are one row and
  // the lower one is left out. With neither row the pixel's own row remains.
  assign top_line = above_exists ? ANT_DPC_ROW_ABOVE : below_ok ? ANT_DPC_ROW_BELOW : ANT_DPC_ROW_CUR;
  assign bottom_line = ANT_DPC_ROW_BELOW;
  assign rows_line[ANT_DPC_ROWS_TOP] = above_exists || below_ok;
  assign rows_line[ANT_DPC_ROWS_BOTTOM] = above_exists && below_ok;

endmodule
