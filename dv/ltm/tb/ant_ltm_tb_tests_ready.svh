// LONG LINES UNDER OUTPUT BACK-PRESSURE
// A clean frame, two frames with long lines, then two clean frames, with the output slow or
// stalled. Every excess beat must be taken in the cycle it is first offered, because a complete
// line and a complete frame never hold the input, and the output, events and counters must
// match the model.
class ant_ltm_long_ready extends ant_ltm_area_test;
  string kind;
  int frames = 5;
  int long_lines_sent;
  int excess_sent;
  int extra_expected;  // excess beats of line H-1, each an EXTRA_BEAT
  longint excess_held;  // excess beats offered while the output held a beat
  int most_pending;  // most predicted beats not yet out while an excess beat was offered
  int stall_cycles = 3000;

  function new(ant_ltm_env e, string k);
    super.new(e);
    kind = k;
  endfunction

  function void long_line(ant_ltm_frame_spec f, int line, int excess);
    if (f.long_lines.exists(line)) return;
    f.long_lines[line] = excess;
    long_lines_sent++;
    excess_sent += excess;
    if (line == f.height - 1) extra_expected += excess;
  endfunction

  // Sampled between edges, where every port already holds what the next edge takes.
  task watch();
    forever begin
      @(negedge env.sys.clk);
      if (env.stream.offering_excess && env.in_vif.tvalid === 1'b1) begin
        if (env.out_vif.tvalid === 1'b1 && env.out_vif.tready !== 1'b1) excess_held++;
        if (env.model.out_q.size() > most_pending) most_pending = env.model.out_q.size();
      end
    end
  endtask

  function bit reached(int frame, int line, bit excess);
    ant_ltm_model m = env.model;
    if (m.frames.size() <= frame) return 0;
    if (m.cur.number > frame || m.state != ant_ltm_model::OPEN) return 1;
    return m.line > line || (m.line == line && (!excess || m.dropping));
  endfunction

  // The output stalls from the start of each long line and again from its first excess beat.
  task stall_long_lines(int frame, ant_ltm_frame_spec f);
    foreach (f.long_lines[line]) begin
      while (!reached(frame, line, 0)) @(posedge env.sys.clk);
      env.sink.stall(stall_cycles);
      while (!reached(frame, line, 1)) @(posedge env.sys.clk);
      env.sink.stall(stall_cycles);
    end
  endtask

  function void random_lines(ant_ltm_frame_spec f, ant_ltm_rng r);
    int n = r.range(1, 4);
    for (int i = 0; i < n; i++) long_line(f, r.range(0, f.height - 1), r.range(1, 80));
    f.valid_gap_percent = 10;
    f.valid_gap_max = 3;
  endfunction

  virtual task body();
    ant_ltm_frame_spec faulted[2];
    ant_ltm_rng r = new(env.seed, 41);
    env.stream.check_excess = 1;
    env.sink.mode = LTM_SINK_RANDOM;
    env.sink.ready_percent = 30;
    if (kind == "stall") begin
      env.sink.mode = LTM_SINK_STALLS;
      env.sink.stall_permille = 1;
      env.sink.stall_min = 200;
      env.sink.stall_max = 2000;
      setup.fto = 500;
    end
    if (kind == "random") begin
      env.sink.ready_percent = r.range(15, 60);
      setup.cfa = r.range(0, 3);
    end
    env.configure(setup);
    fork
      watch();
    join_none

    // Frames
    send_frames(1, 20);
    foreach (faulted[i]) begin
      faulted[i] = next_frame();
      faulted[i].frame_gap = 20;
    end
    case (kind)
      "even": begin
        long_line(faulted[0], 10, 8);
        long_line(faulted[1], 2, 1);
        long_line(faulted[1], 24, 70);
        long_line(faulted[1], 40, 3);
        long_line(faulted[1], 58, 16);
      end
      "odd": begin
        long_line(faulted[0], 11, 8);
        long_line(faulted[1], 1, 1);
        long_line(faulted[1], 25, 70);
        long_line(faulted[1], 41, 3);
        long_line(faulted[1], 59, 16);
      end
      "last": begin
        long_line(faulted[0], 63, 8);
        faulted[0].frame_gap = 0;
        long_line(faulted[1], 62, 5);
        long_line(faulted[1], 63, 1);
      end
      "stall": begin
        long_line(faulted[0], 10, 8);
        long_line(faulted[0], 21, 8);
        long_line(faulted[0], 40, 70);
        long_line(faulted[1], 33, 5);
        long_line(faulted[1], 63, 8);
      end
      "random": begin
        random_lines(faulted[0], r);
        random_lines(faulted[1], r);
        faulted[0].frame_gap = r.range(0, 100);
        faulted[1].frame_gap = r.range(0, 100);
      end
      default: ant_ltm_log::error({"unknown long line test ", kind});
    endcase
    foreach (faulted[i]) begin
      ant_ltm_frame_spec f = faulted[i];
      foreach (f.long_lines[line])
      ant_ltm_log::info(
          $sformatf("frame %0d: line %0d with %0d excess beats", i + 1, line, f.long_lines[line]));
      env.stream.add_frame(f);
    end
    send_frames(frames - 3, 20);
    if (kind == "stall") begin
      stall_long_lines(1, faulted[0]);
      stall_long_lines(2, faulted[1]);
    end
    env.drain();

    // Scenario and events
    geometry.check_done(frames);
    if (env.model.frames.size() != frames) begin
      ant_ltm_log::error($sformatf(
                         "%0d frames opened, the test sends %0d", env.model.frames.size(), frames));
      return;
    end
    if (!env.model.frames[1].fault || !env.model.frames[2].fault)
      ant_ltm_log::error("the model saw no fault in frame 1 or 2");
    expect_grid(3, built(0), "frame 3 does not keep the grid of frame 0");
    expect_grid(4, built(3), "frame 4 does not apply the grid of frame 3");
    expect_count(LTM_EV_LONG_LINE, long_lines_sent);
    expect_count(LTM_EV_EXTRA_BEAT, extra_expected);
    expect_count(LTM_EV_GRID_DROP, 2);
    expect_count(LTM_EV_SHORT_LINE, 0);
    expect_count(LTM_EV_CUT_FRAME, 0);
    expect_count(LTM_EV_TIMEOUT, 0);

    // Excess beats
    if (env.stream.excess_taken != excess_sent)
      ant_ltm_log::error(
          $sformatf(
          "%0d excess beats taken, the test sends %0d", env.stream.excess_taken, excess_sent));
    if (excess_held == 0)
      ant_ltm_log::error("no excess beat was offered while the output held a beat");
    ant_ltm_log::info($sformatf(
                      "%0d excess beats on %0d long lines, %0d taken late, %0d offered while the output held a beat, up to %0d beats due out",
                      env.stream.excess_taken,
                      long_lines_sent,
                      env.stream.excess_late,
                      excess_held,
                      most_pending
                      ));
  endtask
endclass

// DISPATCH
class ant_ltm_ready_tests;
  static function ant_ltm_test make(string name, ant_ltm_env env);
    case (name)
      "ltm_long_ready_even": begin
        ant_ltm_long_ready t = new(env, "even");
        return t;
      end
      "ltm_long_ready_odd": begin
        ant_ltm_long_ready t = new(env, "odd");
        return t;
      end
      "ltm_long_ready_last": begin
        ant_ltm_long_ready t = new(env, "last");
        return t;
      end
      "ltm_long_ready_stall": begin
        ant_ltm_long_ready t = new(env, "stall");
        return t;
      end
      "ltm_long_ready_random": begin
        ant_ltm_long_ready t = new(env, "random");
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
