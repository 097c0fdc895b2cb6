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
    repeat (frames) send(frame(ANT_MAX_STAGGER, ANT_MAX_STAGGER));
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

// ME_EN TOGGLED BETWEEN FRAMES
// The reference stays valid in every frame after the first while CTRL.ME_EN follows 0, 1, 0, 1,
// 1, 0, 1 and then random values. The scene is a global shift with a textured object that moves
// on its own. A long read latency keeps the fill behind the input, so every frame after an
// ME_EN = 0 frame must wait for its own reference rows before its first tile row is searched.
// In the last 24 line periods of an ME_EN = 0 frame the latency is longer still, so that frame's
// last reference lines arrive after its last input line.
class test_me_enable_toggle extends test_motion;
  localparam int OBJECT_WIDTH = 64;
  localparam int OBJECT_HEIGHT = 48;
  int me_pattern[$] = '{0, 1, 0, 1, 1, 0, 1};
  int extra_frames = 5;
  int steps[$];  // global dx, dy of each frame from the one before
  int object_dx;  // object motion per frame
  int object_dy;
  int period;
  int lat_min;
  int lat_max;
  int tail_min;  // latency at the end of an ME_EN = 0 frame
  int tail_max;
  ant_sensor_frame frames[$];
  longint unsigned refine_at[$];  // refine count at each frame's window start
  longint last_beats[$];  // cycle of every RLAST

  function new(ant_env e);
    super.new(e);
    cfg.width = (e.seed % 2 == 0) ? 256 : 512;
    cfg.height = 128;
    void'($value$plusargs("ME_WIDTH=%d", cfg.width));
    cfg.derive();
    period = int'(cfg.line_period());

    // The read watchdog is at its largest value.
    cfg.rd_wdog = 65535;
  endfunction

  // Tile row 0 needs 32 reference lines, which take two read rounds at W = 256 and four at
  // W = 512 with 16 bursts in flight. The latency puts those rounds past line 15 of a frame and
  // stays within what the line pool absorbs.
  virtual function void knobs();
    super.knobs();
    lat_min = (cfg.width == 256) ? 9 * period : 4 * period;
    lat_max = (cfg.width == 256) ? 12 * period : 6 * period;
    tail_min = 30 * period;
    tail_max = 40 * period;
    void'($value$plusargs("LAT_MIN=%d", lat_min));
    void'($value$plusargs("LAT_MAX=%d", lat_max));
    void'($value$plusargs("TAIL_MIN=%d", tail_min));
    void'($value$plusargs("TAIL_MAX=%d", tail_max));
    env.axi.lat_min = lat_min;
    env.axi.lat_max = lat_max;
    env.axi.r_gap_percent = 40;
    env.axi.ar_ready_percent = 50;
  endfunction

  // Every line from H-16 on is needed by tile row H/16-2, so a late tail stalls the input for
  // about 16 line periods, which the pool holds. The blanking before the next frame is longer.
  task slow_tails();
    foreach (frames[n]) begin
      if (n == 0 || me_pattern[n] != 0) continue;
      env.wait_until(frames[n].start_cycle + longint'(int'(cfg.height) - 24) * frames[n].line_period);
      env.axi.lat_min = tail_min;
      env.axi.lat_max = tail_max;
      env.wait_until(frames[n].start_cycle +
                     longint'(int'(cfg.height) + frames[n].offset(2)) * frames[n].line_period);
      env.axi.lat_min = lat_min;
      env.axi.lat_max = lat_max;
    end
  endtask

  // SCENE
  // Shift texture for the background, a second texture pasted in a moving rectangle, kept as
  // file pixels so that the sensor plays them unchanged.
  function ant_scene toggle_scene(int frame_count);
    ant_scene background;
    ant_scene object;
    ant_scene s;
    int w = int'(cfg.width);
    int h = int'(cfg.height);
    int ox = (object_dx > 0) ? 16 : w - 16 - OBJECT_WIDTH;
    int oy = (object_dy > 0) ? 16 : h - 16 - OBJECT_HEIGHT;
    bit in_object;

    background = shift_scene(32'h70991e, steps);
    object = new(SCENE_SHIFT, 32'(env.seed) ^ 32'h0b1ec7);
    object.follow(cfg);
    s = new(SCENE_FILE, 32'(env.seed));
    s.follow(cfg);
    s.file_frames = frame_count;
    s.file_pixels = new[3 * frame_count];
    for (int n = 0; n < frame_count; n++) begin
      object.shift_x.push_back(-(ox + n * object_dx));
      object.shift_y.push_back(-(oy + n * object_dy));
    end
    for (int n = 0; n < frame_count; n++) begin
      int left = ox + n * object_dx;
      int top = oy + n * object_dy;
      for (int e = 0; e < 3; e++) begin
        s.file_pixels[3*n+e] = new[w * h];
        for (int y = 0; y < h; y++)
        for (int x = 0; x < w; x++) begin
          in_object = x >= left && x < left + OBJECT_WIDTH && y >= top && y < top + OBJECT_HEIGHT;
          s.file_pixels[3*n+e][y*w+x] = in_object ? object.pixel(n, e, y, x) :
              background.pixel(n, e, y, x);
        end
      end
    end
    return s;
  endfunction

  // Distinct global steps, none zero and none equal to the object's vector, so that each frame's
  // step shows up as its own vector.
  function void draw_motion(int frame_count);
    int dx;
    int dy;
    bit taken;
    object_dx = (rng.chance(50) ? 1 : -1) * 2 * rng.range(3, 5);
    object_dy = (rng.chance(50) ? 1 : -1) * 2 * rng.range(1, 2);
    for (int n = 1; n < frame_count; n++) begin
      do begin
        dx = 2 * rng.range(-7, 7);
        dy = 2 * rng.range(-7, 7);
        taken = (dx == 0 && dy == 0) || (dx == -object_dx && dy == -object_dy);
        for (int i = 0; i + 1 < steps.size(); i += 2)
        if (steps[i] == dx && steps[i+1] == dy) taken = 1;
      end while (taken);
      steps.push_back(dx);
      steps.push_back(dy);
    end
  endfunction

  // REFINE COUNT BY FRAME
  // Frame n's requests come after its line 15 has started on the wire. Every request of the frame
  // before comes before that frame's last output beat, which is checked to lie earlier.
  function longint window_start(int n);
    return frames[n].start_cycle + longint'(15) * frames[n].line_period;
  endfunction

  task count_refines();
    foreach (frames[n]) begin
      env.wait_until(window_start(n));
      refine_at.push_back(env.sys.refine_cycles);
    end
  endtask

  // R bursts complete in AR order, so burst k of the log ends at last_beats[k].
  task watch_reads();
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.rst_n && env.axi_vif.rvalid && env.axi_vif.rready && env.axi_vif.rlast)
        last_beats.push_back(env.now());
    end
  endtask

  // Arrival of frame n's last reference line against the end of its last input line, in cycles
  // after it (negative when earlier).
  function longint report_fill(int n);
    bit [31:0] base = (n % 2 == 0) ? cfg.base_b : cfg.base_a;
    bit [31:0] last = base + 32'(int'(cfg.height) - 1) * 32'(cfg.pitch);
    longint next = (n + 1 < frames.size()) ? frames[n+1].start_cycle : longint'(env.now());
    longint last_line = frames[n].start_cycle + longint'(int'(cfg.height) +
        frames[n].offset(2)) * frames[n].line_period;
    longint arrived = -1;
    foreach (env.axi.ar_log[i])
    if (env.axi.ar_log[i].cycle >= frames[n].start_cycle && env.axi.ar_log[i].cycle < next &&
        env.axi.ar_log[i].addr >= last && env.axi.ar_log[i].addr < last + 32'(2 * cfg.width) &&
        i < last_beats.size())
      arrived = last_beats[i];
    if (arrived < 0) ant_log::error($sformatf("frame %0d: last reference line never read", n));
    ant_log::info($sformatf(
        "frame %0d ME_EN %0d: last reference line in at cycle %0d, %0d cycles %s its last input period ends",
        n, me_pattern[n], arrived, (arrived >= last_line) ? arrived - last_line : last_line - arrived,
        (arrived >= last_line) ? "after" : "before"));
    return arrived - last_line;
  endfunction

  virtual task body();
    int frame_count;
    int used;
    int late_tails = 0;
    longint unsigned seen;
    ant_frame_result_t r;

    repeat (extra_frames) me_pattern.push_back(rng.chance(50));
    frame_count = me_pattern.size();
    draw_motion(frame_count);
    scene = toggle_scene(frame_count);
    cfg.me_en = me_pattern[0];
    setup();
    for (int n = 0; n < frame_count; n++) begin
      frames.push_back(frame(rng.range(0, 4), rng.range(0, 4)));
      send(frames[n]);
    end
    env.max_cycles = env.now() + longint'(frame_count) * (int'(cfg.height) + 80) * period + 1000000;
    ant_log::info($sformatf(
        "enable toggle: %s, ME_EN %p, steps %p, object (%0d, %0d), latency %0d to %0d, tail %0d to %0d",
        cfg.describe(), me_pattern, steps, object_dx, object_dy, lat_min, lat_max, tail_min,
        tail_max));
    fork
      count_refines();
      slow_tails();
      watch_reads();
    join_none

    // ME_EN of frame n is committed once frame n-1 has opened.
    for (int n = 1; n < frame_count; n++) begin
      env.wait_until(frames[n-1].start_cycle + longint'(4) * frames[n-1].line_period);
      if (env.now() + 100 > frames[n].start_cycle)
        ant_log::error($sformatf("no time left to commit ME_EN of frame %0d", n));
      cfg.me_en = me_pattern[n];
      env.apb.write(ANT_REG_CTRL, cfg.ctrl_word());
      env.apb.write(ANT_REG_COMMAND, 32'h1);
    end
    env.drain();
    refine_at.push_back(env.sys.refine_cycles);

    // EVERY FRAME OUT, EVERY LATER FRAME ON ITS REFERENCE
    if (env.sb.frames_checked != frame_count || env.sb.frames_data_checked != frame_count)
      ant_log::error($sformatf("%0d frames checked (%0d with data), the test sends %0d",
                               env.sb.frames_checked, env.sb.frames_data_checked, frame_count));
    if (refine_at.size() != frame_count + 1)
      ant_log::error($sformatf("refine count taken at %0d of %0d window starts",
                               refine_at.size() - 1, frame_count));
    for (int n = 0; n < frame_count && refine_at.size() == frame_count + 1; n++) begin
      if (!env.sb.result_of(env.sb.epoch, n, r)) begin
        ant_log::error($sformatf("frame %0d never closed", n));
        continue;
      end
      if (r.restarted != (n == 0))
        ant_log::error($sformatf("frame %0d restarted %0d, expected %0d", n, r.restarted, n == 0));
      if (n + 1 < frame_count && r.end_cycle >= window_start(n + 1))
        ant_log::error($sformatf("frame %0d ended in cycle %0d, after frame %0d's line 15 began",
                                 n, r.end_cycle, n + 1));
      seen = refine_at[n+1] - refine_at[n];
      ant_log::info($sformatf("frame %0d ME_EN %0d restarted %0d: %0d refine request cycles", n,
                              me_pattern[n], r.restarted, seen));
      if (me_pattern[n] == 1 && n > 0 && seen == 0)
        ant_log::error($sformatf("frame %0d has ME_EN = 1 and a reference but no refine request", n));
      if ((me_pattern[n] == 0 || n == 0) && seen != 0)
        ant_log::error($sformatf("frame %0d: %0d refine request cycles, expected none", n, seen));
      if (n > 0 && report_fill(n) > 0 && me_pattern[n] == 0 && n + 1 < frame_count &&
          me_pattern[n+1] == 1)
        late_tails++;
    end

    // The stimulus must have produced the case: an ME_EN = 0 frame whose reference lines were
    // still arriving after its input, followed by a searched frame.
    if (late_tails == 0)
      ant_log::error("no ME_EN = 0 frame before a searched frame had its fill end after its input");
    ant_log::info($sformatf("%0d ME_EN = 0 frames with a late fill before a searched frame",
                            late_tails));

    // Each searched frame's own global step, and the object's vector in some frame
    used = 0;
    for (int n = 1; n < frame_count; n++)
    if (me_pattern[n] == 1) begin
      expect_vector(steps[2*n-2], steps[2*n-1]);
      used++;
    end
    if (used < 4) ant_log::error($sformatf("only %0d frames searched with a reference", used));
    expect_vector(-object_dx, -object_dy);
    expect_reference_used(frame_count - 1);
    expect_counter(ANT_EV_REF_RESTART, 1);
    expect_counter(ANT_EV_POOL_FULL, 0);
    expect_counter(ANT_EV_LINE_DROP, 0);
    expect_counter(ANT_EV_FRAME_DROP, 0);
    expect_counter(ANT_EV_LINE_MISSING, 0);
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
    "me_enable_toggle": begin
      test_me_enable_toggle t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
