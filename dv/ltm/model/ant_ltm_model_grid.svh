// Vertex grid, splat accumulators and the trilinear slice.
class ant_ltm_grid;
  ant_ltm_cfg cfg;  // frame that built it
  int frame;
  int value[LTM_GRID_X_MAX][LTM_GRID_Y_MAX][LTM_BINS];  // unsigned Q5.8

  // L in Q5.8, B in Q5.10
  function int slice(int x, int y, int l, ant_ltm_cfg c);
    int s = 5 + c.s_sel;
    int w = c.bw_shift();
    int vx0 = x >> s;
    int vy0 = y >> s;
    int wx = (x & ((1 << s) - 1)) << (8 - s);
    int wy = (y & ((1 << s) - 1)) << (8 - s);
    int t = l - c.lfloor;
    int z0;
    int z1;
    int wz;
    int vz[2][2];
    int vx[2];
    if (t < 0) begin
      z0 = 0;
      wz = 0;
    end else begin
      z0 = t >> w;
      wz = (t & ((1 << w) - 1)) << (9 - w);
      if (z0 >= LTM_BINS - 1) begin
        z0 = LTM_BINS - 1;
        wz = 0;
      end
    end
    z1 = (z0 + 1 > LTM_BINS - 1) ? LTM_BINS - 1 : z0 + 1;
    for (int i = 0; i < 2; i++)
    for (int j = 0; j < 2; j++) begin
      int a = value[vx0+i][vy0+j][z0];
      int b = value[vx0+i][vy0+j][z1];
      vz[i][j] = (512 * a + wz * (b - a) + 16) >>> 5;
    end
    for (int j = 0; j < 2; j++) vx[j] = (256 * vz[0][j] + wx * (vz[1][j] - vz[0][j]) + 128) >>> 8;
    return (256 * vx[0] + wy * (vx[1] - vx[0]) + 512) >>> 10;
  endfunction
endclass

// SPLAT ACCUMULATORS
class ant_ltm_splat;
  longint sum[LTM_GRID_X_MAX][LTM_GRID_Y_MAX][LTM_BINS];
  int count[LTM_GRID_X_MAX][LTM_GRID_Y_MAX][LTM_BINS];
  int quads;

  function void add(int x, int y, int l, ant_ltm_cfg c);
    int s = 5 + c.s_sel;
    int u = ant_ltm_math::splat_vertex(x, s);
    int v = ant_ltm_math::splat_vertex(y, s);
    int z = ant_ltm_math::splat_bin(l, c);
    sum[u][v][z] += l;
    count[u][v][z]++;
    quads++;
  endfunction
endclass

// GRID BUILD
// Blur, normalization, empty vertices and temporal smoothing of one frame's sums and counts.
class ant_ltm_build;
  static longint blur_sum[LTM_GRID_X_MAX][LTM_GRID_Y_MAX][LTM_BINS];
  static longint blur_cnt[LTM_GRID_X_MAX][LTM_GRID_Y_MAX][LTM_BINS];
  static longint pass_sum[LTM_GRID_X_MAX][LTM_GRID_Y_MAX][LTM_BINS];
  static longint pass_cnt[LTM_GRID_X_MAX][LTM_GRID_Y_MAX][LTM_BINS];

  // Rounded quotient, ties upwards
  static function int quotient(longint bs, longint bc);
    longint q = (2 * bs + bc) / (2 * bc);
    return q > 8191 ? 8191 : int'(q);
  endfunction

  static function ant_ltm_grid build(ant_ltm_splat sp, ant_ltm_cfg c, ant_ltm_grid prev,
                                     int frame);
    ant_ltm_grid g = new;
    int nx = c.vertices_x();
    int ny = c.vertices_y();
    g.cfg = c;
    g.frame = frame;

    // Bins
    for (int i = 0; i < nx; i++)
    for (int j = 0; j < ny; j++)
    for (int b = 0; b < LTM_BINS; b++) begin
      pass_sum[i][j][b] = 2 * sp.sum[i][j][b];
      pass_cnt[i][j][b] = 2 * sp.count[i][j][b];
      if (b > 0) begin
        pass_sum[i][j][b] += sp.sum[i][j][b-1];
        pass_cnt[i][j][b] += sp.count[i][j][b-1];
      end
      if (b < LTM_BINS - 1) begin
        pass_sum[i][j][b] += sp.sum[i][j][b+1];
        pass_cnt[i][j][b] += sp.count[i][j][b+1];
      end
    end

    // Across
    for (int i = 0; i < nx; i++)
    for (int j = 0; j < ny; j++)
    for (int b = 0; b < LTM_BINS; b++) begin
      blur_sum[i][j][b] = 2 * pass_sum[i][j][b];
      blur_cnt[i][j][b] = 2 * pass_cnt[i][j][b];
      if (i > 0) begin
        blur_sum[i][j][b] += pass_sum[i-1][j][b];
        blur_cnt[i][j][b] += pass_cnt[i-1][j][b];
      end
      if (i < nx - 1) begin
        blur_sum[i][j][b] += pass_sum[i+1][j][b];
        blur_cnt[i][j][b] += pass_cnt[i+1][j][b];
      end
    end

    // Down
    for (int i = 0; i < nx; i++)
    for (int j = 0; j < ny; j++)
    for (int b = 0; b < LTM_BINS; b++) begin
      pass_sum[i][j][b] = 2 * blur_sum[i][j][b];
      pass_cnt[i][j][b] = 2 * blur_cnt[i][j][b];
      if (j > 0) begin
        pass_sum[i][j][b] += blur_sum[i][j-1][b];
        pass_cnt[i][j][b] += blur_cnt[i][j-1][b];
      end
      if (j < ny - 1) begin
        pass_sum[i][j][b] += blur_sum[i][j+1][b];
        pass_cnt[i][j][b] += blur_cnt[i][j+1][b];
      end
    end

    // Normalize and smooth
    for (int i = 0; i < nx; i++)
    for (int j = 0; j < ny; j++)
    for (int b = 0; b < LTM_BINS; b++) begin
      int bn;
      if (pass_cnt[i][j][b] > 0) bn = quotient(pass_sum[i][j][b], pass_cnt[i][j][b]);
      else begin
        bn = c.lfloor + b * c.bw_log();
        if (bn > 8191) bn = 8191;
      end
      if (prev != null) begin
        int p = prev.value[i][j][b];
        bn = p + ((c.rate * (bn - p) + 128) >>> 8);
      end
      g.value[i][j][b] = bn;
    end
    return g;
  endfunction
