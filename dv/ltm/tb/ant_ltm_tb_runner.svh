// RUNNER
class ant_ltm_runner;
  virtual ant_ltm_sys_if sys;
  virtual ant_ltm_in_if in_vif;
  virtual ant_ltm_out_if out_vif;
  virtual ant_ltm_apb_if apb_vif;

  function new(virtual ant_ltm_sys_if s, virtual ant_ltm_in_if i, virtual ant_ltm_out_if o,
               virtual ant_ltm_apb_if p);
    sys = s;
    in_vif = i;
    out_vif = o;
    apb_vif = p;
  endfunction

  task run();
    string name;
    longint unsigned seed = 1;
    ant_ltm_env env;
    ant_ltm_test t;
    if (!$value$plusargs("TEST=%s", name)) name = "ltm_clean_local";
    void'($value$plusargs("SEED=%d", seed));
    env = new(sys, in_vif, out_vif, apb_vif, seed, name);
    case (name)
      "ltm_model_arith": begin test_ltm_model_arith x = new(env); t = x; end
      "ltm_clean_global": begin test_ltm_clean_global x = new(env); t = x; end
      "ltm_clean_local": begin test_ltm_clean_local x = new(env); t = x; end
      "ltm_temporal": begin test_ltm_temporal x = new(env); t = x; end
      "ltm_backpressure": begin test_ltm_backpressure x = new(env); t = x; end
      "ltm_b2b_change": begin test_ltm_b2b_change x = new(env); t = x; end
      "ltm_sizes": begin test_ltm_sizes x = new(env); t = x; end
      "ltm_long_stall": begin test_ltm_long_stall x = new(env); t = x; end
      "ltm_throughput_4k": begin test_ltm_throughput_4k x = new(env); t = x; end
      "ltm_reset_mid_frame": begin test_ltm_reset_mid_frame x = new(env); t = x; end
      "ltm_apb_regs": begin test_ltm_apb_regs x = new(env); t = x; end
      "ltm_fault_short": begin test_ltm_fault_short x = new(env); t = x; end
      "ltm_fault_long": begin test_ltm_fault_long x = new(env); t = x; end
      "ltm_fault_cut": begin test_ltm_fault_cut x = new(env); t = x; end
      "ltm_fault_timeout": begin test_ltm_fault_timeout x = new(env); t = x; end
      "ltm_fault_extra": begin test_ltm_fault_extra x = new(env); t = x; end
      "ltm_fault_outside": begin test_ltm_fault_outside x = new(env); t = x; end
      "ltm_fault_gaps": begin test_ltm_fault_gaps x = new(env); t = x; end
      "ltm_random_faults": begin test_ltm_random_faults x = new(env); t = x; end
      "ltm_global_ramp": begin test_ltm_global_ramp x = new(env); t = x; end
      "ltm_limits": begin test_ltm_limits x = new(env); t = x; end
      "ltm_timeout_edges": begin test_ltm_timeout_edges x = new(env); t = x; end
      "ltm_grid_limit": begin test_ltm_grid_limit x = new(env); t = x; end
      "ltm_reset_points": begin test_ltm_reset_points x = new(env); t = x; end
      "ltm_random_cfg": begin test_ltm_random_cfg x = new(env); t = x; end
      "ltm_full_frame": begin test_ltm_full_frame x = new(env); t = x; end
      "ltm_reset_stall": begin test_ltm_reset_stall x = new(env); t = x; end
      default: begin
        t = ant_ltm_area_tests::make(name, env);
        if (t == null) t = ant_ltm_cov_tests::make(name, env);
        if (t == null) t = ant_ltm_mutant_tests::make(name, env);
        if (t == null) t = ant_ltm_ready_tests::make(name, env);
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

    ant_ltm_log::info($sformatf("test %s seed %0d", name, seed));
    t.run();
  endtask
endclass
