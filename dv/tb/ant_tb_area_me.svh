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

// RESET DURING A SEARCH
// Frames 1 and 2 search against a moving texture. The block is reset in the cycle after one of
// frame 2's refine requests, with the sensor running on. Frame 3 restarts and frames 4 to 7 search
// again with steps of 16 and 14. The reset follows one of the first refine requests of a tile row,
// whose search starts once the fill has brought its last reference line.
class test_me_reset_search extends test_motion;
  int steps_before[$] = '{16, 16, -16, -14};
  int steps_after[$] = '{14, 16, -16, 16, 16, -16, -14, 14, 2, 16};
  int row;  // the reset follows a refine after frame 2's tile row 0 (even seeds) or 1 (odd)
  int requests;  // refine request cycles of that row before the reset

  function new(ant_env e);
    super.new(e);
    row = int'(e.seed % 2);
    requests = rng.range(1, 3);
    void'($value$plusargs("RESET_ROW=%d", row));
    void'($value$plusargs("RESET_REQUESTS=%d", requests));
  endfunction

  // Returns in the cycle after the given number of refine request cycles, or at frame next's start.
  task wait_refine(ant_sensor_frame next);
    longint unsigned count = env.sys.refine_cycles;
    while (env.sys.refine_cycles - count < longint'(requests) && env.now() < next.start_cycle)
      env.wait_cycles(1);
    if (env.sys.refine_cycles - count < longint'(requests))
      ant_log::error($sformatf("%0d refine cycles after line period %0d, the test waits for %0d",
                               env.sys.refine_cycles - count, 16 * row + 16, requests));
  endtask

  virtual task body();
    ant_sensor_frame f;
    ant_sensor_frame next;
    int steps[$];
    longint unsigned refine_after;
    longint reset_cycle;
    int epoch;
    int checked = 0;
    int restarted = 0;
    bit [31:0] status;
    bit [31:0] done;
    bit [31:0] restarts;

    steps = {steps_before, steps_after};
    scene = shift_scene(32'h5e7, steps);
    setup();
    send_clean(2);
    f = frame();
    send(f);
    next = frame();
    send(next);
    send_clean(steps_after.size() / 2 - 1);

    // Frames 0 and 1 are out and frame 2 is open.
    wait_period(f, 16 * row + 16);
    env.apb.read(ANT_REG_STATUS, status);
    env.apb.read(ANT_REG_CNT_BASE + 12'(4 * ANT_EV_FRAME_DONE), done);
    env.apb.read(ANT_REG_CNT_BASE + 12'(4 * ANT_EV_REF_RESTART), restarts);
    if (!status[0] || done[15:0] != 2 || restarts[15:0] != 1)
      ant_log::error($sformatf(
          "before the reset: BUSY %0d, %0d frames done, %0d restarted; expected 1, 2, 1",
          status[0], done[15:0], restarts[15:0]));

    // Frame 2's search of the row is running; the reset follows its request.
    wait_refine(next);
    reset_cycle = env.now();
    epoch = env.sb.epoch;
    ant_log::info($sformatf(
        "reset at cycle %0d, line period %0d of frame 2, %0d refine cycles after line period %0d",
        reset_cycle, (reset_cycle - f.start_cycle) / f.line_period, requests, 16 * row + 16));
    if (reset_cycle >= f.start_cycle + longint'(cfg.height) * f.line_period)
      ant_log::error("the reset came after frame 2's last line");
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
    "me_reset_search": begin
      test_me_reset_search t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
