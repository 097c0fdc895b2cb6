// INPUT FAULTS
// Two clean frames build a grid, a faulted frame follows, then clean frames. The faulted
// frame's grid must never serve the next one, which keeps the grid of the frame before it.
class ant_ltm_fault_test extends ant_ltm_test;
  int clean_after = 2;
  int drops = 1;

  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual function void fault(ant_ltm_frame_spec f);
  endfunction

  virtual task body();
    ant_ltm_frame_spec f;
    prepare();
    env.configure(setup);
    send_frames(2, 30);
    f = next_frame();
    fault(f);
    env.stream.add_frame(f);
    send_frames(clean_after, 30);
    env.drain();
    check();
  endtask

  virtual task prepare();
  endtask

  virtual function void check();
    ant_ltm_frame faulted;
    if (env.model.frames.size() < 4) begin
      ant_ltm_log::error($sformatf("only %0d frames opened", env.model.frames.size()));
      return;
    end
    faulted = env.model.frames[2];
    if (!faulted.fault) ant_ltm_log::error("the model saw no fault in frame 2");
    if (env.model.frames[3].active != env.model.frames[1].built)
      ant_ltm_log::error("frame 3 does not keep the grid of frame 1");
    expect_count(LTM_EV_GRID_DROP, drops);
  endfunction
endclass

class test_ltm_fault_short extends ant_ltm_fault_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual function void fault(ant_ltm_frame_spec f);
    f.short_lines[5] = 10;
    f.short_lines[12] = 1;
    f.short_lines[63] = 63;
  endfunction

  virtual function void check();
    super.check();
    expect_count(LTM_EV_SHORT_LINE, 3);
  endfunction
endclass

class test_ltm_fault_long extends ant_ltm_fault_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual function void fault(ant_ltm_frame_spec f);
    f.long_lines[3] = 1;
    f.long_lines[8] = 7;
    f.long_lines[40] = 70;
    f.long_lines[63] = 5;
  endfunction

  virtual function void check();
    super.check();
    expect_count(LTM_EV_LONG_LINE, 4);
    expect_count(LTM_EV_EXTRA_BEAT, 5);
  endfunction
endclass

// A frame cut inside a line, then one cut at a line boundary, each followed at once by the
// next frame start.
class test_ltm_fault_cut extends ant_ltm_fault_test;
  function new(ant_ltm_env e);
    super.new(e);
    clean_after = 3;
    drops = 3;
  endfunction

  virtual function void fault(ant_ltm_frame_spec f);
    f.cut_line = 21;
    f.cut_beats = 10;
  endfunction

  virtual task body();
    ant_ltm_frame_spec f;
    env.configure(setup);
    send_frames(2, 30);
    f = next_frame();
    fault(f);
    env.stream.add_frame(f);
    send_frames(2, 30);
    f = next_frame();
    f.cut_line = 30;
    f.cut_beats = 0;
    env.stream.add_frame(f);
    send_frames(2, 30);

    // A frame start offered for a few cycles and withdrawn still closes the frame, and the
    // beats after it are extra.
    f = next_frame();
    f.cut_line = 40;
    f.cut_beats = 5;
    f.cut_hold = 3;
    f.extra_beats = 4;
    f.frame_gap = 30;
    env.stream.add_frame(f);
    send_frames(2, 30);
    env.drain();
    check();
  endtask

  virtual function void check();
    super.check();
    if (env.model.frames.size() == 11 && env.model.frames[6].active != env.model.frames[4].built)
      ant_ltm_log::error("frame 6 does not keep the grid of frame 4");
    if (env.model.frames.size() == 11 && env.model.frames[9].active != env.model.frames[7].built)
      ant_ltm_log::error("frame 9 does not keep the grid of frame 7");
    if (env.model.frames.size() != 11)
      ant_ltm_log::error($sformatf("%0d frames opened, the test sends 11", env.model.frames.size()));
    if (env.stream.withdrawn != 1)
      ant_ltm_log::error($sformatf("%0d beats withdrawn, the test withdraws one", env.stream.withdrawn));
    expect_count(LTM_EV_CUT_FRAME, 3);
    expect_count(LTM_EV_EXTRA_BEAT, 4);
  endfunction
endclass

// A pause one cycle short of the timeout, then a frame that stops and times out, beats with
// no frame open, and clean frames.
class test_ltm_fault_timeout extends ant_ltm_fault_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task prepare();
    setup.fto = 300;
  endtask

  virtual task body();
    ant_ltm_frame_spec f;
    prepare();
    env.configure(setup);
    send_frames(1, 30);
    f = next_frame();
    f.gaps[17*4096+9] = setup.fto - 1;
    f.gaps[18*4096+0] = setup.fto - 1;
    f.frame_gap = 30;
    env.stream.add_frame(f);
    f = next_frame();
    f.cut_line = 21;
    f.cut_beats = 7;
    f.frame_gap = 2 * setup.fto;
    env.stream.add_frame(f);
    f = next_frame();
    f.outside_before = 5;
    env.stream.add_frame(f);
    send_frames(1, 30);
    env.drain();
    check();
  endtask

  virtual function void check();
    super.check();
    expect_count(LTM_EV_TIMEOUT, 1);
    expect_count(LTM_EV_OUTSIDE_BEAT, 5);
    expect_count(LTM_EV_CUT_FRAME, 0);
  endfunction
