// RESET AT THE END OF A TILE ROW
// Frames 1 and 2 search a moving texture. The block is reset in the line blanking just after the
// last line of tile row 0 (even seeds) or 1 (odd seeds) of frame 2 has passed the binning of the
// motion search, so the search's pipeline registers still hold that line's last word when the
// reset comes. The sensor runs on. Frame 3 restarts and frames 4 to 7 search again. The reset
// frame has no stagger and a line period of 768 cycles, in which a line's last word is binned
// about 220 cycles into period y + 2 and the next line's first word a period later, so the reset
// falls about 350 cycles clear of both.
class test_reset_tile_row_end extends test_motion;
  localparam int Period = 768;
  localparam int SearchLag = 2;  // whole line periods from a line's start to its last binned word

  int steps_before[$] = '{16, 14, -14, 16};
  int steps_after[$] = '{16, 16, -16, 14, 14, -16, -14, -14, 16, 2};
  int row;

  function new(ant_env e);
    super.new(e);
    cfg.period = Period;
    cfg.derive();
    row = int'(e.seed % 2);
    void'($value$plusargs("RESET_ROW=%d", row));
  endfunction

  virtual task body();
    ant_sensor_frame f;
    int steps[$];
    longint unsigned refine_after;
    longint reset_at;
    int epoch;
    int checked = 0;
    int restarted = 0;

    steps = {steps_before, steps_after};
    scene = shift_scene(32'h7e5e7, steps);
    setup();
    send_clean(2);
    f = frame(0, 0);
    send(f);
    send_clean(steps_after.size() / 2);

    // Line 16 row + 15 of frame 2 has been binned, and line 16 row + 16 has not.
    reset_at = f.start_cycle + longint'(16 * row + 15 + SearchLag) * f.line_period
        + 3 * f.line_period / 4;
    env.wait_until(reset_at);
    epoch = env.sb.epoch;
    ant_log::info($sformatf("reset at cycle %0d, after line %0d of frame 2 reached the search",
                            reset_at, 16 * row + 15));
    env.reset_dut(5);
    first_access_after_reset();
    setup();
    refine_after = env.sys.refine_cycles;
    env.drain();

    // Frame 0 of the new epoch restarts, and every later one searches.
    if (env.sb.epoch != epoch + 1) ant_log::error("the scoreboard saw no reset");
    foreach (env.sb.results[i])
    if (env.sb.results[i].epoch == epoch + 1) begin
      checked++;
      if (env.sb.results[i].restarted) restarted++;
    end
    if (checked != steps_after.size() / 2 || restarted != 1)
      ant_log::error($sformatf("%0d frames after the reset, %0d restarted; expected %0d and 1",
                               checked, restarted, steps_after.size() / 2));
    expect_refine(1, refine_after);
    expect_counter(ANT_EV_FRAME_DONE, steps_after.size() / 2);
    expect_counter(ANT_EV_REF_RESTART, 1);
    for (int i = 2; i + 1 < steps_after.size(); i += 2)
    expect_vector(steps_after[i], steps_after[i+1]);
  endtask
endclass

// TEST FACTORY
function automatic ant_test make_test_reset(string name, ant_env env);
  case (name)
    "reset_tile_row_end": begin
      test_reset_tile_row_end t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
