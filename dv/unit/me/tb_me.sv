`timescale 1ns / 1ps
module tb_me;

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_me_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

`ifdef TB_ME_WIDTH
  localparam int W = `TB_ME_WIDTH;
`else
  localparam int W = 128;
`endif
`ifdef TB_ME_HEIGHT
  localparam int H = `TB_ME_HEIGHT;
`else
  localparam int H = 64;
`endif
  localparam int Wb = W / 4;
  localparam int Hb = H / 4;
  localparam int TW = W / 16;
  localparam int TH = H / 16;
  localparam int NF = 33;
  localparam int RfLatency = 6;
  localparam int HoldCycles = 2000;
  localparam int RaceWait = 2 * W + 100;  // cycles a race row waits after its last input line
  localparam int MaxCycles = 20 * NF * H * W / 4;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic [ANT_CFG_W-1:0] cfg_bank[2];
  logic mrg_valid = 1'b0;
  logic [ANT_MDATA_W-1:0] mrg_data = '0;
  logic [ANT_SB_W-1:0] mrg_sb = '0;
  wire me_pix_ready;
  logic dec_valid = 1'b0;
  logic dec_use_ref = 1'b0;
  wire dec_ready;
  logic fill_valid = 1'b0;
  logic [ANT_Y_W-1:0] fill_line = '0;
  logic [ANT_BAND_ADDR_W-1:0] fill_word = '0;
  logic [ANT_AXI_DATA_W-1:0] fill_data = '0;
  wire rf_valid;
  wire [ANT_Y_W-1:0] rf_line0;
  wire [ANT_Y_W-1:0] rf_line1;
  wire [ANT_X_W:0] rf_x;
  logic rf_ready = 1'b0;
  logic rsp_valid = 1'b0;
  logic [48*ANT_CPIX_W-1:0] rsp_data0 = '0;
  logic [48*ANT_CPIX_W-1:0] rsp_data1 = '0;
  wire out_valid;
  wire [ANT_MDATA_W-1:0] out_row0;
  wire [ANT_MDATA_W-1:0] out_row2;
  wire [ANT_SB_W-1:0] out_sb;
  wire [ANT_MEV_W-1:0] out_mev;
  wire tnr_ready;

  ant_me dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cfg_bank0   (cfg_bank[0]),
      .csr_cfg_bank1   (cfg_bank[1]),
      .mrg_pix_valid   (mrg_valid),
      .mrg_pix_data    (mrg_data),
      .mrg_pix_sb      (mrg_sb),
      .me_pix_ready    (me_pix_ready),
      .ref_dec_valid   (dec_valid),
      .ref_dec_use_ref (dec_use_ref),
      .me_dec_ready    (dec_ready),
      .ref_fill_valid  (fill_valid),
      .ref_fill_line   (fill_line),
      .ref_fill_word   (fill_word),
      .ref_fill_data   (fill_data),
      .me_rf_req_valid (rf_valid),
      .me_rf_req_line0 (rf_line0),
      .me_rf_req_line1 (rf_line1),
      .me_rf_req_x     (rf_x),
      .ref_rf_req_ready(rf_ready),
      .ref_rf_rsp_valid(rsp_valid),
      .ref_rf_rsp_data0(rsp_data0),
      .ref_rf_rsp_data1(rsp_data1),
      .me_out_valid    (out_valid),
      .me_out_row0     (out_row0),
      .me_out_row2     (out_row2),
      .me_out_sb       (out_sb),
      .me_out_mev      (out_mev),
      .tnr_pix_ready   (tnr_ready)
  );

  // ERRORS
  int errors = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, msg);
    if (errors >= 50) begin
      $display("TEST FAILED (%0d errors, stopped)", errors);
      $finish;
    end
  endtask

  // FRAME CONTENTS
  int cur_pix[];
  int ref_code[];
  string name[NF];
  int use_ref[NF];
  int me_en[NF];
  int stop_line[NF];
  int stop_word[NF];
  int stop_gap[NF];  // cycles from the beat completing line stop_line-1 to the stop beat, 0 for any
  int race_row[NF];  // tile row waiting for line stop_line-1 when the fill stops, -1 for none
  int true_dx[NF];
  int true_dy[NF];
  int zero_coarse[NF];
  int zero_refine[NF];
  int zero_shift[NF];
  int margin_moves[NF];
  int fill_late[NF];

  function automatic int idx(int f, int y, int x);
    return (f * H + y) * W + x;
  endfunction

  // MODEL OF THE SEARCH
  typedef struct {
    int frame;
    int line0;
    int line1;
    int x;
  } rf_req_t;

  int exp_mvx[NF][TH][TW];
  int exp_mvy[NF][TH][TW];
  int exp_cx[NF][TH][TW];
  int exp_cy[NF][TH][TW];
  int exp_coarse_sad[NF][TH][TW];  // winners as ranked, margin applied
  int exp_refine_sad[NF][TH][TW];
  rf_req_t exp_rf[$];

  function automatic int compand(int p);
    int k;
    int c;
    if (p < 16384) return p;
    k = 19;
    while (p < (1 << k)) k--;
    c = 16384 + 8192 * (k - 14) + ((p - (1 << k) + (1 << (k - 14))) >> (k - 13));
    return (c > 65535) ? 65535 : c;
  endfunction

  function automatic int mirror(int k, int n);
    repeat (2) begin
      if (k < 0) k = -k;
      else if (k >= n) k = 2 * n - 2 - k;
    end
    return k;
  endfunction

  function automatic int absdiff(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic int bin(int f, bit is_ref, int u, int v);
    int s = 0;
    for (int y = 4 * u; y < 4 * u + 4; y++)
    for (int x = 4 * v; x < 4 * v + 4; x++)
    if ((y + x) % 2 == 1) s += is_ref ? ref_code[idx(f, y, x)] : compand(cur_pix[idx(f, y, x)]);
    return s >> 3;
  endfunction

  // SAD of the zero candidate as ranked, with the frame's margin
  function automatic int zero_ranked(int sad, int margin, int shift);
    int rel = (shift == 0) ? 0 : sad >> shift;
    int v = sad - rel - margin;
    return (v < 0) ? 0 : v;
  endfunction

  function automatic bit beats(int sad, int norm, int best_sad, int best_norm);
    return (sad < best_sad) || (sad == best_sad && norm < best_norm);
  endfunction

  function automatic bit row_searched(int f, int ty);
    int last_line = (16 * ty + 31 < H - 1) ? 16 * ty + 31 : H - 1;
    return use_ref[f] && me_en[f] && last_line < stop_line[f];
  endfunction

  function automatic void model(int f);
    for (int ty = 0; ty < TH; ty++) begin
      for (int tx = 0; tx < TW; tx++) begin
        int best_sad;
        int best_norm;
        int cx;
        int cy;
        int vx;
        int vy;
        int raw_best_sad;
        int raw_best_norm;
        int raw_cx;
        int raw_cy;
        exp_mvx[f][ty][tx] = 0;
        exp_mvy[f][ty][tx] = 0;
        exp_cx[f][ty][tx]  = 0;
        exp_cy[f][ty][tx]  = 0;
        exp_coarse_sad[f][ty][tx] = 0;
        exp_refine_sad[f][ty][tx] = 0;
        if (!row_searched(f, ty)) continue;

        // Coarse
        best_sad = -1;
        raw_best_sad = -1;
        for (int dy = -16; dy <= 16; dy += 4) begin
          for (int dx = -16; dx <= 16; dx += 4) begin
            int sad = 0;
            int raw;
            int norm = absdiff(dx, 0) + absdiff(dy, 0);
            for (int a = 0; a < 4; a++) begin
              for (int b = 0; b < 4; b++) begin
                sad += absdiff(
                    bin(
                        f, 0, 4 * ty + a, 4 * tx + b
                    ),
                    bin(
                        f, 1, mirror(4 * ty + a + dy / 4, Hb), mirror(4 * tx + b + dx / 4, Wb))
                );
              end
            end
            raw = sad;
            if (dx == 0 && dy == 0) sad = zero_ranked(sad, zero_coarse[f], zero_shift[f]);
            if (raw_best_sad < 0 || beats(raw, norm, raw_best_sad, raw_best_norm)) begin
              raw_best_sad  = raw;
              raw_best_norm = norm;
              raw_cx = dx;
              raw_cy = dy;
            end
            if (best_sad < 0 || beats(sad, norm, best_sad, best_norm)) begin
              best_sad = sad;
              best_norm = norm;
              cx = dx;
              cy = dy;
            end
          end
        end
        exp_cx[f][ty][tx] = cx;
        exp_coarse_sad[f][ty][tx] = best_sad;
        exp_cy[f][ty][tx] = cy;
        if (cx != raw_cx || cy != raw_cy) margin_moves[f]++;

        // Refine
        best_sad = -1;
        raw_best_sad = -1;
        for (int ey = -2; ey <= 2; ey += 2) begin
          for (int ex = -2; ex <= 2; ex += 2) begin
            int dx = cx + ex;
            int dy = cy + ey;
            int sad = 0;
            int raw;
            int norm = absdiff(dx, 0) + absdiff(dy, 0);
            if (dx > 16 || dx < -16 || dy > 16 || dy < -16) continue;
            for (int y = 16 * ty; y < 16 * ty + 16; y++) begin
              for (int x = 16 * tx; x < 16 * tx + 16; x++) begin
                if ((y + x) % 2 == 1)
                  sad += absdiff(
                      compand(
                          cur_pix[idx(f, y, x)]
                      ),
                      ref_code[idx(
                          f, mirror(y+dy, H), mirror(x+dx, W))]
                  );
              end
            end
            raw = sad;
            if (dx == 0 && dy == 0) sad = zero_ranked(sad, zero_refine[f], zero_shift[f]);
            if (raw_best_sad < 0 || beats(raw, norm, raw_best_sad, raw_best_norm)) begin
              raw_best_sad  = raw;
              raw_best_norm = norm;
              raw_cx = dx;
              raw_cy = dy;
            end
            if (best_sad < 0 || beats(sad, norm, best_sad, best_norm)) begin
              best_sad = sad;
              best_norm = norm;
              vx = dx;
              vy = dy;
            end
          end
        end
        exp_mvx[f][ty][tx] = vx;
        exp_mvy[f][ty][tx] = vy;
        exp_refine_sad[f][ty][tx] = best_sad;
        if (vx != raw_cx || vy != raw_cy) margin_moves[f]++;

        // Refine requests
        for (int m = 0; m < 10; m++) begin
          rf_req_t r;
          int lines[2];
          for (int j = 0; j < 2; j++) begin
            int y = 16 * ty + cy - 2 + 2 * m + j;
            if (y < 16 * ty - 16) y = 16 * ty - 16;
            if (y > 16 * ty + 31) y = 16 * ty + 31;
            lines[j] = mirror(y, H);
          end
          r.frame = f;
          r.line0 = lines[0];
          r.line1 = lines[1];
          r.x = 16 * tx - 16;
          exp_rf.push_back(r);
        end
      end
    end
  endfunction

  // SCENES
  function automatic int texture(int y, int x, int seed);
    real v = 7000 + 2500 * $sin(
        0.21 * x + 0.05 * seed
    ) + 2500 * $cos(
        0.17 * y + 0.03 * x
    ) + 1500 * $sin(
        0.11 * (x + y) + seed
    );
    return int'(v) + $urandom_range(399);
  endfunction

  function automatic void scene_shift(int f, string label, int dx, int dy, int seed, int noise);
    name[f] = label;
    true_dx[f] = dx;
    true_dy[f] = dy;
    use_ref[f] = 1;
    me_en[f] = 1;
    for (int y = 0; y < H; y++)
    for (int x = 0; x < W; x++) ref_code[idx(f, y, x)] = texture(y, x, seed);
    for (int y = 0; y < H; y++) begin
      for (int x = 0; x < W; x++) begin
        cur_pix[idx(f, y, x)] = ref_code[idx(f, mirror(y+dy, H), mirror(x+dx, W))] +
            (noise ? $urandom_range(49) : 0);
      end
    end
  endfunction

  // Faint pattern, so that the zero vector's SAD lies near the true one's
  function automatic void scene_faint(int f, string label, int dx, int dy, int step, int noise);
    name[f] = label;
    true_dx[f] = dx;
    true_dy[f] = dy;
    use_ref[f] = 1;
    me_en[f] = 1;
    for (int y = 0; y < H; y++)
    for (int x = 0; x < W; x++) ref_code[idx(f, y, x)] = 3000 + step * ((3 * x + 5 * y) % 7);
    for (int y = 0; y < H; y++) begin
      for (int x = 0; x < W; x++) begin
        cur_pix[idx(f, y, x)] = ref_code[idx(f, mirror(y+dy, H), mirror(x+dx, W))] +
            $urandom_range(noise);
      end
    end
  endfunction

  int period8[8] = '{0, 1, 3, 2, 5, 4, 1, 2};
  int period4[4] = '{0, 1000, 4000, 6000};
  int race_dx[8] = '{6, -10, 12, -4, 8, -14, 10, -6};
  int race_dy[8] = '{8, 4, -6, -12, 10, 2, -8, 14};

  function automatic void scenes();
    int rx = 2 * $urandom_range(16) - 16;
    int ry = 2 * $urandom_range(16) - 16;
    int object_width = (W >= 32) ? 24 : W - 8;  // object and its reference copy inside the frame
    int object_left = (W >= 70) ? 40 : W - object_width - 6;
    int object_top = (H >= 48) ? 20 : 4;
    int object_height = (H >= 48) ? 24 : H - 8;

    // Register defaults unless a scene sets its own margin
    for (int f = 0; f < NF; f++) begin
      stop_line[f]   = H;
      stop_word[f]   = 0;
      zero_coarse[f] = 64;
      zero_refine[f] = 1024;
      zero_shift[f]  = 1;
      fill_late[f]   = 0;
      stop_gap[f]    = 0;
      race_row[f]    = -1;
    end

    scene_shift(0, "shift (16,16)", 16, 16, 0, 0);
    scene_shift(1, "shift (-16,-16)", -16, -16, 1, 0);
    scene_shift(2, "shift (14,-14)", 14, -14, 2, 0);
    scene_shift(3, "shift (-14,14)", -14, 14, 3, 0);

    // Flat scenes
    name[4] = "flat, exact tie";
    name[5] = "flat, noisy";
    for (int f = 4; f <= 5; f++) begin
      true_dx[f] = 0;
      true_dy[f] = 0;
      use_ref[f] = 1;
      me_en[f]   = 1;
      for (int y = 0; y < H; y++) begin
        for (int x = 0; x < W; x++) begin
          ref_code[idx(f, y, x)] = 1000 + ((f == 5) ? $urandom_range(2) : 0);
          cur_pix[idx(f, y, x)]  = 1000 + ((f == 5) ? $urandom_range(2) : 0);
        end
      end
    end

    // Object moving over a static bright scene, codes above 2^14
    name[6] = "object (6,-4) over static";
    true_dx[6] = 99;
    true_dy[6] = 99;
    use_ref[6] = 1;
    me_en[6] = 1;
    for (int y = 0; y < H; y++) begin
      for (int x = 0; x < W; x++) begin
        cur_pix[idx(6, y, x)]  = texture(y, x, 9) * 20;
        ref_code[idx(6, y, x)] = compand(cur_pix[idx(6, y, x)]);
      end
    end
    for (int y = object_top; y < object_top + object_height; y++) begin
      for (int x = object_left; x < object_left + object_width; x++) begin
        int p = 200000 + 50000 * ((x / 3 + y / 5) % 4) + $urandom_range(99);
        cur_pix[idx(6, y, x)] = p;
        ref_code[idx(6, y-4, x+6)] = compand(p);
      end
    end

    // Searches turned off
    scene_shift(7, "use_ref = 0", 0, 6, 3, 0);
    use_ref[7] = 0;
    true_dx[7] = 0;
    true_dy[7] = 0;
    scene_shift(8, "ME_EN = 0", 6, 0, 3, 0);
    me_en[8]   = 0;
    true_dx[8] = 0;
    true_dy[8] = 0;

    scene_shift(9, $sformatf("shift (%0d,%0d), noisy", rx, ry), rx, ry, 5, 1);
    scene_shift(10, "shift (16,0)", 16, 0, 20, 0);
    scene_shift(11, "shift (0,-16)", 0, -16, 21, 0);
    scene_shift(12, "shift (-14,0)", -14, 0, 22, 0);
    scene_shift(13, "shift (0,14)", 0, 14, 23, 0);

    // Fill stops inside line 37, then after line 19
    // A line of W/16 words has no word 3 below W = 64, so the stop moves to its last word, and
    // below H = 38 the stop moves up to lines the frame has.
    scene_shift(14, "fill stops in line 37", 6, -10, 30, 0);
    stop_line[14] = (H > 37) ? 37 : H - 3;
    stop_word[14] = (W / 16 > 3) ? 3 : W / 16 - 1;
    name[14] = $sformatf("fill stops in line %0d", stop_line[14]);
    scene_shift(15, "fill stops after line 19", -6, 4, 31, 0);
    stop_line[15] = (H > 20) ? 20 : H - 1;
    stop_word[15] = 0;
    name[15] = $sformatf("fill stops after line %0d", stop_line[15] - 1);
    scene_shift(16, "shift (-4,-8) after stops", -4, -8, 32, 0);

    // Full ties broken by raster order, in the coarse search and in the refine
    name[17] = "raster tie, coarse";
    name[18] = "raster tie, refine";
    true_dx[17] = -4;
    true_dy[17] = -4;
    true_dx[18] = -2;
    true_dy[18] = 0;
    for (int f = 17; f <= 18; f++) begin
      use_ref[f] = 1;
      me_en[f]   = 1;
      for (int y = 0; y < H; y++) begin
        for (int x = 0; x < W; x++) begin
          ref_code[idx(f, y, x)] = (f == 17) ? 6000 + 900 * period8[x%8] + 700 * period8[y%8] :
              int'(7000 + 2500 * $sin(0.37 * y) + 1500 * $cos(0.13 * y + 1)) + period4[x%4];
        end
      end
      for (int y = 0; y < H; y++) begin
        for (int x = 0; x < W; x++) begin
          cur_pix[idx(f, y, x)] = (f == 17) ? ref_code[idx(f, mirror(y+4, H), mirror(x+4, W))] :
              ref_code[idx(f, y, mirror(x+2, W))];
        end
      end
    end

    // Zero-vector margin: off, fixed only, relative only, and at its largest
    for (int f = 17; f <= 18; f++) begin
      zero_coarse[f] = 0;
      zero_refine[f] = 0;
      zero_shift[f]  = 0;
    end
    zero_coarse[12] = 0;
    zero_refine[12] = 0;
    zero_shift[12]  = 0;
    scene_faint(19, "margin holds zero, (2,-2)", 2, -2, 1, 0);
    zero_coarse[19] = 4095;
    zero_refine[19] = 4095;
    zero_shift[19]  = 0;
    scene_faint(20, "relative margin, (-2,4)", -2, 4, 4, 20);
    zero_coarse[20] = 0;
    zero_refine[20] = 0;
    zero_shift[20]  = 1 + $urandom_range(1);

    // Late fills of frames with ME_EN = 0, each followed by a frame whose own fill is held back.
    // At H = 16 each late fill starts after its frame's only tile row is done.
    scene_shift(21, "late fill, ME_EN = 0", 10, 4, 40, 0);
    me_en[21]   = 0;
    true_dx[21] = 0;
    true_dy[21] = 0;
    scene_shift(22, "held fill after a late fill", -8, 6, 41, 0);
    scene_shift(23, "late stop, ME_EN = 0", 4, -10, 42, 0);
    me_en[23] = 0;
    true_dx[23] = 0;
    true_dy[23] = 0;
    stop_line[23] = 5;
    stop_word[23] = 0;
    scene_shift(24, "held fill after a late stop", 6, 8, 43, 0);
    for (int f = 21; f <= 24; f++) fill_late[f] = 1;

    // Fill stops right after the beat that completes line 16ty+31 while tile row ty waits for it,
    // 1 to 5 cycles later for row 0 and 1 to 3 for row 1. The row has every line it needs, so it
    // is searched. Frames too short for a line after 16ty+31 run as plain shifts.
    for (int k = 0; k < 8; k++) begin
      automatic int f = 25 + k;
      automatic int ty = (k < 5) ? 0 : 1;
      automatic int gap = (k < 5) ? k + 1 : k - 4;
      scene_shift(f, "", race_dx[k], race_dy[k], 50 + k, 1);
      name[f] = $sformatf("shift (%0d,%0d), noisy", race_dx[k], race_dy[k]);
      if (16 * ty + 32 < H) begin
        race_row[f] = ty;
        stop_line[f] = 16 * ty + 32;
        stop_word[f] = 0;
        stop_gap[f] = gap;
        name[f] = $sformatf("race, stop %0d after line %0d", gap, 16 * ty + 31);
      end
    end
  endfunction

  // CONFIGURATION
  function automatic logic [ANT_CFG_W-1:0] cfg(int f);
    logic [ANT_CFG_W-1:0] c = '0;
    c[ANT_CFG_ME_EN_LSB] = me_en[f][0];
    c[ANT_CFG_WIDTH_LSB+:ANT_CFG_WIDTH_W] = ANT_CFG_WIDTH_W'(W);
    c[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W] = ANT_CFG_HEIGHT_W'(H);
    c[ANT_CFG_ZC_LSB+:ANT_CFG_ME_ZERO_W] = ANT_CFG_ME_ZERO_W'(zero_coarse[f]);
    c[ANT_CFG_ZR_LSB+:ANT_CFG_ME_ZERO_W] = ANT_CFG_ME_ZERO_W'(zero_refine[f]);
    c[ANT_CFG_ZSH_LSB+:ANT_CFG_ZSH_W] = ANT_CFG_ZSH_W'(zero_shift[f]);
    return c;
  endfunction

  function automatic logic [ANT_SB_W-1:0] sideband(int f, int y, int b);
    logic [ANT_SB_W-1:0] s = '0;
    s[ANT_SB_SOF] = (y == 0 && b == 0);
    s[ANT_SB_SOL] = (b == 0);
    s[ANT_SB_EOL] = (b == Wb - 1);
    s[ANT_SB_EOF] = (y == H - 1 && b == Wb - 1);
    s[ANT_SB_PAR] = f[0];
    s[ANT_SB_LINE_LSB+:ANT_SB_LINE_W] = ANT_SB_LINE_W'(y);
    return s;
  endfunction

  function automatic logic [ANT_MDATA_W-1:0] beat_data(int f, int y, int b);
    logic [ANT_MDATA_W-1:0] d;
    for (int k = 0; k < ANT_LANES; k++)
    d[ANT_MPIX_W*k+:ANT_MPIX_W] = ANT_MPIX_W'(cur_pix[idx(f, y, 4*b+k)]);
    return d;
  endfunction

  // MERGED STREAM IN
  int in_frame = 0;
  int in_line = 0;
  int in_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mrg_valid <= 1'b0;
    end else if (!mrg_valid || me_pix_ready) begin
      if (in_frame >= NF || $urandom_range(3) == 0) begin
        mrg_valid <= 1'b0;
      end else begin
        if (in_line == 0 && in_beat == 0) cfg_bank[in_frame%2] <= cfg(in_frame);
        mrg_valid <= 1'b1;
        mrg_data  <= beat_data(in_frame, in_line, in_beat);
        mrg_sb    <= sideband(in_frame, in_line, in_beat);
        if (++in_beat == Wb) begin
          in_beat = 0;
          if (++in_line == H) begin
            in_line = 0;
            in_frame++;
          end
        end
      end
    end
  end

  // Frames whose last beat has been taken
  int in_taken = 0;
  longint in_done_cycle[NF];
  longint in_row_cycle[NF];  // last input line of a race frame's waiting row taken

  always @(posedge clk) begin
    if (rst_n && mrg_valid && me_pix_ready && mrg_sb[ANT_SB_EOL] && in_taken < NF &&
        race_row[in_taken] >= 0 &&
        int'(mrg_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W]) == 16 * race_row[in_taken] + 15)
      in_row_cycle[in_taken] = cycle;
    if (rst_n && mrg_valid && me_pix_ready && mrg_sb[ANT_SB_EOF]) begin
      in_done_cycle[in_taken] = cycle;
      in_taken++;
    end
  end

  // FILL AT THE PORT
  // Lines delivered and stop beats of each frame's fill, as the fill port shows them.
  int fill_beat_frame = 0;
  int port_lines[NF];
  bit port_stopped[NF];
  longint port_first_cycle[NF];
  longint race_line_cycle[NF];  // beat completing line 16ty+31 of a race frame
  longint race_stop_cycle[NF];

  always @(posedge clk) begin
    if (rst_n && fill_valid) begin
      automatic int ty = race_row[fill_beat_frame];
      if (port_first_cycle[fill_beat_frame] == 0) port_first_cycle[fill_beat_frame] <= cycle;
      if (ty >= 0 && int'(fill_line) == 16 * ty + 31 && int'(fill_word) == W / 16 - 1)
        race_line_cycle[fill_beat_frame] <= cycle;
      if (ty >= 0 && fill_word == ANT_ME_FILL_STOP) race_stop_cycle[fill_beat_frame] <= cycle;
      if (fill_word == ANT_ME_FILL_STOP) port_stopped[fill_beat_frame] <= 1'b1;
      else if (int'(fill_word) == W / 16 - 1) port_lines[fill_beat_frame] <= int'(fill_line) + 1;
    end
  end

  // Reference lines up to min(16ty+31, H-1) of tile row ty, or the fill's stop beat
  function automatic bit ref_delivered(int f, int y);
    int last = (16 * (y / 16) + 31 < H - 1) ? 16 * (y / 16) + 31 : H - 1;
    return (port_lines[f] > last) || port_stopped[f];
  endfunction

  // DELAYED STREAM OUT
  int out_frame = 0;
  int out_line = 0;
  int out_beat = 0;
  int lines_out = 0;
  int beats_checked = 0;
  int frame_done[NF];
  int truth_hits[NF];

  int stall_left = 0;
  int long_stalls = 0;
  logic tnr_take = 1'b0;
  logic mc_ready = 1'b0;
  int early_line = -1;

  // Every beat of a frame with its reference waits in the denoiser for its MC read, which the
  // reference unit serves once the tile row's reference lines have been filled.
  assign tnr_ready = tnr_take && mc_ready;

  always @(posedge clk) begin
    if (stall_left > 0) begin
      stall_left--;
      tnr_take <= 1'b0;
    end else begin
      tnr_take <= ($urandom_range(4) != 0);
    end
  end

  always @(posedge clk) begin
    // A line is offered only once its tile row has vectors, which a searched row has only after
    // its own frame's fill has delivered the reference lines it needs.
    if (rst_n && out_valid && out_frame < NF && out_beat == 0) begin
      automatic int f = out_frame;
      automatic bit early = use_ref[f] && me_en[f] && !ref_delivered(f, out_line);
      if (early && early_line != f * H + out_line) begin
        early_line = f * H + out_line;
        fail($sformatf(
             "f%0d line %0d offered with %0d reference lines of its fill delivered",
             f,
             out_line,
             port_lines[f]
             ));
      end
    end
    if (rst_n && out_valid && tnr_ready) begin
      automatic int f = out_frame;
      automatic int ty = out_line / 16;
      automatic int tx = out_beat / 4;
      automatic int mvx = $signed(out_mev[ANT_MEV_MVX_LSB+:ANT_MV_W]);
      automatic int mvy = $signed(out_mev[ANT_MEV_MVY_LSB+:ANT_MV_W]);
      if (f >= NF) begin
        fail("beat after the last frame");
      end else begin
        if (out_sb !== sideband(f, out_line, out_beat))
          fail($sformatf(
               "f%0d line %0d beat %0d sideband %h exp %h",
               f,
               out_line,
               out_beat,
               out_sb,
               sideband(
                   f, out_line, out_beat
               )
               ));
        if (out_row0 !== beat_data(f, out_line, out_beat))
          fail($sformatf("f%0d line %0d beat %0d row0 data", f, out_line, out_beat));
        if (out_line + 2 < H && out_row2 !== beat_data(f, out_line + 2, out_beat))
          fail($sformatf("f%0d line %0d beat %0d row2 data", f, out_line, out_beat));
        if (out_mev[ANT_MEV_USE_REF] !== use_ref[f][0])
          fail($sformatf("f%0d line %0d use_ref %0d", f, out_line, out_mev[ANT_MEV_USE_REF]));
        if (mvx != exp_mvx[f][ty][tx] || mvy != exp_mvy[f][ty][tx])
          fail($sformatf(
               "f%0d (%s) tile (%0d,%0d) vector (%0d,%0d) exp (%0d,%0d)",
               f,
               name[f],
               tx,
               ty,
               mvx,
               mvy,
               exp_mvx[f][ty][tx],
               exp_mvy[f][ty][tx]
               ));
        if (out_line % 16 == 0 && out_beat % 4 == 0 && mvx == true_dx[f] && mvy == true_dy[f])
          truth_hits[f]++;
        beats_checked++;

        // In every fourth frame the output stops in the last line of each tile row until the
        // delay line is full, so the next row's last line and its search wait for that line.
        if (f % 4 == 1 && out_line % 16 == 15 && out_beat == 0) begin
          stall_left = 8 * W + 200;
          long_stalls++;
        end
        if (++out_beat == Wb) begin
          out_beat = 0;
          lines_out++;
          if (++out_line == H) begin
            out_line = 0;
            lines_out = 0;
            frame_done[f] = 1;
            out_frame++;
          end
        end
      end
    end
    mc_ready <= (out_frame >= NF) || !use_ref[out_frame] || ref_delivered(out_frame, out_line);
  end

  // REFERENCE DECISIONS
  // Frame n's decision comes once frame n-1 has left, as the write-back
  // of frame n-1 gates it in ant_ref.
  int dec_frame = 0;
  int fill_go[NF];
  longint go_cycle[NF];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dec_valid && dec_ready) begin
        dec_valid <= 1'b0;
        fill_go[dec_frame]  = 1;
        go_cycle[dec_frame] = cycle;
        dec_frame++;
      end else if (!dec_valid && dec_frame < NF && (dec_frame == 0 || frame_done[dec_frame-1])) begin
        dec_valid   <= 1'b1;
        dec_use_ref <= use_ref[dec_frame][0];
      end
    end
  end

  // FILL STREAM
  // Line L is sent once L < 50 or line L-33 has left, as the band's 50 slots allow.
  // A late fill starts once its frame's last beat has been taken, or HoldCycles after the
  // decision when the delay line cannot take the whole frame.
  int fill_frame = 0;
  bit fill_after_input[NF];
  int fill_line_no = 0;
  int fill_word_no = 0;
  bit fill_active = 0;
  int fill_lines_done[NF];
  int fill_bin_frame = 0;
  int fill_stops = 0;
  int fill_idle = 0;  // cycles since the last fill beat was driven

  // Band space first. A race frame sends the beat completing line 16ty+31 only once the row has
  // waited RaceWait cycles after its last input line, and its stop beat stop_gap cycles later.
  function automatic bit fill_may_send();
    int f = fill_frame;
    int ty = race_row[f];
    if (!(fill_line_no < 50 || (out_frame == f && lines_out >= fill_line_no - 33))) return 0;
    if (ty >= 0 && fill_line_no == stop_line[f] && fill_word_no == stop_word[f])
      return fill_idle >= stop_gap[f];
    if (ty >= 0 && fill_line_no == 16 * ty + 31 && fill_word_no == W / 16 - 1)
      return in_row_cycle[f] > 0 && cycle >= in_row_cycle[f] + RaceWait;
    return $urandom_range(2) != 0;
  endfunction

  always @(posedge clk) begin
    fill_valid <= 1'b0;
    fill_idle++;
    if (rst_n && fill_frame < NF) begin
      if (!fill_active) begin
        if (fill_go[fill_frame]) begin
          if (use_ref[fill_frame]) begin
            if (!fill_late[fill_frame] || (cycle >= go_cycle[fill_frame] + 200
                && (in_taken > fill_frame || cycle >= go_cycle[fill_frame] + HoldCycles))) begin
              fill_after_input[fill_frame] = (in_taken > fill_frame);
              fill_active    = 1;
              fill_bin_frame = fill_frame;
              fill_line_no   = 0;
              fill_word_no   = 0;
            end
          end else begin
            fill_frame++;
          end
        end
      end else if (fill_may_send()) begin
        fill_valid <= 1'b1;
        fill_idle = 0;
        fill_beat_frame <= fill_frame;
        fill_line <= ANT_Y_W'(fill_line_no);
        if (fill_line_no == stop_line[fill_frame] && fill_word_no == stop_word[fill_frame]) begin
          fill_word <= ANT_ME_FILL_STOP;
          fill_stops++;
          fill_active = 0;
          fill_frame++;
        end else begin
          fill_word <= ANT_BAND_ADDR_W'(fill_word_no);
          for (int i = 0; i < 16; i++)
          fill_data[16*i+:16] <= 16'(ref_code[idx(fill_frame, fill_line_no, 16*fill_word_no+i)]);
          if (++fill_word_no == W / 16) begin
            fill_word_no = 0;
            fill_lines_done[fill_frame] = ++fill_line_no;
            if (fill_line_no == H) begin
              fill_active = 0;
              fill_frame++;
            end
          end
        end
      end
    end
  end

  // REFINE PORT
  // Fixed latency, ready dropped at random as MC reads take the band.
  logic [RfLatency-1:0] rf_pipe_valid = '0;
  logic [48*ANT_CPIX_W-1:0] rf_pipe0[RfLatency];
  logic [48*ANT_CPIX_W-1:0] rf_pipe1[RfLatency];
  int refine_reqs[NF];

  always @(posedge clk) rf_ready <= rst_n && ($urandom_range(3) != 0);

  always @(posedge clk) begin
    automatic bit take = rf_valid && rf_ready;
    automatic int f = dec_frame - 1;
    rf_pipe_valid <= {rf_pipe_valid[RfLatency-2:0], take};
    for (int i = RfLatency - 1; i > 0; i--) begin
      rf_pipe0[i] <= rf_pipe0[i-1];
      rf_pipe1[i] <= rf_pipe1[i-1];
    end
    if (take) begin
      if (f < 0 || !use_ref[f] || !me_en[f]) begin
        fail($sformatf("refine request in frame %0d without a search", f));
      end else begin
        refine_reqs[f]++;
        if (exp_rf.size() == 0) begin
          fail($sformatf("f%0d unexpected refine request", f));
        end else begin
          automatic rf_req_t r = exp_rf.pop_front();
          if (r.frame != f || r.line0 != rf_line0 || r.line1 != rf_line1 || r.x != $signed(rf_x))
            fail($sformatf(
                 "f%0d refine request lines %0d,%0d x %0d exp f%0d lines %0d,%0d x %0d",
                 f,
                 rf_line0,
                 rf_line1,
                 $signed(
                     rf_x
                 ),
                 r.frame,
                 r.line0,
                 r.line1,
                 r.x
                 ));
        end
        if (rf_line0 >= fill_lines_done[f] || rf_line1 >= fill_lines_done[f])
          fail(
              $sformatf(
              "f%0d refine request for lines %0d,%0d before they were filled", f, rf_line0, rf_line1
              ));
        for (int i = 0; i < 48; i++) begin
          rf_pipe0[0][16*i+:16] <= 16'(ref_code[idx(f, rf_line0%H, mirror($signed(rf_x)+i, W))]);
          rf_pipe1[0][16*i+:16] <= 16'(ref_code[idx(f, rf_line1%H, mirror($signed(rf_x)+i, W))]);
        end
      end
    end
    rsp_valid <= rf_pipe_valid[RfLatency-1];
    rsp_data0 <= rf_pipe0[RfLatency-1];
    rsp_data1 <= rf_pipe1[RfLatency-1];
  end

  // INTERNAL STAGES
  // Binned rows, the coarse window and both winners with their SADs against the model.
  int cur_bin_frame = -1;
  int stage_checks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int f = dec_frame - 1;
      if (dut.u_search.cur_out_valid) begin
        if (dut.u_search.cur_out_row == 0 && dut.u_search.cur_out_word == 0) cur_bin_frame++;
        for (int k = 0; k < 4; k++) begin
          automatic int row = int'(dut.u_search.cur_out_row);
          automatic int col = 4 * int'(dut.u_search.cur_out_word) + k;
          automatic int got = int'(dut.u_search.cur_out_data[16*k+:16]);
          automatic int want = bin(cur_bin_frame, 0, row, col);
          stage_checks++;
          if (got != want)
            fail($sformatf(
                 "f%0d current bin (%0d,%0d) %0d exp %0d", cur_bin_frame, row, col, got, want));
        end
      end
      if (dut.u_search.ref_out_valid) begin
        for (int k = 0; k < 4; k++) begin
          automatic int row = int'(dut.u_search.ref_out_row);
          automatic int col = 4 * int'(dut.u_search.ref_out_word) + k;
          automatic int got = int'(dut.u_search.ref_out_data[16*k+:16]);
          automatic int want = bin(fill_bin_frame, 1, row, col);
          stage_checks++;
          if (got != want)
            fail($sformatf(
                 "f%0d reference bin (%0d,%0d) %0d exp %0d", fill_bin_frame, row, col, got, want));
        end
      end
      if (dut.u_search.u_coarse.feed && dut.u_search.u_coarse.feed_row_q == 0) begin
        automatic int ty = int'(dut.u_search.u_coarse.ty_q);
        automatic int tx = int'(dut.u_search.u_coarse.feed_tile_q);
        for (int i = 0; i < ANT_ME_WIN; i++) begin
          for (int p = 0; p < ANT_ME_WIN; p++) begin
            automatic int got = int'(dut.u_search.u_coarse.win_q[i][p]);
            automatic int want = bin(f, 1, mirror(4 * ty - 4 + i, Hb), mirror(4 * tx - 4 + p, Wb));
            stage_checks++;
            if (got != want)
              fail($sformatf(
                   "f%0d tile (%0d,%0d) window [%0d][%0d] %0d exp %0d", f, tx, ty, i, p, got, want
                   ));
          end
        end
        for (int a = 0; a < 4; a++) begin
          for (int b = 0; b < 4; b++) begin
            automatic int got = int'(dut.u_search.u_coarse.cur_q[a][b]);
            automatic int want = bin(f, 0, 4 * ty + a, 4 * tx + b);
            stage_checks++;
            if (got != want)
              fail($sformatf(
                   "f%0d tile (%0d,%0d) current [%0d][%0d] %0d exp %0d", f, tx, ty, a, b, got, want
                   ));
          end
        end
      end
      if (dut.u_search.u_coarse.co_valid) begin
        automatic int ty = int'(dut.u_search.u_coarse.ty_q);
        automatic int tx = int'(dut.u_search.u_coarse.co_tile);
        automatic int cx = $signed(dut.u_search.u_coarse.co_cx);
        automatic int cy = $signed(dut.u_search.u_coarse.co_cy);
        stage_checks++;
        if (cx != exp_cx[f][ty][tx] || cy != exp_cy[f][ty][tx])
          fail($sformatf(
               "f%0d tile (%0d,%0d) coarse winner (%0d,%0d) exp (%0d,%0d)",
               f,
               tx,
               ty,
               cx,
               cy,
               exp_cx[f][ty][tx],
               exp_cy[f][ty][tx]
               ));
        // The winning row has been kept by now.
        if (int'(dut.u_search.u_coarse.best_sad_q) != exp_coarse_sad[f][ty][tx])
          fail($sformatf(
               "f%0d tile (%0d,%0d) coarse SAD %0d exp %0d",
               f,
               tx,
               ty,
               dut.u_search.u_coarse.best_sad_q,
               exp_coarse_sad[f][ty][tx]
               ));
      end
      if (dut.u_search.u_refine.out_valid_q[3]) begin
        automatic int ty = int'(dut.u_search.u_refine.ty_q);
        automatic int tx = int'(dut.u_search.u_refine.out_tile_q[3]);
        automatic int got = int'(dut.u_search.u_refine.pick_sad_unused);
        stage_checks++;
        if (got != exp_refine_sad[f][ty][tx])
          fail($sformatf(
               "f%0d tile (%0d,%0d) refine SAD %0d exp %0d", f, tx, ty, got, exp_refine_sad[f][ty][tx]
               ));
      end
    end
  end

  // TEST SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cur_pix  = new[NF * H * W];
    ref_code = new[NF * H * W];
    scenes();
    for (int f = 0; f < NF; f++) model(f);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    while (out_frame < NF && cycle < MaxCycles) @(posedge clk);
    repeat (100) @(posedge clk);

    for (int f = 0; f < NF; f++)
    $display(
        "frame %0d %-28s tiles on the true motion %0d/%0d, refine requests %0d, moved by the margin %0d",
        f,
        name[f],
        truth_hits[f],
        TW * TH,
        refine_reqs[f],
        margin_moves[f]
    );
    for (int f = 0; f < NF; f++)
    if (fill_late[f])
      $display(
          "frame %0d first fill beat at cycle %0d, last input beat at %0d",
          f,
          port_first_cycle[f],
          in_done_cycle[f]
      );
    $display("checked %0d beats, %0d internal stage values, %0d long output stalls", beats_checked,
             stage_checks, long_stalls);
    if (out_frame < NF) fail($sformatf("timeout, %0d frames out", out_frame));
    if (beats_checked != NF * H * Wb) fail("beat count");
    if (exp_rf.size() != 0) fail($sformatf("%0d refine requests never issued", exp_rf.size()));
    if (stage_checks == 0) fail("no internal stage checked");
    begin
      automatic int stops = 0;
      for (int f = 0; f < NF; f++) if (use_ref[f] && stop_line[f] < H) stops++;
      if (fill_stops != stops)
        fail($sformatf("%0d fill stops sent, expected %0d", fill_stops, stops));
    end
    // With one tile row a late fill must start after the whole frame is in, which is after the
    // row's search is done.
    if (TH == 1)
      for (int f = 0; f < NF; f++)
      if (fill_late[f] && !(fill_after_input[f] && port_first_cycle[f] > in_done_cycle[f]))
        fail($sformatf("f%0d fill not later than its input", f));
    // Each race frame reached its case: the row's last input line in before the line that
    // completes its reference, the stop beat exactly stop_gap cycles after that line, and a vector
    // other than zero in the row, which a row wrongly given zero vectors loses.
    for (int f = 0; f < NF; f++) begin
      automatic int ty = race_row[f];
      automatic int moved = 0;
      if (ty < 0) continue;
      for (int tx = 0; tx < TW; tx++)
      if (exp_mvx[f][ty][tx] != 0 || exp_mvy[f][ty][tx] != 0) moved++;
      $display(
          "frame %0d row %0d: input line %0d at %0d, line %0d complete at %0d, stop beat at %0d", f,
          ty, 16 * ty + 15, in_row_cycle[f], 16 * ty + 31, race_line_cycle[f], race_stop_cycle[f]);
      if (race_line_cycle[f] == 0 || race_stop_cycle[f] - race_line_cycle[f] != stop_gap[f])
        fail($sformatf(
             "f%0d stop beat %0d cycles after line %0d, expected %0d",
             f,
             race_stop_cycle[f] - race_line_cycle[f],
             16 * ty + 31,
             stop_gap[f]
             ));
      if (in_row_cycle[f] == 0 || in_row_cycle[f] + RaceWait > race_line_cycle[f])
        fail($sformatf("f%0d row %0d did not wait for line %0d", f, ty, 16 * ty + 31));
      if (moved == 0) fail($sformatf("f%0d row %0d has no vector other than zero", f, ty));
    end
    if (margin_moves[19] == 0) fail("the fixed margin decided no search");
    if (margin_moves[20] == 0) fail("the relative margin decided no search");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