endclass

class test_ltm_fault_extra extends ant_ltm_fault_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual function void fault(ant_ltm_frame_spec f);
    f.extra_beats = 9;
    f.extra_last = 1;
  endfunction

  virtual function void check();
    super.check();
    expect_count(LTM_EV_EXTRA_BEAT, 9);
  endfunction
endclass

// Beats before the first frame, then a frame start with CTRL.EN 0 after a complete frame
class test_ltm_fault_outside extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_ltm_frame_spec f;
    ant_ltm_setup off;
    env.configure(setup);
    f = next_frame();
    f.outside_before = 12;
    f.frame_gap = 30;
    env.stream.add_frame(f);
    send_frames(1, 30);
    env.wait_stream_idle();
    env.wait_cycles(100);
    off = setup.copy();
    off.en = 0;
    env.configure(off);
    f = next_frame();
    f.height = 2;  // two short lines' worth of beats, all dropped
    env.stream.add_frame(f);
    env.wait_stream_idle();
    env.wait_cycles(100);
    env.configure(setup);
    send_frames(2, 30);
    env.drain();
    expect_count(LTM_EV_OUTSIDE_BEAT, 12);
    expect_count(LTM_EV_EXTRA_BEAT, 2 * setup.width / 4);
    expect_count(LTM_EV_GRID_DROP, 1);
    if (env.model.frames.size() == 4 && env.model.frames[2].active != env.model.frames[0].built)
      ant_ltm_log::error("frame 2 does not keep the grid of frame 0 after extra beats");
    if (env.model.frames.size() == 4 && env.model.frames[3].active == null)
      ant_ltm_log::error("frame 3 has no grid");
  endtask
endclass

// Random gaps in the input valid, between lines and between frames
class test_ltm_fault_gaps extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    setup.fto = 2000;
    env.configure(setup);
    for (int i = 0; i < 4; i++) begin
      ant_ltm_frame_spec f = next_frame();
      f.valid_gap_percent = 30;
      f.valid_gap_max = 8;
      f.line_gap = 17;
      f.frame_gap = 3000;
      env.stream.add_frame(f);
    end
    env.drain();
    expect_count(LTM_EV_TIMEOUT, 0);
    expect_grid_frames(3);
  endtask
endclass

// Random faults, gaps and back-pressure over a run of frames
class test_ltm_random_faults extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_ltm_rng r = new(env.seed, 21);
    setup.fto = 400;
    setup.s_sel = r.range(0, 1);
    setup.cfa = r.range(0, 3);
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 60;
    env.configure(setup);
    for (int i = 0; i < 10; i++) begin
      ant_ltm_frame_spec f = next_frame();
      int kind = r.range(0, 7);
      f.valid_gap_percent = 5;
      f.valid_gap_max = 5;
      f.frame_gap = r.range(0, 200);
      case (kind)
        0: f.short_lines[r.range(0, 63)] = r.range(1, 63);
        1: f.long_lines[r.range(0, 63)] = r.range(1, 80);
        2: begin
          f.cut_line = r.range(1, 63);
          f.cut_beats = r.range(0, 63);
        end
        3: begin
          f.cut_line = r.range(0, 63);
          f.cut_beats = r.range(1, 63);
          f.frame_gap = 1000;
        end
        4: f.extra_beats = r.range(1, 20);
        5: f.outside_before = r.range(1, 5);
        default: ;
      endcase
      ant_ltm_log::info($sformatf("frame %0d: fault kind %0d", i, kind));
      env.stream.add_frame(f);
    end
    env.drain();
    if (env.model.frames.size() < 10)
      ant_ltm_log::error($sformatf("only %0d frames opened", env.model.frames.size()));
  endtask
endclass

// Reset while the output is held off, then clean frames
class test_ltm_reset_stall extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    bit [31:0] v;
    env.configure(setup);
    send_frames(3);
    env.wait_frame_line(1, 10);
    env.sink.stall(3000);
    env.wait_cycles(1500);
    env.stream.flush();
    env.reset_dut(3);
    env.apb.start_now = 1;
    env.apb.read(LTM_REG_STATUS, v);
    if (v != 0) ant_ltm_log::error($sformatf("STATUS %08h after reset", v));
    env.apb.read(LTM_REG_IRQ_STATUS, v);
    if (v != 0) ant_ltm_log::error($sformatf("IRQ_STATUS %08h after reset", v));
    env.configure(setup);
    send_frames(2);
    env.drain();
    if (env.model.frames[env.model.frames.size()-1].active == null)
      ant_ltm_log::error("the last frame after the reset had no valid grid");
  endtask
