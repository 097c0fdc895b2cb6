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

// REFERENCE FILL AFTER THE FRAME'S INPUT
// One 64 x 16 exposure whose texture moves 4 pixels right every frame and 2 lines down every
// other frame, ME_EN 1, 1, 0, 1 committed frame by frame. From the first AR of frames 2 and 3 the
// memory holds R for 1,200 cycles, so each of their fills lands after the frame's last input line.
// Frame 2 has ME_EN 0, so its tile row is done before its fill arrives, and frame 3 must still
// wait for its own reference rows.
class test_me_late_fill extends test_motion;
  localparam int PERIOD = 40;
  localparam int HOLD = 1200;
  localparam int BLANKING = 40;  // periods, so each frame starts once the one before is written
  int me_pattern[$] = '{1, 1, 0, 1};
  bit held[$] = '{0, 0, 1, 1};
  int searched_frame = 3;  // the frame whose vectors a stale reference would change
  int steps[$];
  ant_sensor_frame frames[$];
  longint input_end[$];  // last beat of each frame's line H-1

  function new(ant_env e);
    super.new(e);
    cfg.width = 64;
    cfg.height = 16;
    cfg.expn = 1;
    cfg.frac = 2;

    // The scene scales its texture to the longest ratio, which keeps it below the clip of the one
    // exposure at 4.0.
    cfg.ratio1 = 'h0400;
    cfg.ratio2 = 'h0400;
    cfg.tnr_en = 1;
    cfg.period = PERIOD;
    cfg.derive();
    cfg.rd_wdog = 65535;
  endfunction

  virtual function void knobs();
    env.sink.ready_percent = 100;
    env.sink.stall_permille = 0;
    env.axi.ar_ready_percent = 100;
    env.axi.aw_ready_percent = 100;
    env.axi.w_ready_percent = 100;
    env.axi.lat_min = 20;
    env.axi.lat_max = 40;
    env.axi.r_gap_percent = 0;
    env.axi.b_lat_min = 5;
    env.axi.b_lat_max = 30;
    env.axi.r_hold_for = HOLD;
    env.axi.r_logged = 1;
  endfunction

  function bit [31:0] fill_base(int n);
    return (n % 2 == 0) ? cfg.base_b : cfg.base_a;
  endfunction

  // Called once the frames are on the timeline, before any of them starts.
  virtual function void faults();
  endfunction

  // Called at the start of frame n, after its hold is armed.
  virtual task frame_started(int n);
  endtask

  // INPUT AS THE SENSOR PORT CARRIED IT
  task watch_input();
    int lines = 0;
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.rst_n && env.sen.tvalid) begin
        if (env.sen.tuser[0]) lines = 0;
        if (env.sen.tlast) begin
          lines++;
          if (lines == int'(cfg.height)) input_end.push_back(env.now());
        end
      end
    end
  endtask

  // FILL BEATS OF FRAME n
  // R beats taken between the frame's start and the next frame's start at addresses of its
  // reference buffer.
  function void fill_beats(int n, ref ant_r_rec_t beats[$]);
    bit [31:0] base = fill_base(n);
    bit [31:0] upto = base + 32'(int'(cfg.height)) * 32'(cfg.pitch);
    longint next = (n + 1 < frames.size()) ? frames[n+1].start_cycle : env.now();
    beats.delete();
    foreach (env.axi.r_log[i])
    if (env.axi.r_log[i].cycle >= frames[n].start_cycle && env.axi.r_log[i].cycle < next &&
        env.axi.r_log[i].addr >= base && env.axi.r_log[i].addr < upto)
      beats.push_back(env.axi.r_log[i]);
  endfunction

  // Every fill beat of a held frame comes more than a line period after its last input line, by
  // when a row that needs no reference has its vectors. Every line of the reference is read, also
  // after an error beat.
  function void check_late(int n, int expected_beats);
    ant_r_rec_t beats[$];
    longint first = -1;
    longint last = -1;
    fill_beats(n, beats);
    foreach (beats[i]) begin
      if (first < 0 || beats[i].cycle < first) first = beats[i].cycle;
      if (beats[i].cycle > last) last = beats[i].cycle;
    end
    if (beats.size() != expected_beats) begin
      ant_log::error($sformatf("frame %0d: %0d fill beats, expected %0d", n, beats.size(),
                               expected_beats));
    end else begin
      ant_log::info($sformatf(
          "frame %0d ME_EN %0d: last input line ends at %0d, fill beats at %0d to %0d, from the frame start",
          n, me_pattern[n], input_end[n] - frames[n].start_cycle, first - frames[n].start_cycle,
          last - frames[n].start_cycle));
      if (first <= input_end[n] + longint'(PERIOD))
        ant_log::error($sformatf("frame %0d: a fill beat in cycle %0d, its last input line ended in %0d",
                                 n, first, input_end[n]));
    end
  endfunction

  virtual task body();
    ant_sensor_frame f;
    ant_frame_result_t r;
    int frame_count = me_pattern.size();

    for (int n = 1; n < frame_count; n++) begin
      steps.push_back(-4);
      steps.push_back((n % 2 == 1) ? -2 : 0);
    end
    scene = shift_scene(32'h1a7ef1, steps);
    cfg.me_en = me_pattern[0];
    setup();
    for (int n = 0; n < frame_count; n++) begin
      f = frame(0, 0);
      f.vblank = (BLANKING > f.min_vblank()) ? BLANKING : f.min_vblank();
      frames.push_back(f);
      send(f);
    end
    faults();
    ant_log::info($sformatf("late fill: %s, ME_EN %p, R held %0d cycles in frames %p",
                            cfg.describe(), me_pattern, HOLD, held));
    fork
      watch_input();
    join_none

    // ME_EN of frame n is committed once frame n-1 has opened, and R is held from the first AR
    // of a held frame's fill.
    for (int n = 0; n < frame_count; n++) begin
      if (n > 0) begin
        env.wait_until(frames[n-1].start_cycle + longint'(4 * PERIOD));
        cfg.me_en = me_pattern[n];
        env.apb.write(ANT_REG_CTRL, cfg.ctrl_word());
        env.apb.write(ANT_REG_COMMAND, 32'h1);
        if (env.now() + 2 * PERIOD > frames[n].start_cycle)
          ant_log::error($sformatf("ME_EN of frame %0d committed in cycle %0d, too close to its start",
                                   n, env.now()));
      end
      env.wait_until(frames[n].start_cycle - 1);
      if (held[n]) env.axi.hold_r_at(fill_base(n));
      frame_started(n);
    end
    env.drain();

    // EVERY FRAME CHECKED
    if (env.sb.frames_checked != frame_count || env.sb.frames_data_checked != frame_count)
      ant_log::error($sformatf("%0d frames checked (%0d with data), the test sends %0d",
                               env.sb.frames_checked, env.sb.frames_data_checked, frame_count));
    if (input_end.size() != frame_count)
      ant_log::error($sformatf("%0d frames ended at the input, the test sends %0d",
                               input_end.size(), frame_count));
    for (int n = 0; n < frame_count; n++)
    if (env.sb.result_of(env.sb.epoch, n, r))
      ant_log::info($sformatf("frame %0d ME_EN %0d restarted %0d: %0d tiles with a vector in the model",
                              n, me_pattern[n], r.restarted, r.moved_tiles));

    // THE CASE WAS REACHED
    if (input_end.size() == frame_count)
      for (int n = 0; n < frame_count; n++)
      if (held[n]) check_late(n, int'(cfg.height) * int'(cfg.width) / 16);
    if (!env.sb.result_of(env.sb.epoch, searched_frame, r))
      ant_log::error($sformatf("frame %0d never closed", searched_frame));
    else if (r.restarted || r.moved_tiles == 0)
      ant_log::error($sformatf(
          "frame %0d: restarted %0d, %0d tiles with a vector in the model, the case needs a search that moves",
          searched_frame, r.restarted, r.moved_tiles));
    checks();
    expect_counter(ANT_EV_POOL_FULL, 0);
    expect_counter(ANT_EV_LINE_DROP, 0);
    expect_counter(ANT_EV_FRAME_DROP, 0);
    expect_counter(ANT_EV_LINE_MISSING, 0);
  endtask

  virtual task checks();
    expect_reference_used(frames.size() - 1);
    expect_counter(ANT_EV_REF_RESTART, 1);
  endtask
endclass

// LATE FILL STOP
// As the late fill, with SLVERR on one word of reference line 15 in frame 2, which has ME_EN 0.
// The error beat and the stop beat come after frame 2's tile row is done. A read error leaves
// both buffers invalid, so frame 3 restarts and issues no read, and frame 4, with ME_EN 1 and its
// fill held, is the first frame after the stop that searches.
class test_me_late_fill_stop extends test_me_late_fill;
  localparam int ERROR_LINE = 15;
  localparam int ERROR_WORD = 2;
  bit [31:0] error_addr;

  function new(ant_env e);
    super.new(e);
    me_pattern = '{1, 1, 0, 1, 1};
    held = '{0, 0, 1, 0, 1};
    searched_frame = 4;
  endfunction

  function void faults();
    error_addr = fill_base(2) + 32'(ERROR_LINE) * 32'(cfg.pitch) + 32'(32 * ERROR_WORD);
    env.read_error(error_addr, error_addr + 31, ANT_AXI_RESP_SLVERR);
  endfunction

  // Frame 2's reads are over long before frame 3 starts, and frame 4 reads the same buffer.
  task frame_started(int n);
    if (n == 3) env.clear_errors();
  endtask

  task checks();
    ant_frame_result_t r;
    ant_r_rec_t beats[$];
    int errors = 0;
    fill_beats(2, beats);
    foreach (beats[i])
    if (beats[i].resp != ANT_AXI_RESP_OKAY) begin
      errors++;
      if (beats[i].addr != error_addr || input_end.size() < 3 ||
          beats[i].cycle <= input_end[2] + longint'(PERIOD))
        ant_log::error($sformatf("error beat at %08h in cycle %0d, expected at %08h after cycle %0d",
                                 beats[i].addr, beats[i].cycle, error_addr,
                                 input_end.size() < 3 ? -1 : input_end[2] + longint'(PERIOD)));
    end
    if (errors != 1)
      ant_log::error($sformatf("%0d error beats in frame 2's fill, expected 1", errors));
    if (!env.sb.result_of(env.sb.epoch, 3, r) || !r.restarted)
      ant_log::error("frame 3 did not restart after frame 2's read error");
    foreach (env.axi.ar_log[i])
    if (env.axi.ar_log[i].cycle >= frames[3].start_cycle &&
        env.axi.ar_log[i].cycle < frames[4].start_cycle)
      ant_log::error($sformatf("AR at %08h in cycle %0d, frame 3 runs without a reference",
                               env.axi.ar_log[i].addr, env.axi.ar_log[i].cycle));
    expect_reference_used(3);
    expect_counter(ANT_EV_RD_ERR, 1);
    expect_counter(ANT_EV_REF_RESTART, 2);
  endtask
endclass

// FILL STOP RIGHT AFTER TILE ROW 0'S REFERENCE
// One 64 x 64 exposure whose texture moves by a random even step every frame. In every odd frame
// R is held from the fill's first AR until tile row 0 has its 16 lines and waits for its
// reference, and then flows back to back. SLVERR on word j of reference line 32, j = 0 to 3 in
// frames 1, 3, 5 and 7, comes j + 1 beats after the last beat of line 31. Row 0 has every line it
// needs and keeps its vectors, and rows 1 to 3 run without a reference. The error leaves both
// buffers invalid, so each even frame restarts.
class test_me_fill_stop_race extends test_me_late_fill;
  localparam int FRAMES = 8;
  localparam int ERROR_LINE = 32;
  int hold;
  bit [31:0] error_addr[FRAMES];
  longint row0_input_end[FRAMES];  // last beat of input line 15
  longint first_output[FRAMES];

  function new(ant_env e);
    super.new(e);
    cfg.height = 64;
    cfg.derive();
    hold = 700 + 50 * int'(e.seed % 4);
  endfunction

  // Row 0's last line arrives about 640 cycles into the frame, so a hold of 700 cycles or more
  // keeps the row waiting while the pool takes the lines behind it.
  virtual function void knobs();
    super.knobs();
    env.axi.r_hold_for = hold;
  endfunction

  function int error_word(int n);
    return (n - 1) / 2;
  endfunction

  task watch_rows();
    int frame_in = -1;
    int lines = 0;
    int frame_out = -1;
    forever begin
      @(posedge env.sys.clk);
      if (!env.sys.rst_n) continue;
      if (env.sen.tvalid) begin
        if (env.sen.tuser[0]) begin
          frame_in++;
          lines = 0;
        end
        if (env.sen.tlast && ++lines == 16 && frame_in >= 0 && frame_in < FRAMES)
          row0_input_end[frame_in] = env.now();
      end
      if (env.out.tvalid && env.out.tready && env.out.tuser[0] && ++frame_out < FRAMES)
        first_output[frame_out] = env.now();
    end
  endtask

  // The frame's R beats in its fill window: lines 0 to 31 whole and OKAY, and one error beat at
  // the chosen word, j + 1 cycles after line 31's last beat. That beat must come before the
  // frame's first output beat and four line periods after row 0's last input line, which covers
  // the two lines that concealment waits for.
  function void check_case(int n);
    ant_r_rec_t beats[$];
    ant_frame_result_t r;
    bit [31:0] line32 = fill_base(n) + 32'(ERROR_LINE) * 32'(cfg.pitch);
    bit [31:0] last31 = line32 - 32'(cfg.pitch) + 32'(2 * int'(cfg.width) - 32);
    longint last31_cycle = -1;
    longint error_cycle = -1;
    int filled = 0;
    int errors = 0;
    int j = error_word(n);

    fill_beats(n, beats);
    foreach (beats[i]) begin
      if (beats[i].resp != ANT_AXI_RESP_OKAY) begin
        errors++;
        if (beats[i].addr == error_addr[n]) error_cycle = beats[i].cycle;
      end else if (beats[i].addr < line32) begin
        filled++;
      end
      if (beats[i].addr == last31 && beats[i].resp == ANT_AXI_RESP_OKAY)
        last31_cycle = beats[i].cycle;
    end
    ant_log::info($sformatf(
        "frame %0d: line 15 in at %0d, line 31's last R beat at %0d, SLVERR on word %0d of line 32 at %0d, first output beat at %0d, from the frame start",
        n, row0_input_end[n] - frames[n].start_cycle, last31_cycle - frames[n].start_cycle, j,
        error_cycle - frames[n].start_cycle, first_output[n] - frames[n].start_cycle));
    if (filled != ERROR_LINE * int'(cfg.width) / 16 || errors != 1 || error_cycle < 0 ||
        last31_cycle < 0)
      ant_log::error($sformatf(
          "frame %0d: %0d OKAY beats of lines 0 to 31 and %0d error beats, expected %0d and 1 at %08h",
          n, filled, errors, ERROR_LINE * int'(cfg.width) / 16, error_addr[n]));
    else if (error_cycle - last31_cycle != j + 1)
      ant_log::error($sformatf("frame %0d: error beat %0d cycles after line 31's last beat, expected %0d",
                               n, error_cycle - last31_cycle, j + 1));
    if (row0_input_end[n] == 0 || row0_input_end[n] + 4 * PERIOD > last31_cycle ||
        first_output[n] <= last31_cycle)
      ant_log::error($sformatf(
          "frame %0d: tile row 0 did not wait for line 31 (line 15 in at %0d, first output beat at %0d)",
          n, row0_input_end[n], first_output[n]));

    // The model gives rows 1 to 3 zero vectors, so its count is row 0's.
    if (!env.sb.result_of(env.sb.epoch, n, r)) begin
      ant_log::error($sformatf("frame %0d never closed", n));
      return;
    end
    ant_log::info($sformatf("frame %0d: %0d tiles of row 0 with a vector in the model", n,
                            r.moved_tiles));
    if (r.restarted || r.moved_tiles == 0)
      ant_log::error($sformatf(
          "frame %0d: restarted %0d, %0d tiles of row 0 with a vector in the model, expected a search that moves",
          n, r.restarted, r.moved_tiles));
  endfunction

  virtual task body();
    ant_sensor_frame f;
    ant_frame_result_t r;

    for (int n = 1; n < FRAMES; n++) begin
      steps.push_back(2 * rng.range(1, 4) * (rng.chance(50) ? 1 : -1));
      steps.push_back(2 * rng.range(-4, 4));
    end
    scene = shift_scene(32'h5709ace, steps);
    setup();
    for (int n = 0; n < FRAMES; n++) begin
      f = frame(0, 0);
      f.vblank = (BLANKING > f.min_vblank()) ? BLANKING : f.min_vblank();
      frames.push_back(f);
      send(f);
    end
    ant_log::info($sformatf("fill stop race: %s, steps %p, R held %0d cycles in odd frames",
                            cfg.describe(), steps, hold));
    fork
      watch_rows();
    join_none

    // The error of the frame before is over once its restarted successor starts.
    for (int n = 1; n < FRAMES; n += 2) begin
      env.wait_until(frames[n].start_cycle - 1);
      env.clear_errors();
      error_addr[n] = fill_base(n) + 32'(ERROR_LINE) * 32'(cfg.pitch) + 32'(32 * error_word(n));
      env.read_error(error_addr[n], error_addr[n] + 31, ANT_AXI_RESP_SLVERR);
      env.axi.hold_r_at(fill_base(n));
    end
    env.drain();

    if (env.sb.frames_checked != FRAMES || env.sb.frames_data_checked != FRAMES)
      ant_log::error($sformatf("%0d frames checked (%0d with data), the test sends %0d",
                               env.sb.frames_checked, env.sb.frames_data_checked, FRAMES));
    for (int n = 0; n < FRAMES; n += 2)
    if (!env.sb.result_of(env.sb.epoch, n, r) || !r.restarted)
      ant_log::error($sformatf("frame %0d did not restart", n));
    for (int n = 1; n < FRAMES; n += 2) check_case(n);
    expect_counter(ANT_EV_RD_ERR, FRAMES / 2);
    expect_counter(ANT_EV_REF_RESTART, FRAMES / 2);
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
    "me_late_fill": begin
      test_me_late_fill t = new(env);
      return t;
    end
    "me_late_fill_stop": begin
      test_me_late_fill_stop t = new(env);
      return t;
    end
    "me_fill_stop_race": begin
      test_me_fill_stop_race t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
