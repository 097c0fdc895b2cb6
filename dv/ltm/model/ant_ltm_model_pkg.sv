package ant_ltm_model_pkg;
  // The shared include files define more than the model needs.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Each include file holds one part's classes, so class and file names differ.
  /* verilator lint_off DECLFILENAME */
  `include "ant_ltm_model_types.svh"
  `include "ant_ltm_model_math.svh"
  `include "ant_ltm_model_csr.svh"
  `include "ant_ltm_model_grid.svh"
  `include "ant_ltm_model_top.svh"
  /* verilator lint_on DECLFILENAME */
endpackage
