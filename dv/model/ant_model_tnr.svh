// Temporal blend with motion-compensated reference, and the edge-preserving spatial fallback.
class ant_model_tnr;
  // Tap two lines or columns away, reflected about the pixel when it leaves the frame.
  static function int reflect(int i, int step, int n);
    if (i + step < 0 || i + step >= n) return i - step;
    return i + step;
  endfunction

  static function bit [15:0] inverse_sigma(ant_cfg c, ant_tables t, bit [19:0] cur);
    bit [15:0] code = ant_compand(cur);
    return t.sigma[c.sbank][code[15:10]];
  endfunction

  // CLAMPED DIFFERENCES BY THRESHOLD
  // Spatial taps, and pixels with a valid reference, whose normalized difference was above 1023
  // before the clamp, counted by the EDGE or OCC value it was compared with. Tests read them to
  // show that their frames reached the clamp.
  static int unsigned clamped_taps[1024];
  static int unsigned clamped_pixels[1024];

  static function longint unsigned scaled(bit [19:0] a, bit [19:0] b, bit [15:0] isg);
    longint unsigned d = a > b ? longint'(a - b) : longint'(b - a);
    return (d * longint'(isg)) >> 12;
  endfunction

  // Normalized difference on the full 20-bit difference
  static function int normalized(bit [19:0] a, bit [19:0] b, bit [15:0] isg);
    longint unsigned n = scaled(a, b, isg);
    return n > 1023 ? 1023 : int'(n);
  endfunction

  static function bit taken(ant_cfg c, bit [19:0] tap, bit [19:0] centre, bit [15:0] isg);
    if (scaled(tap, centre, isg) > 1023) clamped_taps[c.edge_limit%1024]++;
    return normalized(tap, centre, isg) <= c.edge_limit;
  endfunction

  static function bit [19:0] spatial(ant_cfg c, ant_tables t, const ref bit [19:0] cur[][],
                                     input int y, input int x);
    bit [19:0] centre = cur[y][x];
    bit [15:0] isg = inverse_sigma(c, t, centre);
    int ym = reflect(y, -2, c.height);
    int yp = reflect(y, 2, c.height);
    int xm = reflect(x, -2, c.width);
    int xp = reflect(x, 2, c.width);
    bit [19:0] edge_taps[4];
    bit [19:0] diagonal_taps[4];
    longint unsigned edge_sum = 0;
    longint unsigned diagonal_sum = 0;
    int edge_count = 0;
    int diagonal_count = 0;
    longint unsigned s;
    longint unsigned w;
    longint unsigned rounded;
    int l;
    int unsigned m;

    edge_taps = '{cur[ym][x], cur[yp][x], cur[y][xm], cur[y][xp]};
    diagonal_taps = '{cur[ym][xm], cur[ym][xp], cur[yp][xm], cur[yp][xp]};

    // Taps within EDGE of the centre
    for (int i = 0; i < 4; i++) begin
      if (taken(c, edge_taps[i], centre, isg)) begin
        edge_sum += longint'(edge_taps[i]);
        edge_count++;
      end
      if (taken(c, diagonal_taps[i], centre, isg)) begin
        diagonal_sum += longint'(diagonal_taps[i]);
        diagonal_count++;
      end
    end

    // Weighted mean
    s = longint'(c.spwc) * longint'(centre) + longint'(c.spwe) * edge_sum +
        longint'(c.spwd) * diagonal_sum;
    w = longint'(c.spwc) + longint'(c.spwe) * longint'(edge_count) +
        longint'(c.spwd) * longint'(diagonal_count);
    if (w == 0) return centre;
    l = ant_model_mrg::lod(w);
    if ((w & (w - 1)) == 0) begin
      rounded = l > 0 ? (s + (longint'(1) << (l - 1))) >> l : s;
    end else begin
      m = int'(w << (15 - l));
      rounded = (s * longint'(ant_model_mrg::recip(m)) + (longint'(1) << (15 + l))) >> (16 + l);
    end
    if (rounded > 64'd1048575) rounded = 1048575;
    return 20'(rounded);
  endfunction

  static function bit [19:0] blend(ant_cfg c, ant_tables t, bit [19:0] cur, bit [19:0] ref_pixel,
                                   output bit use_spatial);
    bit [15:0] isg = inverse_sigma(c, t, cur);
    int nd;
    int ai;
    int alpha;
    nd = normalized(ref_pixel, cur, isg);
    if (scaled(ref_pixel, cur, isg) > 1023) clamped_pixels[c.occ%1024]++;
    use_spatial = nd > c.occ;
    ai = (nd >> 2) > 63 ? 63 : nd >> 2;
    alpha = int'(t.alpha[c.abank][ai]);
    if (alpha > c.cap) alpha = c.cap;
    return 20'((longint'(alpha) * longint'(ref_pixel) + (longint'(256) - longint'(alpha)) * longint'(cur) + 128) >> 8);
  endfunction

  // ROWS FROM spatial_row ON HAVE NO VALID REFERENCE
  static function void run(ant_cfg c, ant_tables t, const ref bit [19:0] cur[][], input bit use_ref,
                           int spatial_row, ant_model_ref r, bit parity, const ref int mvx[][],
                           const ref int mvy[][], ref bit [19:0] out[][], ref bit path[][]);
    bit use_spatial;
    bit [19:0] b;
    int ry;
    int rx;
    out = new[c.height];
    path = new[c.height];
    for (int y = 0; y < c.height; y++) begin
      out[y] = new[c.width];
      path[y] = new[c.width];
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
        path[y][x] = use_spatial;
        out[y][x] = use_spatial ? spatial(c, t, cur, y, x) : b;
      end
    end
  endfunction
endclass
