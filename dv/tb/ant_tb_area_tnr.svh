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

// TEST FACTORY
function automatic ant_test make_test_tnr(string name, ant_env env);
  case (name)
    "tnr_texture_kept": begin
      test_tnr_texture_kept t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
