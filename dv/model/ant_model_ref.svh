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

// READ GIVE-UP AS THE MANAGER PORT SHOWED IT
typedef struct {
  longint expiry;
  longint ended;  // cycle of the last owed R beat, -1 while the give-up lasts
} ant_giveup_t;

// READ BURST AS THE MANAGER PORT SHOWED IT
typedef struct {
  bit [31:0] addr;
  longint accepted;  // AR handshake
  longint done;  // last R beat, -1 while owed
  longint error;  // first SLVERR or DECERR beat, -1 for none
} ant_read_t;

// ONE OUTCOME OF A FRAME'S DECISION
typedef struct {
  bit use_ref;
  int fail_line;  // line at which a give-up fails the fill, -1 for none
  bit read_error;  // an error beat on fail_line came before the give-up
  bit aborted;  // a give-up fell in the frame's own read window
  longint first;  // decision cycles that give this outcome
  longint last;
} ant_ref_outcome_t;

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

  // Read give-ups and bursts, and the fill start cycles that the frame writing each buffer may
  // have had
  ant_giveup_t giveups[$];
  ant_read_t owed[$];  // in AR order
  ant_read_t reads[$];  // completed, in the same order
  longint writer_fill_first[2];
  longint writer_fill_last[2];

  function new();
    reset();
  endfunction

  function void reset();
    valid[0] = 0;
    valid[1] = 0;
    giveups.delete();
    owed.delete();
    reads.delete();
    writer_fill_first = '{0, 0};
    writer_fill_last = '{0, 0};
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

  // READ PORT AT ONE EDGE
  // The give-up ends in the cycle of the last owed R beat. R beats come in AR order, since every
  // read has ID 0.
  function void read_edge(longint cycle, ant_bus_edge_t e, bit expiry, bit over);
    ant_read_t r;
    if (over && giveups.size() > 0 && giveups[$].ended < 0) giveups[$].ended = cycle;
    if (expiry) giveups.push_back('{cycle, -1});
    if (e.r && owed.size() > 0) begin
      if (e.r_error && owed[0].error < 0) owed[0].error = cycle;
      if (e.r_last) begin
        r = owed.pop_front();
        r.done = cycle;
        reads.push_back(r);
      end
    end
    if (e.ar) owed.push_back('{e.ar_addr, cycle, -1, -1});
  endfunction

  // Bursts taken before cycle are no longer needed by any decision.
  function void forget_reads(longint cycle);
    while (reads.size() > 0 && reads[0].accepted < cycle) void'(reads.pop_front());
  endfunction

  // FIRST LINE OF A FILL NOT FILLED BEFORE CYCLE stop, -1 FOR NONE
  // The fill starts in cycle start, so bursts taken earlier belong to older fills. A line is
  // filled once every burst of it has ended with no error beat. error tells whether the line
  // returned here had an error beat before stop.
  function int unfilled_line(ant_cfg c, bit parity, longint start, longint stop,
                             output bit error);
    bit ok[bit [31:0]];
    bit bad[bit [31:0]];
    int bursts = (c.width / 16 + ANT_AXI_MAX_BURST - 1) / ANT_AXI_MAX_BURST;
    bit [31:0] addr;
    ant_read_t r;
    error = 0;
    for (int i = 0; i < reads.size() + owed.size(); i++) begin
      r = i < reads.size() ? reads[i] : owed[i-reads.size()];
      if (r.accepted < start) continue;
      if (r.error >= 0 && r.error < stop) bad[r.addr] = 1;
      else if (r.done >= 0 && r.done < stop) ok[r.addr] = 1;
    end

    for (int y = 0; y < c.height; y++)
    for (int k = 0; k < bursts; k++) begin
      addr = c.base[!parity] + 32'(y) * 32'(c.pitch) + 32'(512 * k);
      if (!ok.exists(addr)) begin
        error = bad.exists(addr);
        return y;
      end
    end
    return -1;
  endfunction

  // DECISION IN A GIVEN CYCLE
  // d is the decision cycle and s the fill start cycle of the frame that wrote the buffer read.
  // Any expiry from s up to d leaves that buffer invalid, either as the writer's own abort or as
  // the clear of both buffers, and one in d itself restarts the frame. Where the give-up ends in
  // d the specification leaves open whether it still counts, so end_pending picks the side.
  function ant_ref_outcome_t outcome_at(ant_cfg c, bit parity, longint d, longint s,
                                        bit end_pending);
    ant_ref_outcome_t o;
    bit aborted_since = 0;
    bit pending = 0;
    o.fail_line = -1;
    o.read_error = 0;
    o.aborted = 0;
    o.first = d;
    o.last = d;
    foreach (giveups[i]) begin
      if (giveups[i].expiry >= s && giveups[i].expiry <= d) aborted_since = 1;
      if (giveups[i].expiry <= d && (giveups[i].ended < 0 || giveups[i].ended > d ||
                                     (giveups[i].ended == d && end_pending)))
        pending = 1;
    end
    o.use_ref = decide(c, parity) && !aborted_since && !pending;

    // An expiry from the fill start cycle d + 1 on is the frame's own. The first one fails a
    // running fill at its first line not yet filled, which is line 0 for an expiry in d + 1.
    foreach (giveups[i]) begin
      if (giveups[i].expiry <= d) continue;
      if (o.use_ref && !o.aborted)
        o.fail_line = unfilled_line(c, parity, d + 1, giveups[i].expiry, o.read_error);
      o.aborted = 1;
    end
    return o;
  endfunction

  // Cycles at which the outcome may change, inside [first, last]
  function void candidates(longint first, longint last, ref longint list[$]);
    longint t[6];
    list.delete();
    list.push_back(first);
    if (last != first) list.push_back(last);
    foreach (giveups[i]) begin
      t = '{giveups[i].expiry - 1, giveups[i].expiry, giveups[i].expiry + 1, giveups[i].ended - 1,
            giveups[i].ended, giveups[i].ended + 1};
      foreach (t[k]) if (t[k] > first && t[k] < last) list.push_back(t[k]);
    end
  endfunction

  // EVERY OUTCOME THE SPECIFICATION ALLOWS
  // The ports bound frame n's decision to [first, last]. Outcomes are listed once, each with the
  // range of decision cycles that gives it.
  function void outcomes(ant_cfg c, bit parity, longint first, longint last,
                         ref ant_ref_outcome_t list[$]);
    longint decisions[$];
    longint starts[$];
    ant_ref_outcome_t o;
    bit found;
    list.delete();
    candidates(first, last, decisions);
    candidates(writer_fill_first[!parity], writer_fill_last[!parity], starts);
    foreach (decisions[i])
    foreach (starts[j])
    for (int side = 0; side < 2; side++) begin
      if (starts[j] > decisions[i]) continue;
      o = outcome_at(c, parity, decisions[i], starts[j], side[0]);
      found = 0;
      foreach (list[k])
      if (list[k].use_ref == o.use_ref && list[k].fail_line == o.fail_line &&
          list[k].read_error == o.read_error && list[k].aborted == o.aborted) begin
        found = 1;
        if (o.first < list[k].first) list[k].first = o.first;
        if (o.last > list[k].last) list[k].last = o.last;
      end
      if (!found) list.push_back(o);
    end

    // A decision before every fill start candidate still has the buffer's own validity.
    if (list.size() == 0) list.push_back(outcome_at(c, parity, first, first, 0));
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
  // fill_first and fill_last bound the writer's fill start cycle.
  function void store(ant_cfg c, bit parity, ant_out_frame o, bit clean, longint fill_first,
                      longint fill_last);
    writer_fill_first[parity] = fill_first;
    writer_fill_last[parity] = fill_last;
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
