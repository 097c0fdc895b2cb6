// SPATIAL FALLBACK ON FINE TEXTURE
// Each color plane repeats four levels on a 2x2 grid of same-color pixels, so every one of a
// pixel's eight same-color neighbours, reflected or not, lies far outside the noise. The
// fallback must then leave every pixel at its merged value. The first frame has no reference,
// and the later ones blend a reference equal to the current frame, so all of them must come
// out unchanged. The expected frames are the model's merge of the aligned input.
class test_tnr_texture_kept extends ant_test;
  real levels[4] = '{300.0, 800.0, 1700.0, 2900.0};  // long-exposure codes above black

  function new(ant_env e);
    super.new(e);
  endfunction

  function void fill_scene();
    int w = int'(cfg.width);
    int h = int'(cfg.height);
    int v;
    scene.kind = SCENE_FILE;
    scene.file_frames = 1;
    scene.file_pixels = new[3];
    for (int e = 0; e < 3; e++) begin
      scene.file_pixels[e] = new[w * h];
      for (int y = 0; y < h; y++)
      for (int x = 0; x < w; x++) begin
        v = int'(cfg.black[e]) + int'(levels[2*((y>>1)%2)+(x>>1)%2] / cfg.ratio(e) + 0.5);
        scene.file_pixels[e][y*w+x] = 12'(v);
      end
    end
  endfunction

  virtual task body();
    ant_ing_frame a;
    bit [19:0] merged[][];
    int unsigned s;
    int unsigned d;
    int frames = 3;
    int changed;
    int first_y;
    int first_x;
    setup();
    fill_scene();
    env.model.keep_stages = 1;
    env.sb.capture = 1;
    repeat (frames) send(frame());
    env.drain();
    if (env.model.aligned_q.size() < frames || env.sb.captured.size() < frames) begin
      ant_log::error($sformatf("%0d aligned and %0d output frames, the test sent %0d",
                               env.model.aligned_q.size(), env.sb.captured.size(), frames));
      return;
    end
    for (int n = 0; n < frames; n++) begin
      a = env.model.aligned_q[n].copy();
      ant_model_dpc::conceal(a);
      ant_model_dpc::correct(a, env.model.csr.map, s, d);
      ant_model_mrg::run(a.cfg, a.tables, a, merged);
      changed = 0;
      foreach (merged[y, x]) begin
        if (env.sb.captured[n].pix[y][x] != merged[y][x]) begin
          if (changed == 0) begin
            first_y = y;
            first_x = x;
          end
          changed++;
        end
      end
      if (changed != 0)
        ant_log::error($sformatf(
                       "frame %0d: %0d pixels changed by the denoiser, first at line %0d column %0d (%05h, merged %05h)",
                       n,
                       changed,
                       first_y,
                       first_x,
                       env.sb.captured[n].pix[first_y][first_x],
                       merged[first_y][first_x]
                       ));
    end
    expect_reference_used(frames - 1);
  endtask
endclass