endclass

// DIVIDER-FREE QUOTIENT
// The table and Newton step by which the hardware reaches the rounded quotient, kept to
// check the claim that they agree everywhere.
class ant_ltm_build_check;
  static function int newton(longint unsigned bs, longint unsigned bc);
    int lead = 0;
    int s;
    longint unsigned m;
    longint unsigned n;
    longint unsigned k;
    longint unsigned tk;
    longint unsigned t;
    longint unsigned f;
    longint unsigned q0;
    longint signed qa;
    longint signed r;
    longint signed bn;
    for (int b = 0; b < 19; b++) if (bc[b]) lead = b;
    s = 18 - lead;
    m = bc << s;
    n = bs << s;
    k = (m >> 11) % 128;
    tk = ((64'd1 << 25) + 257 + 2 * k) / (514 + 4 * k);
    t = (m >> 3) * tk;
    f = ((64'd1 << 32) - t) >> 16;
    q0 = (n >> 16) * tk;
    qa = longint'((((q0 >> 16) * f) >> 17));
    r = longint'(bs) - qa * longint'(bc);
    bn = qa - 1 + ((2 * r >= -longint'(bc)) ? 1 : 0) + ((2 * r >= longint'(bc)) ? 1 : 0) +
        ((2 * r >= 3 * longint'(bc)) ? 1 : 0);
    return int'(bn);
  endfunction

  static function int run(longint unsigned seed, ref int checks);
    bit [63:0] state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'd12345;
    int bad = 0;
    longint unsigned bs;
    longint unsigned bc;
    int tmin = 1 << 30;
    int tmax = 0;
    real diff;
    for (int k = 0; k < 128; k++) begin
      int v = int'(((64'd1 << 25) + 257 + 2 * k) / (514 + 4 * k));
      if (v < tmin) tmin = v;
      if (v > tmax) tmax = v;
    end
    checks++;
    if (tmin != 32832 || tmax != 65281) begin
      bad++;
      $display("ERROR: reciprocal table runs from %0d to %0d", tmin, tmax);
    end
    for (int i = 0; i < 400000; i++) begin
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      case (i % 4)
        0: bc = 1 + state[18:0] % 524287;
        1: bc = 1 + state[7:0];
        2: bc = 1 + state[13:0];
        default: bc = 524287 - state[3:0];
      endcase
      case ((i / 4) % 4)
        0: bs = state[63:24] % (8191 * bc + 1);
        1: bs = 8191 * bc - state[35:32];
        2: bs = state[47:40] % (bc + 1);
        default: bs = (state[59:48] % 8192) * bc + (state[31:28] % 2) * (bc / 2);
      endcase
      checks++;
      if (newton(bs, bc) != ant_ltm_build::quotient(longint'(bs), longint'(bc)) &&
          ant_ltm_build::quotient(longint'(bs), longint'(bc)) < 8191) begin
        bad++;
        if (bad < 10)
          $display("ERROR: table and Newton give %0d for %0d / %0d, rounded quotient %0d",
                   newton(bs, bc), bs, bc, ant_ltm_build::quotient(longint'(bs), longint'(bc)));
      end
      // Against real division
      checks++;
      diff = real'(ant_ltm_build::quotient(longint'(bs), longint'(bc))) - real'(bs) / real'(bc);
      if ((diff > 0.5 || diff < -0.5) && real'(bs) / real'(bc) < 8191.0) begin
        bad++;
        if (bad < 10) $display("ERROR: rounded quotient of %0d / %0d off by more than half", bs, bc);
      end
    end
    if (bad == 0) $display("reciprocal and Newton step: 400000 quotients equal the rounded quotient");
    return bad;
  endfunction
endclass
