// COMPANDING
function automatic bit [15:0] ant_compand(bit [19:0] p);
  int k;
  int unsigned c;
  if (p < 20'd16384) return p[15:0];
  k = 19;
  while (p[k] == 1'b0) k--;
  c = 16384 + 8192 * (k - 14) + ((int'(p) - (1 << k) + (1 << (k - 14))) >> (k - 13));
  if (c > 65535) c = 65535;
  return c[15:0];
endfunction

function automatic bit [19:0] ant_decompand(bit [15:0] c);
  int k;
  int m;
  if (c < 16'd16384) return {4'd0, c};
  k = 14 + ((int'(c) - 16384) >> 13);
  m = (int'(c) - 16384) & 8191;
  return 20'((1 << k) + (m << (k - 13)));
endfunction

typedef struct {
  bit [31:0] lo;
  bit [31:0] hi;
  bit [1:0] resp;
} ant_window_t;

// Buffer validity, the per-frame reference decision and the expected DRAM traffic.
class ant_model_ref;
  bit valid[2];
  int rec_width[2];
  int rec_height[2];
  bit [31:0] rec_base[2];
  int rec_pitch[2];
  int rec_frac[2];
  bit [15:0] image[2][][];

  ant_window_t rd_windows[$];
  ant_window_t wr_windows[$];

  function new();
    reset();
  endfunction

  function void reset();
    valid[0] = 0;
    valid[1] = 0;
  endfunction

  function void invalidate_all();
    valid[0] = 0;
    valid[1] = 0;
  endfunction

  // The first window holding the address gives the response, as in the responder.
  function bit read_error_at(bit [31:0] addr);
    foreach (rd_windows[i])
    if (addr >= rd_windows[i].lo && addr <= rd_windows[i].hi) return rd_windows[i].resp[1];
    return 0;
  endfunction

  function bit write_error_at(bit [31:0] addr);
    foreach (wr_windows[i])
    if (addr >= wr_windows[i].lo && addr <= wr_windows[i].hi) return wr_windows[i].resp[1];
    return 0;
  endfunction

  // DECISION
  function bit decide(ant_cfg c, bit parity);
    bit other = !parity;
    return valid[other] && rec_width[other] == c.width && rec_height[other] == c.height &&
        rec_base[other] == c.base[other] && rec_pitch[other] == c.pitch &&
        rec_frac[other] == c.frac && !c.restart;
  endfunction

  // FIRST FILL LINE WITH A READ ERROR, -1 FOR NONE
  function int first_read_error(ant_cfg c, bit parity);
    bit [31:0] line_base;
    for (int y = 0; y < c.height; y++) begin
      line_base = c.base[!parity] + 32'(y) * 32'(c.pitch);
      for (int w = 0; w < c.width / 16; w++)
      if (read_error_at(line_base + 32'(w * 32))) return y;
    end
    return -1;
  endfunction

  // WRITE BURSTS WITH AN ERROR RESPONSE
  function int write_errors(ant_cfg c, bit parity);
    bit [31:0] line_base;
    int beats = c.width / 16;
    int count = 0;
    bit hit;
    for (int y = 0; y < c.height; y++) begin
      line_base = c.base[parity] + 32'(y) * 32'(c.pitch);
      for (int b = 0; b < beats; b += ANT_AXI_MAX_BURST) begin
        hit = 0;
        for (int w = b; w < beats && w < b + ANT_AXI_MAX_BURST; w++)
        if (write_error_at(line_base + 32'(w * 32))) hit = 1;
        if (hit) count++;
      end
    end
    return count;
  endfunction

  // REFERENCE PIXEL AS ANT_TNR SEES IT
  function bit [19:0] pixel(bit parity, int y, int x);
    return ant_decompand(image[!parity][y][x]);
  endfunction

  // EXPECTED WRITES OF A FRAME
  function ant_ref_frame writes(ant_cfg c, bit parity, ant_out_frame o);
    ant_ref_frame r = new;
    r.base = c.base[parity];
    r.pitch = c.pitch;
    r.width = c.width;
    r.height = c.height;
    r.number = o.number;
    r.words = new[c.height];
    for (int y = 0; y < c.height; y++) begin
      r.words[y] = new[c.width / 16];
      for (int x = 0; x < c.width; x++) r.words[y][x/16][16*(x%16)+:16] = ant_compand(o.pix[y][x]);
    end
    return r;
  endfunction

  // BUFFER WRITTEN BY A FRAME
  function void store(ant_cfg c, bit parity, ant_out_frame o, bit clean);
    image[parity] = new[c.height];
    for (int y = 0; y < c.height; y++) begin
      image[parity][y] = new[c.width];
      for (int x = 0; x < c.width; x++) image[parity][y][x] = ant_compand(o.pix[y][x]);
    end
    valid[parity] = clean;
    rec_width[parity] = c.width;
    rec_height[parity] = c.height;
    rec_base[parity] = c.base[parity];
    rec_pitch[parity] = c.pitch;
    rec_frac[parity] = c.frac;
  endfunction
endclass
