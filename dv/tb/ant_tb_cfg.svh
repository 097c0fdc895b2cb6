typedef struct {
  bit [11:0] addr;
  bit [31:0] data;
} ant_reg_write_t;

// FRAME-LEVEL SETTINGS
class ant_tb_cfg;
  rand int unsigned width;
  rand int unsigned height;
  rand int unsigned expn;
  rand int unsigned frac;
  rand int unsigned ratio1;
  rand int unsigned ratio2;
  rand int unsigned black[3];
  rand int unsigned gain[3];
  rand int unsigned knee[3];
  rand int unsigned sat[3];
  rand int unsigned floor_level;
  rand int unsigned cap;
  rand int unsigned occ;
  rand int unsigned spwc;
  rand int unsigned spwe;
  rand int unsigned spwd;
  rand int unsigned edge_limit;
  rand int unsigned zero_coarse;
  rand int unsigned zero_refine;
  rand int unsigned zero_shift;
  bit en = 1;
  bit nbank = 0;
  bit sbank = 0;
  bit abank = 0;
  bit tnr_en = 1;
  bit me_en = 0;
  bit ghost_en = 0;
  bit dpcs_en = 0;
  bit dpcd_en = 0;
  int unsigned period = 0;  // line period in cycles, W + 32 when 0
  int unsigned fto;
  int unsigned lto;
  int unsigned ghost_k2 = 'h900;
  bit [31:0] base_a = 32'h0010_0000;
  bit [31:0] base_b = 32'h0020_0000;
  int unsigned pitch;
  int unsigned rd_wdog = 4096;
  int unsigned wr_wdog = 4096;
  int unsigned deadline = 65536;
  int unsigned dpc_thr = 256;

  constraint c_geometry {
    width inside {64, 128, 192, 256};
    height inside {32, 48, 64};
  }
  constraint c_exposures {
    expn inside {[1 : 3]};
    frac inside {[0 : 2]};
    ratio1 inside {[16'h0200 : 16'h0800]};
    ratio2 inside {[16'h0400 : 16'h4000]};
    ratio2 >= ratio1;
    (frac == 1) -> ratio2 <= 16'h2000;
    (frac == 0) -> ratio2 <= 16'h1000;
    foreach (black[e]) black[e] inside {[32 : 200]};
    foreach (gain[e]) gain[e] inside {[0 : 7]};
    foreach (sat[e]) sat[e] inside {[3600 : 4095]};
    foreach (knee[e]) knee[e] inside {[2048 : 3800]};
    foreach (knee[e]) knee[e] + 64 <= sat[e];
    floor_level inside {[16'h0010 : 16'h0400]};
  }
  constraint c_denoise {
    cap inside {[64 : 255]};
    occ inside {[16 : 200]};
    spwc inside {[1 : 8]};
    spwe inside {[0 : 4]};
    spwd inside {[0 : 2]};
    edge_limit inside {[4 : 96]};
    zero_coarse inside {[0 : 256]};
    zero_refine inside {[0 : 4095]};
    zero_shift inside {[0 : 4]};
  }

  function new();
    width = 128;
    height = 32;
    expn = 3;
    frac = 2;
    ratio1 = 'h0400;
    ratio2 = 'h1000;
    foreach (black[e]) black[e] = 64;
    foreach (gain[e]) gain[e] = 0;
    foreach (knee[e]) knee[e] = 3072;
    foreach (sat[e]) sat[e] = 4032;
    floor_level = 'h100;
    cap = 'hC0;
    occ = 48;
    spwc = 4;
    spwe = 2;
    spwd = 1;
    edge_limit = 16;
    zero_coarse = 64;
    zero_refine = 1024;
    zero_shift = 2;
    derive();
  endfunction

  // Timers and pitch follow the geometry unless a test sets them afterwards.
  function void derive();
    pitch = ((2 * width + 511) / 512) * 512;
    lto = 3 * line_period() / 2;
    fto = 16 * line_period();
  endfunction

  function void post_randomize();
    derive();
  endfunction

  // Four lines of W/4 beats and a gap fit in one period, so a late line never slips.
  function int unsigned line_period();
    if (period != 0) return period;
    return width + 32;
  endfunction

  function ant_tb_cfg copy();
    ant_tb_cfg c = new;
    c.width = width;
    c.height = height;
    c.expn = expn;
    c.frac = frac;
    c.ratio1 = ratio1;
    c.ratio2 = ratio2;
    c.black = black;
    c.gain = gain;
    c.knee = knee;
    c.sat = sat;
    c.floor_level = floor_level;
    c.cap = cap;
    c.occ = occ;
    c.spwc = spwc;
    c.spwe = spwe;
    c.spwd = spwd;
    c.edge_limit = edge_limit;
    c.zero_coarse = zero_coarse;
    c.zero_refine = zero_refine;
    c.zero_shift = zero_shift;
    c.en = en;
    c.nbank = nbank;
    c.sbank = sbank;
    c.abank = abank;
    c.tnr_en = tnr_en;
    c.me_en = me_en;
    c.ghost_en = ghost_en;
    c.dpcs_en = dpcs_en;
    c.dpcd_en = dpcd_en;
    c.period = period;
    c.fto = fto;
    c.lto = lto;
    c.ghost_k2 = ghost_k2;
    c.base_a = base_a;
    c.base_b = base_b;
    c.pitch = pitch;
    c.rd_wdog = rd_wdog;
    c.wr_wdog = wr_wdog;
    c.deadline = deadline;
    c.dpc_thr = dpc_thr;
    return c;
  endfunction

  function bit [31:0] ctrl_word();
    bit [31:0] v = 0;
    v[0] = en;
    v[2:1] = expn[1:0];
    v[4:3] = frac[1:0];
    v[5] = nbank;
    v[6] = sbank;
    v[7] = abank;
    v[8] = tnr_en;
    v[9] = me_en;
    v[10] = ghost_en;
    v[11] = dpcs_en;
    v[12] = dpcd_en;
    return v;
  endfunction

  // REGISTER WRITES OF THE WHOLE SET
  function void writes(ref ant_reg_write_t q[$]);
    q.push_back('{ANT_REG_CTRL, ctrl_word()});
    q.push_back('{ANT_REG_FRAME_SIZE, {4'd0, 12'(height), 4'd0, 12'(width)}});
    q.push_back('{ANT_REG_FRAME_TIMEOUT, fto});
    q.push_back('{ANT_REG_LINE_TIMEOUT, lto});
    q.push_back('{ANT_REG_BLACK0, black[0]});
    q.push_back('{ANT_REG_BLACK1, black[1]});
    q.push_back('{ANT_REG_BLACK2, black[2]});
    q.push_back('{ANT_REG_RATIO1, ratio1});
    q.push_back('{ANT_REG_RATIO2, ratio2});
    q.push_back('{ANT_REG_GAIN, {21'd0, 3'(gain[2]), 1'b0, 3'(gain[1]), 1'b0, 3'(gain[0])}});
    q.push_back('{ANT_REG_KNEE0, {4'd0, 12'(sat[0]), 4'd0, 12'(knee[0])}});
    q.push_back('{ANT_REG_KNEE1, {4'd0, 12'(sat[1]), 4'd0, 12'(knee[1])}});
    q.push_back('{ANT_REG_KNEE2, {4'd0, 12'(sat[2]), 4'd0, 12'(knee[2])}});
    q.push_back('{ANT_REG_FLOOR, floor_level});
    q.push_back('{ANT_REG_GHOST, ghost_k2});
    q.push_back('{ANT_REG_TNR_CAP, cap});
    q.push_back('{ANT_REG_TNR_OCC, occ});
    q.push_back('{ANT_REG_TNR_SPATIAL, {8'd0, 8'(spwd), 8'(spwe), 8'(spwc)}});
    q.push_back('{ANT_REG_TNR_EDGE, edge_limit});
    q.push_back('{ANT_REG_ME_ZERO, {1'b0, 3'(zero_shift), 4'd0, 12'(zero_refine), 4'd0, 12'(zero_coarse)}});
    q.push_back('{ANT_REG_REF_BASE_A, base_a});
    q.push_back('{ANT_REG_REF_BASE_B, base_b});
    q.push_back('{ANT_REG_REF_PITCH, pitch});
    q.push_back('{ANT_REG_REF_RD_WDOG, rd_wdog});
    q.push_back('{ANT_REG_REF_WR_WDOG, wr_wdog});
    q.push_back('{ANT_REG_REF_B_DEADLINE, deadline});
    q.push_back('{ANT_REG_DPC_CTRL, dpc_thr});
  endfunction

  function real ratio(int e);
    if (e == 0) return 1.0;
    return real'(e == 1 ? ratio1 : ratio2) / 256.0;
  endfunction

  function string describe();
    return $sformatf("W=%0d H=%0d N=%0d F=%0d R1=%0h R2=%0h pitch=%0d", width, height, expn, frac,
                     ratio1, ratio2, pitch);
  endfunction
endclass

// TABLE CONTENTS
class ant_tb_tables;
  bit [31:0] noise[2][24];
  bit [15:0] sigma[2][64];
  bit [7:0] alpha[2][64];

  // Shot-noise slope and read noise around the sensor's datasheet shape, inverse sigma that
  // falls with level, alpha that falls with the normalized difference.
  function void fill(ant_rng rng);
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 24; i++)
      noise[b][i] = {16'(rng.range(8, 64)), 16'(rng.range('h0080, 'h0400))};
      for (int i = 0; i < 64; i++) begin
        sigma[b][i] = 16'(65536 / (8 + 4 * i + rng.range(0, 3)));
        alpha[b][i] = 8'((i * 4 >= 240) ? rng.range(0, 8) : 240 - i * 4 - rng.range(0, 8));
      end
    end
  endfunction
endclass
