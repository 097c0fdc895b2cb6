// Unit testbench for ant_ing with a cycle model of the ingress rules.
module ant_ing_tb;

  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_events.vh"

  localparam int SLOTS = ANT_POOL_SLOTS;
  localparam int STAGGER = ANT_MAX_STAGGER;  // maximum, lines between exposures
  localparam int LTO = 60;  // line timeout of most scenarios
  localparam int RELEASE_WAIT = 25;  // cycles from resolved to the first beat of line 0
  localparam int MAXH = 64;
  localparam int MAXB = 64;
  localparam int MAXC = 400000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic s_valid;
  logic [47:0] s_data;
  logic [3:0] s_user;
  logic s_last;
  logic [ANT_CFG_W-1:0] cfg;
  logic fs_valid;
  logic fs_parity;
  logic busy;
  logic [8:0] ev;
  logic tri_valid;
  logic [ANT_TRIPLE_W-1:0] tri_data;
  logic [ANT_SB_W-1:0] tri_sb;
  logic tri_ready;

  ant_ing dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_valid),
      .s_axis_tdata (s_data),
      .s_axis_tuser (s_user),
      .s_axis_tlast (s_last),
      .csr_cfg_next (cfg),
      .ing_fs_valid (fs_valid),
      .ing_fs_parity(fs_parity),
      .ing_busy     (busy),
      .ing_ev       (ev),
      .ing_tri_valid(tri_valid),
      .ing_tri_data (tri_data),
      .ing_tri_sb   (tri_sb),
      .dpc_tri_ready(tri_ready)
  );

  always #5 clk = ~clk;

  // A reset that starts low gives the simulator no edge, so it falls after time 0.
  initial #1 rst_n = 1'b0;

  // CONFIGURATION
  int cfg_en = 1, cfg_n = 3, cfg_w = 32, cfg_h = 16, cfg_fto = 5000, cfg_lto = LTO;

  always_comb begin
    cfg = '0;
    cfg[ANT_CFG_EN_LSB] = cfg_en[0];
    cfg[ANT_CFG_EXPN_LSB+:2] = cfg_n[1:0];
    cfg[ANT_CFG_WIDTH_LSB+:12] = cfg_w[11:0];
    cfg[ANT_CFG_HEIGHT_LSB+:12] = cfg_h[11:0];
    cfg[ANT_CFG_FTO_LSB+:24] = cfg_fto[23:0];
    cfg[ANT_CFG_LTO_LSB+:16] = cfg_lto[15:0];
  end

  // STIMULUS BY CYCLE
  bit st_v[int];
  logic [47:0] st_d[int];
  logic [3:0] st_u[int];
  bit st_l[int];
  int cyc = 0;  // edges counted since time 0
  int cursor = 0;
  real ready_p = 1.0;
  int stall_from = -1, stall_to = -1;
  int sched_n[int];  // exposure count changes by edge
  int rst_from = -1, rst_to = -1;

  task automatic put_line(int e, bit sof, int beats, bit last, int err_beat);
    for (int b = 0; b < beats; b++) begin
      st_v[cursor] = 1'b1;
      st_d[cursor] = {$urandom, $urandom};
      st_u[cursor] = {(b == err_beat) ? 1'b1 : 1'b0, e[1:0], (sof && b == 0) ? 1'b1 : 1'b0};
      st_l[cursor] = last && b == beats - 1;
      cursor++;
    end
    cursor++;
  endtask

  // Per-frame fault plan, cleared by every gen_frame.
  bit f_lost[3][MAXH + 40];
  bit f_late[3][MAXH + 40];
  int f_beats[3][MAXH + 40];
  bit f_notlast[3][MAXH + 40];
  int f_err[3][MAXH + 40];
  bit f_nosof[3];
  int f_stop;  // periods sent, -1 for all
  int f_stop_exp[3];  // lines sent per exposure, -1 for all
  int f_extra0;

  task automatic clear_plan();
    foreach (f_lost[e, y]) begin
      f_lost[e][y] = 0;
      f_late[e][y] = 0;
      f_beats[e][y] = -1;
      f_notlast[e][y] = 0;
      f_err[e][y] = -1;
    end
    f_nosof = '{0, 0, 0};
    f_stop = -1;
    f_stop_exp = '{-1, -1, -1};
    f_extra0 = 0;
  endtask

  task automatic gen_frame(int n_sent, int h, int w4, int s1, int s2, int period, int order[3],
                           int blank);
    int s[3];
    int base;
    int smax;
    int pend_late[3];
    s = '{0, s1, s2};
    smax = (n_sent > 2) ? s2 : (n_sent > 1 ? s1 : 0);
    base = cursor;
    pend_late = '{-1, -1, -1};
    for (int p = 0; p < h + smax + 2; p++) begin
      if (f_stop >= 0 && p >= f_stop) break;
      if (cursor < base + p * period) cursor = base + p * period;
      for (int i = 0; i < 3; i++) begin
        int e = order[i];
        int y = p - s[e];
        if (e >= n_sent) continue;
        if (pend_late[e] >= 0) begin
          int ly = pend_late[e];
          put_line(e, ly == 0 && !f_nosof[e], f_beats[e][ly] < 0 ? w4 : f_beats[e][ly],
                   !f_notlast[e][ly], f_err[e][ly]);
          pend_late[e] = -1;
        end
        if (y < 0 || y >= h + ((e == 0) ? f_extra0 : 0)) continue;
        if (f_stop_exp[e] >= 0 && y >= f_stop_exp[e]) continue;
        if (f_lost[e][y]) continue;
        if (f_late[e][y]) begin
          pend_late[e] = y;
          continue;
        end
        put_line(e, y == 0 && !f_nosof[e], f_beats[e][y] < 0 ? w4 : f_beats[e][y], !f_notlast[e][y],
                 f_err[e][y]);
      end
    end
    cursor += blank;
  endtask

  // MODEL STATE
  int m_open, m_tout, m_nextpar, m_par, m_w4, m_h, m_n, m_fto, m_lto, m_c0;
  int m_lt_last, m_ft_last;
  int m_per;  // last period between two real exposure-0 line starts
  bit m_per_ok, m_real;
  bit m_sof_late[3];
  bit m_drop[3];
  bit m_started[3];
  int m_next[3], m_bal[3], m_cnt[3];
  int m_stag  [3];  // exposure-0 line index current at the accepted frame start
  int m_held_y[3];  // held stored line, -1 none
  int m_cur_act, m_cur_exp, m_cur_st, m_cur_y, m_cur_beats, m_cur_flag;
  int m_occ;
  int m_fault_t;  // earliest drop or timeout of the open frame, -1 none
  int m_pad_pend, m_flag_pend;
  bit m_st[3][MAXH];
  bit m_done[3][MAXH];
  bit m_hold[3][MAXH];
  int m_count[3][MAXH];
  bit m_rep[3][MAXH], m_unt[3][MAXH];
  logic [47:0] m_data[3][MAXH][MAXB];
  int exp_ev[int];
  int exp_fs[int];
  int errors = 0;
  int checks = 0;
  int frames_out = 0;
  int ev_count[9];
  int missing_lanes[$];  // 100 e + y of every missing lane released

  // Output tracking
  int o_y, o_beat, o_rep_any, o_sol_last_c;
  int o_ready_c;  // edge from which line o_y was resolved in every exposure, -1 not yet
  int first_wait_max = 0;  // longest wait of a line 0 from resolved to its first beat
  logic [143:0] o_line[MAXB];
  logic [ANT_SB_W-1:0] o_sb;

  function automatic void m_reset();
    m_open = 0;
    m_tout = 0;
    m_nextpar = 0;
    m_c0 = 0;
    m_drop = '{0, 0, 0};
    m_started = '{0, 0, 0};
    m_cur_act = 0;
    m_cur_st = 0;
    m_occ = 0;
    m_pad_pend = 0;
    m_flag_pend = 0;
    o_y = 0;
    o_beat = 0;
    o_rep_any = 0;
    o_sol_last_c = -1;
    o_ready_c = -1;
    exp_ev.delete();
    exp_fs.delete();
    foreach (m_st[e, y]) m_st[e][y] = 0;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic void add_ev(int t, int bit_index);
    if (!exp_ev.exists(t)) exp_ev[t] = 0;
    exp_ev[t] |= (1 << bit_index);
  endfunction

  function automatic bit m_resolved(int e, int y);
    if (e >= m_n) return 1;
    if (y < MAXH && m_st[e][y]) return m_done[e][y] && !m_hold[e][y];
    if (m_tout) return 1;
    if (e == 0) return y < m_c0;
    if (!m_started[e]) return m_c0 >= m_window(e) + 1;
    return y < m_next[e] || y + m_stag[e] + 3 <= m_c0;
  endfunction

  function automatic bit m_line_resolved(int y);
    return m_resolved(0, y) && m_resolved(1, y) && m_resolved(2, y);
  endfunction

  // The frame owes a line until every line of every exposure is resolved.
  function automatic bit m_owing();
    for (int y = 0; y < m_h; y++) if (!m_line_resolved(y)) return 1;
    return 0;
  endfunction

  // Last C0 that takes exposure e's frame start.
  function automatic int m_window(int e);
    if (e == 1) return STAGGER + 1;
    return (m_started[1] ? m_stag[1] : STAGGER) + STAGGER + 1;
  endfunction

  function automatic void m_end_line(int t, bit with_last);
    int e = m_cur_exp, y = m_cur_y;
    bit pad, trunc, flag;
    pad = !with_last || m_cur_beats < m_w4;
    trunc = m_cur_beats > m_w4;
    flag = m_cur_flag;
    m_done[e][y] = 1;
    m_count[e][y] = m_cur_beats < m_w4 ? m_cur_beats : m_w4;
    m_rep[e][y] = pad || trunc || flag;
    m_unt[e][y] = pad || flag;
    m_pad_pend += pad;
    m_flag_pend += flag;
    if (trunc) add_ev(t + 2, ANT_EV_LINE_TRUNC);
  endfunction

  function automatic void m_note_fault(int t);
    if (m_open && m_fault_t < 0) m_fault_t = t;
  endfunction

  function automatic void m_release_hold(int e);
    if (m_held_y[e] >= 0) m_hold[e][m_held_y[e]] = 0;
    m_held_y[e] = -1;
  endfunction

  // One cycle of the port rules for the beat sampled at edge t.
  function automatic void m_step(int t, bit v, logic [47:0] d, logic [3:0] u, bit l);
    bit sof = u[0];
    int x = u[2:1];
    bit err = u[3];
    bit lstart = v && (!m_cur_act || sof || x != m_cur_exp);
    bit active = m_open && !m_tout;
    bit e0s = lstart && x == 0 && active;
    bit tof = active && m_fto != 0 && !v && (t - m_ft_last == m_fto) && m_owing();
    int interval = (m_c0 >= m_h && m_per_ok) ? m_per : m_lto;
    bit virt = active && m_lto != 0 && !e0s && !tof && (t - m_lt_last == interval);
    bit bnd = e0s || virt;
    int c0e = (virt && m_c0 < 8191) ? m_c0 + 1 : m_c0;
    int total;

    // Period boundary
    if (bnd) begin
      for (int e = 1; e < 3; e++) begin
        if (!m_started[e]) continue;
        if (virt && m_sof_late[e]) begin
          m_stag[e]++;
          continue;
        end
        begin
          int bs = m_bal[e] + m_cnt[e] - 1;
          if (m_cnt[e] == 1 && bs < 0 && m_next[e] < m_h) begin
            int k = m_next[e] - 1;
            int nk = k - bs;
            if (nk > m_h - 1) nk = m_h - 1;
            if (m_held_y[e] == k) begin
              m_st[e][nk] = 1;
              m_done[e][nk] = m_done[e][k];
              m_count[e][nk] = m_count[e][k];
              m_rep[e][nk] = m_rep[e][k];
              m_unt[e][nk] = m_unt[e][k];
              m_data[e][nk] = m_data[e][k];
              m_st[e][k] = 0;
              m_hold[e][k] = 0;
              m_held_y[e] = nk;
              if (m_cur_act && m_cur_st && m_cur_exp == e && m_cur_y == k) m_cur_y = nk;
            end
            m_next[e] = nk + 1;
            m_bal[e]  = 0;
          end else begin
            m_bal[e] = bs < -64 ? -64 : (bs > 63 ? 63 : bs);
          end
          m_release_hold(e);
          m_cnt[e] = 0;
        end
      end
    end

    // Line in progress ends without tlast
    if (m_cur_act && (lstart || tof)) begin
      if (m_cur_st) m_end_line(t, 0);
      m_cur_act = 0;
    end

    if (tof) begin
      m_tout = 1;
      m_release_hold(1);
      m_release_hold(2);
      add_ev(t + 2, ANT_EV_FRAME_TIMEOUT);
      m_note_fault(t);
    end

    // Line start
    if (lstart) begin
      bit store = 0, drop = 0, silent = 0, numbered = 0, hold = 0;
      int idx = 0;
      if (x == 3) drop = 1;
      else if (sof && x == 0) begin
        if (!m_open && cfg_en) begin
          m_open = 1;
          m_tout = 0;
          m_par = m_nextpar;
          exp_fs[t+1] = m_nextpar;
          m_nextpar ^= 1;
          m_w4 = (cfg_w >> 4) * 4;
          m_h = cfg_h;
          m_n = cfg_n == 0 ? 1 : cfg_n;
          m_fto = cfg_fto;
          m_lto = cfg_lto;
          m_c0 = 1;
          m_lt_last = t;
          m_real = 1;
          m_per_ok = 0;
          m_sof_late = '{0, 0, 0};
          m_started = '{1, 0, 0};
          m_held_y = '{-1, -1, -1};
          m_fault_t = -1;
          foreach (m_st[e, y]) begin
            m_st[e][y]   = 0;
            m_hold[e][y] = 0;
          end
          store = 1;
          idx   = 0;
        end else if (m_open) begin
          add_ev(t + 2, ANT_EV_FRAME_DROP);
          silent = 1;
        end else drop = 1;
        m_drop = m_open && !store ? '{1, 0, 0} : '{0, 0, 0};
      end else if (m_drop[x]) silent = 1;
      else if (x != 0 && sof && m_drop[0]) begin
        silent = 1;
        m_drop[x] = 1;
      end else if (!active || x >= m_n) drop = 1;
      else if (x == 0) begin
        idx = m_c0;
        if (m_c0 >= m_h) drop = 1;
        else store = 1;
      end else if (sof) begin
        if (m_started[x]) drop = 1;
        else if (c0e <= m_window(x)) begin
          m_started[x] = 1;
          m_stag[x] = c0e - 1;
          m_sof_late[x] = !virt && m_real && m_per_ok && t - m_lt_last >= m_per - m_per / 8;
          m_next[x] = 1;
          m_bal[x] = 0;
          m_cnt[x] = 1;
          m_held_y[x] = -1;
          store = 1;
          idx = 0;
        end else begin
          add_ev(t + 2, ANT_EV_SOF_REJECT);
          drop = 1;
        end
      end else if (!m_started[x]) drop = 1;
      else begin
        numbered = 1;
        idx = m_next[x];
        if (!bnd && m_cnt[x] == 1) m_release_hold(x);
        hold = m_cnt[x] == 0 && m_bal[x] < 0;
        m_next[x] = m_next[x] + 1;
        m_cnt[x] = m_cnt[x] < 2 ? m_cnt[x] + 1 : 2;
        if (idx >= m_h || idx + m_stag[x] + 3 <= c0e) drop = 1;
        else store = 1;
      end
      if (store && m_occ >= SLOTS) begin
        store = 0;
        add_ev(t + 2, ANT_EV_POOL_FULL);
        m_note_fault(t);
      end
      if (drop) begin
        add_ev(t + 2, ANT_EV_LINE_DROP);
        m_note_fault(t);
      end
      m_cur_act = 1;
      m_cur_exp = x;
      m_cur_st = store;
      m_cur_y = idx;
      m_cur_beats = 0;
      m_cur_flag = 0;
      if (store) begin
        m_occ++;
        m_st[x][idx]   = 1;
        m_done[x][idx] = 0;
        m_hold[x][idx] = hold;
        if (hold) m_held_y[x] = idx;
      end
    end

    // Beat data
    if (v && m_cur_st) begin
      if (m_cur_beats < m_w4) m_data[m_cur_exp][m_cur_y][m_cur_beats] = d;
      if (m_cur_beats < 1023) m_cur_beats++;
      m_cur_flag |= err;
    end
    if (v && l) begin
      if (m_cur_st) m_end_line(t, 1);
      m_cur_act = 0;
    end

    // Exposure-0 count and timers
    if (bnd) begin
      if (m_c0 < 8191) m_c0++;
      if (e0s && m_real) begin
        m_per = t - m_lt_last;
        m_per_ok = 1;
      end
      m_real = e0s;
      m_lt_last = t;
      m_sof_late = '{0, 0, 0};
    end
    if (v) m_ft_last = t;

    // Serialized events
    total = m_pad_pend;
    if (total > 0) add_ev(t + 2, ANT_EV_LINE_PAD);
    m_pad_pend = total > 0 ? total - 1 : 0;
    total = m_flag_pend;
    if (total > 0) add_ev(t + 2, ANT_EV_LINE_FLAG);
    m_flag_pend = total > 0 ? total - 1 : 0;
  endfunction

  // OUTPUT SIDE OF THE MODEL
  function automatic void m_output(int c);
    logic [ANT_SB_W-1:0] sb = tri_sb;
    int y = sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W];
    logic [143:0] want;
    int beats = m_w4;
    if (!m_open) begin
      fail("output beat with no frame open");
      return;
    end
    if (o_beat == 0) begin
      int missing = 0;
      // A late release keeps the data right and the model's occupancy follows it, and in the
      // reduced build it need not fill the pool, so the wait of line 0 is bounded. Later lines
      // can queue behind the line before.
      if (o_y == 0 && o_ready_c >= 0) begin
        if (c - o_ready_c > first_wait_max) first_wait_max = c - o_ready_c;
        if (c - o_ready_c > RELEASE_WAIT)
          fail($sformatf("line 0 released %0d cycles after it was resolved", c - o_ready_c));
      end
      o_ready_c = -1;
      if (!sb[ANT_SB_SOL]) fail("first beat of a line without SOL");
      if (y != o_y) fail($sformatf("line %0d where %0d was due", y, o_y));
      for (int e = 0; e < 3; e++) begin
        if (!m_resolved(e, o_y))
          fail($sformatf("line %0d released before exposure %0d resolved", o_y, e));
      end
      o_sb = '0;
      o_sb[ANT_SB_PAR] = m_par[0];
      o_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W] = o_y[11:0];
      for (int e = 0; e < 3; e++) begin
        bit st = e < m_n && m_st[e][o_y];
        for (int b = 0; b < beats; b++) begin
          o_line[b][48*e+:48] = (st && b < m_count[e][o_y]) ? m_data[e][o_y][b] : 48'd0;
        end
        if (e < m_n) begin
          o_sb[ANT_SB_REP_LSB+e] = st ? m_rep[e][o_y] : 1'b1;
          o_sb[ANT_SB_UNT_LSB+e] = st ? m_unt[e][o_y] : 1'b1;
          missing += !st;
          if (!st) missing_lanes.push_back(100 * e + o_y);
        end
      end
      if (|o_sb[ANT_SB_REP_LSB+:3]) o_rep_any = 1;
      for (int i = 1; i <= missing; i++) add_ev(c + i, ANT_EV_LINE_MISSING);
    end
    want = o_line[o_beat];
    begin
      logic [ANT_SB_W-1:0] wsb = o_sb;
      wsb[ANT_SB_SOF] = o_y == 0 && o_beat == 0;
      wsb[ANT_SB_SOL] = o_beat == 0;
      wsb[ANT_SB_EOL] = o_beat == beats - 1;
      wsb[ANT_SB_EOF] = o_beat == beats - 1 && o_y == m_h - 1;
      wsb[ANT_SB_FAULT] = wsb[ANT_SB_EOF] && (o_rep_any || (m_fault_t >= 0 && m_fault_t <= o_sol_last_c - 3));
      checks++;
      if (tri_data !== want)
        fail($sformatf("data line %0d beat %0d: %h want %h", o_y, o_beat, tri_data, want));
      if (sb !== wsb)
        fail($sformatf("sideband line %0d beat %0d: %h want %h", o_y, o_beat, sb, wsb));
    end
    o_beat++;
    if (o_beat == beats) begin
      for (int e = 0; e < m_n; e++) begin
        if (m_st[e][o_y]) m_occ--;
      end
      o_beat = 0;
      o_y++;
      if (o_y == m_h) begin
        m_open = 0;
        o_y = 0;
        o_rep_any = 0;
        o_sol_last_c = -1;
        frames_out++;
      end
    end
  endfunction

  // CLOCK LOOP
  always @(posedge clk) begin
    bit in_rst;
    in_rst = !rst_n;
    cyc++;
    if (in_rst) begin
      m_reset();
      if (tri_valid) fail("valid in reset");
    end else begin
      // Output events observed at this edge come before the input beat of the same edge.
      if (tri_valid && tri_sb[ANT_SB_SOL] && tri_sb[ANT_SB_LINE_LSB+:12] == m_h - 1 && o_sol_last_c < 0)
        o_sol_last_c = cyc;
      if (tri_valid && tri_ready) m_output(cyc);
      m_step(cyc, s_valid, s_data, s_user, s_last);
      if (m_open && o_beat == 0 && o_ready_c < 0 && m_line_resolved(o_y)) o_ready_c = cyc;
      // Events and frame start
      begin
        int want;
        want = exp_ev.exists(cyc) ? exp_ev[cyc] : 0;
        if (ev !== want[8:0]) fail($sformatf("events %b, expected %b", ev, want[8:0]));
        for (int i = 0; i < 9; i++) ev_count[i] += ev[i];
        exp_ev.delete(cyc);
        if (fs_valid !== exp_fs.exists(cyc)) fail("ing_fs_valid");
        else if (fs_valid && fs_parity !== exp_fs[cyc][0]) fail("ing_fs_parity");
        exp_fs.delete(cyc);
      end
    end
  end

  // LINE LENGTHS AT THE PORT
  // Lines of 1,024 beats or more that end with tlast, counted from the stimulus alone.
  bit port_active = 0;
  int port_exp = 0;
  int port_beats = 0;
  int port_long[$];

  always @(posedge clk) begin
    if (!rst_n) port_active <= 0;
    else if (s_valid) begin
      int beats;
      beats = (!port_active || s_user[0] || int'(s_user[2:1]) != port_exp) ? 1 : port_beats + 1;
      port_beats <= beats;
      port_exp <= int'(s_user[2:1]);
      port_active <= !s_last;
      if (s_last && beats >= 1024) port_long.push_back(beats);
    end
  end

  // DRIVE
  always @(negedge clk) begin
    int t;
    t = cyc + 1;  // edge that samples what is driven now
    s_valid <= st_v.exists(t) ? st_v[t] : 1'b0;
    s_data <= st_d.exists(t) ? st_d[t] : {$urandom, $urandom};
    s_user <= st_u.exists(t) ? st_u[t] : 4'($urandom);
    s_last <= st_l.exists(t) ? st_l[t] : 1'($urandom);
    tri_ready <= (t >= stall_from && t < stall_to) ? 1'b0 : ($urandom_range(
        0, 999
    ) < ready_p * 1000);
    rst_n <= !(t >= rst_from && t < rst_to);
    if (sched_n.exists(t)) cfg_n = sched_n[t];
  end

  task automatic run_until(int c);
    while (cyc < c) @(posedge clk);
  endtask

  task automatic drain();
    int limit = cyc + 20000;
    run_until(cursor + 10);
    while ((busy || tri_valid) && cyc < limit) @(posedge clk);
    repeat (20) @(posedge clk);
    if (busy) fail("frame still open after the drain");
  endtask

  // TESTS
  int order012[3] = '{0, 1, 2};
  int order021[3] = '{0, 2, 1};
  int order120[3] = '{1, 2, 0};
  int period = 40;
  int long_period = 2200;  // holds a line of 2,049 beats and two of 8
  int small_stagger[2] = '{STAGGER / 4, 3 * STAGGER / 8};
  int pool_full_seen;
  int blank3 = (2 * STAGGER + 8) * LTO + 200;

  // Event counts at the start of a scenario
  int ev_mark[9];

  task automatic mark_events();
    ev_mark = ev_count;
  endtask

  function automatic int events_since(int bit_index);
    return ev_count[bit_index] - ev_mark[bit_index];
  endfunction

  // The missing lanes released since the last call must be exactly those listed.
  task automatic expect_missing(int want[$]);
    string seen = "";
    foreach (missing_lanes[i]) seen = {seen, $sformatf(" %0d/%0d", missing_lanes[i] / 100,
                                                     missing_lanes[i] % 100)};
    if (missing_lanes != want) fail({"missing lanes (exposure/line):", seen});
    missing_lanes.delete();
  endtask

  task automatic start_at_cursor();
    if (cursor < cyc + 4) cursor = cyc + 4;
  endtask

  task automatic clean(int n, int s1, int s2, int order[3]);
    start_at_cursor();
    cfg_n = n;
    clear_plan();
    gen_frame(n, cfg_h, 8, s1, s2, period, order, (STAGGER * (n - 1) + 4) * cfg_lto + 200);
    drain();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m_reset();
    foreach (ev_count[i]) ev_count[i] = 0;
    rst_from = 0;
    rst_to   = 5;
    cursor   = 10;
    run_until(8);

    // Clean frames, one to three exposures
    $display("test: clean frames");
    mark_events();
    clean(1, 0, 0, order012);
    clean(2, 3, 3, order012);
    clean(2, STAGGER, STAGGER, order012);
    clean(3, 0, 0, order012);
    clean(3, (STAGGER + 4) / 4, 3 * STAGGER / 4, order021);
    clean(3, STAGGER, 2 * STAGGER, order012);
    clean(3, 2, 4, order120);
    ready_p = 0.6;
    clean(3, STAGGER / 2, STAGGER, order012);
    foreach (ev_count[i]) if (events_since(i) != 0) fail($sformatf("event %0d in clean frames", i));

    // Lost lines
    $display("test: lost lines");
    start_at_cursor();
    clear_plan();
    f_lost[0][5] = 1;
    gen_frame(3, cfg_h, 8, 4, 8, period, order012, blank3);
    clear_plan();
    f_lost[1][6] = 1;
    gen_frame(3, cfg_h, 8, 4, 8, period, order012, blank3);
    clear_plan();
    f_lost[1][4] = 1;
    f_lost[1][9] = 1;
    gen_frame(3, cfg_h, 8, STAGGER, 3 * STAGGER / 2, period, order012, blank3);
    clear_plan();
    f_lost[1][7] = 1;
    f_lost[1][8] = 1;
    gen_frame(2, cfg_h, 8, STAGGER, STAGGER, period, order012, blank3);
    drain();

    // Losses near the frame edges: exposure 0 loses the line of exposure 1's or 2's frame-start
    // period, and exposures 1 and 2 lose lines after exposure 0's last line.
    $display("test: losses at the frame edges");
    start_at_cursor();
    missing_lanes.delete();
    clear_plan();
    f_lost[0][4] = 1;
    gen_frame(3, cfg_h, 8, 4, 8, period, order012, blank3);
    drain();
    expect_missing('{4});
    start_at_cursor();
    clear_plan();
    f_lost[0][8] = 1;
    gen_frame(3, cfg_h, 8, 4, 8, period, order012, blank3);
    drain();
    expect_missing('{8});
    start_at_cursor();
    clear_plan();
    f_lost[1][cfg_h-2] = 1;
    f_lost[2][cfg_h-5] = 1;
    gen_frame(3, cfg_h, 8, 4, 8, period, order012, blank3);
    drain();
    expect_missing('{200 + cfg_h - 5, 100 + cfg_h - 2});

    // Late, short, long, flagged and unterminated lines
    $display("test: repaired lines");
    start_at_cursor();
    clear_plan();
    f_late[2][6] = 1;
    f_beats[0][2] = 5;
    f_beats[1][3] = 11;
    f_err[2][4] = 3;
    f_notlast[0][7] = 1;
    f_beats[1][9] = 1;
    f_notlast[1][10] = 1;
    f_beats[1][10] = 10;
    gen_frame(3, cfg_h, 8, 3, 6, period, order012, blank3);
    drain();

    // Lines of 1,024 beats and more, every one ended by tlast, with three exposures and with one.
    // With one exposure a line that loses its tlast runs into the next, which is then missing.
    $display("test: lines of 1,024 beats and more");
    cfg_lto = 3 * long_period / 2;
    for (int n = 3; n >= 1; n -= 2) begin
      int want[$];
      start_at_cursor();
      mark_events();
      port_long.delete();
      cfg_n = n;
      clear_plan();
      if (n == 3) begin
        f_beats[0][1] = 1023;
        f_beats[1][2] = 1024;
        f_beats[2][3] = 1025;
        f_beats[1][8] = 2049;
        want = '{1024, 1025, 2049};
      end else begin
        f_beats[0][1] = 1024;
        f_beats[0][4] = 1023;
        f_beats[0][7] = 2049;
        f_beats[0][10] = 1025;
        f_notlast[0][12] = 1;
        f_beats[0][12] = 1020;
        want = '{1024, 1025, 1028, 2049};
      end
      gen_frame(n, cfg_h, 8, 3, 6, long_period, order012, (2 * STAGGER + 4) * cfg_lto + 200);
      drain();
      port_long.sort();
      if (port_long != want) fail($sformatf("lines of 1,024 beats or more sent %p, planned %p",
                                            port_long, want));
      if (events_since(ANT_EV_LINE_TRUNC) != (n == 3 ? 4 : 5) || events_since(ANT_EV_LINE_PAD) != 0)
        fail($sformatf("%0d exposures: %0d LINE_TRUNC and %0d LINE_PAD for the long lines", n,
                       events_since(ANT_EV_LINE_TRUNC), events_since(ANT_EV_LINE_PAD)));
    end
    cfg_n = 3;
    cfg_lto = LTO;

    // Lost frame starts, disabled exposure, index 3, extra line, line outside a frame
    $display("test: port drops");
    start_at_cursor();
    clear_plan();
    f_nosof[1] = 1;
    gen_frame(3, cfg_h, 8, 2, 4, period, order012, blank3);
    clear_plan();
    f_nosof[2] = 1;
    f_extra0   = 1;
    gen_frame(3, cfg_h, 8, 2, 4, period, order012, blank3);
    sched_n[cursor] = 2;
    clear_plan();
    put_line(3, 0, 8, 1, -1);
    put_line(1, 0, 8, 1, -1);
    gen_frame(3, cfg_h, 8, 2, 4, period, order012, blank3);
    put_line(3, 0, 8, 1, -1);
    sched_n[cursor] = 3;
    drain();
    start_at_cursor();
    mark_events();
    clear_plan();
    gen_frame(3, cfg_h, 8, STAGGER + 4, 2 * STAGGER + 8, period, order012,
              (2 * STAGGER + 8) * cfg_lto + 200);
    drain();
    // Exposure 2's frame start comes after the frame has closed, so only exposure 1's is rejected.
    if (events_since(ANT_EV_SOF_REJECT) != 1)
      fail($sformatf(
           "%0d frame starts rejected past the windows, 1 due", events_since(ANT_EV_SOF_REJECT)));

    // Exposure count changes between frames, with the sensor running on
    $display("test: exposure count changes");
    start_at_cursor();
    sched_n[cursor-2] = 2;
    clear_plan();
    gen_frame(2, cfg_h, 8, 4, 8, period, order012, blank3);
    sched_n[cursor-2] = 3;
    clear_plan();
    gen_frame(2, cfg_h, 8, 4, 8, period, order012, blank3);
    clear_plan();
    gen_frame(3, cfg_h, 8, 4, 8, period, order012, blank3);
    sched_n[cursor-2] = 2;
    clear_plan();
    gen_frame(3, cfg_h, 8, 4, 8, period, order012, blank3);
    sched_n[cursor] = 3;
    drain();

    // A renumbered line dropped at the port. Exposure 2, at staggers 2 and 5, loses lines H-3 and
    // H-2 and sends line H-1 on time. That line takes index H-3, which its backstop has already
    // declared missing, so it is dropped at the port. The next period boundary renumbers it to H-1
    // and declares H-1 missing with it, one period before H-1's own backstop. The frame closes at
    // once, so the next frame, which starts in that period, opens.
    $display("test: renumbered line dropped at the port");
    start_at_cursor();
    mark_events();
    missing_lanes.delete();
    begin
      real ready_was = ready_p;
      ready_p = 1.0;
      clear_plan();
      f_lost[2][cfg_h-3] = 1;
      f_lost[2][cfg_h-2] = 1;
      f_stop = cfg_h + 5 + 1;  // up to the period of the renumbering, which has no line
      gen_frame(3, cfg_h, 8, 2, 5, period, order012, 3 * period / 4);
      clear_plan();
      gen_frame(3, cfg_h, 8, 2, 5, period, order012, blank3);
      drain();
      expect_missing('{200 + cfg_h - 3, 200 + cfg_h - 2, 200 + cfg_h - 1});
      if (events_since(ANT_EV_LINE_DROP) != 1)
        fail($sformatf("%0d line drops, expected the renumbered line's 1",
                       events_since(ANT_EV_LINE_DROP)));
      if (events_since(ANT_EV_FRAME_DROP) != 0)
        fail("the frame that starts after the renumbering was dropped");
      ready_p = ready_was;
    end

    // Runt frames and a frame start while lines are owed
    $display("test: runt frames");
    start_at_cursor();
    for (int i = 0; i < 4; i++) begin
      clear_plan();
      f_stop = 3 + i;
      gen_frame(3, cfg_h, 8, 2, 4, period, order012, 0);
    end
    clear_plan();
    gen_frame(3, cfg_h, 8, 2, 4, period, order012, blank3);
    drain();

    // Frame timeout
    $display("test: frame timeout");
    start_at_cursor();
    cfg_fto = 300;
    clear_plan();
    f_stop = 6;
    gen_frame(3, cfg_h, 8, 2, 4, period, order012, 1000);
    clear_plan();
    gen_frame(3, cfg_h, 8, 2, 4, period, order012, blank3);
    drain();

    // Output held off long past the frame timeout once every line has arrived, or once the lost
    // last line of exposure 2 is declared missing
    $display("test: output held after the last line");
    start_at_cursor();
    mark_events();
    ready_p = 1.0;
    for (int i = 0; i < 2; i++) begin
      clear_plan();
      if (i == 1) f_lost[2][cfg_h-1] = 1;
      stall_from = cursor + period * cfg_h;
      stall_to = stall_from + 10 * cfg_fto;
      gen_frame(3, cfg_h, 8, 2, 4, period, order012, 12 * cfg_fto);
      drain();
    end
    if (events_since(ANT_EV_FRAME_TIMEOUT) != 0)
      fail($sformatf("%0d frame timeouts with only the output held off",
                     events_since(ANT_EV_FRAME_TIMEOUT)));
    ready_p = 0.6;
    cfg_fto = 5000;

    // Pool full under a stalled output
    $display("test: pool full");
    start_at_cursor();
    mark_events();
    ready_p = 1.0;
    cfg_h = 3 * STAGGER;
    stall_from = cursor + period * (2 * STAGGER + 2);
    stall_to = stall_from + 700;
    clear_plan();
    gen_frame(3, cfg_h, 8, STAGGER, 2 * STAGGER, period, order012,
              (2 * STAGGER + 4) * cfg_lto + 200);
    drain();
    if (events_since(ANT_EV_POOL_FULL) == 0) fail("the pool never filled at the maximum stagger");
    cfg_h   = 16;
    ready_p = 0.8;

    // Lost frame start or stopped exposure at a small stagger
    // The exposure is given up as soon as the stagger seen allows, so the pool never fills.
    $display("test: small stagger, nothing to wait for");
    start_at_cursor();
    pool_full_seen = ev_count[ANT_EV_POOL_FULL];
    cfg_w = 128;
    cfg_h = 32;
    cfg_lto = 150;
    foreach (small_stagger[i]) begin
      clear_plan();
      f_nosof[2] = 1;
      gen_frame(3, cfg_h, 32, small_stagger[i], 2 * small_stagger[i], 100, order012,
                (2 * STAGGER + 4) * cfg_lto + 200);
    end
    drain();
    start_at_cursor();
    cfg_w   = 32;
    cfg_h   = 64;
    cfg_lto = LTO;
    clear_plan();
    f_stop_exp[2] = 8;
    gen_frame(3, cfg_h, 8, 2, 4, period, order012, (2 * STAGGER + 4) * cfg_lto + 200);
    clear_plan();
    f_stop_exp[1] = 20;
    f_stop_exp[2] = 12;
    gen_frame(3, cfg_h, 8, 3, 6, period, order012, (2 * STAGGER + 4) * cfg_lto + 200);
    clear_plan();
    f_nosof[2] = 1;
    gen_frame(3, cfg_h, 8, 1, 2, period, order012, (2 * STAGGER + 4) * cfg_lto + 200);
    drain();
    if (ev_count[ANT_EV_POOL_FULL] != pool_full_seen)
      fail($sformatf(
           "%0d pool drops at a small stagger", ev_count[ANT_EV_POOL_FULL] - pool_full_seen));
    cfg_h = 16;

    // Reset in mid-frame with the sensor running on
    $display("test: reset in mid-frame");
    start_at_cursor();
    clear_plan();
    rst_from = cursor + period * 7 + 3;
    rst_to   = rst_from + 4;
    gen_frame(3, cfg_h, 8, 2, 4, period, order012, 200);
    clear_plan();
    gen_frame(3, cfg_h, 8, 2, 4, period, order012, blank3);
    drain();

    $display("checked beats %0d, frames %0d, events %p", checks, frames_out, ev_count);
    $display("longest wait of a line 0 for its release %0d cycles", first_wait_max);
    if (checks < 1000 || frames_out < 20) fail("too little checked");
    if (ev_count[ANT_EV_LINE_MISSING] == 0 || ev_count[ANT_EV_POOL_FULL] == 0
        || ev_count[ANT_EV_FRAME_DROP] == 0 || ev_count[ANT_EV_FRAME_TIMEOUT] == 0
        || ev_count[ANT_EV_SOF_REJECT] == 0 || ev_count[ANT_EV_LINE_PAD] == 0
        || ev_count[ANT_EV_LINE_TRUNC] == 0 || ev_count[ANT_EV_LINE_FLAG] == 0
        || ev_count[ANT_EV_LINE_DROP] == 0)
      fail("an event was never exercised");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
