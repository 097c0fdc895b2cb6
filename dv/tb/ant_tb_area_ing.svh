// BALANCE SATURATION
// From its frame start in period ANT_MAX_STAGGER, the climbing exposure sends two lines a period
// for 64 periods and then one a period until line H-1, so its balance climbs past +63. Exposure 1
// climbs with two exposures at the maximum stagger. Exposure 2 climbs with three, at staggers 0 and
// the maximum, so exposure 1 completes each line in exposure 0's period. Either way the lines run
// ahead of exposure 0 need up to ClimbPeriods - ANT_MAX_STAGGER + 2 slots, and H = 160 keeps their
// numbers below H after the climb, where a balance that wrapped instead of saturating would
// renumber a line.
class test_ing_balance_saturate extends ant_test;
  localparam int ClimbPeriods = 64;
  localparam int PoolNeeded = ClimbPeriods - ANT_MAX_STAGGER + 2;

  int exposure;
  int peak;

  function new(ant_env e, int climbing);
    super.new(e);
    exposure = climbing;
  endfunction

  function ant_sensor_frame staggered_frame();
    return exposure == 1 ? frame(ANT_MAX_STAGGER, 0) : frame(0, ANT_MAX_STAGGER);
  endfunction

  function ant_sensor_frame climbing_frame();
    ant_sensor_frame f = staggered_frame();
    f.shuffle = 0;
    for (int y = 1; y < int'(cfg.height); y++) begin
      int ahead = (y < 2 * ClimbPeriods) ? (y + 1) / 2 : ClimbPeriods;
      f.add(ant_fault::make(FAULT_EARLY, exposure, y, ahead));
    end
    return f;
  endfunction

  // The model keeps the balance of the specification, which has no bound.
  task watch_balance();
    forever begin
      @(posedge env.sys.clk);
      if (env.model.ing.open && env.model.ing.balance[exposure] > peak)
        peak = env.model.ing.balance[exposure];
    end
  endtask

  virtual task body();
    // A smaller pool drops the lines of the climb, so the test refuses to run and fails.
    if (ANT_POOL_SLOTS < PoolNeeded) begin
      ant_log::error($sformatf("the climb needs %0d pool slots and this build has %0d, test not run",
                               PoolNeeded, ANT_POOL_SLOTS));
      return;
    end

    cfg.expn = exposure + 1;
    cfg.height = 160;
    cfg.derive();
    setup();
    fork
      watch_balance();
    join_none
    send(staggered_frame());
    send(climbing_frame());
    send(staggered_frame());
    env.drain();
    ant_log::info($sformatf("exposure %0d's balance peaked at %0d in the model", exposure, peak));
    if (peak <= 63)
      ant_log::error($sformatf("exposure %0d's balance peaked at %0d and never passed +63", exposure,
                               peak));
    if (env.model.ing.overflow_q.size() != 0)
      ant_log::error("the pool overflowed in the model, so a frame went unchecked");
    if (env.sb.frames_data_checked != env.sb.frames_checked)
      ant_log::error($sformatf("only %0d of %0d frames had their data checked",
                               env.sb.frames_data_checked, env.sb.frames_checked));
  endtask
endclass

// OUTPUT REPAIR TAGS
// Records the repaired lines of every output frame as 4 y + exposure, from the output port.
class ant_ing_tag_watch;
  virtual ant_out_if out;
  int frame = -1;
  int line;
  int tags[int][$];

  function new(virtual ant_out_if o);
    out = o;
  endfunction

  task run();
    bit first = 1;
    forever begin
      @(posedge out.clk);
      if (!(out.tvalid && out.tready)) continue;
      if (out.tuser[0] && first) begin
        frame++;
        line = 0;
        tags[frame].delete();
      end
      if (first && frame >= 0)
        for (int e = 0; e < 3; e++) if (out.tuser[1+e]) tags[frame].push_back(4 * line + e);
      first = out.tlast;
      if (out.tlast) line++;
    end
  endtask
endclass

// LOSSES AT THE FRAME EDGES
// Exposure 0 loses the line of exposure 1's and of exposure 2's frame-start period, and
// exposures 1 and 2 lose lines after exposure 0's last line. Only the lost lines may carry REP.
class test_ing_edge_losses extends ant_test;
  ant_ing_tag_watch watch;
  int want[int][$];

  function new(ant_env e);
    super.new(e);
  endfunction

  function int capped(int stagger);
    return stagger < ANT_MAX_STAGGER ? stagger : ANT_MAX_STAGGER;
  endfunction

  // Frame n of the test is output frame n, as no frame is dropped.
  function void lose(ant_sensor_frame f, int n, int e, int y);
    f.add(ant_fault::make(FAULT_LOST, e, y));
    want[n].push_back(4 * y + e);
  endfunction

  virtual task body();
    ant_sensor_frame f;
    int h = int'(cfg.height);
    watch = new(env.out);
    setup();
    fork
      watch.run();
    join_none
    send(frame(6, 6));
    f = frame(6, 6);
    lose(f, 1, 0, f.offset(1));
    send(f);
    f = frame(capped(8), capped(8));
    lose(f, 2, 1, h - 3);
    lose(f, 2, 2, h - 2);
    send(f);
    f = frame(4, capped(8));
    lose(f, 3, 0, f.offset(2));
    send(f);
    send(frame(6, 6));
    env.drain();
    for (int n = 0; n < 5; n++) begin
      int seen[$];
      int expected[$];
      if (watch.tags.exists(n)) seen = watch.tags[n];
      if (want.exists(n)) expected = want[n];
      seen.sort();
      expected.sort();
      if (seen != expected)
        ant_log::error($sformatf("frame %0d: repaired lines (4 y + exposure) %p, expected %p", n,
                                 seen, expected));
    end
  endtask
endclass

// RENUMBERED LINE DROPPED AT THE PORT
// Exposure 2, at staggers 2 and 5, loses lines H-3 and H-2 and sends line H-1 on time. By the
// period of line H-1 the backstop has declared line H-3 missing, so line H-1 takes index H-3 and
// is dropped at the port. At the next period boundary the balance renumbers it to H-1, and as a
// line dropped at the port its new number is declared missing too. Exposure 2 then owes nothing,
// so the frame releases line H-1 at once instead of one period later at line H-1's backstop. The
// next frame starts in between and must open, not be dropped as a frame start in an open frame.
// The output must repair exactly lines H-3 to H-1 of exposure 2 of that frame.
class test_ing_renumber_dropped extends ant_test;
  localparam int S1 = 2;
  localparam int S2 = 5;
  localparam int Lost = 2;

  ant_ing_tag_watch watch;

  function new(ant_env e);
    super.new(e);
  endfunction

  // The output never stalls, so the frame closes as soon as its last line is released.
  virtual function void knobs();
    env.sink.ready_percent = 100;
    env.sink.stall_permille = 0;
  endfunction

  virtual task body();
    ant_sensor_frame f;
    int h;
    int period;
    int renumber_period;
    int want[$];
    int seen[$];

    cfg.height = 32;
    cfg.derive();
    h = int'(cfg.height);
    period = int'(cfg.line_period());
    watch = new(env.out);
    setup();
    fork
      watch.run();
    join_none

    send(frame(S1, S2 - S1));
    f = frame(S1, S2 - S1);
    for (int y = h - 1 - Lost; y < h - 1; y++) f.add(ant_fault::make(FAULT_LOST, 2, y));
    send(f);
    for (int y = h - 1 - Lost; y <= h - 1; y++) want.push_back(4 * y + 2);

    // Line H-1 of exposure 2 starts in period H-1+S2 and is renumbered at the start of the next.
    // The next frame starts 70% into that period, a third of a period before line H-1's backstop.
    renumber_period = h + S2;
    env.sensor.start_at(f.start_cycle + longint'(renumber_period) * period + longint'(7 * period / 10));
    send(frame(S1, S2 - S1));
    send(frame(S1, S2 - S1));
    env.drain();

    if (watch.tags.exists(1)) seen = watch.tags[1];
    seen.sort();
    if (seen != want)
      ant_log::error($sformatf("frame 1: repaired lines (4 y + exposure) %p, expected %p", seen,
                               want));
    for (int n = 0; n < 4; n++)
      if (n != 1 && watch.tags.exists(n) && watch.tags[n].size() != 0)
        ant_log::error($sformatf("frame %0d: repaired lines %p in a clean frame", n, watch.tags[n]));
    expect_counter(ANT_EV_FRAME_DROP, 0);
    expect_counter(ANT_EV_FRAME_TIMEOUT, 0);
    expect_counter(ANT_EV_LINE_DROP, 1);
    expect_counter(ANT_EV_LINE_MISSING, Lost + 1);
    if (env.model.cnt[ANT_EV_FRAME_DROP] != 0 || env.model.cnt[ANT_EV_LINE_MISSING] != Lost + 1)
      ant_log::error($sformatf("the model counted %0d FRAME_DROP and %0d LINE_MISSING, expected 0 and %0d",
                               env.model.cnt[ANT_EV_FRAME_DROP],
                               env.model.cnt[ANT_EV_LINE_MISSING], Lost + 1));
    if (env.sb.frames_checked != 4)
      ant_log::error($sformatf("%0d of 4 frames checked", env.sb.frames_checked));
  endtask
endclass

// OUTPUT HELD OFF AFTER A CLEAN FRAME
// Staggers of at most 2. The output is held off from period H-16 of frame 1 until two frame
// timeouts after its last input line has ended. The units behind ingress take only a few more
// lines once the output stops, so ingress keeps the last lines of the frame in its pool for longer
// than the timeout. Every line has arrived by then, so the frame owes the sensor nothing and must
// not time out. STATUS.BUSY, read one timeout and two line periods after the last line, shows that
// the ingress frame was still open then, held by the output and not by a late line.
class test_ing_held_output extends ant_test;
  int stall_lines = 16;  // line periods of input from the start of the stall to line H-1

  function new(ant_env e);
    super.new(e);
    void'($value$plusargs("STALL_LINES=%d", stall_lines));
  endfunction

  virtual task body();
    ant_sensor_frame held;
    longint lines_done;  // every line of frame 1 has ended by this cycle
    longint check_at;
    longint period;
    bit [31:0] status;

    setup();
    period = longint'(cfg.line_period());
    send(frame(rng.range(0, 2), rng.range(0, 2)));
    held = frame(rng.range(0, 2), rng.range(0, 2));
    held.vblank = held.offset(2) + 4 + 2 * int'(cfg.fto / cfg.line_period()) + held.min_vblank();
    send(held);
    send(frame(rng.range(0, 2), rng.range(0, 2)));

    lines_done = held.start_cycle + longint'(int'(cfg.height) + held.offset(2) + 1) * period;
    check_at = lines_done + longint'(cfg.fto) + 2 * period;
    wait_period(held, int'(cfg.height) - stall_lines);
    env.sink.stall_left = int'(check_at + longint'(cfg.fto) - env.now());
    env.wait_until(check_at);
    env.apb.read(ANT_REG_STATUS, status);
    if (!status[0])
      ant_log::error({"STATUS.BUSY low a timeout after the last line, so the output never held ",
                      "the frame"});
    env.drain();

    expect_counter(ANT_EV_FRAME_TIMEOUT, 0);
    expect_counter(ANT_EV_POOL_FULL, 0);
    if (env.model.ing.overflow_q.size() != 0)
      ant_log::error("the pool overflowed in the model, so a frame went unchecked");
    if (env.sb.frames_data_checked != 3)
      ant_log::error($sformatf("%0d of 3 frames had their data checked",
                               env.sb.frames_data_checked));
  endtask
