// Temporal blend at zero motion, with the spatial fallback.
class ant_model_tnr;
  static function int mirror(int i, int n);
    if (i < 0) return -i;
    if (i >= n) return 2 * n - 2 - i;
    return i;
  endfunction

  static function bit [19:0] spatial(ant_cfg c, const ref bit [19:0] cur[][], input int y, input int x);
    longint s;
    longint edges;
    longint diagonals;
    longint rounding;
    int h = c.height;
    int w = c.width;
    int ym = mirror(y - 2, h);
    int yp = mirror(y + 2, h);
    int xm = mirror(x - 2, w);
    int xp = mirror(x + 2, w);
    edges = longint'(cur[ym][x]) + longint'(cur[yp][x]) + longint'(cur[y][xm]) +
        longint'(cur[y][xp]);
    diagonals = longint'(cur[ym][xm]) + longint'(cur[ym][xp]) + longint'(cur[yp][xm]) +
        longint'(cur[yp][xp]);
    s = longint'(c.spwc) * longint'(cur[y][x]) + longint'(c.spwe) * edges +
        longint'(c.spwd) * diagonals;
    rounding = (c.spsh != 0) ? (longint'(1) << (c.spsh - 1)) : 0;
    s = (s + rounding) >> c.spsh;
    if (s > 64'd1048575) s = 1048575;
    return 20'(s);
  endfunction

  static function bit [19:0] blend(ant_cfg c, ant_tables t, bit [19:0] cur, bit [19:0] ref_pixel,
                                   output bit use_spatial);
    longint d;
    longint nd;
    bit [5:0] ai;
    int alpha;
    bit [5:0] si;
    bit [15:0] isg;
    d = (ref_pixel > cur) ? longint'(ref_pixel) - longint'(cur) : longint'(cur) - longint'(ref_pixel);
    if (d > 65535) d = 65535;
    si = 6'(ant_compand(cur) >> 10);
    isg = t.sigma[c.sbank][si];
    nd = (d * longint'(isg)) >> 12;
    if (nd > 1023) nd = 1023;
    use_spatial = nd > longint'(c.occ);
    ai = (nd >> 2) > 63 ? 6'd63 : 6'(nd >> 2);
    alpha = int'(t.alpha[c.abank][ai]);
    if (alpha > c.cap) alpha = c.cap;
    return 20'((longint'(alpha) * longint'(ref_pixel) + (longint'(256) - longint'(alpha)) * longint'(cur) + 128) >> 8);
  endfunction

  // ROWS FROM spatial_row ON HAVE NO VALID REFERENCE
  static function void run(ant_cfg c, ant_tables t, const ref bit [19:0] cur[][], input bit use_ref,
                           int spatial_row, ant_model_ref r, bit parity, const ref int mvx[][],
                           const ref int mvy[][], ref bit [19:0] out[][]);
    bit use_spatial;
    bit [19:0] b;
    int ry;
    int rx;
    out = new[c.height];
    for (int y = 0; y < c.height; y++) begin
      out[y] = new[c.width];
      for (int x = 0; x < c.width; x++) begin
        if (!c.tnr_en) begin
          out[y][x] = cur[y][x];
          continue;
        end
        use_spatial = 1;
        b = 0;
        if (use_ref && y < spatial_row) begin
          ry = ant_model_me::mirror(y + mvy[y/16][x/16], c.height);
          rx = ant_model_me::mirror(x + mvx[y/16][x/16], c.width);
          b = blend(c, t, cur[y][x], r.pixel(parity, ry, rx), use_spatial);
        end
        out[y][x] = use_spatial ? spatial(c, cur, y, x) : b;
      end
    end
  endfunction
endclass
