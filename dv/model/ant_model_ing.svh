// A sensor line as it arrives, before and after it gets its final number.
/* verilator lint_off UNUSEDSIGNAL */
class ant_ing_line;
  int exposure;
  int index;
  bit stored;
  bit ended;
  bit held;
  bit last_seen;
  int beats;
  bit flagged;
  bit [11:0] pix[];
endclass
/* verilator lint_on UNUSEDSIGNAL */

// Ingress rules: frame open and drop, numbering, loss detection, repair and the aligner's output.
class ant_model_ing;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int OWED = 0;
  localparam int STORED = 1;
  localparam int MISSING = 2;
  localparam int SLOTS = ANT_POOL_SLOTS;

  // Cycles from the end of a frame's last line to the SOL of its release.
  longint release_latency = 3;

  ant_model_csr csr;
  int unsigned frame_count;
  int unsigned ev[18];
  ant_ing_frame done_q[$];
  int unsigned overflow_q[$];
  int slots_peak;

  // OPEN FRAME
  bit open;
  ant_ing_frame f;
  int width;
  int height;
  int expn;
  longint fto;
  longint lto;
  bit timed_out;
  longint timeout_cycle;
  int c0;
  longint last_start0;
  bit last_start_real;  // the current period began with a real exposure-0 line start
  longint line_period;  // P, the latest period between two real starts
  bit period_known;
  longint last_beat;
  int status[3][];
  bit assigned[3][];
  longint final_cycle[];
  int owed;
  bit all_final;
  longint sol_last;
  longint eof_cycle;
  longint drop_cycles[$];
  bit started[3];
  int stagger[3];
  int next_index[3];
  int balance[3];
  int period_count[3];
  ant_ing_line period_lines[3][$];
  bit start_late[3];  // frame start may belong to the next period

  // POOL
  // The model cannot see the output handshake, so slots are freed at the earliest cycle the
  // released line's EOL beat can transfer. A count past SLOTS marks the frame unpredictable.
  int slots_used;
  int slot_lines[];
  int release_next;
  longint release_sol;
  longint free_cycle[$];
  int free_count[$];
  bit overflowed;

  // STREAM STATE
  bit drop_mode[4];
  ant_ing_line cur;

  function new(ant_model_csr c);
    csr = c;
    reset();
  endfunction

  function void reset();
    frame_count = 0;
    for (int i = 0; i < 18; i++) ev[i] = 0;
    done_q.delete();
    overflow_q.delete();
    slots_peak = 0;
    open = 0;
    all_final = 0;
    for (int e = 0; e < 4; e++) drop_mode[e] = 0;
    cur = null;
  endfunction

  // EVENTS AND STATUS
  function void pulse(int i);
    if (i >= 0 && i < ANT_EV_N) ev[i]++;
  endfunction

  function void port_drop(longint cycle);
    pulse(ANT_EV_LINE_DROP);
    if (open) drop_cycles.push_back(cycle);
  endfunction

  function void make_final(int e, int y, int state, longint cycle);
    if (e < 0 || e > 2 || status[e][y] != OWED) return;
    status[e][y] = state;
    if (cycle > final_cycle[y]) final_cycle[y] = cycle;
    if (state == STORED) slot_lines[y]++;
    owed--;
    schedule_release();
    if (owed == 0) finish();
  endfunction

  function void declare_missing(int e, int y, longint cycle);
    if (e >= expn || y < 0 || y >= height) return;
    if (assigned[e][y]) return;
    make_final(e, y, MISSING, cycle);
  endfunction

  // FRAME OPEN
  function void open_frame(longint cycle);
    ant_cfg c = csr.capture(frame_count[0], cycle);
    f = new(c, frame_count);
    f.tables = csr.tables.copy();
    frame_count++;
    open = 1;
    width = c.width;
    height = c.height;
    expn = c.expn;
    fto = c.fto;
    lto = c.lto;
    timed_out = 0;
    c0 = 1;
    last_start0 = cycle;
    last_start_real = 1;
    line_period = 0;
    period_known = 0;
    last_beat = cycle;
    owed = 0;
    all_final = 0;
    drop_cycles.delete();
    final_cycle = new[height];
    foreach (final_cycle[y]) final_cycle[y] = 0;
    slots_used = 0;
    slot_lines = new[height];
    release_next = 0;
    release_sol = 0;
    free_cycle.delete();
    free_count.delete();
    overflowed = 0;
    for (int e = 0; e < 3; e++) begin
      status[e] = new[height];
      assigned[e] = new[height];
      for (int y = 0; y < height; y++) begin
        status[e][y] = (e < expn) ? OWED : STORED;
        assigned[e][y] = 0;
      end
      if (e < expn) owed += height;
      started[e] = e == 0;
      stagger[e] = 0;
      next_index[e] = 1;
      balance[e] = 0;
      period_count[e] = 0;
      period_lines[e].delete();
      start_late[e] = 0;
    end
  endfunction

  // Release of line y starts once all its lanes are final and the previous line has left.
  function void finish();
    longint sol = 0;
    longint beats = longint'(width) / 4;
    all_final = 1;
    for (int y = 0; y < height; y++) begin
      if (y == 0 || final_cycle[y] + release_latency > sol + beats)
        sol = final_cycle[y] + release_latency;
      else sol = sol + beats;
    end
    sol_last = sol;
    eof_cycle = sol + beats - 1;
  endfunction

  // SLOT ACCOUNTING
  function void schedule_release();
    longint beats = longint'(width) / 4;
    bit final_line;
    while (release_next < height) begin
      final_line = 1;
      for (int e = 0; e < expn; e++) if (status[e][release_next] == OWED) final_line = 0;
      if (!final_line) break;
      if (release_next == 0 || final_cycle[release_next] + release_latency > release_sol + beats)
        release_sol = final_cycle[release_next] + release_latency;
      else release_sol = release_sol + beats;
      free_cycle.push_back(release_sol + beats - 1);
      free_count.push_back(slot_lines[release_next]);
      release_next++;
    end
  endfunction

  function void take_slot(longint cycle);
    while (free_cycle.size() > 0 && free_cycle[0] <= cycle) begin
      slots_used -= free_count[0];
      void'(free_cycle.pop_front());
      void'(free_count.pop_front());
    end
    slots_used++;
    if (slots_used > slots_peak) slots_peak = slots_used;
    if (slots_used > SLOTS && !overflowed) begin
      overflowed = 1;
      overflow_q.push_back(f.number);
      $display("[%0t] WARNING: model: line pool overflow in frame %0d at cycle %0d (%0d of %0d %s",
               $time, f.number, cycle, slots_used, SLOTS, "slots), frame not predicted");
    end
  endfunction

  function void close_frame();
    bit fault = timed_out && timeout_cycle <= sol_last - 3;
    foreach (drop_cycles[i]) if (drop_cycles[i] <= sol_last - 3) fault = 1;
    for (int y = 0; y < height; y++) begin
      f.rep[y] = 0;
      f.unt[y] = 0;
      for (int e = 0; e < expn; e++) begin
        if (status[e][y] == MISSING) begin
          f.rep[y][e] = 1;
          f.unt[y][e] = 1;
          pulse(ANT_EV_LINE_MISSING);
          for (int x = 0; x < width; x++) f.pix[e][y][x] = 0;
        end else begin
          f.rep[y][e] = f.line_rep[e][y];
          f.unt[y][e] = f.line_unt[e][y];
        end
      end
      if (f.rep[y] != 0) fault = 1;
    end
    f.fault = fault;
    done_q.push_back(f);
    open = 0;
    all_final = 0;
    slots_used = 0;
    free_cycle.delete();
    free_count.delete();
    f = null;
  endfunction

  // LINE RECORDS
  function void commit_line(ant_ing_line l, longint cycle);
    int e = l.exposure;
    int y = l.index;
    if (!l.stored || !l.ended || l.held) return;
    if (y < 0 || y >= height || status[e][y] != OWED) return;
    for (int x = 0; x < width; x++) f.pix[e][y][x] = (x < 4 * l.beats) ? l.pix[x] : 12'd0;
    f.line_rep[e][y] = (l.beats != width / 4) || !l.last_seen || l.flagged;
    f.line_unt[e][y] = (l.beats < width / 4) || !l.last_seen || l.flagged;
    make_final(e, y, STORED, cycle);
  endfunction

  function void end_line(longint cycle, bit with_last);
    ant_ing_line l = cur;
    cur = null;
    if (l == null) return;
    l.last_seen = with_last;
    if (!l.stored) return;
    l.ended = 1;
    if (l.beats < width / 4 || !with_last) pulse(ANT_EV_LINE_PAD);
    if (l.beats > width / 4) pulse(ANT_EV_LINE_TRUNC);
    if (l.flagged) pulse(ANT_EV_LINE_FLAG);
    commit_line(l, cycle);
  endfunction

  function ant_ing_line new_line(longint cycle, int e, int index, bit stored);
    ant_ing_line l = new;
    l.exposure = e;
    l.index = index;
    l.stored = stored;
    l.pix = new[width];
    if (stored) begin
      assigned[e][index] = 1;
      take_slot(cycle);
    end
    return l;
  endfunction

  // EXPOSURE-0 LINE STARTS AND PERIOD ENDS
  function void period_end(longint cycle, bit virtual_start);
    ant_ing_line l;
    int k;
    int renumbered;
    bit dropped;
    for (int e = 1; e < expn; e++) begin
      if (!started[e]) continue;

      // Moved frame start, the period carries on
      if (start_late[e] && virtual_start) begin
        start_late[e] = 0;
        stagger[e]++;
        continue;
      end
      start_late[e] = 0;

      balance[e] = balance[e] + period_count[e] - 1;
      if (period_count[e] == 1 && balance[e] < 0 && period_lines[e][0].index < height - 1) begin
        l = period_lines[e][0];
        k = l.index;
        dropped = !l.stored;
        renumbered = k - balance[e];
        if (renumbered > height - 1) renumbered = height - 1;
        if (l.stored && k >= 0 && k < height) assigned[e][k] = 0;
        for (int y = k; y < renumbered; y++) declare_missing(e, y, cycle);
        // A line dropped at the port leaves its new number without a line.
        if (dropped) declare_missing(e, renumbered, cycle);
        l.index = renumbered;
        if (l.stored) begin
          if (status[e][renumbered] != OWED || assigned[e][renumbered]) begin
            l.stored = 0;
            slots_used--;
          end else assigned[e][renumbered] = 1;
        end
        next_index[e] = renumbered + 1;
        balance[e] = 0;
      end
      foreach (period_lines[e][i]) begin
        l = period_lines[e][i];
        if (l.held) begin
          l.held = 0;
          commit_line(l, cycle);
        end
      end
      period_lines[e].delete();
      period_count[e] = 0;
    end
  endfunction

  // Exposure 2's window counts from exposure 1's stagger, or from the maximum stagger while
  // exposure 1 is unstarted.
  function int stagger_limit(int e);
    if (e == 1 || !started[1]) return ANT_MAX_STAGGER * e;
    return stagger[1] + ANT_MAX_STAGGER;
  endfunction

  function void backstop(longint cycle);
    for (int e = 1; e < expn; e++) begin
      if (started[e]) begin
        for (int y = 0; y < height && y + stagger[e] + 3 <= c0; y++) declare_missing(e, y, cycle);
      end else if (c0 >= stagger_limit(e) + 2) begin
        for (int y = 0; y < height; y++) declare_missing(e, y, cycle);
      end
    end
  endfunction

  function int start0(longint cycle, bit virtual_start);
    int index = c0;
    if (c0 < 8191) c0++;
    if (!virtual_start && last_start_real) begin
      line_period = cycle - last_start0;
      period_known = 1;
    end
    last_start0 = cycle;
    last_start_real = !virtual_start;
    if (virtual_start) declare_missing(0, index, cycle);
    period_end(cycle, virtual_start);
    backstop(cycle);
    return index;
  endfunction

  // TIMERS
  function void timeout(longint cycle);
    pulse(ANT_EV_FRAME_TIMEOUT);
    timed_out = 1;
    timeout_cycle = cycle;
    if (cur != null) end_line(cycle, 0);
    for (int e = 1; e < 3; e++) begin
      foreach (period_lines[e][i])
      if (period_lines[e][i].held) begin
        period_lines[e][i].held = 0;
        commit_line(period_lines[e][i], cycle);
      end
      period_lines[e].delete();
    end
    for (int e = 0; e < expn; e++)
    for (int y = 0; y < height; y++) if (status[e][y] == OWED) make_final(e, y, MISSING, cycle);
  endfunction

  // After exposure 0's last line the timer follows the measured period.
  function longint line_interval();
    if (c0 >= height && period_known) return line_period;
    return lto;
  endfunction

  // Runs the timers up to the cycle; a beat in that cycle may still stop them. A frame whose
  // lines are all final owes the sensor nothing, so its timeout stops.
  function void run_timers(longint cycle, bit with_beat, bit real_start0);
    longint t_close;
    longint t_virtual;
    longint t_timeout;
    longint first;
    forever begin
      t_close = (open && all_final) ? eof_cycle : NEVER;
      t_virtual = (open && !timed_out && lto != 0) ? last_start0 + line_interval() : NEVER;
      t_timeout = (open && !timed_out && !all_final && fto != 0) ? last_beat + fto : NEVER;
      if (!(t_close < cycle || (with_beat && t_close == cycle))) t_close = NEVER;
      if (!(t_virtual < cycle || (with_beat && t_virtual == cycle && !real_start0)))
        t_virtual = NEVER;
      if (!(t_timeout < cycle)) t_timeout = NEVER;
      first = t_close;
      if (t_virtual < first) first = t_virtual;
      if (t_timeout < first) first = t_timeout;
      if (first == NEVER) break;
      if (t_timeout == first) timeout(t_timeout);
      else if (t_virtual == first) void'(start0(t_virtual, 1));
      else close_frame();
    end
  endfunction

  function void advance(longint cycle);
    run_timers(cycle, 0, 0);
  endfunction

  // LINE START
  function void start_line(longint cycle, int e, bit sof);
    ant_cfg next;
    int index;
    if (e == 3) begin
      port_drop(cycle);
      cur = new_line(cycle, e, -1, 0);
      return;
    end

    // Frame start of exposure 0
    if (e == 0 && sof) begin
      if (open) begin
        pulse(ANT_EV_FRAME_DROP);
        for (int i = 0; i < 4; i++) drop_mode[i] = 0;
        drop_mode[0] = 1;
        if (!timed_out) begin
          index = start0(cycle, 0);
          declare_missing(0, index, cycle);
        end
        cur = new_line(cycle, e, -1, 0);
        return;
      end
      for (int i = 0; i < 4; i++) drop_mode[i] = 0;
      next = csr.cfg_next();
      if (!next.en) begin
        port_drop(cycle);
        cur = new_line(cycle, e, -1, 0);
        return;
      end
      open_frame(cycle);
      cur = new_line(cycle, 0, 0, 1);
      return;
    end

    if (drop_mode[0] && e > 0 && sof) drop_mode[e] = 1;

    // Discarded in drop mode
    if (drop_mode[e]) begin
      if (e == 0 && open && !timed_out) begin
        index = start0(cycle, 0);
        declare_missing(0, index, cycle);
      end
      cur = new_line(cycle, e, -1, 0);
      return;
    end

    if (!open || timed_out) begin
      port_drop(cycle);
      cur = new_line(cycle, e, -1, 0);
      return;
    end

    if (e == 0) begin
      index = start0(cycle, 0);
      if (index >= height) begin
        port_drop(cycle);
        cur = new_line(cycle, e, -1, 0);
      end else cur = new_line(cycle, 0, index, 1);
      return;
    end

    if (e >= expn) begin
      port_drop(cycle);
      cur = new_line(cycle, e, -1, 0);
      return;
    end

    if (sof) begin
      if (started[e]) begin
        port_drop(cycle);
        cur = new_line(cycle, e, -1, 0);
        return;
      end
      if (c0 <= stagger_limit(e) + 1) begin
        started[e] = 1;
        stagger[e] = c0 - 1;
        balance[e] = 0;
        period_count[e] = 1;
        next_index[e] = 1;
        period_lines[e].delete();
        start_late[e] = last_start_real && period_known &&
            cycle >= last_start0 + line_period - line_period / 8;
        cur = new_line(cycle, e, 0, 1);
        period_lines[e].push_back(cur);
        return;
      end
      pulse(ANT_EV_SOF_REJECT);
      port_drop(cycle);
      cur = new_line(cycle, e, -1, 0);
      return;
    end

    if (!started[e]) begin
      port_drop(cycle);
      cur = new_line(cycle, e, -1, 0);
      return;
    end

    // Numbered line of a started exposure
    index = next_index[e];
    next_index[e]++;
    if (index >= height || status[e][index] == MISSING || assigned[e][index]) begin
      port_drop(cycle);
      cur = new_line(cycle, e, index, 0);
    end else cur = new_line(cycle, e, index, 1);
    cur.held = period_count[e] == 0 && balance[e] < 0;
    foreach (period_lines[e][i])
    if (period_lines[e][i].held) begin
      period_lines[e][i].held = 0;
      commit_line(period_lines[e][i], cycle);
    end
    period_count[e]++;
    period_lines[e].push_back(cur);
  endfunction

  // BEAT
  function void beat(longint cycle, bit [47:0] tdata, bit [3:0] tuser, bit tlast);
    int e = int'(tuser[ANT_S_TUSER_EXP_LSB+:2]);
    bit sof = tuser[ANT_S_TUSER_SOF];
    bit starts = cur == null || sof || cur.exposure != e;
    bit real_start0 = starts && e == 0 && open && !timed_out;
    run_timers(cycle, 1, real_start0);
    starts = cur == null || sof || cur.exposure != e;
    if (open) last_beat = cycle;
    if (starts) begin
      if (cur != null) end_line(cycle, 0);
      start_line(cycle, e, sof);
    end
    if (cur.stored && !cur.ended) begin
      if (cur.beats < width / 4)
        for (int k = 0; k < 4; k++) cur.pix[4*cur.beats+k] = tdata[12*k+:12];
      cur.beats++;
      if (tuser[ANT_S_TUSER_ERR]) cur.flagged = 1;
    end
    if (tlast) end_line(cycle, 1);
  endfunction
endclass