// THRESHOLDS AT THE CLAMP
// EDGE and OCC are 10-bit, so either can equal 1023, the largest normalized difference. Then
// every neighbour is averaged and no pixel is occluded, however far apart the values are. The
// texture's same-colour neighbours lie more than 1023 apart on the noise scale of its dark
// pixels, and each later frame's reference is the filtered frame before it, far from the
// current one. The thresholds change from frame to frame, with both at 1023, both at 1022 and
// one at 1023 with the other low.
class test_tnr_thresholds_1023 extends ant_test;
  int edge_limits[6] = '{1023, 1023, 1022, 1023, 12, 1023};
  int occ_limits[6] = '{1023, 1023, 1022, 24, 1023, 1023};

  function new(ant_env e);
    super.new(e);
  endfunction

  // Inverse sigma of a shot-noise sensor at the middle of each entry's companded range
  function void fill_tables();
    int p;
    int v;
    for (int i = 0; i < 64; i++) begin
      p = int'(ant_decompand(16'(1024 * i + 512)));
      v = int'($floor(65536.0 / $sqrt(8.0 + real'(p / 4))));
      for (int b = 0; b < 2; b++) begin
        tables.sigma[b][i] = 16'(v > 65535 ? 65535 : v);
        tables.alpha[b][i] = 8'(230 - 4 * i > 0 ? 230 - 4 * i : 0);
      end
    end
    if (tables.sigma[0][0] != 16'd5619)
      ant_log::error($sformatf("inverse sigma entry 0 is %0d, the case needs 5619",
                               tables.sigma[0][0]));
  endfunction

  // Dark pixels near 0x300 once merged, among brighter ones up to 900 codes above black. Half of
  // the pixels take a new level in every frame, so the reference is far from them whichever path
  // the frame before took, and every pixel has a little noise of its own.
  function int draw_level();
    return rng.chance(40) ? rng.range(176, 208) : rng.range(240, 900);
  endfunction

  function void fill_scene(int frames);
    int w = int'(cfg.width);
    int h = int'(cfg.height);
    int level[];
    int v;
    scene.kind = SCENE_FILE;
    scene.file_frames = frames;
    scene.file_pixels = new[3 * frames];
    level = new[w * h];
    foreach (level[i]) level[i] = draw_level();
    for (int n = 0; n < frames; n++) begin
      if (n > 0) foreach (level[i]) if (rng.chance(50)) level[i] = draw_level();
      for (int e = 0; e < 3; e++) begin
        scene.file_pixels[3*n+e] = new[w * h];
        foreach (level[i]) begin
          v = int'(cfg.black[e]) + int'(real'(level[i]) / cfg.ratio(e) + 0.5) + rng.range(-3, 3);
          scene.file_pixels[3*n+e][i] = 12'(v < 0 ? 0 : v > 4095 ? 4095 : v);
        end
      end
    end
  endfunction

  virtual task body();
    ant_sensor_frame frames[$];
    ant_frame_result_t r;
    int frame_count = $size(edge_limits);
    cfg.width = 64;
    cfg.height = 32;
    cfg.expn = 1;
    cfg.frac = 2;
    cfg.tnr_en = 1;
    cfg.me_en = 1;
    cfg.cap = 200;
    cfg.spwc = 3;
    cfg.spwe = 4;
    cfg.spwd = 6;
    cfg.edge_limit = edge_limits[0];
    cfg.occ = occ_limits[0];
    cfg.derive();
    fill_tables();
    fill_scene(frame_count);
    setup();
    for (int n = 0; n < frame_count; n++) begin
      frames.push_back(frame());
      send(frames[n]);
    end

    // Thresholds of frame n are committed once frame n-1 has opened.
    for (int n = 1; n < frame_count; n++) begin
      env.wait_until(frames[n-1].start_cycle + longint'(4) * frames[n-1].line_period);
      if (env.now() + 100 > frames[n].start_cycle)
        ant_log::error($sformatf("no time left to commit the thresholds of frame %0d", n));
      env.apb.write(ANT_REG_TNR_EDGE, 32'(edge_limits[n]));
      env.apb.write(ANT_REG_TNR_OCC, 32'(occ_limits[n]));
      env.apb.write(ANT_REG_COMMAND, 32'h1);
    end
    env.drain();

    // EVERY FRAME CHECKED, ONLY THE FIRST RESTARTED
    if (env.sb.frames_data_checked != frame_count)
      ant_log::error($sformatf("%0d frames checked with data, the test sends %0d",
                               env.sb.frames_data_checked, frame_count));
    for (int n = 0; n < frame_count; n++)
    if (!env.sb.result_of(env.sb.epoch, n, r)) ant_log::error($sformatf("frame %0d never closed", n));
    else if (r.restarted != (n == 0))
      ant_log::error($sformatf("frame %0d restarted %0d, expected %0d", n, r.restarted, n == 0));

    // The model must have met clamped differences on both sides of the limit, in the kernel and
    // in the occlusion test.
    ant_log::info($sformatf(
                  "clamped differences: %0d taps at EDGE 1023, %0d at 1022, %0d pixels at OCC 1023, %0d at 1022",
                  ant_model_tnr::clamped_taps[1023],
                  ant_model_tnr::clamped_taps[1022],
                  ant_model_tnr::clamped_pixels[1023],
                  ant_model_tnr::clamped_pixels[1022]
                  ));
    if (ant_model_tnr::clamped_taps[1023] == 0)
      ant_log::error("no spatial tap passed 1023 while EDGE was 1023");
    if (ant_model_tnr::clamped_pixels[1023] == 0)
      ant_log::error("no pixel with a reference passed 1023 while OCC was 1023");
    if (ant_model_tnr::clamped_taps[1022] == 0)
      ant_log::error("no spatial tap passed 1023 while EDGE was 1022");
    if (ant_model_tnr::clamped_pixels[1022] == 0)
      ant_log::error("no pixel with a reference passed 1023 while OCC was 1022");
  endtask
endclass

// TEST FACTORY
function automatic ant_test make_test_tnr(string name, ant_env env);
  case (name)
    "tnr_texture_kept": begin
      test_tnr_texture_kept t = new(env);
      return t;
    end
    "tnr_thresholds_1023": begin
      test_tnr_thresholds_1023 t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
