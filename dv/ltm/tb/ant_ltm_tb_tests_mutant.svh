// SHORT RESET AFTER A ROW END
// A one-cycle reset pulse lands at every cycle of a window that follows the last line pair of a
// grid row, so some pulses cut the splat's flush of that row. Each pulse is followed by a local
// frame that builds a grid and one that applies it.
class test_ltm_mutant_reset_rows extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    int row_end_lines[2] = '{15, 47};
    int first_cycle = 64;
    int cycles = 32;
    int pulses = 0;
    setup.s_sel  = 0;
    setup.bw_sel = 1;
    setup.lfloor = 512;
    foreach (row_end_lines[r]) begin
      for (int i = 0; i < cycles; i++) begin
        int base = env.model.frames.size();
        env.configure(setup);
        send_frames(2);
        env.wait_frame_line(base + 1, row_end_lines[r]);
        env.wait_cycles(first_cycle + i);
        env.stream.flush();
        env.reset_dut(1);
        pulses++;
      end
    end
    env.configure(setup);
    send_frames(2);
    env.drain();
    expect_grid_frames(pulses + 1);
  endtask
endclass

// LOWER CLAMP OF THE LOG GAIN
// Black quads share intensity vertex 0 with full-scale ones, because LFLOOR is above every L, so
// those near the edge take a base level of many stops. With a zero curve and the full detail gain
// their log gain falls below -32 stops and is clamped, which sends their pixels to 0.
class test_ltm_mutant_clamp_low extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    int curve[LTM_CURVE_N];
    foreach (curve[i]) curve[i] = 0;
    env.write_curve(0, curve);
    scene = new(LTM_SCENE_FLAT, 32'(env.seed));
    scene.flat_level = '{0.0, 1048575.0};
    setup.curve_bank = 0;
    setup.s_sel = 0;
    setup.bw_sel = 3;
    setup.lfloor = 8191;
    setup.k = 256;
    env.configure(setup);
    send_frames(3);
    env.drain();
    expect_grid_frames(2);
  endtask
endclass

// DISPATCH
class ant_ltm_mutant_tests;
  static function ant_ltm_test make(string name, ant_ltm_env env);
    case (name)
      "ltm_mutant_reset_rows": begin
        test_ltm_mutant_reset_rows t = new(env);
        return t;
      end
      "ltm_mutant_clamp_low": begin
        test_ltm_mutant_clamp_low t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
