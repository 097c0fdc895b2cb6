package ant_tb_pkg;
  import ant_model_pkg::*;

  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_events.vh"

  `include "ant_tb_util.svh"
  `include "ant_tb_cfg.svh"
  `include "ant_tb_sensor.svh"
  `include "ant_tb_axi.svh"
  `include "ant_tb_apb.svh"
  `include "ant_tb_scoreboard.svh"
  `include "ant_tb_env.svh"
  `include "ant_tb_tests.svh"
  `include "ant_tb_tests_dpc.svh"
  `include "ant_tb_tests_perf.svh"
  `include "ant_tb_tests_mrg.svh"
  `include "ant_tb_tests_me.svh"
  `include "ant_tb_tests_narrow.svh"
  `include "ant_tb_area_ing.svh"
  `include "ant_tb_area_me.svh"
  `include "ant_tb_area_tnr.svh"
  `include "ant_tb_area_dpc.svh"
  `include "ant_tb_area_fault.svh"
  `include "ant_tb_area_csr.svh"
  `include "ant_tb_area_reset.svh"
  `include "ant_tb_runner.svh"
endpackage
