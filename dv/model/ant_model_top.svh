typedef struct {
  longint cycle;
  bit [11:0] addr;
  bit [31:0] data;
} ant_apb_write_t;

// FRAME WAITING FOR THE OUTCOME OF ITS DECISION
class ant_held_frame;
  ant_ing_frame f;
  bit [19:0] merged[][];
  bit unpredictable;
  bit lost;
  ant_write_fate_e fate;
  ant_ref_outcome_t choices[$];
endclass

// Whole-block model: the testbench's entry points and the per-frame chain.
class ant_model;
  ant_out_frame out_q[$];
  ant_ref_frame ref_q[$];
  int unsigned cnt[18];
  /* verilator lint_off UNUSEDSIGNAL */
  bit cnt_exact[18];  // read by the testbench through the handle
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNDRIVEN */
  bit keep_stages;  // set by a test that checks the aligned frames
  /* verilator lint_on UNDRIVEN */
  ant_ing_frame aligned_q[$];

  ant_model_csr csr;
  ant_model_ing ing;
  ant_model_ref refm;
  ant_model_bus bus;
  int unsigned frames_opened;
  ant_apb_write_t apb_q[$];
  int unsigned unpredictable_numbers[$];
  ant_write_fate_e lost_writes[int unsigned];  // by frame number, until the frame closes
  longint ev_cycle[18];  // last bus event of each kind
  longint last_processed;  // number of the last frame ingress closed
  longint now;
  string path_dir;
  int unsigned path_frames;  // output frames so far, not cleared by a reset

  // DECISION TIMING
  // A frame whose decision may fall on either side of a read give-up has several outcomes. With
  // outcome_by_test set it waits in held, and the frames after it with it, until the test names
  // the restart bit the block showed. The flag survives a reset.
  bit outcome_by_test;
  ant_held_frame held;
  longint open_cycle[int unsigned];  // frame start beat
  bit [31:0] first_address[int unsigned];  // AW address of the frame's first burst
  bit [31:0] fill_address[int unsigned];  // AR address of the frame's first fill burst
  longint output_bound[int unsigned];  // decision cycle bounds from the output, writes and reads
  longint write_bound[int unsigned];
  longint read_bound[int unsigned];
  bit ar_waiting;  // an AR offered and not taken at the last edge

  function new();
    csr = new;
    refm = new;
    bus = new;
    ing = new(csr);
    if (!$value$plusargs("PATH_DIR=%s", path_dir)) path_dir = "";
    path_frames = 0;
    reset();
  endfunction

  function void reset();
    csr.reset();
    refm.reset();
    ing.reset();
    bus.reset();
    frames_opened = 0;
    apb_q.delete();
    unpredictable_numbers.delete();
    lost_writes.delete();
    last_processed = -1;
    held = null;
    open_cycle.delete();
    first_address.delete();
    fill_address.delete();
    output_bound.delete();
    write_bound.delete();
    read_bound.delete();
    ar_waiting = 0;
    for (int i = 0; i < ANT_EV_N; i++) ev_cycle[i] = -1;
    out_q.delete();
    ref_q.delete();
    aligned_q.delete();
    for (int i = 0; i < ANT_EV_N; i++) begin
      cnt[i] = 0;
      cnt_exact[i] = 1;
    end
    now = 0;
  endfunction

  // SPLIT AT A RESET
  // The returned model keeps the state of the epoch that the reset ended, so that it can go on
  // predicting the frames the reset cut from the stimulus that follows. This model starts afresh
  // and keeps only what survives a reset: the error windows, the stage capture and the path files.
  function ant_model split();
    ant_model cut = new();
    cut.csr = csr;
    cut.ing = ing;
    cut.refm = refm;
    cut.bus = bus;
    cut.frames_opened = frames_opened;
    cut.unpredictable_numbers = unpredictable_numbers;
    cut.lost_writes = lost_writes;
    cut.last_processed = last_processed;
    cut.now = now;
    cut.path_dir = "";
    cut.cnt = cnt;
    cut.cnt_exact = cnt_exact;
    cut.held = held;
    cut.open_cycle = open_cycle;
    cut.first_address = first_address;
    cut.fill_address = fill_address;
    cut.output_bound = output_bound;
    cut.write_bound = write_bound;
    cut.read_bound = read_bound;
    cut.ar_waiting = ar_waiting;
    if (cut.held != null) cut.release_held();

    csr = new;
    ing = new(csr);
    bus = new;
    refm = new;
    refm.rd_windows = cut.refm.rd_windows;
    refm.wr_windows = cut.refm.wr_windows;
    reset();
    return cut;
  endfunction

  // TESTBENCH ENTRY POINTS
  function void apb_write(bit [11:0] addr, bit [31:0] data, longint cycle);
    ant_apb_write_t w;
    w.cycle = cycle;
    w.addr = addr;
    w.data = data;
    apb_q.push_back(w);
  endfunction

  // Ingress decides on a beat one cycle later, so a register write in the beat's cycle counts.
  function void sensor_beat(longint cycle, bit [47:0] tdata, bit [3:0] tuser, bit tlast);
    apply_writes(cycle);
    ing.beat(cycle, tdata, tuser, tlast);
    if (cycle > now) now = cycle;
    collect();
  endfunction

  function void advance(longint cycle);
    apply_writes(cycle);
    ing.advance(cycle);
    if (cycle > now) now = cycle;
    collect();
  endfunction

  function void apply_writes(longint cycle);
    ant_apb_write_t w;
    while (apb_q.size() > 0 && apb_q[0].cycle <= cycle) begin
      w = apb_q.pop_front();
      ing.advance(w.cycle);
      collect();
      csr.write_cycle = w.cycle;
      void'(csr.write(w.addr, w.data, cnt));
    end
    ing.advance(cycle);
    collect();
  endfunction

  function void bus_edge(ant_bus_edge_t e);
    bit giveup = bus.rd_giveup;
    bus.edge_seen(e);
    refm.read_edge(now, e, bus.ev[ANT_EV_RD_WDOG] != 0, giveup && !bus.rd_giveup);

    // A frame's fill starts after its decision, so the first AR offered for line 0 of its
    // reference bounds it. An AR still held from before the frame opened does not count, nor
    // one offered once the next frame has opened.
    if (e.ar_offered && !ar_waiting)
      foreach (fill_address[n])
      if (!read_bound.exists(n) && fill_address[n] == e.ar_addr && open_cycle[n] + 2 < now &&
          (!open_cycle.exists(n + 1) || open_cycle[n+1] >= now)) begin
        read_bound[n] = now - 1;
        break;
      end
    ar_waiting = e.ar_offered && !e.ar;

    // Writes start after the decision, so the first burst of a frame bounds it.
    if (e.aw)
      foreach (first_address[n])
      if (!write_bound.exists(n) && first_address[n] == e.aw_addr && open_cycle[n] < now) begin
        write_bound[n] = now - 1;
        break;
      end
    for (int i = 0; i < ANT_EV_N; i++) begin
      if (bus.ev[i] != 0) begin
        count(i, bus.ev[i]);
        ev_cycle[i] = now;
      end
      bus.ev[i] = 0;
    end
    if (!bus.limits_known)
      for (int i = ANT_EV_RD_WDOG; i <= ANT_EV_B_DEADLINE; i++) cnt_exact[i] = 0;
  endfunction

  // Windows add up and survive a reset, like the responder's.
  function void set_read_error(bit [31:0] lo, bit [31:0] hi, bit [1:0] resp);
    ant_window_t w;
    w.lo = lo;
    w.hi = hi;
    w.resp = resp;
    refm.rd_windows.push_back(w);
  endfunction

  function void set_write_error(bit [31:0] lo, bit [31:0] hi, bit [1:0] resp);
    ant_window_t w;
    w.lo = lo;
    w.hi = hi;
    w.resp = resp;
    refm.wr_windows.push_back(w);
  endfunction

  function void clear_errors();
    refm.rd_windows.delete();
    refm.wr_windows.delete();
  endfunction

  // Frame number is not predictable, so its buffer stays invalid and the next frame restarts.
  function void frame_unpredictable(int unsigned number);
    bit found = 0;
    if (held != null && held.f.number == number) held.unpredictable = 1;
    foreach (out_q[i])
    if (out_q[i].number == number) begin
      out_q[i].unpredictable = 1;
      found = 1;
    end
    foreach (ref_q[i]) if (ref_q[i].number == number) ref_q[i].unpredictable = 1;
    if (found) refm.invalidate_all();
    else if (held == null || held.f.number != number) unpredictable_numbers.push_back(number);
    cnt_exact[ANT_EV_RD_ERR] = 0;
    cnt_exact[ANT_EV_WR_ERR] = 0;
  endfunction

  // Frame number keeps its output prediction but leaves its buffer invalid. The model decides a
  // frame when ingress closes it, ahead of its bus traffic, so this returns 0 if that came first.
  function bit buffer_lost(int unsigned number, ant_write_fate_e fate);
    if (longint'(number) <= last_processed) return 0;
    lost_writes[number] = fate;
    return 1;
  endfunction

  // Number the next accepted frame will get.
  function int unsigned next_frame_number();
    return ing.frame_count;
  endfunction

  // EVENTS
  function void count(int ev, int unsigned n);
    longint total;
    if (ev < 0 || ev >= ANT_EV_N) return;
    total = longint'(cnt[ev]) + longint'(n);
    cnt[ev] = total > 65535 ? 65535 : int'(total);
  endfunction

  function void collect();
    ant_ing_frame f;
    for (int i = 0; i < ANT_EV_N; i++) begin
      if (ing.ev[i] != 0) count(i, ing.ev[i]);
      ing.ev[i] = 0;
    end
    if (ing.frame_count != frames_opened) begin
      bus.frame_opened(ing.f.cfg, ing.f.parity);
      frames_opened = ing.frame_count;
      open_cycle[ing.f.number] = now;
      first_address[ing.f.number] = ing.f.cfg.base[ing.f.parity];
      fill_address[ing.f.number] = ing.f.cfg.base[!ing.f.parity];
    end

    // The block drops lines of an overflowing pool that the model keeps.
    while (ing.overflow_q.size() > 0) begin
      frame_unpredictable(ing.overflow_q.pop_front());
      cnt_exact[ANT_EV_LINE_DROP] = 0;
      cnt_exact[ANT_EV_LINE_MISSING] = 0;
      cnt_exact[ANT_EV_POOL_FULL] = 0;
    end
    while (held == null && ing.done_q.size() > 0) begin
      f = ing.done_q.pop_front();
      process(f);
    end
  endfunction

  // One line per frame line, 1 where the pixel took the spatial path
  function void write_path(bit path[][], int width, int height);
    string name = $sformatf("%s/path_%0d.txt", path_dir, path_frames);
    string zeros = "";
    string line;
    int fd = $fopen(name, "w");
    if (fd == 0) $fatal(1, "cannot write %s", name);
    for (int x = 0; x < width; x++) zeros = {zeros, "0"};
    for (int y = 0; y < height; y++) begin
      line = zeros;
      for (int x = 0; x < width; x++) if (path[y][x]) line.putc(x, "1");
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  endfunction

  // DECISION WINDOW
  // ant_ref copies the bank in the cycle after ing_fs_valid, which follows the frame start beat,
  // so the decision comes two cycles after the beat at the earliest. It precedes the frame's first
  // output beat and its first write burst. Without either bound it is open upwards.
  localparam longint UNBOUNDED = 64'd1 << 40;

  function void decision_by(int unsigned number, longint cycle);
    if (!output_bound.exists(number) || cycle < output_bound[number]) output_bound[number] = cycle;
  endfunction

  function void decision_window(int unsigned number, output longint first, output longint last);
    first = open_cycle.exists(number) ? open_cycle[number] + 2 : now;
    last = first + UNBOUNDED;
    if (output_bound.exists(number) && output_bound[number] < last) last = output_bound[number];
    if (write_bound.exists(number) && write_bound[number] < last) last = write_bound[number];
    if (read_bound.exists(number) && read_bound[number] < last) last = read_bound[number];
    if (last < first) last = first;
  endfunction

  function void forget_before(int unsigned number);
    int unsigned n;
    while (open_cycle.first(n) && n + 2 < number) begin
      open_cycle.delete(n);
      first_address.delete(n);
      fill_address.delete(n);
      output_bound.delete(n);
      write_bound.delete(n);
      read_bound.delete(n);
    end
    if (open_cycle.first(n)) refm.forget_reads(open_cycle[n]);
  endfunction

  // PER-FRAME CHAIN
  function void process(ant_ing_frame f);
    ant_held_frame h = new;
    ant_cfg c = f.cfg;
    ant_tables t = f.tables;
    int unsigned dpc_static;
    int unsigned dpc_dynamic;
    longint first;
    longint last;

    h.f = f;
    h.unpredictable = 0;
    h.lost = 0;
    h.fate = WRITES_ALL;
    foreach (unpredictable_numbers[i])
    if (unpredictable_numbers[i] == f.number) begin
      h.unpredictable = 1;
      unpredictable_numbers.delete(i);
      break;
    end

    last_processed = longint'(f.number);
    if (lost_writes.exists(f.number)) begin
      h.lost = 1;
      h.fate = lost_writes[f.number];
      lost_writes.delete(f.number);
    end

    if (keep_stages) aligned_q.push_back(f.copy());
    ant_model_dpc::conceal(f);
    ant_model_dpc::correct(f, csr.map, dpc_static, dpc_dynamic);
    count(ANT_EV_DPC_STATIC, dpc_static);
    count(ANT_EV_DPC_DYNAMIC, dpc_dynamic);
    ant_model_mrg::run(c, t, f, h.merged);

    decision_window(f.number, first, last);
    refm.outcomes(c, f.parity, first, last, h.choices);
    forget_before(f.number);
    if (h.choices.size() == 1) begin
      finish(h, h.choices[0]);
    end else if (outcome_by_test) begin
      held = h;
      $display("[%0t] model: frame %0d decided in cycles %0d to %0d has %0d outcomes, waiting for the block's",
               $time, f.number, first, last, h.choices.size());
    end else begin
      $display("[%0t] model: frame %0d decided in cycles %0d to %0d has %0d outcomes, taking the earliest decision",
               $time, f.number, first, last, h.choices.size());
      finish(h, earliest(h));
    end
  endfunction

  static function ant_ref_outcome_t earliest(ant_held_frame h);
    ant_ref_outcome_t o = h.choices[0];
    foreach (h.choices[i]) if (h.choices[i].first < o.first) o = h.choices[i];
    return o;
  endfunction

  // OUTCOME NAMED BY THE TEST
  // Returns how many allowed outcomes carry the restart bit the block showed. The frame goes on
  // with the only one, or with the first allowed outcome when there is none or several.
  function int resolve(bit restarted);
    ant_held_frame h = held;
    ant_ref_outcome_t pick[$];
    if (h == null) return 0;
    foreach (h.choices[i]) if (h.choices[i].use_ref == !restarted) pick.push_back(h.choices[i]);
    held = null;
    finish(h, pick.size() == 1 ? pick[0] : h.choices[0]);
    collect();
    return pick.size();
  endfunction

  // A frame still held at a reset goes on unpredictable, with its earliest decision.
  function void release_held();
    ant_held_frame h = held;
    held = null;
    h.unpredictable = 1;
    finish(h, earliest(h));
  endfunction

  function void finish(ant_held_frame h, ant_ref_outcome_t choice);
    ant_ing_frame f = h.f;
    ant_cfg c = f.cfg;
    ant_tables t = f.tables;
    bit p = f.parity;
    bit use_ref = choice.use_ref;
    bit read_error = 0;
    bit unpredictable = h.unpredictable;
    int spatial_row;
    int fail_line = -1;
    int error_line;
    int write_errors;
    bit [15:0] companded[][];
    bit [15:0] ref_codes[][];
    int mvx[][];
    int mvy[][];
    bit path[][];
    ant_out_frame o = new;
    ant_ref_frame r;

    if (!use_ref) count(ANT_EV_REF_RESTART, 1);
    if (unpredictable) refm.invalidate_all();
    spatial_row = c.height;
    if (use_ref) begin
      // The frame's own give-up was seen on the bus, with the line and any error beat before it.
      // Otherwise the error windows give the first failing line.
      error_line = refm.first_read_error(c, p);
      if (choice.aborted) begin
        fail_line = choice.fail_line;
        read_error = choice.read_error;
      end else if (error_line >= 0) begin
        read_error = 1;
        fail_line = error_line;
      end
      if (read_error) count(ANT_EV_RD_ERR, 1);
      if (fail_line >= 0) spatial_row = fail_line <= 31 ? 0 : 16 * ((fail_line - 16) / 16);
    end

    o.number = f.number;
    o.width = c.width;
    o.height = c.height;
    o.restarted = !use_ref;
    o.unpredictable = unpredictable;
    o.rep = f.rep;
    o.unt = f.unt;
    companded = new[c.height];
    for (int y = 0; y < c.height; y++) begin
      companded[y] = new[c.width];
      for (int x = 0; x < c.width; x++) companded[y][x] = ant_compand(h.merged[y][x]);
    end
    if (use_ref) ref_codes = refm.image[!p];
    ant_model_me::search(c, use_ref, spatial_row, companded, ref_codes, mvx, mvy);
    foreach (mvx[ty])
    foreach (mvx[ty][tx]) if (mvx[ty][tx] != 0 || mvy[ty][tx] != 0) o.moved_tiles++;
    ant_model_tnr::run(c, t, h.merged, use_ref, spatial_row, refm, p, mvx, mvy, o.pix, path);
    if (path_dir != "") write_path(path, c.width, c.height);
    path_frames++;

    r = refm.writes(c, p, o);
    r.unpredictable = unpredictable;
    write_errors = refm.write_errors(c, p);
    r.write_error = write_errors != 0;
    r.fate = h.fate;
    count(ANT_EV_WR_ERR, write_errors);

    if (read_error || choice.aborted) refm.valid[!p] = 0;
    refm.store(c, p, o,
               !f.fault && write_errors == 0 && !read_error && !unpredictable && !h.lost &&
                   !choice.aborted, choice.first + 1, choice.last + 1);
    count(ANT_EV_FRAME_DONE, 1);
    out_q.push_back(o);
    ref_q.push_back(r);
  endfunction
endclass
