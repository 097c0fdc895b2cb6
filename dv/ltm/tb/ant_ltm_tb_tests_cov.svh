// SMOOTHING READS AGAINST SLICE READS
// The grid build reads the active grid for temporal smoothing while the slicer reads it for
// the output. Each group keeps its geometry, so every frame after the first smooths, and input
// gaps and output stalls move the slicer's reads across the build's steps.
class test_ltm_cov_smooth_stall extends ant_ltm_area_test;
  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  task group(int width, int height, int s_sel, int frames, int gap_percent, int line_gap,
             int ready_percent);
    env.wait_stream_idle();
    env.drain();
    setup.width = width;
    setup.height = height;
    setup.s_sel = s_sel;
    setup.rate = 96 + 32 * s_sel;
    env.configure(setup);
    env.sink.mode = ready_percent < 100 ? LTM_SINK_RANDOM : LTM_SINK_READY;
    env.sink.ready_percent = ready_percent;
    for (int i = 0; i < frames; i++) begin
      ant_ltm_frame_spec f = next_frame();
      f.valid_gap_percent = gap_percent;
      f.valid_gap_max = 5;
      f.line_gap = line_gap;
      f.frame_gap = line_gap * 8;
      env.stream.add_frame(f);
    end
  endtask

  virtual task body();
    group(2016, 66, 0, 3, 0, 0, 100);
    group(1968, 98, 0, 3, 0, 0, 100);
    group(272, 66, 0, 3, 0, 0, 100);
    group(640, 96, 0, 3, 20, 0, 100);
    group(384, 128, 1, 3, 15, 3, 70);
    group(512, 160, 2, 3, 10, 7, 100);
    group(320, 64, 0, 3, 0, 0, 45);
    env.drain();
    if (env.model.smoothed_frames < 14)
      ant_ltm_log::error($sformatf("temporal smoothing acted in %0d frames, the test needs 14",
                                   env.model.smoothed_frames));
    expect_count(LTM_EV_FRAME_DONE, 21);
  endtask
endclass

// DISPATCH
class ant_ltm_cov_tests;
  static function ant_ltm_test make(string name, ant_ltm_env env);
    case (name)
      "ltm_cov_smooth_stall": begin
        test_ltm_cov_smooth_stall t = new(env);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
