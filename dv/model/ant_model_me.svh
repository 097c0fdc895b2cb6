// Tile motion search: binned coarse search and full-resolution refine on green codes.
class ant_model_me;
  static function int mirror(int k, int n);
    if (k < 0) k = -k;
    if (k >= n) k = 2 * n - 2 - k;
    if (k < 0) k = -k;
    if (k >= n) k = 2 * n - 2 - k;
    return k;
  endfunction

  // Candidate a ranks before candidate b.
  static function bit better(longint sad_a, int dx_a, int dy_a, longint sad_b, int dx_b, int dy_b);
    int mag_a = (dx_a < 0 ? -dx_a : dx_a) + (dy_a < 0 ? -dy_a : dy_a);
    int mag_b = (dx_b < 0 ? -dx_b : dx_b) + (dy_b < 0 ? -dy_b : dy_b);
    if (sad_a != sad_b) return sad_a < sad_b;
    if (mag_a != mag_b) return mag_a < mag_b;
    if (dy_a != dy_b) return dy_a < dy_b;
    return dx_a < dx_b;
  endfunction

  static function void bin(const ref bit [15:0] img[][], input int h, input int w, ref int b[][]);
    int s;
    b = new[h/4];
    for (int u = 0; u < h / 4; u++) begin
      b[u] = new[w/4];
      for (int v = 0; v < w / 4; v++) begin
        s = 0;
        for (int y = 4 * u; y < 4 * u + 4; y++)
        for (int x = 4 * v; x < 4 * v + 4; x++) if ((x + y) % 2 == 1) s += int'(img[y][x]);
        b[u][v] = s >> 3;
      end
    end
  endfunction

  // Zero-vector head start, used for the ranking only
  static function longint head_start(longint sad, int margin, int shift);
    longint v = sad - (shift > 0 ? sad >> shift : 0) - longint'(margin);
    return v < 0 ? 0 : v;
  endfunction

  static function longint diff(int a, int b);
    return a > b ? longint'(a) - longint'(b) : longint'(b) - longint'(a);
  endfunction

  // VECTORS PER TILE, ZERO FROM spatial_row ON AND WITHOUT A REFERENCE
  static function void search(ant_cfg c, bit use_ref, int spatial_row, const ref bit [15:0] cur[][],
                              const ref bit [15:0] refimg[][], ref int mvx[][], ref int mvy[][]);
    int h = c.height;
    int w = c.width;
    int hb = h / 4;
    int wb = w / 4;
    int bc[][];
    int br[][];
    longint sad;
    longint best_sad;
    int best_dx;
    int best_dy;
    int cx;
    int cy;
    int dx;
    int dy;
    mvx = new[h/16];
    mvy = new[h/16];
    for (int ty = 0; ty < h / 16; ty++) begin
      mvx[ty] = new[w/16];
      mvy[ty] = new[w/16];
    end
    if (!use_ref || !c.me_en) return;
    bin(cur, h, w, bc);
    bin(refimg, h, w, br);
    for (int ty = 0; ty < h / 16 && 16 * ty < spatial_row; ty++)
    for (int tx = 0; tx < w / 16; tx++) begin

      // Coarse
      best_sad = -1;
      best_dx = 0;
      best_dy = 0;
      for (int cdy = -16; cdy <= 16; cdy += 4)
      for (int cdx = -16; cdx <= 16; cdx += 4) begin
        sad = 0;
        for (int a = 0; a < 4; a++)
        for (int b = 0; b < 4; b++)
        sad += diff(bc[4*ty+a][4*tx+b], br[mirror(4 * ty + a + cdy / 4, hb)][mirror(4 * tx + b + cdx / 4, wb)]);
        if (cdx == 0 && cdy == 0) sad = head_start(sad, c.zero_coarse, c.zero_shift);
        if (best_sad < 0 || better(sad, cdx, cdy, best_sad, best_dx, best_dy)) begin
          best_sad = sad;
          best_dx = cdx;
          best_dy = cdy;
        end
      end
      cx = best_dx;
      cy = best_dy;

      // Refine
      best_sad = -1;
      for (int ey = -2; ey <= 2; ey += 2)
      for (int ex = -2; ex <= 2; ex += 2) begin
        dx = cx + ex;
        dy = cy + ey;
        if (dx < -16 || dx > 16 || dy < -16 || dy > 16) continue;
        sad = 0;
        for (int y = 16 * ty; y < 16 * ty + 16; y++)
        for (int x = 16 * tx; x < 16 * tx + 16; x++)
        if ((x + y) % 2 == 1)
          sad += diff(int'(cur[y][x]), int'(refimg[mirror(y + dy, h)][mirror(x + dx, w)]));
        if (dx == 0 && dy == 0) sad = head_start(sad, c.zero_refine, c.zero_shift);
        if (best_sad < 0 || better(sad, dx, dy, best_sad, best_dx, best_dy)) begin
          best_sad = sad;
          best_dx = dx;
          best_dy = dy;
        end
      end
      mvx[ty][tx] = best_dx;
      mvy[ty][tx] = best_dy;
    end
  endfunction
endclass
