typedef enum int {
  LTM_SCENE_HDR,
  LTM_SCENE_FLAT,
  LTM_SCENE_RAMP,
  LTM_SCENE_RANDOM
} ant_ltm_scene_e;

// SCENE
// Pixels are a pure function of (seed, frame, line, column), so nothing is stored.
class ant_ltm_scene;
  ant_ltm_scene_e kind = LTM_SCENE_HDR;
  bit [31:0] seed = 1;
  real base_stops = 8.0;  // level at the top left corner
  real slope_x = 4.0;  // stops across the frame
  real slope_y = 2.0;  // stops down the frame
  real noise = 0.08;  // relative noise amplitude
  int motion = 3;  // pixels the rectangles move per frame
  real flat_level[2] = '{16.0, 1024.0 * 64.0};  // left and right half of the flat scene
  int zero_permille = 2;  // pixels forced to 0
  int max_permille = 2;  // pixels forced to full scale

  // Rectangles of the HDR scene
  int rect_x[$];
  int rect_y[$];
  int rect_w[$];
  int rect_h[$];
  real rect_stops[$];

  function new(ant_ltm_scene_e k = LTM_SCENE_HDR, bit [31:0] s = 1);
    ant_ltm_rng r = new(s, 77);
    kind = k;
    seed = s;
    base_stops = 4.0 + 8.0 * r.uniform();
    slope_x = 6.0 * r.uniform() - 3.0;
    slope_y = 4.0 * r.uniform() - 2.0;
    for (int i = 0; i < 6; i++) begin
      rect_x.push_back(r.range(0, 3000));
      rect_y.push_back(r.range(0, 1000));
      rect_w.push_back(r.range(16, 900));
      rect_h.push_back(r.range(8, 200));
      rect_stops.push_back(19.5 * r.uniform());
    end
  endfunction

  static function bit [63:0] mix(bit [63:0] z);
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function bit [63:0] hash(int frame, int y, int x);
    return mix({seed, 32'h0} ^ mix({16'(frame), 24'(y), 24'(x)}));
  endfunction

  static function int from_stops(real stops);
    real v = $pow(2.0, stops);
    if (v > 1048575.0) v = 1048575.0;
    if (v < 0.0) v = 0.0;
    return int'($floor(v));
  endfunction

  // Rectangles wrap inside a 4096 x 2048 field so small frames still see some of them.
  function real hdr_stops(int frame, int y, int x, int width, int height);
    real s = base_stops + slope_x * x / width + slope_y * y / height;
    for (int i = 0; i < rect_x.size(); i++) begin
      int rx = (rect_x[i] + motion * frame) % width;
      int ry = rect_y[i] % height;
      if (x >= rx && x < rx + rect_w[i] && y >= ry && y < ry + rect_h[i]) s = rect_stops[i];
    end
    return s;
  endfunction

  function int pixel(int frame, int y, int x, int width, int height);
    bit [63:0] h = hash(frame, y, x);
    real u = real'(h[31:0]) / 4294967296.0;
    int special = int'(h[63:54] % 1000);
    case (kind)
      LTM_SCENE_FLAT: return int'(flat_level[x < width / 2 ? 0 : 1]);
      LTM_SCENE_RAMP: return from_stops(20.0 * (x / 2) / (width / 2));
      LTM_SCENE_RANDOM: begin
        if (special < 30) return 0;
        return from_stops(20.0 * u);
      end
      default: begin
        real v;
        if (special < zero_permille) return 0;
        if (special >= 1000 - max_permille) return 1048575;
        v = $pow(2.0, hdr_stops(frame, y, x, width, height)) * (1.0 + noise * (2.0 * u - 1.0));
        if (v > 1048575.0) v = 1048575.0;
        return int'($floor(v));
      end
    endcase
  endfunction
endclass