endclass

// LINES OF 1,024 BEATS AND MORE
// Lengths of the lines that end with tlast on s_axis, taken from the stimulus at the port.
class ant_ing_length_watch;
  virtual ant_sensor_if sen;
  int lengths[$];

  function new(virtual ant_sensor_if s);
    sen = s;
  endfunction

  task run();
    bit active = 0;
    int exposure = 0;
    int beats = 0;
    forever begin
      @(posedge sen.clk);
      if (!sen.tvalid) continue;
      if (!active || sen.tuser[0] || int'(sen.tuser[2:1]) != exposure) beats = 0;
      active = 1;
      exposure = int'(sen.tuser[2:1]);
      beats++;
      if (sen.tlast) begin
        lengths.push_back(beats);
        active = 0;
      end
    end
  endtask

  // Lengths above the given number of beats, sorted, and the list cleared.
  function void take_long(int above, ref int found[$]);
    found.delete();
    foreach (lengths[i]) if (lengths[i] > above) found.push_back(lengths[i]);
    found.sort();
    lengths.delete();
  endfunction
endclass

// Lines of 1,023 to 2,049 beats that end with tlast are long and never short. Three exposures at
// W = 128, then one, then one at W = 3840, where a line that loses its tlast runs into the next
// and ends as one line of 2 W/4 beats. The line period holds the longest line and two short ones,
// and no two long lines share a period at any stagger.
class test_repair_long_lines extends ant_test;
  localparam int Longest = 2049;

  ant_ing_length_watch watch;
  int frames;
  int long_lines;

  function new(ant_env e);
    super.new(e);
  endfunction

  function void add_long(ant_sensor_frame f, int e, int y, int beats, ref int planned[$]);
    f.add(ant_fault::make(FAULT_LONG, e, y, beats - int'(cfg.width) / 4));
    planned.push_back(beats);
  endfunction

  task send_counted(ant_sensor_frame f);
    send(f);
    frames++;
  endtask

  task next_set();
    env.drain();
    env.write_set(cfg);
    scene.follow(cfg);
  endtask

  // Lines longer than W/4 sent since the last call must be exactly those planned.
  task expect_sent(string part, int planned[$]);
    int found[$];
    int reached = 0;
    env.drain();
    watch.take_long(int'(cfg.width) / 4, found);
    planned.sort();
    if (found != planned)
      ant_log::error($sformatf("%s: long lines ended by tlast %p, planned %p", part, found,
                               planned));
    foreach (found[i]) if (found[i] >= 1024) reached++;
    if (reached == 0) ant_log::error($sformatf("%s: no line of 1,024 beats or more sent", part));
    ant_log::info($sformatf("%s: %0d lines of 1,024 beats or more ended by tlast", part, reached));
    long_lines += found.size();
  endtask

  virtual task body();
    ant_sensor_frame f;
    int planned[$];
    int lengths[2][4] = '{'{1024, 1023, Longest, 1025}, '{1025, Longest, 1023, 1024}};
    int half;

    watch = new(env.sen);
    fork
      watch.run();
    join_none
    env.max_cycles = 5000000;

    // THREE EXPOSURES
    cfg.period = Longest + int'(cfg.width) + 64;
    cfg.derive();
    setup();
    send_counted(frame());
    for (int n = 0; n < 2; n++) begin
      f = frame();
      add_long(f, 0, 1, lengths[n][0], planned);
      add_long(f, 1, 2, lengths[n][1], planned);
      add_long(f, 1, 10, lengths[n][2], planned);
      add_long(f, 2, 20, lengths[n][3], planned);
      send_counted(f);
    end
    expect_sent("three exposures", planned);

    // ONE EXPOSURE
    planned.delete();
    cfg.expn = 1;
    next_set();
    f = frame();
    add_long(f, 0, 1, 1023, planned);
    add_long(f, 0, 5, 1024, planned);
    add_long(f, 0, 9, 1025, planned);
    add_long(f, 0, 13, Longest, planned);
    send_counted(f);
    send_counted(frame());
    expect_sent("one exposure", planned);

    // MERGED LINES AT FULL WIDTH
    planned.delete();
    cfg.width = ANT_MAX_WIDTH;
    cfg.height = 16;
    cfg.period = 0;
    cfg.derive();
    next_set();

    // The first output beat of a frame after the drain waits for 16 input lines.
    env.progress_limit = 2 * longint'(cfg.height) * longint'(cfg.line_period());
    half = int'(cfg.width) / 4;
    send_counted(frame());
    f = frame();
    f.add(ant_fault::make(FAULT_NO_TLAST, 0, 5, half));
    planned.push_back(2 * half);
    add_long(f, 0, 9, 1023, planned);
    add_long(f, 0, 12, 1024, planned);
    send_counted(f);
    send_counted(frame());
    expect_sent("full width", planned);

    expect_counter(ANT_EV_LINE_PAD, 0);
    expect_counter(ANT_EV_LINE_TRUNC, long_lines);
    if (env.model.cnt[ANT_EV_LINE_PAD] != 0 || env.model.cnt[ANT_EV_LINE_TRUNC] != long_lines)
      ant_log::error($sformatf("the model counted %0d LINE_PAD and %0d LINE_TRUNC, expected 0 and %0d",
                               env.model.cnt[ANT_EV_LINE_PAD], env.model.cnt[ANT_EV_LINE_TRUNC],
                               long_lines));
    if (env.sb.frames_checked != frames || env.sb.frames_data_checked != frames)
      ant_log::error($sformatf("%0d frames checked (%0d with data), the test sends %0d",
                               env.sb.frames_checked, env.sb.frames_data_checked, frames));
  endtask
endclass

// TEST FACTORY
function automatic ant_test make_test_ing(string name, ant_env env);
  case (name)
    "ing_balance_saturate": begin
      test_ing_balance_saturate t = new(env, 1);
      return t;
    end
    "ing_balance2_saturate": begin
      test_ing_balance_saturate t = new(env, 2);
      return t;
    end
    "ing_held_output": begin
      test_ing_held_output t = new(env);
      return t;
    end
    "ing_edge_losses": begin
      test_ing_edge_losses t = new(env);
      return t;
    end
    "ing_renumber_dropped": begin
      test_ing_renumber_dropped t = new(env);
      return t;
    end
    "repair_long_lines": begin
      test_repair_long_lines t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
