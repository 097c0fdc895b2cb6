// Concealment of untrusted and missing lines, per exposure, in place.
class ant_model_dpc;
  static function void conceal(ant_ing_frame f);
    int h = f.height;
    bit a_ok;
    bit b_ok;
    for (int e = 0; e < 3; e++) begin
      for (int y = 0; y < h; y++) begin
        if (!f.unt[y][e]) continue;
        a_ok = y >= 2 && !f.unt[y-2][e];
        b_ok = y + 2 < h && !f.unt[y+2][e];
        for (int x = 0; x < f.width; x++) begin
          if (a_ok && b_ok)
            f.pix[e][y][x] = 12'((int'(f.pix[e][y-2][x]) + int'(f.pix[e][y+2][x]) + 1) >> 1);
          else if (a_ok) f.pix[e][y][x] = f.pix[e][y-2][x];
          else if (b_ok) f.pix[e][y][x] = f.pix[e][y+2][x];
          else if (y >= 2) f.pix[e][y][x] = f.pix[e][y-2][x];
          else f.pix[e][y][x] = 0;
        end
      end
    end
  endfunction

  // Column two away, reflected about the pixel when it leaves the frame
  static function int reflect(int i, int step, int n);
    if (i + step < 0 || i + step >= n) return i - step;
    return i + step;
  endfunction

  static function bit is_new(int values[3], int i);
    for (int j = 0; j < i; j++) if (values[j] == values[i]) return 0;
    return 1;
  endfunction

  // Rows above and below, with an untrusted line y+2 replaced as if outside the frame.
  static function void rows(int y, int h, bit unt_below, output int above, output int below);
    if (y == h - 1) begin
      above = h - 3;
      below = h - 3;
    end else if (y == h - 2) begin
      above = h - 4;
      below = h - 4;
    end else if (y == 0) begin
      above = unt_below ? 0 : 2;
      below = above;
    end else if (y == 1) begin
      above = unt_below ? 1 : 3;
      below = above;
    end else begin
      above = y - 2;
      below = unt_below ? y - 2 : y + 2;
    end
  endfunction

  // DEFECT CORRECTION ON THE CONCEALED LINES
  static function void correct(ant_ing_frame f, ant_defect_map map, output int unsigned static_beats,
                               output int unsigned dynamic_beats);
    ant_cfg c = f.cfg;
    int h = f.height;
    int w = f.width;
    int n = c.expn < 1 ? 1 : c.expn;
    int threshold = c.dpc_thr;
    int pointer;
    int above;
    int below;
    int lines[3];
    int columns[3];
    int ns[8];
    int k;
    int v;
    int pixel;
    bit detected;
    bit [11:0] o[][];
    bit in_map[][];
    bit static_beat[][];
    bit dynamic_beat[][];
    static_beats = 0;
    dynamic_beats = 0;
    if (!c.dpcs_en && !c.dpcd_en) return;

    // Static map pointer
    in_map = new[h];
    static_beat = new[h];
    dynamic_beat = new[h];
    for (int y = 0; y < h; y++) begin
      in_map[y] = new[w];
      static_beat[y] = new[w/4];
      dynamic_beat[y] = new[w/4];
    end
    pointer = 0;
    if (c.dpcs_en)
      for (int y = 0; y < h; y++)
      for (int j = 0; j < w / 4; j++)
      while (pointer < map.count && (int'(map.y[pointer]) < y ||
             (int'(map.y[pointer]) == y && (int'(map.x[pointer]) >> 2) <= j))) begin
        if (int'(map.y[pointer]) == y && (int'(map.x[pointer]) >> 2) == j) begin
          in_map[y][map.x[pointer]] = 1;
          static_beat[y][j] = 1;
        end
        pointer++;
      end

    // Rank rule per lane
    for (int e = 0; e < n; e++) begin
      o = new[h];
      for (int y = 0; y < h; y++) o[y] = f.pix[e][y];
      for (int y = 0; y < h; y++) begin
        rows(y, h, y + 2 < h ? f.unt[y+2][e] : 1'b0, above, below);
        lines = '{above, y, below};
        for (int x = 0; x < w; x++) begin
          columns = '{reflect(x, -2, w), x, reflect(x, 2, w)};

          // Distinct positions in ascending order, a reflected row or column counted once
          k = 0;
          for (int i = 0; i < 3; i++)
          for (int j = 0; j < 3; j++)
          if (is_new(lines, i) && is_new(columns, j) && !(lines[i] == y && columns[j] == x)) begin
            v = int'(o[lines[i]][columns[j]]);
            for (int m = k - 1; m >= -1; m--) begin
              if (m >= 0 && ns[m] > v) ns[m+1] = ns[m];
              else begin
                ns[m+1] = v;
                break;
              end
            end
            k++;
          end

          // A single neighbour has no second highest or lowest, so it is never detected.
          pixel = int'(o[y][x]);
          detected = c.dpcd_en && k >= 2 && (pixel > ns[k-2] + threshold || pixel + threshold < ns[1]);
          if (detected) dynamic_beat[y][x/4] = 1;
          if (detected || (c.dpcs_en && in_map[y][x]))
            f.pix[e][y][x] = 12'((ns[(k-1)>>1] + ns[k>>1] + 1) >> 1);
        end
      end
    end
    for (int y = 0; y < h; y++)
    for (int j = 0; j < w / 4; j++) begin
      if (static_beat[y][j]) static_beats++;
      if (dynamic_beat[y][j]) dynamic_beats++;
    end
  endfunction
endclass
