// FULL-WIDTH MOTION UNDER LOAD
// Three exposures of 960 beats a line at the 4,259-cycle period of 60 fps and the largest
// stagger, every feature on, a random global motion, a slow DRAM and output stalls inside the
// back-pressure limit.
class test_me_full_width extends test_motion;
  localparam int PERIOD = 4259;
  int frames = 3;
  int steps[$];  // dx, dy of each frame from the one before
  longint progress_every = 0;  // cycles between progress lines, 0 for none

  function new(ant_env e);
    super.new(e);
    cfg.width = 3840;
    cfg.height = 64;
    cfg.period = PERIOD;
    cfg.ghost_en = 1;
    cfg.dpcd_en = 1;
    cfg.dpcs_en = 1;
    cfg.derive();
  endfunction

  // The output needs 960 of every 4,259 cycles, so 70% ready clears a stall of 1.5 periods
  // long before the next may start.
  virtual function void knobs();
    env.sink.ready_percent = 70;
    env.sink.stall_permille = 1;
    env.sink.stall_max = 3 * PERIOD / 2;
    env.sink.stall_gap = 6 * PERIOD;
    env.axi.lat_min = 100;
    env.axi.lat_max = 400;
    env.axi.r_gap_percent = 30;
    env.axi.ar_ready_percent = 60;
    env.axi.aw_ready_percent = 40;
    env.axi.w_ready_percent = 70;
  endfunction

  // STUCK PIXELS AND DEFECT MAP
  // The map is loaded while both shadow banks still hold DPCS_EN = 0 from reset.
  task defects();
    int w = int'(cfg.width);
    int h = int'(cfg.height);
    int entries[$];
    int y;
    int x;
    repeat (48) begin
      y = rng.range(0, h - 1);
      x = rng.range(0, w - 1);
      scene.set_stuck(rng.range(0, 2), y, x, rng.chance(50) ? 12'd4095 : 12'd0);
      if (rng.chance(50)) entries.push_back(y * 4096 + x);
    end
    repeat (64) entries.push_back(rng.range(0, h - 1) * 4096 + rng.range(0, w - 1));
    entries.sort();
    env.apb.write(ANT_REG_DPC_MAP_CTRL, 32'h1);
    foreach (entries[i])
    env.apb.write(ANT_REG_DPC_MAP_DATA, {4'd0, 12'(entries[i] / 4096), 4'd0, 12'(entries[i] % 4096)});
  endtask

  task progress();
    forever begin
      env.wait_cycles(progress_every);
      ant_log::info($sformatf("progress: cycle %0d, %0d input and %0d output beats, %0d frames checked",
                              env.now(), env.sensor.beats_sent, env.sink.count,
                              env.sb.frames_checked));
      $fflush();
    end
  endtask

  virtual task body();
    longint unsigned start_count;
    longint t0;
    for (int n = 1; n < frames; n++) begin
      steps.push_back(2 * rng.range(-8, 8));
      steps.push_back(2 * rng.range(-8, 8));
    end
    scene = shift_scene(32'hf011, steps);
    defects();
    setup();
    env.max_cycles = longint'(frames) * (int'(cfg.height) + 60) * PERIOD + 1000000;
    if (progress_every > 0)
      fork
        progress();
      join_none
    ant_log::info($sformatf("full width: %s, steps %p", cfg.describe(), steps));
    start_count = env.sys.refine_cycles;
    t0 = env.now();
    repeat (frames) send(frame(16, 16));
    env.drain();
    ant_log::info($sformatf(
        "full width: %0d cycles, %0d input beats, %0d output beats, output stalled %0d cycles in long stalls, up to %0d reads queued",
        env.now() - t0, env.sensor.beats_sent, env.sink.count, env.sink.stall_cycles,
        env.axi.max_reads_out));

    if (env.sb.frames_checked != frames || env.sb.frames_data_checked != frames)
      ant_log::error($sformatf("%0d frames checked (%0d with data), the test sends %0d",
                               env.sb.frames_checked, env.sb.frames_data_checked, frames));
    expect_reference_used(frames - 1);
    expect_refine(1, start_count);
    for (int i = 0; i + 1 < steps.size(); i += 2)
    if (steps[i] != 0 || steps[i+1] != 0) expect_vector(steps[i], steps[i+1]);
    expect_counter(ANT_EV_POOL_FULL, 0);
    expect_counter(ANT_EV_LINE_DROP, 0);
    expect_counter(ANT_EV_FRAME_DROP, 0);
    expect_counter(ANT_EV_LINE_MISSING, 0);
    expect_nonzero(ANT_EV_DPC_STATIC);
    expect_nonzero(ANT_EV_DPC_DYNAMIC);
  endtask
endclass

// FULL FRAME
// Three 3840 x 2160 frames, for make full-frame. The buffers are 16 MB apart because one frame
// takes 16.6 MB at a pitch of 7,680 bytes.
class test_me_full_frame extends test_me_full_width;
  function new(ant_env e);
    super.new(e);
    frames = 3;
    progress_every = 1000000;
    cfg.height = 2160;
    cfg.base_a = 32'h0100_0000;
    cfg.base_b = 32'h0200_0000;
    cfg.derive();
  endfunction
endclass

// TEST FACTORY
function automatic ant_test make_test_me(string name, ant_env env);
  case (name)
    "me_full_width": begin
      test_me_full_width t = new(env);
      return t;
    end
    "me_full_frame": begin
      test_me_full_frame t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
