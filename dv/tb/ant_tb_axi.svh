// ONE WORD WRITE AS THE MEMORY SAW IT
class ant_wr_rec;
  longint cycle;
  bit [31:0] addr;
  bit [255:0] data;  // word after the strobed merge
  bit [31:0] strb;
endclass

// ONE WRITE BURST AS THE BUS CARRIED IT
// W beats are added in order as they are taken, so a burst cut by a reset holds fewer than len + 1.
// Beats taken before the AW join the burst at its AW handshake.
class ant_wr_burst;
  longint cycle;  // AW handshake
  bit [31:0] addr;
  int len;
  bit [255:0] data[$];
  bit [31:0] strb[$];
endclass

typedef struct {
  bit [31:0] lo;
  bit [31:0] hi;
  bit [1:0] resp;
} ant_err_window_t;

// ONE READ ADDRESS AS THE MEMORY TOOK IT
typedef struct {
  longint cycle;  // handshake
  longint offered;  // first cycle of ARVALID for this request
  bit [31:0] addr;
} ant_ar_rec_t;

// ONE R BEAT AS THE MANAGER TOOK IT
typedef struct {
  longint cycle;
  bit [31:0] addr;
  bit [1:0] resp;
} ant_r_rec_t;

// AXI4 DRAM RESPONDER
// A sparse word memory behind in-order read and write queues, with random latency, random gaps
// and ready stalls, errors by address, a window in which it answers nothing, write responses held
// back from a chosen burst on, read data held back from a chosen AR on, until released or for a
// set number of cycles, while ARs are taken slowly, ARREADY held low on request, AWREADY that
// waits for the burst's WVALID, and reset with the block. W beats may come before their AW. Every
// strobed write and, on request, every R beat is kept with its cycle for the scoreboard and the
// tests.
class ant_axi_responder;
  virtual ant_axi_if vif;
  virtual ant_sys_if sys;
  ant_rng rng;

  // KNOBS
  int lat_min = 100;
  int lat_max = 400;
  int b_lat_min = 4;
  int b_lat_max = 60;
  int ar_ready_percent = 70;
  int aw_ready_percent = 70;
  int w_ready_percent = 80;
  int r_gap_percent = 20;
  longint stop_from = -1;
  longint stop_until = -1;
  longint b_hold_from = -1;  // AW count from which no B is sent, -1 for none
  bit ar_held;  // ARREADY low until release_ar()
  bit r_hold_armed;  // R held from the next AR at r_hold_addr
  bit [31:0] r_hold_addr;
  longint r_hold_from = -1;  // read count from which no R beat is sent, -1 for none
  int r_hold_for = 0;  // cycles from the held AR until R flows again, 0 to wait for release_r()
  longint r_hold_until = -1;
  int ar_pace_min = 0;  // while R is held, ARREADY high one cycle in ar_pace_min to ar_pace_max
  int ar_pace_max = 0;  // 0 for no pacing
  bit aw_after_w;  // AWREADY only once WVALID was seen for the burst
  int aw_wait = 1;  // with aw_after_w, cycles from that WVALID to the first AW handshake
  ant_err_window_t rd_err[$];
  ant_err_window_t wr_err[$];

  // STATE
  typedef struct {
    bit [31:0] addr;
    int len;
    longint due;
    longint index;  // AW or AR handshakes before this one
  } req_t;
  typedef struct {
    bit [255:0] data;
    bit [31:0] strb;
    bit last;
  } wbeat_t;
  typedef struct {
    longint due;
    bit [1:0] resp;
    longint index;
  } bresp_t;
  req_t rd_q[$];
  req_t aw_q[$];
  wbeat_t w_q[$];
  bresp_t b_q[$];
  int r_beat;
  int aw_beat;
  int ar_pace_wait;
  longint w_seen = -1;  // first WVALID of the burst of the next AW
  bit [1:0] aw_resp;
  bit [255:0] mem[bit [26:0]];
  ant_wr_rec wr_hist[bit [26:0]][$];
  ant_wr_rec wr_log[$];

  // WRITE BURSTS OF THE EPOCH
  // Every AW handshake since the last reset in order, with its W beats, whatever the address or
  // response. The scoreboard takes the list at a reset and drops bursts it no longer needs, so the
  // epoch index of bursts[0] is bursts_dropped.
  ant_wr_burst bursts[$];
  longint bursts_dropped;
  ant_wr_burst w_open[$];  // bursts still owed W beats
  wbeat_t w_early[$];  // W beats taken before their AW
  int w_early_lasts;  // WLAST beats among them
  longint w_ahead;  // W beats taken more than one burst ahead of the AW handshakes

  // STATISTICS
  longint aw_total;  // AW handshakes since the start, resets included
  longint w_early_beats;  // taken before their AW, resets included
  longint b_last_cycle = -1;
  longint reads;
  longint writes;
  longint read_errors;
  longint write_errors;
  longint unwritten_reads;
  int max_reads_out;
  bit trace = 0;

  // READ AND WRITE TIMELINE
  ant_ar_rec_t ar_log[$];
  longint rd_err_cycles[$];  // R beats taken with SLVERR or DECERR
  bit r_logged;  // keep every R beat in r_log
  ant_r_rec_t r_log[$];
  longint ar_offered = -1;

  function new(virtual ant_axi_if v, virtual ant_sys_if s, ant_rng r);
    vif = v;
    sys = s;
    rng = r;
  endfunction

  function void stop_window(longint from, longint upto);
    stop_from = from;
    stop_until = upto;
  endfunction

  static function bit [1:0] lookup(ant_err_window_t w[$], bit [31:0] addr);
    foreach (w[i]) if (addr >= w[i].lo && addr <= w[i].hi) return w[i].resp;
    return 2'b00;
  endfunction

  // Bursts from AW number first on get no B until release_b(). Every burst is still accepted
  // with its W beats, and the held responses leave in order once released.
  function void hold_b(longint first);
    b_hold_from = first;
  endfunction

  function void release_b();
    b_hold_from = -1;
  endfunction

  function void hold_ar();
    ar_held = 1;
  endfunction

  function void release_ar();
    ar_held = 0;
  endfunction

  // Reads from the next AR at address addr on get no R beat until release_r(), or for r_hold_for
  // cycles from that AR if it is set. ARs are still taken, and from that AR on at the ar_pace_min
  // to ar_pace_max rate if it is set.
  function void hold_r_at(bit [31:0] addr);
    r_hold_armed = 1;
    r_hold_addr = addr;
  endfunction

  function void release_r();
    r_hold_armed = 0;
    r_hold_from = -1;
    r_hold_until = -1;
  endfunction

  function bit r_holding();
    return r_hold_from >= 0;
  endfunction

  function int b_held();
    int n = 0;
    if (b_hold_from < 0) return 0;
    foreach (b_q[i]) if (b_q[i].index >= b_hold_from) n++;
    return n;
  endfunction

  function bit stopped();
    return longint'(sys.cycle) >= stop_from && longint'(sys.cycle) < stop_until;
  endfunction

  function bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0;
  endfunction

  function bit [255:0] read_word(bit [31:0] addr);
    bit [26:0] a = addr[31:5];
    if (mem.exists(a)) return mem[a];
    unwritten_reads++;
    return {8{ant_scene::mix(addr, 32'h0bad_f00d, 0, 0)}};
  endfunction

  function void write_word(bit [31:0] addr, bit [255:0] data, bit [31:0] strb);
    bit [26:0] a = addr[31:5];
    bit [255:0] old = mem.exists(a) ? mem[a] : '0;
    ant_wr_rec rec;
    if (strb == 0) return;
    for (int i = 0; i < 32; i++) if (strb[i]) old[8*i+:8] = data[8*i+:8];
    mem[a] = old;
    rec = new;
    rec.cycle = longint'(sys.cycle);
    rec.addr = addr;
    rec.data = old;
    rec.strb = strb;
    wr_hist[a].push_back(rec);
    wr_log.push_back(rec);
  endfunction

  // Last write to an address in [from, upto), null if none.
  function ant_wr_rec written(bit [31:0] addr, longint from, longint upto);
    bit [26:0] a = addr[31:5];
    ant_wr_rec found = null;
    if (!wr_hist.exists(a)) return null;
    foreach (wr_hist[a][i])
    if (wr_hist[a][i].cycle >= from && wr_hist[a][i].cycle < upto) found = wr_hist[a][i];
    return found;
  endfunction

  function void clear();
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    r_beat = 0;
    aw_beat = 0;
    aw_resp = 2'b00;
    ar_offered = -1;
    w_open.delete();
    w_early.delete();
    w_early_lasts = 0;
    w_seen = -1;
  endfunction

  // A reset starts a new list of bursts.
  function void new_epoch();
    bursts.delete();
    bursts_dropped = 0;
    w_open.delete();
    w_early.delete();
    w_early_lasts = 0;
    w_ahead = 0;
  endfunction

  task run();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rid <= '0;
    vif.bid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.bresp <= '0;
    forever begin
      @(posedge vif.clk);
      tick();
    end
  endtask

  function void tick();
    longint now = longint'(sys.cycle);
    bit stop;
    bit [31:0] addr;
    bit [1:0] resp;
    if (!sys.rst_n) begin
      clear();
      vif.arready <= 1'b0;
      vif.awready <= 1'b0;
      vif.wready <= 1'b0;
      vif.rvalid <= 1'b0;
      vif.bvalid <= 1'b0;
      vif.rlast <= 1'b0;
      return;
    end
    stop = stopped();
    if (r_hold_until >= 0 && now >= r_hold_until) begin
      r_hold_from = -1;
      r_hold_until = -1;
    end

    // HANDSHAKES OF THIS EDGE
    if (vif.arvalid && ar_offered < 0) ar_offered = now;
    if (vif.arvalid && vif.arready) begin
      req_t q;
      ar_log.push_back('{now, ar_offered, vif.araddr});
      ar_offered = -1;
      q.addr = vif.araddr;
      q.len = int'(vif.arlen);
      q.due = now + rng.range(lat_min, lat_max);
      q.index = reads;
      if (r_hold_armed && vif.araddr == r_hold_addr) begin
        r_hold_armed = 0;
        r_hold_from = reads;
        r_hold_until = (r_hold_for > 0) ? now + r_hold_for : -1;
        ar_pace_wait = 0;
      end
      rd_q.push_back(q);
      reads++;
      if (trace) ant_log::info($sformatf("axi: AR %08h len %0d", q.addr, q.len));
      if (rd_q.size() > max_reads_out) max_reads_out = rd_q.size();
    end
    if (vif.rvalid && vif.rready) begin
      if (vif.rresp != 2'b00) rd_err_cycles.push_back(now);
      if (r_logged) r_log.push_back('{now, rd_q[0].addr + 32'(r_beat * 32), vif.rresp});
      if (r_beat == rd_q[0].len) begin
        void'(rd_q.pop_front());
        r_beat = 0;
      end else begin
        r_beat++;
      end
    end
    if (vif.awvalid && vif.awready) begin
      req_t q;
      ant_wr_burst k = new;
      q.addr = vif.awaddr;
      q.len = int'(vif.awlen);
      q.due = now;
      q.index = aw_total++;
      aw_q.push_back(q);
      k.cycle = now;
      k.addr = q.addr;
      k.len = q.len;
      w_seen = -1;
      bursts.push_back(k);
      while (w_early.size() > 0 && k.data.size() <= k.len) begin
        wbeat_t w = w_early.pop_front();
        if (w.last) w_early_lasts--;
        k.data.push_back(w.data);
        k.strb.push_back(w.strb);
      end
      if (k.data.size() <= k.len) w_open.push_back(k);
      if (trace) ant_log::info($sformatf("axi: AW %08h len %0d", q.addr, q.len));
    end
    if (vif.wvalid && w_open.size() == 0 && w_seen < 0) w_seen = now;
    if (vif.wvalid && vif.wready) begin
      w_q.push_back('{vif.wdata, vif.wstrb, vif.wlast});
      if (w_open.size() > 0) begin
        w_open[0].data.push_back(vif.wdata);
        w_open[0].strb.push_back(vif.wstrb);
        if (w_open[0].data.size() > w_open[0].len) void'(w_open.pop_front());
      end else begin
        // AXI4 lets W lead its AW, but the block never runs W a whole burst ahead.
        if (w_early_lasts > 0) w_ahead++;
        w_early_beats++;
        w_early.push_back('{vif.wdata, vif.wstrb, vif.wlast});
        if (vif.wlast) w_early_lasts++;
      end
      if (trace && vif.wlast) ant_log::info("axi: W last");
    end
    if (vif.bvalid && vif.bready) begin
      if (trace) ant_log::info($sformatf("axi: B %0d", vif.bresp));
      b_last_cycle = now;
      void'(b_q.pop_front());
    end

    // WRITE BEATS INTO MEMORY
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      wbeat_t w = w_q.pop_front();
      addr = aw_q[0].addr + 32'(aw_beat * 32);
      resp = lookup(wr_err, addr);
      if (resp != 2'b00) begin
        if (aw_resp == 2'b00) aw_resp = resp;
      end else begin
        write_word(addr, w.data, w.strb);
      end
      writes++;
      if (aw_beat == aw_q[0].len) begin
        bresp_t b;
        b.due = now + rng.range(b_lat_min, b_lat_max);
        b.resp = aw_resp;
        b.index = aw_q[0].index;
        if (aw_resp != 2'b00) write_errors++;
        b_q.push_back(b);
        void'(aw_q.pop_front());
        aw_beat = 0;
        aw_resp = 2'b00;
      end else begin
        aw_beat++;
      end
    end

    // READY
    if (r_hold_from >= 0 && ar_pace_max > 0) begin
      if (ar_pace_wait <= 0) ar_pace_wait = rng.range(ar_pace_min, ar_pace_max);
      ar_pace_wait--;
      vif.arready <= !stop && !ar_held && ar_pace_wait == 0;
    end else begin
      vif.arready <= !stop && !ar_held && rng.chance(ar_ready_percent);
    end
    vif.awready <= !stop && (!aw_after_w || (w_seen >= 0 && now - w_seen >= aw_wait - 1)) &&
        rng.chance(aw_ready_percent);
    vif.wready <= !stop && rng.chance(w_ready_percent);

    // READ DATA
    if (!(vif.rvalid && !vif.rready)) begin
      if (!stop && rd_q.size() > 0 && rd_q[0].due <= now &&
          !(r_hold_from >= 0 && rd_q[0].index >= r_hold_from) && !rng.chance(r_gap_percent)) begin
        addr = rd_q[0].addr + 32'(r_beat * 32);
        resp = lookup(rd_err, addr);
        if (resp != 2'b00) read_errors++;
        vif.rvalid <= 1'b1;
        vif.rid <= '0;
        vif.rdata <= read_word(addr);
        vif.rresp <= resp;
        vif.rlast <= (r_beat == rd_q[0].len);
      end else begin
        vif.rvalid <= 1'b0;
        vif.rlast <= 1'b0;
      end
    end

    // WRITE RESPONSES
    if (!(vif.bvalid && !vif.bready)) begin
      if (!stop && b_q.size() > 0 && b_q[0].due <= now &&
          !(b_hold_from >= 0 && b_q[0].index >= b_hold_from)) begin
        vif.bvalid <= 1'b1;
        vif.bid <= '0;
        vif.bresp <= b_q[0].resp;
      end else begin
        vif.bvalid <= 1'b0;
      end
    end
  endfunction
endclass
