// MOTION SEARCH
// Every frame runs with CTRL.ME_EN = 1. Vectors reach the output only through the denoiser's
// reference fetch, so the scenes are textured and a wrong vector changes the blended pixels.
class test_motion extends ant_test;
  function new(ant_env e);
    super.new(e);
    cfg.me_en = 1;
    cfg.width = 128;
    cfg.height = 64;
    cfg.derive();
  endfunction

  // Offsets by frame number, as differences from the frame before.
  function void moves(ant_scene s, int start_x, int start_y, int steps[$]);
    int x = start_x;
    int y = start_y;
    s.shift_x.delete();
    s.shift_y.delete();
    s.shift_x.push_back(x);
    s.shift_y.push_back(y);
    for (int i = 0; i + 1 < steps.size(); i += 2) begin
      x += steps[i];
      y += steps[i+1];
      s.shift_x.push_back(x);
      s.shift_y.push_back(y);
    end
  endfunction

  function ant_scene shift_scene(bit [31:0] key, int steps[$]);
    ant_scene s = new(SCENE_SHIFT, 32'(env.seed) ^ key);
    s.follow(cfg);
    moves(s, 0, 0, steps);
    return s;
  endfunction

  // The reference pixel sits at (x + dx, y + dy), so content moving right gives a negative dx.
  // The block must have sent some beats with vector (dx, dy) to the denoiser. The output is checked
  // against the model, so this only shows that the scene produced the motion the test aims at.
  task expect_vector(int dx, int dy);
    if (env.sys.vector_beats[6'(dy)][6'(dx)] == 0)
      ant_log::error($sformatf("no beat with vector (%0d, %0d) reached the denoiser", dx, dy));
  endtask

  task expect_refine(bit wanted, longint unsigned start_count);
    longint unsigned seen = env.sys.refine_cycles - start_count;
    if (wanted && seen == 0) ant_log::error("no refine request in frames that ran the search");
    if (!wanted && seen != 0)
      ant_log::error($sformatf("%0d refine request cycles where the search must not run", seen));
  endtask
endclass

// Global steps of exactly 16 and 14 in both directions, then a flat noisy scene.
class test_motion_global extends test_motion;
  function new(ant_env e);
    super.new(e);
  endfunction
  virtual task body();
    longint unsigned start_count;
    setup();
    scene = shift_scene(32'h9106a1, '{16, 16, -16, -16, 14, -14, -14, 14, 16, -14, -14, 16, 2, 0});
    start_count = env.sys.refine_cycles;
    send_clean(8);
    scene = new(SCENE_FLAT, 32'(env.seed) ^ 32'hf1a7);
    scene.follow(cfg);
    send_clean(3);
    env.drain();
    expect_reference_used(10);
    expect_refine(1, start_count);
    expect_vector(16, 16);
    expect_vector(-16, -16);
    expect_vector(14, -14);
    expect_vector(-14, 14);
    expect_vector(16, -14);
    expect_vector(-14, 16);
  endtask
endclass

// Two textured objects cross tile edges and enter and leave the frame over a static background.
class test_motion_object extends test_motion;
  function new(ant_env e);
    super.new(e);
    cfg.width = 256;
    cfg.derive();
  endfunction
  virtual task body();
    int steps[$];
    setup();
    scene = new(SCENE_OBJECT, 32'(env.seed) ^ 32'h0b1ec7);
    scene.follow(cfg);
    repeat (7) begin
      steps.push_back(14);
      steps.push_back(10);
    end
    moves(scene, -10, -8, steps);
    send_clean(8);
    env.drain();
    expect_reference_used(7);
    expect_refine(1, 0);
    expect_vector(-14, -10);
    expect_vector(14, -10);
    expect_vector(0, 0);
  endtask
endclass

// COMMAND.restart between frames 2 and 3 with a scene cut. Frame 3 has no reference, so its
// vectors are zero, it issues no refine request and takes the spatial path; frames 4 and 5
// recover with motion.
class test_motion_scene_cut extends test_motion;
  function new(ant_env e);
    super.new(e);
  endfunction
  virtual task body();
    ant_sensor_frame f;
    ant_sensor_frame cut;
    longint unsigned start_count;
    setup();
    scene = shift_scene(32'h5c0, '{16, -14, -14, 16, 14, 14});
    send_clean(2);
    f = frame();
    send(f);
    wait_period(f, int'(cfg.height) + 2);
    env.apb.write(ANT_REG_COMMAND, 32'h2);
    scene = shift_scene(32'h5c1, '{0, 0, 0, 0, 0, 0, -16, 14, 14, -16, -14, -14});
    cut = frame();
    send(cut);
    send_clean(2);

    // Frame 2's search ends within the blanking before frame 3, and frame 4 starts after
    // frame 3's last line of every exposure.
    wait_period(cut, 0);
    start_count = env.sys.refine_cycles;
    wait_period(cut, int'(cfg.height) + 34);
    expect_refine(0, start_count);
    env.drain();
    if (env.sb.frames_restarted != 2)
      ant_log::error($sformatf("%0d frames restarted, expected frames 0 and 3",
                               env.sb.frames_restarted));
    expect_reference_used(4);
    expect_vector(-16, 14);
    expect_vector(14, -16);
  endtask
endclass
