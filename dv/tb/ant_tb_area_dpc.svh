// SAME-COLOR PAIRS AT THE FRAME AND TILE EDGES
// Hot pairs on line 1, line H-2, column 1, column W-2, at three corners and across tile edges.
// The hot levels stay below the knees, so an uncorrected pixel enters the merge at full weight.
class test_dpc_edge_pairs extends test_dpc;
  typedef struct {
    int exposure;
    int line;
    int column;
  } site_t;
  site_t sites[$];

  function new(ant_env e);
    super.new(e);
  endfunction

  function void pair(int e, int y0, int x0, int y1, int x1);
    bit [11:0] level = (e == 1) ? 12'd2900 : 12'd2000;
    defect(e, y0, x0, level);
    defect(e, y1, x1, level);
    sites.push_back('{e, y0, x0});
    sites.push_back('{e, y1, x1});
  endfunction

  // Every defect pixel must leave the model's correction with a new value, or the pair was
  // not detected and the output comparison proves nothing about it.
  function void expect_model_corrects();
    ant_ing_frame c;
    int unsigned corrected_static;
    int unsigned corrected_dynamic;
    int missed;
    if (env.model.aligned_q.size() == 0) ant_log::error("the model kept no aligned frame");
    foreach (env.model.aligned_q[n]) begin
      c = env.model.aligned_q[n].copy();
      ant_model_dpc::conceal(c);
      ant_model_dpc::correct(c, env.model.csr.map, corrected_static, corrected_dynamic);
      missed = 0;
      foreach (sites[i])
      if (c.pix[sites[i].exposure][sites[i].line][sites[i].column] ==
          env.model.aligned_q[n].pix[sites[i].exposure][sites[i].line][sites[i].column]) begin
        missed++;
        ant_log::error($sformatf("frame %0d: the model leaves exposure %0d (%0d, %0d) uncorrected",
                                 env.model.aligned_q[n].number, sites[i].exposure, sites[i].line,
                                 sites[i].column));
      end
      ant_log::info($sformatf("frame %0d: %0d of %0d defect pixels corrected by the model",
                              env.model.aligned_q[n].number, sites.size() - missed, sites.size()));
    end
  endfunction

  virtual task body();
    int w;
    int h;
    cfg.width = 128;
    cfg.height = 64;
    cfg.dpcd_en = 1;
    cfg.dpc_thr = 128;
    cfg.derive();
    w = int'(cfg.width);
    h = int'(cfg.height);
    env.model.keep_stages = 1;

    // Frame edges
    pair(1, 1, 20, 1, 22);
    pair(2, 1, 40, 3, 40);
    pair(1, h - 2, 30, h - 2, 32);
    pair(2, h - 4, 50, h - 2, 50);
    pair(1, 20, 1, 22, 1);
    pair(2, 30, w - 2, 32, w - 2);
    pair(2, 40, 1, 42, 3);

    // Corners
    pair(1, 0, 0, 2, 2);
    pair(1, 0, w - 1, 2, w - 1);
    pair(2, h - 1, w - 1, h - 1, w - 3);

    // Tile edges
    pair(2, 15, 70, 17, 70);
    pair(1, 14, 90, 16, 90);
    pair(1, 40, 15, 40, 17);
    pair(2, 46, 94, 48, 96);

    setup();
    send_clean(3);
    env.drain();
    expect_model_corrects();
    expect_corrections();
    expect_counter(ANT_EV_DPC_STATIC, 0);
  endtask
endclass

// TEST FACTORY
function automatic ant_test make_test_dpc(string name, ant_env env);
  case (name)
    "dpc_edge_pairs": begin
      test_dpc_edge_pairs t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
