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
    default: return null;
  endcase
endfunction