endclass

// Timeouts right after a frame start, at a line boundary and inside an odd line, each with
// an idle stretch of exactly FRAME_TIMEOUT, then pauses one cycle short of it and a long
// vertical blanking, which must not time out.
class test_ltm_timeout_edges extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_ltm_frame_spec f;
    setup.fto = 100;
    env.configure(setup);
    send_frames(1, 20);
    f = next_frame();
    f.cut_line = 0;
    f.cut_beats = 1;
    f.frame_gap = setup.fto;
    env.stream.add_frame(f);
    f = next_frame();
    f.cut_line = 10;
    f.cut_beats = 0;
    f.frame_gap = setup.fto + 50;
    env.stream.add_frame(f);
    f = next_frame();
    f.cut_line = 21;
    f.cut_beats = 30;
    f.frame_gap = setup.fto;
    env.stream.add_frame(f);
    f = next_frame();
    f.gaps[30*4096+0] = setup.fto - 1;
    f.gaps[63*4096+63] = setup.fto - 1;
    f.frame_gap = 5 * setup.fto;
    env.stream.add_frame(f);
    send_frames(1, 20);
    env.drain();
    expect_count(LTM_EV_TIMEOUT, 3);
    expect_count(LTM_EV_GRID_DROP, 3);
    if (env.model.frames.size() != 6)
      ant_ltm_log::error($sformatf("%0d frames opened, the test sends 6", env.model.frames.size()));
    else if (env.model.frames[5].active != env.model.frames[4].built)
      ant_ltm_log::error("frame 5 does not take the grid of frame 4");
  endtask
endclass

// The largest grid, 64 x 40 vertices at S = 32
class test_ltm_grid_limit extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  virtual task body();
    setup.s_sel = 0;
    setup.width = 2016;
    setup.height = 1248;
    env.configure(setup);
    send_frames(2, 100);
    env.drain(6000000);
    expect_grid_frames(1);
  endtask
endclass

// Resets at several points: while a cut frame is being repaired, while a timed-out frame is
// being closed, in the vertical blanking and during an APB access. After each, an access
// starts in the first cycle after the release, and the frames that follow match the model.
class test_ltm_reset_points extends ant_ltm_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  task restart(int cycles);
    bit [31:0] v;
    env.stream.flush();
    env.reset_dut(cycles);
    env.apb.start_now = 1;
    env.apb.read(LTM_REG_CTRL, v);
    env.apb.read(LTM_REG_STATUS, v);
    if (v != 0) ant_ltm_log::error($sformatf("STATUS %08h after reset", v));
  endtask

  virtual task body();
    ant_ltm_frame_spec f;
    ant_ltm_setup off;
    bit [31:0] v;
    setup.fto = 200;
    setup.height = 96;
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 30;

    // Cut frame under repair: the output is slow, so generation takes a while
    env.configure(setup);
    send_frames(1);
    f = next_frame();
    f.cut_line = 7;
    f.cut_beats = 3;
    env.stream.add_frame(f);
    send_frames(1);
    while (env.model.csr.raised[LTM_EV_CUT_FRAME] == 0) @(posedge env.sys.clk);
    env.wait_cycles(40);
    restart(2);

    // Timed-out frame under repair
    env.configure(setup);
    f = next_frame();
    f.cut_line = 40;
    f.cut_beats = 9;
    f.frame_gap = 1000;
    env.stream.add_frame(f);
    while (env.model.csr.raised[LTM_EV_TIMEOUT] == 0) @(posedge env.sys.clk);
    env.wait_cycles(20);
    restart(1);

    // Vertical blanking, with an APB read running into the reset
    env.configure(setup);
    send_frames(1, 3000);
    env.wait_stream_idle();
    env.drain();
    fork
      env.apb.read(LTM_REG_LUMA_RB, v);
      begin
        env.wait_cycles(1);
        restart(4);
      end
    join

    // Frame start with CTRL.EN 0 and no frame open
    off = setup.copy();
    off.en = 0;
    env.configure(off);
    f = next_frame();
    f.height = 1;
    env.stream.add_frame(f);
    env.wait_stream_idle();
    env.wait_cycles(50);
    env.configure(setup);
    send_frames(3, 10);
    env.drain();
    if (env.resets != 3) ant_ltm_log::error($sformatf("%0d resets, the test makes 3", env.resets));
    expect_count(LTM_EV_OUTSIDE_BEAT, setup.width / 4);
    if (env.model.frames[env.model.frames.size()-1].active == null)
      ant_ltm_log::error("the last frame had no valid grid");
  endtask
endclass
