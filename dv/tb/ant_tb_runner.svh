// TESTS OF THE AREA FILES
function automatic ant_test find_area_test(string name, ant_env env);
  ant_test t;
  t = make_test_ing(name, env);
  if (t == null) t = make_test_me(name, env);
  if (t == null) t = make_test_narrow(name, env);
  if (t == null) t = make_test_tnr(name, env);
  if (t == null) t = make_test_dpc(name, env);
  if (t == null) t = make_test_fault(name, env);
  if (t == null) t = make_test_bus(name, env);
  if (t == null) t = make_test_abort(name, env);
  if (t == null) t = make_test_csr(name, env);
  if (t == null) t = make_test_reset(name, env);
  return t;
endfunction

// RUNNER
class ant_runner;
  virtual ant_sys_if sys;
  virtual ant_sensor_if sen;
  virtual ant_out_if out;
  virtual ant_axi_if axi;
  virtual ant_apb_if apb;

  function new(virtual ant_sys_if s, virtual ant_sensor_if se, virtual ant_out_if o,
               virtual ant_axi_if a, virtual ant_apb_if p);
    sys = s;
    sen = se;
    out = o;
    axi = a;
    apb = p;
  endfunction

  task run();
    string name;
    longint unsigned seed = 1;
    ant_env env;
    ant_test t;
    if (!$value$plusargs("TEST=%s", name)) name = "clean_recursion";
    void'($value$plusargs("SEED=%d", seed));
    env = new(sys, sen, out, axi, apb, seed, name);
    case (name)
      "clean_recursion": begin
        test_clean_recursion x = new(env);
        t = x;
      end
      "clean_random_cfg": begin
        test_clean_random_cfg x = new(env);
        t = x;
      end
      "repair_lost_e0": begin
        test_repair_lost_e0 x = new(env);
        t = x;
      end
      "repair_lost_e1": begin
        test_repair_lost_e1 x = new(env);
        t = x;
      end
      "repair_two_lost_e1": begin
        test_repair_two_lost_e1 x = new(env);
        t = x;
      end
      "repair_late": begin
        test_repair_late x = new(env);
        t = x;
      end
      "repair_short_long": begin
        test_repair_short_long x = new(env);
        t = x;
      end
      "repair_flag": begin
        test_repair_flag x = new(env);
        t = x;
      end
      "repair_extra_index3": begin
        test_repair_extra_index3 x = new(env);
        t = x;
      end
      "repair_lost_sof_e1": begin
        test_repair_lost_sof_e1 x = new(env);
        t = x;
      end
      "repair_lost_sof_e2": begin
        test_repair_lost_sof_e2 x = new(env);
        t = x;
      end
      "repair_lost_sof_e2_wide": begin
        test_repair_lost_sof_e2_wide x = new(env);
        t = x;
      end
      "repair_timeout": begin
        test_repair_timeout x = new(env);
        t = x;
      end
      "repair_disabled_exposure": begin
        test_repair_disabled_exposure x = new(env);
        t = x;
      end
      "runt_frames": begin
        test_runt_frames x = new(env);
        t = x;
      end
      "random_faults": begin
        test_random_faults x = new(env);
        t = x;
      end
      "sensor_stop": begin
        test_sensor_stop x = new(env);
        t = x;
      end
      "min_vblank": begin
        test_min_vblank x = new(env);
        t = x;
      end
      "geometry_change": begin
        test_geometry_change x = new(env);
        t = x;
      end
      "expn_change": begin
        test_expn_change x = new(env);
        t = x;
      end
      "reset_mid_frame": begin
        test_reset_mid_frame x = new(env);
        t = x;
      end
      "reset_axi_traffic": begin
        test_reset_axi_traffic x = new(env);
        t = x;
      end
      "dram_stop_recover": begin
        test_dram_stop_recover x = new(env);
        t = x;
      end
      "slverr_band_fetch": begin
        test_slverr_band_fetch x = new(env);
        t = x;
      end
      "decerr_read": begin
        test_decerr_read x = new(env);
        t = x;
      end
      "write_error": begin
        test_write_error x = new(env);
        t = x;
      end
      "max_stagger_stalls": begin
        test_max_stagger_stalls x = new(env);
        t = x;
      end
      "ramp_full_scale": begin
        test_ramp_full_scale x = new(env);
        t = x;
      end
      "saturated_single": begin
        test_saturated_single x = new(env);
        t = x;
      end
      "crc_short_saturated_long": begin
        test_crc_short_saturated_long x = new(env);
        t = x;
      end
      "flag_near_repair": begin
        test_flag_near_repair x = new(env);
        t = x;
      end
      "restart_scene_cut": begin
        test_restart_scene_cut x = new(env);
        t = x;
      end
      "ratio_mid_frame": begin
        test_ratio_mid_frame x = new(env);
        t = x;
      end
      "commit_semantics": begin
        test_commit_semantics x = new(env);
        t = x;
      end
      "dpc_dynamic_clusters": begin
        test_dpc_dynamic_clusters x = new(env);
        t = x;
      end
      "dpc_static_map": begin
        test_dpc_static_map x = new(env);
        t = x;
      end
      "dpc_random": begin
        test_dpc_random x = new(env);
        t = x;
      end
      "throughput_4k": begin
        test_throughput_4k x = new(env);
        t = x;
      end
      "irq_w1c": begin
        test_irq_w1c x = new(env);
        t = x;
      end
      "ghost_crc_long": begin
        test_ghost_crc_long x = new(env);
        t = x;
      end
      "ghost_motion": begin
        test_ghost_motion x = new(env);
        t = x;
      end
      "merge_knee_ramp": begin
        test_merge_knee_ramp x = new(env);
        t = x;
      end
      "tables_reset": begin
        test_tables_reset x = new(env);
        t = x;
      end
      "motion_global": begin
        test_motion_global x = new(env);
        t = x;
      end
      "motion_object": begin
        test_motion_object x = new(env);
        t = x;
      end
      "motion_scene_cut": begin
        test_motion_scene_cut x = new(env);
        t = x;
      end
      "reset_mid_search": begin
        test_reset_mid_search x = new(env);
        t = x;
      end
      "denoise_psnr": begin
        test_denoise_psnr x = new(env);
        t = x;
      end
      "merge_zero_ratio": begin
        test_merge_zero_ratio x = new(env);
        t = x;
      end
      "ing_balance_high": begin
        test_ing_balance_high x = new(env);
        t = x;
      end
      default: begin
        t = find_area_test(name, env);
        if (t == null) begin
          $display("TEST FAILED %s: no such test", name);
          return;
        end
      end
    endcase

    // NAME LOOKUP
    if ($test$plusargs("TEST_LOOKUP")) begin
      $display("TEST FOUND %s", name);
      return;
    end

    ant_log::info($sformatf("test %s seed %0d", name, seed));
    t.run();
  endtask
endclass
