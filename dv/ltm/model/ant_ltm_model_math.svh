// Fixed-point arithmetic of the guide, splat, slice and map, one function per step.
class ant_ltm_math;
  static int log_table[33];
  static int exp_table[256];
  static bit tables_made = 0;

  // TABLES
  static function void make_tables();
    if (tables_made) return;
    for (int i = 0; i <= 32; i++) log_table[i] = int'($floor(4096.0 * $ln(1.0 + i / 32.0) / $ln(2.0) + 0.5));
    for (int f = 0; f < 256; f++) exp_table[f] = int'($floor($pow(2.0, 15.0 + f / 256.0) + 0.5));
    tables_made = 1;
  endfunction

  // LOG2
  // Q5.8 (frac 8) or Q5.10 (frac 10) log2(y / 256) by leading one, 33-entry table and
  // linear interpolation
  static function int log2_fix(longint unsigned y, int frac = LTM_LOG_FRAC);
    int e;
    longint unsigned m;
    int i;
    int t;
    longint x;
    int f;
    make_tables();
    if (y < 256) return 0;
    e = 0;
    for (int b = 30; b >= 0; b--)
    if (y[b]) begin
      e = b;
      break;
    end
    m = (y << (30 - e)) & 64'h3FFF_FFFF;
    i = int'(m >> 25);
    t = int'((m >> 13) & 64'hFFF);
    x = longint'(log_table[i]) * 4096 + longint'(log_table[i+1] - log_table[i]) * t;
    f = int'((x + (longint'(1) << (23 - frac))) >>> (24 - frac));
    return ((e - 8) << frac) + f;
  endfunction

  // Fine Q5.10 log2 of a pixel, as the map uses it
  static function int pixel_log2(int p);
    return log2_fix(longint'(p) * 256, LTM_LOGF_FRAC);
  endfunction

  // LUMA
  // Positions 0 top left, 1 top right, 2 bottom left, 3 bottom right; R at cfa, B at 3 - cfa.
  static function longint unsigned luma_fix(int q[4], ant_ltm_cfg c);
    int r = q[c.cfa];
    int b = q[3-c.cfa];
    int gsum = 0;
    for (int i = 0; i < 4; i++) if (i != c.cfa && i != 3 - c.cfa) gsum += q[i];
    return longint'(c.cr) * r + longint'(c.cg) * (gsum >> 1) + longint'(c.cb) * b;
  endfunction

  static function int quad_log(int q[4], ant_ltm_cfg c);
    return log2_fix(luma_fix(q, c));
  endfunction

  static function int quad_log_fine(int q[4], ant_ltm_cfg c);
    return log2_fix(luma_fix(q, c), LTM_LOGF_FRAC);
  endfunction

  // SPLAT
  static function int splat_vertex(int pos, int s_log);
    return (pos + (1 << (s_log - 1))) >> s_log;
  endfunction

  static function int splat_bin(int l, ant_ltm_cfg c);
    int d = l - c.lfloor;
    int bw = c.bw_log();
    int b = (d + bw / 2) >>> c.bw_shift();
    if (b < 0) b = 0;
    if (b > LTM_BINS - 1) b = LTM_BINS - 1;
    return b;
  endfunction

  // CURVE AND DETAIL
  // B and Lf in Q5.10. Returns d = clamp(out_log - Lf) as signed Q5.10.
  static function int log_gain(int b, int l, int k, bit [LTM_CURVE_W-1:0] curve[LTM_CURVE_N]);
    int i = b >> 8;
    int f = b & 255;
    int c0;
    int c1;
    int out_log;
    int d;
    if (i >= LTM_CURVE_N - 1) begin
      i = LTM_CURVE_N - 1;
      f = 0;
    end
    c0 = int'(curve[i]);
    c1 = (i < LTM_CURVE_N - 1) ? int'(curve[i+1]) : c0;
    out_log = (256 * c0 + f * (c1 - c0) + k * (l - b) + 32) >>> 6;
    d = out_log - l;
    if (d < -32768) d = -32768;
    if (d > 32767) d = 32767;
    return d;
  endfunction

  // EXP2
  static function int exp2_out(int e);
    int n;
    int f;
    make_tables();
    if (e < -256) return 0;
    if (e >= 3072) return 4095;
    n = e >>> 8;
    f = e & 255;
    return (exp_table[f] + (1 << (14 - n))) >> (15 - n);
  endfunction

  // The Q.10 exponent is rounded half up to Q.8.
  static function int out_pixel(int d, int p);
    return exp2_out((d + pixel_log2(p) + 2) >>> 2);
  endfunction
endclass
