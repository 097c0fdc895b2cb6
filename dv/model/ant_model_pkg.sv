package ant_model_pkg;
  // The shared include files define more than the model needs.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_events.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Each include file holds one stage's classes, so class and file names differ.
  /* verilator lint_off DECLFILENAME */
  `include "ant_model_types.svh"
  `include "ant_model_csr.svh"
  `include "ant_model_ref.svh"
  `include "ant_model_bus.svh"
  `include "ant_model_ing.svh"
  `include "ant_model_dpc.svh"
  `include "ant_model_mrg.svh"
  `include "ant_model_me.svh"
  `include "ant_model_tnr.svh"
  `include "ant_model_top.svh"
  /* verilator lint_on DECLFILENAME */
endpackage
