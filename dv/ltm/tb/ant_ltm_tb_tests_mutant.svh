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

// DISPATCH
class ant_ltm_mutant_tests;
  static function ant_ltm_test make(string name, ant_ltm_env env);
    case (name)
      "ltm_mutant_reset_rows": begin
        test_ltm_mutant_reset_rows t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
