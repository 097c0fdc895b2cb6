// MODEL ARITHMETIC AGAINST REAL NUMBERS
// Runs the model's fixed-point steps alone, without traffic, against the bounds the
// specification states for them.
class test_ltm_model_arith extends ant_ltm_test;
  int checks;

  function new(ant_ltm_env e);
    super.new(e);
  endfunction

  function void expect_true(bit ok, string what);
    checks++;
    if (!ok) ant_ltm_log::error(what);
  endfunction

  function void log2_bound();
    ant_ltm_rng r = new(env.seed, 11);
    real worst = 0.0;
    int prev = 0;
    for (longint y = 0; y < 70000; y++) begin
      int l = ant_ltm_math::log2_fix(y);
      if (l < prev) expect_true(0, $sformatf("log2 falls at %0d", y));
      prev = l;
    end
    for (int i = 0; i < 200000; i++) begin
      longint unsigned y = 256 + longint'(r.next()) % (64'h7FFF_FFFF - 256);
      real exact = $ln(real'(y) / 256.0) / $ln(2.0);
      real err = (ant_ltm_math::log2_fix(y) / 256.0 - exact) * 256.0;
      if (err < 0) err = -err;
      if (err > worst) worst = err;
      if (i % 2 == 0) y = longint'(1) << (8 + i % 23);
    end
    for (int e = 8; e <= 30; e++) begin
      longint unsigned y = longint'(1) << e;
      expect_true(ant_ltm_math::log2_fix(y) == 256 * (e - 8), $sformatf("log2 of 2^%0d", e));
    end
    expect_true(ant_ltm_math::log2_fix(255) == 0, "log2 below 256");
    expect_true(ant_ltm_math::log2_fix(64'h7FFF_FFFF) == 256 * 23, "log2 at the top");
    expect_true(worst < 0.5464, $sformatf("log2 error %f / 256 stop over 0.5464", worst));
    ant_ltm_log::info($sformatf("log2: worst error %.4f / 256 stop", worst));
  endfunction

  function void exp2_bound();
    int prev = 0;
    real worst = 0.0;
    for (int e = -600; e < 3300; e++) begin
      int out = ant_ltm_math::exp2_out(e);
      real exact = $pow(2.0, e / 256.0);
      real err;
      if (out < prev) expect_true(0, $sformatf("exp2 falls at %0d", e));
      prev = out;
      if (e < -256) expect_true(out == 0, $sformatf("exp2(%0d) = %0d", e, out));
      else if (e >= 3072) expect_true(out == 4095, $sformatf("exp2(%0d) = %0d", e, out));
      else begin
        err = out - exact;
        if (err < 0) err = -err;
        err = err - 0.00002 * exact;
        if (err > worst) worst = err;
      end
    end
    expect_true(worst <= 0.5, $sformatf("exp2 error %f codes over half a code", worst));
    ant_ltm_log::info($sformatf("exp2: worst error %.5f codes beyond 0.002 %%", worst));
  endfunction

  // Flat quads in global mode with the reset curve never step back
  function void global_ramp();
    ant_ltm_cfg c = ant_ltm_model_csr::decode(env.model.csr.committed);
    bit [LTM_CURVE_W-1:0] curve[LTM_CURVE_N];
    int prev = 0;
    int q[4];
    for (int i = 0; i < LTM_CURVE_N; i++) curve[i] = ant_ltm_model_csr::curve_reset(i);
    for (int p = 0; p < (1 << 20); p += (p < 65536 ? 1 : 61)) begin
      int l;
      int out;
      q = '{p, p, p, p};
      l = ant_ltm_math::quad_log_fine(q, c);
      expect_true(l == ant_ltm_math::pixel_log2(p), $sformatf("flat quad %0d: Lf differs from log2 p", p));
      out = ant_ltm_math::out_pixel(ant_ltm_math::log_gain(l, l, c.k, curve), p);
      if (out < prev) expect_true(0, $sformatf("global ramp falls at %0d: %0d after %0d", p, out, prev));
      prev = out;
    end
    ant_ltm_log::info($sformatf("global ramp: top output %0d", prev));
  endfunction

  // Every slice lies between its vertices and hits a vertex exactly on it
  function void slice_bounds();
    ant_ltm_rng r = new(env.seed, 12);
    ant_ltm_grid g = new;
    ant_ltm_cfg c = ant_ltm_model_csr::decode(env.model.csr.committed);
    c.s_sel = 0;
    c.width = 256;
    c.height = 64;
    foreach (g.value[x, y, z]) g.value[x][y][z] = r.range(0, 8191);
    for (int i = 0; i < 20000; i++) begin
      int x = 2 * r.range(0, 127);
      int y = 2 * r.range(0, 31);
      int l = r.range(0, 5888);
      int b;
      int lo = 8191;
      int hi = 0;
      int s = 32;
      int z0;
      c.bw_sel = r.range(0, 3);
      c.lfloor = r.range(0, 2000);
      b = g.slice(x, y, l, c);
      z0 = (l - c.lfloor) < 0 ? 0 : (l - c.lfloor) >> c.bw_shift();
      if (z0 > 15) z0 = 15;
      for (int dx = 0; dx < 2; dx++)
      for (int dy = 0; dy < 2; dy++)
      for (int dz = 0; dz < 2; dz++) begin
        int v = g.value[x/s+dx][y/s+dy][(z0+dz > 15) ? 15 : z0+dz];
        if (v < lo) lo = v;
        if (v > hi) hi = v;
      end
      expect_true(b >= 4 * lo && b <= 4 * hi, $sformatf("slice %0d outside %0d to %0d", b, 4 * lo, 4 * hi));
      if (x % s == 0 && y % s == 0 && l >= c.lfloor && ((l - c.lfloor) % c.bw_log()) == 0)
        expect_true(b == 4 * g.value[x/s][y/s][z0], "slice on a vertex");
    end
  endfunction

  function void legal_sets();
    bit [31:0] r[8];
    for (int i = 0; i < 8; i++) r[i] = ant_ltm_model_csr::frame_reset(i);
    expect_true(ant_ltm_model_csr::legal(r), "reset set legal");
    r[0][5:4] = 0;
    r[1] = {4'd0, 12'd1248, 4'd0, 12'd2016};
    expect_true(ant_ltm_model_csr::legal(r), "64 x 40 vertices at S = 32");
    r[1] = {4'd0, 12'd1250, 4'd0, 12'd2016};
    expect_true(!ant_ltm_model_csr::legal(r), "41 rows at S = 32");
    r[1] = {4'd0, 12'd1248, 4'd0, 12'd2032};
    expect_true(!ant_ltm_model_csr::legal(r), "65 columns at S = 32");
    r[0][5:4] = 3;
    r[1] = {4'd0, 12'd64, 4'd0, 12'd256};
    expect_true(!ant_ltm_model_csr::legal(r), "S = 3");
  endfunction

  virtual task run();
    log2_bound();
    exp2_bound();
    global_ramp();
    slice_bounds();
    legal_sets();
    expect_true(ant_ltm_build_check::run(env.seed, checks) == 0, "reciprocal and Newton step");
    ant_ltm_log::info($sformatf("%0d checks", checks));
    if (ant_ltm_log::errors == 0) $display("TEST PASSED %s seed %0d", env.test_name, env.seed);
    else
      $display("TEST FAILED %s seed %0d: %0d errors, first: %s", env.test_name, env.seed,
               ant_ltm_log::errors, ant_ltm_log::first_error);
  endtask
endclass
