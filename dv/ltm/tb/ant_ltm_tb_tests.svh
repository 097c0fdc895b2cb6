// TEST BASE
class ant_ltm_test;
  ant_ltm_env env;
  ant_ltm_setup setup;
  ant_ltm_scene scene;
  int scene_frame;

  function new(ant_ltm_env e);
    env = e;
    setup = new;
    scene = new(LTM_SCENE_HDR, 32'(e.seed));
  endfunction

  virtual task run();
    env.start();
    env.wait_cycles(5);
    env.sys.rst_n <= 1'b1;
    env.wait_cycles(5);
    body();
    env.finish();
  endtask

  virtual task body();
  endtask

  function ant_ltm_frame_spec next_frame(ant_ltm_setup s = null);
    if (s == null) s = setup;
    return env.frame_spec(s, scene, scene_frame++);
  endfunction

  // Clean frames, back to back unless a gap is given
  task send_frames(int n, int frame_gap = 0);
    for (int i = 0; i < n; i++) begin
      ant_ltm_frame_spec f = next_frame();
      f.frame_gap = frame_gap;
      env.stream.add_frame(f);
    end
  endtask

  // Model figures that show a scenario did what it aims at
  function void expect_grid_frames(int at_least);
    int used = 0;
    foreach (env.model.frames[i]) if (env.model.frames[i].active != null) used++;
    if (used < at_least)
      ant_ltm_log::error($sformatf("only %0d frames had a valid grid, the test needs %0d", used,
                                   at_least));
    else ant_ltm_log::info($sformatf("%0d frames had a valid grid", used));
  endfunction

  function void expect_count(int ev, int value);
    if (env.model.csr.raised[ev] != value)
      ant_ltm_log::error($sformatf("the model raised event %0d %0d times, the test expects %0d", ev,
                                   env.model.csr.raised[ev], value));
  endfunction
endclass

// CLEAN FRAMES
class test_ltm_clean_global extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    setup.local_mode = 0;
    env.configure(setup);
    send_frames(3, 50);
    env.drain();
    expect_count(LTM_EV_FRAME_DONE, 3);
  endtask
endclass

class test_ltm_clean_local extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    setup.s_sel = 0;
    setup.bw_sel = 1;
    setup.lfloor = 512;
    env.configure(setup);
    send_frames(4, 50);
    env.drain();
    expect_grid_frames(3);
    expect_count(LTM_EV_FRAME_DONE, 4);
  endtask
endclass

// GRID APPLIED AND TEMPORAL SMOOTHING
class test_ltm_temporal extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    setup.width = 320;
    setup.height = 96;
    setup.rate = 64;
    setup.k = 96;
    scene.motion = 24;
    env.configure(setup);
    send_frames(6, 20);
    env.drain();
    expect_grid_frames(5);
    if (env.model.smoothed_frames < 4)
      ant_ltm_log::error($sformatf("temporal smoothing acted in %0d frames, the test needs 4",
                                   env.model.smoothed_frames));
    if (env.model.local_quads == 0) ant_ltm_log::error("no quad took B from a grid");
    ant_ltm_log::info($sformatf("smoothing in %0d frames, %0d quads sliced from a grid, %0d of them with B != L",
                                env.model.smoothed_frames, env.model.local_quads,
                                env.model.local_quads_moved));
  endtask
endclass

// RANDOM OUTPUT BACK-PRESSURE
class test_ltm_backpressure extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  // Register reads and writes that do not depend on stream timing, against the model
  task apb_traffic();
    bit [31:0] v;
    while (!env.stream.idle()) begin
      env.wait_cycles(env.rng.range(5, 60));
      case (env.rng.range(0, 3))
        0: env.apb.read(LTM_REG_ID, v);
        1: env.apb.read(LTM_REG_CURVE1_BASE + 12'(4 * env.rng.range(0, 80)), v);
        2: env.apb.write(LTM_REG_IRQ_ENABLE, env.rng.next() & 32'hFF);
        default: env.apb.read(LTM_REG_LFLOOR, v);
      endcase
    end
  endtask

  virtual task body();
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 35;
    setup.cfa = 2;
    env.configure(setup);
    for (int i = 0; i < 4; i++) begin
      ant_ltm_frame_spec f = next_frame();
      f.valid_gap_percent = 10;
      f.valid_gap_max = 3;
      env.stream.add_frame(f);
    end
    apb_traffic();
    env.drain();
    expect_grid_frames(3);
    expect_count(LTM_EV_FRAME_DONE, 4);
  endtask
endclass

// BACK-TO-BACK FRAMES WITH CHANGES
// Each frame's settings are committed while the frame before it streams, with no vertical
// blanking, and the output stalls now and then.
class test_ltm_b2b_change extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_ltm_setup seq[$];
    ant_ltm_setup s;
    int curve[LTM_CURVE_N];
    env.sink.mode = LTM_SINK_STALLS;
    env.sink.stall_permille = 1;
    env.sink.stall_min = 50;
    env.sink.stall_max = 400;

    // Settings per frame
    s = setup.copy();
    seq.push_back(s);
    s = s.copy();
    seq.push_back(s);  // same geometry, so frame 0's grid serves frame 1
    s = s.copy();
    s.width = 320;
    s.height = 80;
    s.curve_bank = 1;
    s.cfa = 1;
    seq.push_back(s);
    s = s.copy();
    s.s_sel = 0;
    s.lfloor = 700;
    seq.push_back(s);
    s = s.copy();
    seq.push_back(s);
    s = s.copy();
    s.curve_bank = 0;
    s.cfa = 3;
    s.width = 256;
    s.height = 64;
    s.s_sel = 2;
    seq.push_back(s);
    s = s.copy();
    s.lfloor = 300;
    s.local_mode = 1;
    seq.push_back(s);
    s = s.copy();
    seq.push_back(s);

    // Bank 1 gets a curve of its own before any frame uses it
    for (int i = 0; i < LTM_CURVE_N; i++) curve[i] = (i * 4096) / 80 - (i * i * 8) / 80;
    env.write_curve(1, curve);
    env.configure(seq[0]);
    foreach (seq[i]) env.stream.add_frame(env.frame_spec(seq[i], scene, i));
    for (int i = 1; i < seq.size(); i++) begin
      env.wait_frame_line(i - 1, 2);
      if (env.model.cur.number != i - 1 || env.model.state != ant_ltm_model::OPEN)
        ant_ltm_log::error($sformatf("frame %0d passed line 2 before its successor was committed",
                                     i - 1));
      env.configure(seq[i]);

      // Bank 0 is rewritten while frames of bank 1 stream, for frame 5 to use
      if (i == 3) begin
        for (int j = 0; j < LTM_CURVE_N; j++) curve[j] = (j * 3000) / 80 + (j % 3) * 5;
        env.write_curve(0, curve);
      end
    end
    env.drain();
    foreach (seq[i]) begin
      ant_ltm_cfg c;
      if (i >= env.model.frames.size()) break;
      c = env.model.frames[i].cfg;
      ant_ltm_log::info($sformatf("frame %0d: %s, grid %s", i, c.show(),
                                  env.model.frames[i].active != null ? "valid" : "none"));
      if (c.width != seq[i].width || c.height != seq[i].height || c.s_sel != seq[i].s_sel ||
          c.cfa != seq[i].cfa || c.curve_bank != seq[i].curve_bank || c.lfloor != seq[i].lfloor)
        ant_ltm_log::error($sformatf("frame %0d opened with other settings than the test meant", i));
    end
    expect_grid_frames(3);
    expect_count(LTM_EV_FRAME_DONE, seq.size());
  endtask
endclass

// ODD SIZES AT EVERY S
class test_ltm_sizes extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    int widths[4] = '{272, 336, 400, 2016};
    int heights[4] = '{80, 100, 200, 70};
    int sels[4] = '{0, 1, 2, 0};
    for (int i = 0; i < 4; i++) begin
      setup.width = widths[i];
      setup.height = heights[i];
      setup.s_sel = sels[i];
      setup.bw_sel = i % 4;
      env.wait_stream_idle();
      env.configure(setup);
      send_frames(i == 3 ? 2 : 3, 100);
    end
    env.drain();
    expect_grid_frames(7);
  endtask
endclass

// LONG OUTPUT STALLS WITH A SHORT FRAME TIMEOUT
class test_ltm_long_stall extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    int stall_lines[3] = '{3, 20, 41};
    setup.fto = 500;
    env.configure(setup);
    for (int i = 0; i < 3; i++) begin
      ant_ltm_frame_spec f = next_frame();
      f.frame_gap = 2000;  // vertical blanking longer than the timeout
      env.stream.add_frame(f);
    end
    for (int n = 0; n < 3; n++)
    foreach (stall_lines[i]) begin
      env.wait_frame_line(n, stall_lines[i]);
      env.sink.stall(4000 + 500 * i);
      env.wait_cycles(100);
    end
    env.drain();
    expect_count(LTM_EV_TIMEOUT, 0);
    expect_grid_frames(2);
    ant_ltm_log::info($sformatf("output held off for %0d cycles with a timeout of %0d",
                                env.sink.stall_cycles, setup.fto));
  endtask
endclass

// THROUGHPUT AT 3840 WIDE
class test_ltm_throughput_4k extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    longint t0;
    longint beats0;
    setup.width = 3840;
    setup.height = 64;
    setup.s_sel = 1;
    env.configure(setup);
    send_frames(3);
    env.stream.count_stalls = 1;
    t0 = env.now();
    beats0 = env.stream.beats_sent;
    env.wait_stream_idle();
    env.stream.count_stalls = 0;
    ant_ltm_log::info($sformatf(
        "throughput: %0d beats in %0d cycles while offered, s_axis_tready low in %0d of them",
        env.stream.beats_sent - beats0, env.stream.offered_cycles, env.stream.stalled_cycles));
    if (env.stream.stalled_cycles != 0)
      ant_ltm_log::error($sformatf("s_axis_tready fell in %0d cycles at W = 3840 with the output ready",
                                   env.stream.stalled_cycles));
    env.drain();
    expect_grid_frames(2);
  endtask
endclass

// RESET IN MID-FRAME
// An APB access starts in the first cycle after the release, and two clean frames follow.
class test_ltm_reset_mid_frame extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    bit [31:0] v;
    setup.s_sel = 0;
    env.configure(setup);
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 70;
    send_frames(3);
    env.wait_frame_line(2, 37);
    env.stream.flush();
    env.reset_dut(6);
    env.apb.start_now = 1;
    env.apb.read(LTM_REG_ID, v);
    if (v != LTM_ID_VALUE) ant_ltm_log::error($sformatf("ID %08h after reset", v));
    env.apb.read(LTM_REG_CTRL, v);
    if (v != LTM_RST_CTRL) ant_ltm_log::error($sformatf("CTRL %08h after reset", v));
    env.configure(setup);
    send_frames(3);
    env.drain();
    if (env.model.frames[env.model.frames.size()-1].active == null)
      ant_ltm_log::error("the last frame after the reset had no valid grid");
  endtask
endclass

// REGISTERS
class test_ltm_apb_regs extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  task expect_read(bit [11:0] addr, bit [31:0] value);
    bit [31:0] v;
    env.apb.read(addr, v);
    if (v !== value) ant_ltm_log::error($sformatf("read %03h: %08h, expected %08h", addr, v, value));
  endtask

  virtual task body();
    bit [31:0] v;
    bit [11:0] unmapped[8] = '{12'h028, 12'h02C, 12'h03C, 12'h040, 12'h060, 12'h3FC, 12'h544, 12'h744};

    // Reset values
    expect_read(LTM_REG_ID, LTM_ID_VALUE);
    expect_read(LTM_REG_CTRL, LTM_RST_CTRL);
    expect_read(LTM_REG_FRAME_SIZE, LTM_RST_FRAME_SIZE);
    expect_read(LTM_REG_FRAME_TIMEOUT, LTM_RST_FRAME_TIMEOUT);
    expect_read(LTM_REG_LUMA_RB, LTM_RST_LUMA_RB);
    expect_read(LTM_REG_LUMA_G, LTM_RST_LUMA_G);
    expect_read(LTM_REG_DETAIL, LTM_RST_DETAIL);
    expect_read(LTM_REG_RATE, LTM_RST_RATE);
    expect_read(LTM_REG_STATUS, 0);
    for (int i = 0; i < LTM_CURVE_N; i += 8) begin
      expect_read(LTM_REG_CURVE0_BASE + 12'(4 * i), 32'((3072 * i + 40) / 80));
      expect_read(LTM_REG_CURVE1_BASE + 12'(4 * i), 32'((3072 * i + 40) / 80));
    end

    // Masks and errors
    env.apb.write(LTM_REG_CTRL, 32'hFFFF_FFFF);
    expect_read(LTM_REG_CTRL, 32'h0000_01FF);
    env.apb.write(LTM_REG_LUMA_RB, 32'hFFFF_FFFF);
    expect_read(LTM_REG_LUMA_RB, 32'h01FF_01FF);
    expect_read(LTM_REG_COMMAND, 0);
    foreach (unmapped[i]) begin
      env.apb.read(unmapped[i], v, 1);
      env.apb.write(unmapped[i], 32'h1234_5678, 1);
    end
    env.apb.write(LTM_REG_ID, 1, 1);
    env.apb.write(LTM_REG_STATUS, 1, 1);
    for (int i = 1; i < LTM_EV_N; i++) env.apb.write(LTM_REG_CNT_BASE + 12'(4 * i), 0, 1);

    // Illegal working sets are refused; CTRL still holds S = 3 from the write above
    env.apb.commit(1);
    env.apb.write(LTM_REG_CTRL, LTM_RST_CTRL);
    begin
      bit [31:0] sizes[7] = '{{4'd0, 12'd64, 4'd0, 12'd255}, {4'd0, 12'd64, 4'd0, 12'd3856},
                              {4'd0, 12'd63, 4'd0, 12'd256}, {4'd0, 12'd66 + 12'd1, 4'd0, 12'd256},
                              {4'd0, 12'd2162, 4'd0, 12'd256}, {4'd0, 12'd64, 4'd0, 12'd240},
                              {4'd0, 12'd62, 4'd0, 12'd256}};
      foreach (sizes[i]) begin
        env.apb.write(LTM_REG_FRAME_SIZE, sizes[i]);
        env.apb.write(LTM_REG_COMMAND, 32'h3, 1);
      end
    end
    // Too many vertices at S = 32 across and down
    env.apb.write(LTM_REG_CTRL, LTM_RST_CTRL & ~32'h30);
    env.apb.write(LTM_REG_FRAME_SIZE, {4'd0, 12'd64, 4'd0, 12'd2032});
    env.apb.commit(1);
    env.apb.write(LTM_REG_FRAME_SIZE, {4'd0, 12'd1250, 4'd0, 12'd256});
    env.apb.commit(1);
    env.apb.write(LTM_REG_FRAME_SIZE, {4'd0, 12'd1248, 4'd0, 12'd2016});
    env.apb.commit(0);
    expect_read(LTM_REG_STATUS, 32'h2);

    // Interrupts and one small frame
    env.apb.write(LTM_REG_IRQ_ENABLE, 32'h0000_01FF);
    expect_read(LTM_REG_IRQ_ENABLE, 32'h0000_00FF);
    env.configure(setup);
    send_frames(1);
    env.stream.add_frame(next_frame());
    env.stream.items = env.stream.items[0:env.stream.items.size()-1-100];  // cut the second one short
    env.drain();
    env.check_registers();
    env.apb.write(LTM_REG_IRQ_STATUS, 32'h01);
    env.apb.write(LTM_REG_COMMAND, 32'h2);
    env.check_registers();
    env.apb.write(LTM_REG_IRQ_STATUS, 32'hFF);
    env.check_registers();
  endtask
endclass

// GLOBAL RAMP
// Flat quads rising over 20 stops in global mode give a non-decreasing output on every line.
class test_ltm_global_ramp extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    scene = new(LTM_SCENE_RAMP, 32'(env.seed));
    setup.local_mode = 0;
    setup.width = 1024;
    env.check_rising = 1;
    env.configure(setup);
    send_frames(2);
    env.drain();
    if (env.rising_pixels == 0) ant_ltm_log::error("no ramp pixel checked");
    ant_ltm_log::info($sformatf("%0d ramp pixels non-decreasing", env.rising_pixels));
  endtask
endclass

// SETTINGS AT THEIR LIMITS
// Geometry stays, so the grid passes from frame to frame while detail gain, rate, luma
// coefficients and CFA change at every frame start.
class test_ltm_limits extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    int ks[6] = '{300, 0, 256, 1, 511, 64};
    int rates[6] = '{0, 300, 256, 1, 255, 0};
    int coefs[6][3] = '{'{511, 511, 511}, '{0, 0, 0}, '{256, 0, 0}, '{0, 256, 0}, '{0, 0, 256},
                        '{77, 150, 29}};
    setup.bw_sel = 3;
    setup.lfloor = 1000;
    env.configure(setup);
    for (int i = 0; i < 6; i++) begin
      ant_ltm_frame_spec f = next_frame();
      f.frame_gap = 20;
      env.stream.add_frame(f);
    end
    for (int i = 0; i < 6; i++) begin
      env.wait_frame_line(i, 4);
      setup.k = ks[i];
      setup.rate = rates[i];
      setup.cr = coefs[i][0];
      setup.cg = coefs[i][1];
      setup.cb = coefs[i][2];
      setup.cfa = i % 4;
      if (i < 5) env.configure(setup);
    end
    env.drain();
    foreach (env.model.frames[i])
    ant_ltm_log::info($sformatf("frame %0d: %s, grid %s", i, env.model.frames[i].cfg.show(),
                                env.model.frames[i].active != null ? "valid" : "none"));
    expect_grid_frames(5);
  endtask
endclass

// RANDOM SETTINGS
// Legal random settings, three frames each, with a random curve in bank 1, random scenes,
// back-pressure and input gaps.
class test_ltm_random_cfg extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_ltm_rng r = new(env.seed, 31);
    int curve[LTM_CURVE_N];
    for (int i = 0; i < LTM_CURVE_N; i++) curve[i] = r.range(0, 4095);
    env.write_curve(1, curve);
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 70;
    for (int n = 0; n < 4; n++) begin
      bit [31:0] regs[8];
      ant_ltm_scene_e kinds[4] = '{LTM_SCENE_HDR, LTM_SCENE_RANDOM, LTM_SCENE_HDR, LTM_SCENE_FLAT};
      do begin
        setup.s_sel = r.range(0, 2);
        setup.width = 16 * r.range(16, 64);
        setup.height = 2 * r.range(32, 100);
        setup.bw_sel = r.range(0, 3);
        setup.lfloor = r.chance(50) ? r.range(0, 3000) : r.range(0, 8191);
        setup.cfa = r.range(0, 3);
        setup.curve_bank = r.range(0, 1);
        setup.local_mode = r.chance(80);
        setup.cr = r.range(0, 511);
        setup.cg = r.range(0, 511);
        setup.cb = r.range(0, 511);
        setup.k = r.range(0, 300);
        setup.rate = r.range(0, 300);
        regs[0] = setup.ctrl();
        regs[1] = {4'd0, 12'(setup.height), 4'd0, 12'(setup.width)};
      end while (!ant_ltm_model_csr::legal(regs));
      scene = new(kinds[n], 32'(env.seed * 7 + n));
      ant_ltm_log::info($sformatf("settings %0d: %s", n, setup.show()));
      env.wait_stream_idle();
      env.configure(setup);
      for (int i = 0; i < 3; i++) begin
        ant_ltm_frame_spec f = next_frame();
        f.valid_gap_percent = 5;
        f.frame_gap = r.range(0, 100);
        env.stream.add_frame(f);
      end
    end
    env.drain();
  endtask
endclass

// FULL FRAMES
// Two 3840 x 2160 frames in local mode. It runs for several minutes, so it stays out of the
// main list and needs +MAX_CYCLES=5000000.
class test_ltm_full_frame extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    setup.width = 3840;
    setup.height = 2160;
    setup.s_sel = 1;
    env.configure(setup);
    send_frames(2, 100);
    env.drain(8000000);
    expect_grid_frames(1);
  endtask
endclass
