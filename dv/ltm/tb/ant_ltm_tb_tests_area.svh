// OUTPUT GEOMETRY MONITOR
// Counts lines and beats of every output frame against the W and H the frame was opened with,
// from the ports alone, and keeps the pixels of each frame for tests that look at them.
class ant_ltm_geometry_monitor;
  ant_ltm_env env;
  int frame;  // output frames started
  int line;
  int beat;
  int frames_done;
  int errors;
  bit keep;
  int pixels[$][$];  // per frame, every output pixel in raster order

  function new(ant_ltm_env e);
    env = e;
  endfunction

  task run();
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) begin
        // Frames cut by a reset are not checked
        if (beat != 0 || line != 0) begin
          line = 0;
          beat = 0;
        end
        frame = env.model.frames.size();
        continue;
      end
      if (env.out_vif.tvalid === 1'b1 && env.out_vif.tready === 1'b1) take();
    end
  endtask

  function void fail(string msg);
    errors++;
    ant_ltm_log::error({"output geometry: ", msg});
  endfunction

  function void take();
    ant_ltm_cfg c;
    bit sof = env.out_vif.tuser[0];
    if (frame >= env.model.frames.size()) begin
      fail($sformatf("beat of frame %0d before the model opened it", frame));
      return;
    end
    c = env.model.frames[frame].cfg;
    if (sof != (line == 0 && beat == 0))
      fail($sformatf("frame %0d line %0d beat %0d: frame start bit %0d", frame, line, beat, sof));
    if (env.out_vif.tlast !== (beat == c.beats() - 1))
      fail($sformatf(
           "frame %0d line %0d beat %0d: TLAST %0d with W = %0d",
           frame,
           line,
           beat,
           env.out_vif.tlast,
           c.width
           ));
    if (keep) begin
      int none[$];
      while (pixels.size() <= frame) pixels.push_back(none);
      for (int n = 0; n < LTM_LANES; n++)
      pixels[frame].push_back(int'(env.out_vif.tdata[LTM_OUT_PIX_W*n+:LTM_OUT_PIX_W]));
    end
    beat++;
    if (beat == c.beats()) begin
      beat = 0;
      line++;
      if (line == c.height) begin
        line = 0;
        frame++;
        frames_done++;
      end
    end
  endfunction

  function void check_done(int frames_expected);
    if (beat != 0 || line != 0) fail($sformatf("frame %0d ends inside line %0d", frame, line));
    if (frames_done < frames_expected)
      fail($sformatf("%0d whole output frames, expected %0d", frames_done, frames_expected));
    else ant_ltm_log::info($sformatf("output geometry: %0d frames of declared size", frames_done));
  endfunction
endclass

// AREA TEST BASE
class ant_ltm_area_test extends ant_ltm_test;
  ant_ltm_geometry_monitor geometry;

  function new(ant_ltm_env e);
    super.new(e);
    geometry = new(e);
  endfunction

  virtual task run();
    env.start();
    fork
      geometry.run();
    join_none
    env.wait_cycles(5);
    env.sys.rst_n <= 1'b1;
    env.wait_cycles(5);
    body();
    env.finish();
  endtask

  function void expect_grid(int n, ant_ltm_grid g, string why);
    if (n >= env.model.frames.size()) ant_ltm_log::error($sformatf("frame %0d never opened", n));
    else if (env.model.frames[n].active != g)
      ant_ltm_log::error($sformatf("frame %0d: %s", n, why));
  endfunction

  function ant_ltm_grid built(int n);
    return n < env.model.frames.size() ? env.model.frames[n].built : null;
  endfunction

  // Commit s while the frame before it streams, so nothing waits between them.
  task commit_during(int frame, ant_ltm_setup s);
    env.wait_frame_line(frame, 1);
    if (env.model.cur.number != frame || env.model.state != ant_ltm_model::OPEN)
      ant_ltm_log::error($sformatf("frame %0d passed line 1 before the next commit", frame));
    env.configure(s);
  endtask
endclass

// SCENE FROM A FILE
// Frames and settings written by the accuracy scripts, sent through the block.
class test_ltm_scene_file extends ant_ltm_area_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  function int next_int(int fd, string name);
    int v;
    if ($fscanf(fd, "%d", v) != 1) ant_ltm_log::error($sformatf("%s: number expected", name));
    return v;
  endfunction

  virtual task body();
    string name;
    string word;
    int fd;
    int frames = 0;
    int local_frames = 0;
    int curve[LTM_CURVE_N];
    if (!$value$plusargs("SCENE=%s", name)) begin
      ant_ltm_log::error("no +SCENE file given");
      return;
    end
    fd = $fopen(name, "r");
    if (fd == 0) begin
      ant_ltm_log::error($sformatf("cannot read %s", name));
      return;
    end
    setup.fto = 0;
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      case (word)
        "cfg": begin
          int v[13];
          foreach (v[i]) v[i] = next_int(fd, name);
          env.wait_stream_idle();
          setup.width = v[0];
          setup.height = v[1];
          setup.local_mode = v[2][0];
          setup.cfa = v[3];
          setup.s_sel = v[4];
          setup.bw_sel = v[5];
          setup.curve_bank = v[6];
          setup.lfloor = v[7];
          setup.k = v[8];
          setup.rate = v[9];
          setup.cr = v[10];
          setup.cg = v[11];
          setup.cb = v[12];
          env.configure(setup);
        end
        "curve": begin
          int bank = next_int(fd, name);
          foreach (curve[i]) curve[i] = next_int(fd, name);
          env.wait_stream_idle();
          env.write_curve(bank, curve);
        end
        "frame": begin
          int row[] = new[setup.width];
          for (int y = 0; y < setup.height; y++) begin
            foreach (row[x]) row[x] = next_int(fd, name);
            for (int b = 0; b < setup.width / 4; b++) begin
              bit [79:0] d;
              for (int n = 0; n < 4; n++) d[20*n+:20] = 20'(row[4*b+n]);
              env.stream.push(d, {7'(y % 127 + 1), y == 0 && b == 0}, b == setup.width / 4 - 1,
                              b == 0 && y == 0 ? 40 : 0);
            end
          end
          frames++;
          if (setup.local_mode) local_frames++;
        end
        default: ant_ltm_log::error($sformatf("%s: unknown word %s", name, word));
      endcase
    end
    $fclose(fd);
    env.drain();
    geometry.check_done(frames);
    expect_count(LTM_EV_FRAME_DONE, frames);
    ant_ltm_log::info($sformatf("scene %s: %0d frames", name, frames));
  endtask
endclass

// LR1: BACK-TO-BACK FRAMES WITH CHANGES
// Zero vertical blanking under random output stalls. Each frame changes one setting, committed
// while the frame before it streams. W, H, S and Lfloor changes leave no valid grid, CFA and
// curve bank changes keep it.
class test_ltm_area_lr1 extends ant_ltm_area_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_ltm_setup seq[$];
    bit keeps[$];
    ant_ltm_setup s;
    int curve[LTM_CURVE_N];
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 45;

    s = setup.copy();
    s.width = 512;
    s.height = 64;
    seq.push_back(s);
    keeps.push_back(0);
    s = s.copy();
    seq.push_back(s);
    keeps.push_back(1);
    s = s.copy();
    s.width = 256;  // smaller W right after a larger one
    seq.push_back(s);
    keeps.push_back(0);
    s = s.copy();
    s.cfa = 3;
    seq.push_back(s);
    keeps.push_back(1);
    s = s.copy();
    s.curve_bank = 1;
    seq.push_back(s);
    keeps.push_back(1);
    s = s.copy();
    s.height = 96;
    seq.push_back(s);
    keeps.push_back(0);
    s = s.copy();
    s.s_sel = 0;
    seq.push_back(s);
    keeps.push_back(0);
    s = s.copy();
    s.lfloor = 640;
    seq.push_back(s);
    keeps.push_back(0);
    s = s.copy();
    s.width = 640;  // larger W right after a smaller one
    s.curve_bank = 0;
    s.cfa = 1;
    seq.push_back(s);
    keeps.push_back(0);
    s = s.copy();
    seq.push_back(s);
    keeps.push_back(1);

    for (int i = 0; i < LTM_CURVE_N; i++) curve[i] = 600 + (i * 2400) / 80;
    env.write_curve(1, curve);
    env.configure(seq[0]);
    foreach (seq[i]) env.stream.add_frame(env.frame_spec(seq[i], scene, i));
    for (int i = 1; i < seq.size(); i++) commit_during(i - 1, seq[i]);
    env.drain();

    geometry.check_done(seq.size());
    for (int i = 1; i < seq.size(); i++) begin
      ant_ltm_setup want = seq[i];
      ant_ltm_cfg   c = (i < env.model.frames.size()) ? env.model.frames[i].cfg : null;
      if (c == null || c.width != want.width || c.height != want.height ||
          c.s_sel != want.s_sel || c.cfa != want.cfa || c.curve_bank != want.curve_bank ||
          c.lfloor != want.lfloor) begin
        ant_ltm_log::error($sformatf("frame %0d did not open with its own settings", i));
        continue;
      end
      expect_grid(
          i, keeps[i] ? built(i - 1) : null,
          keeps[i] ? "grid of the frame before not applied" : "a grid of other geometry applied");
    end
    expect_count(LTM_EV_FRAME_DONE, seq.size());
    expect_count(LTM_EV_GRID_DROP, 0);
  endtask
endclass

// LR2: TIMEOUT ON FAULT-FREE STREAMS
// A timeout of 300 cycles against output stalls of 2,000 to 5,000 cycles at the first, an odd,
// the second last and the last line; vertical blanking of ten timeouts; then an extra line
// after line H-1, whose frame's grid must never be applied.
class test_ltm_area_lr2 extends ant_ltm_area_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    int stall_lines[4] = '{0, 7, 62, 63};
    ant_ltm_frame_spec f;
    setup.fto = 300;
    env.configure(setup);
    for (int i = 0; i < 3; i++) begin
      f = next_frame();
      f.frame_gap = 10 * setup.fto;
      if (i == 2) begin
        f.extra_beats = setup.width / 4;  // one whole extra line with TLAST
        f.extra_last  = 1;
      end
      env.stream.add_frame(f);
    end
    send_frames(2, 10 * setup.fto);
    for (int n = 0; n < 2; n++)
      foreach (stall_lines[i]) begin
        env.wait_frame_line(n, stall_lines[i]);
        env.sink.stall(2000 + 1000 * i);
        env.wait_cycles(50);
      end
    env.drain();

    geometry.check_done(5);
    expect_count(LTM_EV_TIMEOUT, 0);
    expect_count(LTM_EV_EXTRA_BEAT, setup.width / 4);
    expect_count(LTM_EV_GRID_DROP, 1);
    expect_grid(1, built(0), "grid of frame 0 not applied after long stalls and blanking");
    expect_grid(2, built(1), "grid of frame 1 not applied");
    expect_grid(3, built(1), "frame 3 does not keep the grid of frame 1 after the extra line");
    expect_grid(4, built(3), "grid of frame 3 not applied");
    ant_ltm_log::info(
        $sformatf(
        "output held off %0d cycles against a timeout of %0d", env.sink.stall_cycles, setup.fto));
  endtask
endclass

// LR3: RESET IN MID-FRAME
// Frames at S = 32 fill the splat's row slots, a reset lands inside a line while rows are
// open, and two clean frames follow. The second must apply the first one's grid.
class test_ltm_area_lr3 extends ant_ltm_area_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    bit [31:0] v;
    int first;
    setup.s_sel  = 0;
    setup.height = 160;
    env.configure(setup);
    send_frames(2);
    env.wait_frame_line(1, 101);
    env.wait_cycles(env.rng.range(1, 40));
    env.stream.flush();
    env.reset_dut(4);
    env.apb.start_now = 1;
    env.apb.read(LTM_REG_STATUS, v);
    if (v != 0) ant_ltm_log::error($sformatf("STATUS %08h after reset", v));
    first = env.model.frames.size();
    env.configure(setup);
    send_frames(2, 20);
    env.drain();
    if (env.model.frames.size() != first + 2)
      ant_ltm_log::error(
          $sformatf("%0d frames after the reset, expected 2", env.model.frames.size() - first));
    else begin
      expect_grid(first, null, "first frame after reset has a grid");
      expect_grid(first + 1, built(first),
                  "second frame after reset does not apply the first one's grid");
    end
    if (geometry.frames_done < 3) ant_ltm_log::error("fewer than three whole output frames");
  endtask
endclass

// RESET UNDER TRAFFIC, APB IN THE FIRST CYCLE
// The stream keeps offering beats through the reset. A write starts in the first cycle after
// the release and is read back; the interrupted frame's tail arrives as beats outside a frame.
class test_ltm_area_reset_apb extends ant_ltm_area_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    bit [31:0] v;
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 60;
    env.configure(setup);
    send_frames(1);
    env.wait_frame_line(0, 20 + env.rng.range(0, 20));
    env.reset_dut(env.rng.range(1, 10));
    env.apb.start_now = 1;
    env.apb.write(LTM_REG_LFLOOR, 32'h155);
    env.apb.read(LTM_REG_LFLOOR, v);
    if (v != 32'h155) ant_ltm_log::error($sformatf("LFLOOR %08h after the first write", v));
    env.wait_stream_idle();
    env.configure(setup);
    send_frames(2, 30);
    env.drain();
    if (env.model.csr.raised[LTM_EV_OUTSIDE_BEAT] == 0)
      ant_ltm_log::error("no beat of the interrupted frame arrived after the reset");
    expect_grid(env.model.frames.size() - 1, built(env.model.frames.size() - 2),
                "last frame does not apply the grid of the one before");
  endtask
endclass

// LR4: SIZES THAT ARE NOT MULTIPLES OF S
// At every S, widths and heights with a partial last cell on both axes, with the last quad row
// in the lower and in the upper half of its cell, and the widest grid at S = 32.
class test_ltm_area_lr4 extends ant_ltm_area_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    int widths[7] = '{272, 304, 336, 400, 272, 656, 1968};
    int heights[7] = '{66, 82, 136, 100, 130, 200, 66};
    int sels[7] = '{0, 0, 1, 1, 2, 2, 0};
    int frames = 0;
    int first[7];
    setup.bw_sel = 1;
    for (int i = 0; i < 7; i++) begin
      setup.width = widths[i];
      setup.height = heights[i];
      setup.s_sel = sels[i];
      setup.k = 64 + 16 * i;
      if (i > 0) commit_during(frames - 1, setup);
      else env.configure(setup);
      first[i] = frames;
      send_frames(2);
      frames += 2;
    end
    env.drain();
    geometry.check_done(frames);
    for (int i = 0; i < 7; i++) begin
      expect_grid(first[i] + 1, built(first[i]), $sformatf(
                  "%0dx%0d at S = %0d: grid not applied", widths[i], heights[i], 32 << sels[i]));
      if (first[i] + 1 < env.model.frames.size())
        ant_ltm_log::info($sformatf(
                          "%0dx%0d S = %0d: %0d x %0d vertices",
                          widths[i],
                          heights[i],
                          32 << sels[i],
                          env.model.frames[first[i]].cfg.vertices_x(),
                          env.model.frames[first[i]].cfg.vertices_y()
                          ));
    end
  endtask
endclass

// LR5: GLOBAL RAMP
// A noise-free ramp of flat quads in raster order, 3840 wide, in global mode with the reset
// curve and the curve L/2 + 2. The output of every quad must not fall below the one before it.
class test_ltm_area_lr5 extends ant_ltm_area_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  static function int level(int q, int n);
    real t;
    if (q < 600) return q;
    if (q < n / 3) begin
      t = real'(q - 600) / real'(n / 3 - 600);
      return int'($floor($pow(2.0, 9.3 + 10.1 * t) + 0.5));
    end
    if (q < n / 2) return 741455 - (n / 2 - q);
    t = real'(q - n / 2) / real'(n - n / 2 - 1);
    return int'($floor($pow(2.0, 19.5 + 0.5 * t) - 2.0 * t + 0.5));
  endfunction

  virtual task body();
    int curve[LTM_CURVE_N];
    int n;
    int falls = 0;
    int rises = 0;
    setup.local_mode = 0;
    setup.width = 3840;
    setup.height = 64;
    n = setup.width / 2 * setup.height / 2;
    for (int q = 1; q < n; q++)
      if (level(q, n) < level(q - 1, n)) ant_ltm_log::error("test ramp is not monotonic");
    for (int i = 0; i < LTM_CURVE_N; i++) curve[i] = 32 * i + 512;
    env.write_curve(1, curve);
    geometry.keep = 1;
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 80;
    for (int f = 0; f < 2; f++) begin
      setup.curve_bank = f;
      if (f > 0) commit_during(0, setup);
      else env.configure(setup);
      for (int y = 0; y < setup.height; y++)
      for (int b = 0; b < setup.width / 4; b++) begin
        bit [79:0] d;
        int q0 = (y / 2) * (setup.width / 2) + 2 * b;
        d = {20'(level(q0 + 1, n)), 20'(level(q0 + 1, n)), 20'(level(q0, n)), 20'(level(q0, n))};
        env.stream.push(d, {7'd1, y == 0 && b == 0}, b == setup.width / 4 - 1, 0);
      end
    end
    env.drain();
    geometry.check_done(2);
    for (int f = 0; f < 2 && f < geometry.pixels.size(); f++) begin
      int prev = -1;
      for (int k = 0; k < setup.height / 2; k++)
      for (int j = 0; j < setup.width / 2; j++) begin
        int top = geometry.pixels[f][2*k*setup.width+2*j];
        int quad[4] = '{
            top,
            geometry.pixels[f][2*k*setup.width+2*j+1],
            geometry.pixels[f][(2*k+1)*setup.width+2*j],
            geometry.pixels[f][(2*k+1)*setup.width+2*j+1]
        };
        foreach (quad[i])
        if (quad[i] != top)
          ant_ltm_log::error($sformatf("frame %0d quad (%0d, %0d) not flat", f, j, k));
        if (top < prev) begin
          falls++;
          if (falls < 5)
            ant_ltm_log::error(
                $sformatf(
                "frame %0d: output falls from %0d to %0d at quad (%0d, %0d)", f, prev, top, j, k));
        end else if (top > prev) rises++;
        prev = top;
      end
    end
    ant_ltm_log::info($sformatf("global ramp: %0d quads, %0d rises, %0d falls", 2 * n, rises, falls
                      ));
  endtask
endclass

// INPUT FAULTS WITH RECOVERY
// Two clean frames, the faulted frame under random back-pressure, then clean frames. Every
// output frame has its declared size, the faulted frame's grid is never applied, and the
// frames after it keep the grid of the last clean frame and then build their own again.
class ant_ltm_area_fault extends ant_ltm_area_test;
  string kind;

  function new(ant_ltm_env e, string k);
    super.new(e);
    kind = k;
  endfunction

  virtual task body();
    ant_ltm_frame_spec f;
    int line = env.rng.range(1, setup.height - 2);
    int frames = 5;
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 55;
    setup.fto = 250;
    setup.cfa = env.rng.range(0, 3);
    env.configure(setup);
    send_frames(2, 20);
    f = next_frame();
    f.frame_gap = 20;
    case (kind)
      "short": f.short_lines[line] = env.rng.range(1, setup.width / 4 - 1);
      "long":  f.long_lines[line] = env.rng.range(1, 40);
      "cut": begin
        f.cut_line  = line;
        f.cut_beats = env.rng.range(0, setup.width / 4 - 1);
        f.frame_gap = 0;
      end
      "timeout", "outside": begin
        f.cut_line  = line;
        f.cut_beats = env.rng.range(1, setup.width / 4 - 1);
        f.frame_gap = 3 * setup.fto;
      end
      "extra": f.extra_beats = env.rng.range(1, 30);
      default: ant_ltm_log::error({"unknown fault ", kind});
    endcase
    env.stream.add_frame(f);

    // A timed-out frame leaves no frame open, so stray beats after it are outside any frame.
    if (kind == "outside") begin
      f = next_frame();
      f.outside_before = env.rng.range(1, 20);
      f.frame_gap = 20;
      env.stream.add_frame(f);
      frames = 6;
    end
    send_frames(frames - 3 - (kind == "outside"), 20);
    env.drain();

    geometry.check_done(frames);
    if (env.model.frames.size() != frames) begin
      ant_ltm_log::error($sformatf(
                         "%0d frames opened, expected %0d", env.model.frames.size(), frames));
      return;
    end
    if (!env.model.frames[2].fault) ant_ltm_log::error("the model saw no fault in frame 2");
    expect_grid(3, built(1), "frame 3 does not keep the grid of frame 1");
    expect_grid(4, built(3), "frame 4 does not apply the grid of frame 3");
    expect_count(LTM_EV_GRID_DROP, 1);
    if (kind == "outside" && env.model.csr.raised[LTM_EV_OUTSIDE_BEAT] == 0)
      ant_ltm_log::error("no beat outside a frame");
    foreach (env.model.frames[i])
      if (i > 0 && env.model.frames[i-1].fault && env.model.frames[i].active == env.model.frames[i-1].built &&
        env.model.frames[i].active != null)
        ant_ltm_log::error($sformatf("frame %0d applies the grid of faulted frame %0d", i, i - 1));
  endtask
endclass

// RANDOM SETTINGS FROM RANDOM INITIAL STATE
// No reset-time assumption beyond the specification: every seed draws its own settings, the
// RAMs start from random contents and the first frames start right after the reset.
class test_ltm_area_random_start extends ant_ltm_area_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_ltm_rng r = new(env.seed, 33);
    setup.s_sel = r.range(0, 2);
    setup.bw_sel = r.range(0, 3);
    setup.cfa = r.range(0, 3);
    setup.width = 16 * r.range(16, 40);
    setup.height = 2 * r.range(32, 70);
    setup.lfloor = r.range(0, 1200);
    setup.k = r.range(0, 300);
    setup.rate = r.range(0, 300);
    setup.local_mode = r.range(0, 3) != 0;
    env.sink.mode = r.chance(50) ? LTM_SINK_RANDOM : LTM_SINK_READY;
    env.sink.ready_percent = r.range(30, 90);
    ant_ltm_log::info({"settings: ", setup.show()});
    env.configure(setup);
    send_frames(3, r.range(0, 100));
    env.drain();
    geometry.check_done(3);
    expect_grid(2, built(1), "grid of frame 1 not applied");
  endtask
endclass

// DISPATCH
class ant_ltm_area_tests;
  static function ant_ltm_test make(string name, ant_ltm_env env);
    case (name)
      "ltm_scene_file": begin
        test_ltm_scene_file t = new(env);
        return t;
      end
      "ltm_area_lr1": begin
        test_ltm_area_lr1 t = new(env);
        return t;
      end
      "ltm_area_lr2": begin
        test_ltm_area_lr2 t = new(env);
        return t;
      end
      "ltm_area_lr3": begin
        test_ltm_area_lr3 t = new(env);
        return t;
      end
      "ltm_area_lr4": begin
        test_ltm_area_lr4 t = new(env);
        return t;
      end
      "ltm_area_lr5": begin
        test_ltm_area_lr5 t = new(env);
        return t;
      end
      "ltm_area_reset_apb": begin
        test_ltm_area_reset_apb t = new(env);
        return t;
      end
      "ltm_area_random_start": begin
        test_ltm_area_random_start t = new(env);
        return t;
      end
      "ltm_area_fault_short": begin
        ant_ltm_area_fault t = new(env, "short");
        return t;
      end
      "ltm_area_fault_long": begin
        ant_ltm_area_fault t = new(env, "long");
        return t;
      end
      "ltm_area_fault_cut": begin
        ant_ltm_area_fault t = new(env, "cut");
        return t;
      end
      "ltm_area_fault_timeout": begin
        ant_ltm_area_fault t = new(env, "timeout");
        return t;
      end
      "ltm_area_fault_extra": begin
        ant_ltm_area_fault t = new(env, "extra");
        return t;
      end
      "ltm_area_fault_outside": begin
        ant_ltm_area_fault t = new(env, "outside");
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
