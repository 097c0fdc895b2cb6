package ant_ltm_tb_pkg;
  import ant_ltm_model_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "ant_ltm_tb_util.svh"
  `include "ant_ltm_tb_scene.svh"
  `include "ant_ltm_tb_stream.svh"
  `include "ant_ltm_tb_sink.svh"
  `include "ant_ltm_tb_apb.svh"
  `include "ant_ltm_tb_env.svh"
  `include "ant_ltm_tb_tests.svh"
  `include "ant_ltm_tb_tests_fault.svh"
  `include "ant_ltm_tb_tests_unit.svh"
  `include "ant_ltm_tb_tests_area.svh"
  `include "ant_ltm_tb_tests_ready.svh"
  `include "ant_ltm_tb_tests_cov.svh"
  `include "ant_ltm_tb_tests_mutant.svh"
  `include "ant_ltm_tb_runner.svh"
endpackage
