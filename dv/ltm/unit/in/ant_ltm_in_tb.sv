// Unit testbench for ant_ltm_in with its own model of the frame handling and repair rules.
module ant_ltm_in_tb;

  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"

  localparam int MaxBeats = LTM_MAX_BEATS;

  // DUT
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;
  logic                      s_valid = 1'b0;
  logic                      s_ready;
  logic [    LTM_BEAT_W-1:0] s_data = '0;
  logic [LTM_TUSER_IN_W-1:0] s_user = '0;
  logic                      s_last = 1'b0;
  logic [     LTM_CFG_W-1:0] cfg;
  logic                      cfg_en = 1'b1;
  logic                      credit = 1'b1;
  logic                      out_valid;
  logic [      LTM_SB_W-1:0] out_sb;
  logic [    LTM_BEAT_W-1:0] out_top;
  logic [    LTM_BEAT_W-1:0] out_bot;
  logic                      open_pulse;
  logic                      open_par;
  logic                      frame_open;
  logic                      extra;
  logic [      LTM_EV_N-1:0] ev;

  ant_ltm_in dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_valid),
      .s_axis_tready    (s_ready),
      .s_axis_tdata     (s_data),
      .s_axis_tuser     (s_user),
      .s_axis_tlast     (s_last),
      .ltm_csr_cfg_next (cfg),
      .ltm_csr_en_next  (cfg_en),
      .ltm_map_credit   (credit),
      .ltm_in_valid     (out_valid),
      .ltm_in_sb        (out_sb),
      .ltm_in_pix_top   (out_top),
      .ltm_in_pix_bot   (out_bot),
      .ltm_in_open      (open_pulse),
      .ltm_in_open_par  (open_par),
      .ltm_in_frame_open(frame_open),
      .ltm_in_extra     (extra),
      .ltm_in_ev        (ev)
  );

  always #5 clk = ~clk;

  // CONFIGURATION
  int cfg_w = 256, cfg_h = 64, cfg_fto = 0;

  always_comb begin
    cfg = '0;
    cfg[LTM_CFG_W_LSB+:12] = cfg_w[11:0];
    cfg[LTM_CFG_H_LSB+:12] = cfg_h[11:0];
    cfg[LTM_CFG_FTO_LSB+:24] = cfg_fto[23:0];
    // Fields the unit ignores carry noise.
    cfg[LTM_CFG_CR_LSB+:9] = 9'h1A5;
    cfg[LTM_CFG_CURVE_BANK] = 1'b1;
  end

  // STIMULUS QUEUE
  typedef struct {
    logic [LTM_BEAT_W-1:0] data;
    logic [7:0] user;
    bit last;
    int gap;  // idle cycles before the beat is offered
    bit set_cfg;  // commit the set below when the beat is first offered
    int w;
    int h;
    int fto;
    bit en;
  } beat_t;

  // Frame settings of the frames pushed next.
  int next_w = 256, next_h = 64, next_fto = 0;
  bit next_en = 1'b1;

  beat_t stim[$];
  int gap_left = 0;
  bit offering = 1'b0;

  // CREDIT PATTERN
  int credit_pct = 100;  // chance of a credit per cycle
  int stall_len = 0;  // cycles of a forced stall still to come
  int stall_pct_per_k = 0;  // chance per 1000 cycles of a long stall
  int stall_max = 0;
  bit credit_hold = 1'b0;  // no credit while set

  // MODEL STATE
  typedef enum int {
    M_NONE,
    M_OPEN,
    M_COMPLETE
  } mstate_t;

  typedef struct {
    logic [LTM_SB_W-1:0] sb;
    logic [LTM_BEAT_W-1:0] top;
    logic [LTM_BEAT_W-1:0] bot;
  } out_t;

  mstate_t m_state = M_NONE;
  int m_beats, m_height, m_fto;
  bit m_par, m_next_par;
  int m_line, m_beat, m_filled;
  bit m_drop;
  bit m_fault;
  int m_idle;
  logic [LTM_BEAT_W-1:0] m_cur[MaxBeats];
  logic [LTM_BEAT_W-1:0] m_even[MaxBeats];
  bit m_cur_rep, m_even_rep;
  logic [6:0] m_cur_carry, m_even_carry;
  out_t expq[$];
  int m_ev_cnt[LTM_EV_N];
  int d_ev_cnt[LTM_EV_N];
  int m_opens, d_opens;
  int errors = 0;
  int checked = 0;
  int cycle = 0;
  int live = 0;
  int stuck_ready = 0;  // offered beats not taken while the test expects full rate
  bit expect_full_rate = 1'b0;
  int stall_run = 0;  // credit-free cycles of the open frame in a row
  int long_stalls = 0;  // stalls of an open frame longer than its timeout
  int excess_held = 0;  // cycles with an excess beat of a long line offered and not taken
  int excess_no_room = 0;  // such cycles, taken or not, while an odd line would wait for room

  function automatic logic [LTM_SB_W-1:0] make_sb(bit sof, bit eof, bit sol, bit eol, bit kind,
                                                   bit par, bit rep, bit fault, int line, int beat,
                                                   logic [6:0] carry);
    logic [LTM_SB_W-1:0] sb = '0;
    sb[LTM_SB_SOF] = sof;
    sb[LTM_SB_EOF] = eof;
    sb[LTM_SB_SOL] = sol;
    sb[LTM_SB_EOL] = eol;
    sb[LTM_SB_KIND] = kind;
    sb[LTM_SB_PAR] = par;
    sb[LTM_SB_REP] = rep;
    sb[LTM_SB_FAULT] = fault;
    sb[LTM_SB_LINE_LSB+:LTM_Y_W] = line[LTM_Y_W-1:0];
    sb[LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W] = beat[LTM_BEAT_IDX_W-1:0];
    sb[LTM_SB_CARRY_LSB+:LTM_CARRY_W] = carry;
    return sb;
  endfunction

  // Beat j of the line in progress; an odd line releases its pair beat at once.
  task automatic m_put(logic [LTM_BEAT_W-1:0] data);
    int j = m_filled;
    m_cur[j] = data;
    m_filled++;
    if (m_line % 2 == 1) begin
      out_t o;
      o.sb = make_sb(m_line == 1 && j == 0, 0, j == 0, j == m_beats - 1, LTM_KIND_PAIR[0], m_par,
                     m_even_rep, 0, m_line - 1, j, m_even_carry);
      o.top = m_even[j];
      o.bot = data;
      expq.push_back(o);
    end
  endtask

  // A finished line, padded with zero beats: an even line waits, an odd line is read out.
  task automatic m_end_line();
    while (m_filled < m_beats) m_put('0);
    m_fault = m_fault || m_cur_rep;
    if (m_line % 2 == 0) begin
      for (int j = 0; j < m_beats; j++) m_even[j] = m_cur[j];
      m_even_rep   = m_cur_rep;
      m_even_carry = m_cur_carry;
    end else begin
      for (int j = 0; j < m_beats; j++) begin
        out_t o;
        bit last_beat = (j == m_beats - 1) && (m_line == m_height - 1);
        o.sb = make_sb(0, last_beat, j == 0, j == m_beats - 1, LTM_KIND_ODD[0], m_par, m_cur_rep,
                       last_beat && m_fault, m_line, j, m_cur_carry);
        o.top = m_cur[j];
        o.bot = '0;
        expq.push_back(o);
      end
    end
    m_line++;
    m_beat = 0;
    m_filled = 0;
    m_cur_rep = 0;
    m_cur_carry = '0;
    if (m_line == m_height) m_state = M_COMPLETE;
  endtask

  // Rest of the line in progress, then every owed line, all zero and repaired.
  task automatic m_close(bit timeout);
    while (m_state == M_OPEN) begin
      m_cur_rep = 1;
      m_end_line();
    end
    m_drop = 0;
    if (timeout) m_state = M_NONE;
  endtask

  task automatic m_open();
    m_state = M_OPEN;
    m_beats = cfg_w / 4;
    m_height = cfg_h;
    m_fto = cfg_fto;
    m_par = m_next_par;
    m_next_par = !m_next_par;
    m_line = 0;
    m_beat = 0;
    m_drop = 0;
    m_fault = 0;
    m_cur_rep = 0;
    m_cur_carry = '0;
    m_filled = 0;
    m_opens++;
  endtask

  task automatic m_accept(logic [LTM_BEAT_W-1:0] data, logic [7:0] user, bit last);
    m_idle = 0;
    if (m_state == M_OPEN && user[0]) begin
      m_ev_cnt[LTM_EV_CUT_FRAME]++;
      m_close(0);
    end
    if (m_state != M_OPEN) begin
      if (user[0] && cfg_en) begin
        m_open();
      end else begin
        if (m_state == M_COMPLETE) m_ev_cnt[LTM_EV_EXTRA_BEAT]++;
        else m_ev_cnt[LTM_EV_OUTSIDE_BEAT]++;
        return;
      end
    end else if (m_drop) begin
      if (last) m_drop = 0;
      return;
    end
    if (m_beat == 0) m_cur_carry = user[7:1];
    m_put(data);
    if (m_beat == m_beats - 1) begin
      if (!last) begin
        m_ev_cnt[LTM_EV_LONG_LINE]++;
        m_cur_rep = 1;
        m_drop = (m_line != m_height - 1);
      end
      m_end_line();
    end else if (last) begin
      m_ev_cnt[LTM_EV_SHORT_LINE]++;
      m_cur_rep = 1;
      m_end_line();
    end else begin
      m_beat++;
    end
  endtask

  task automatic m_reset();
    m_state = M_NONE;
    m_next_par = 0;
    m_idle = 0;
    m_drop = 0;
    expq.delete();
  endtask

  // CYCLE MODEL AND SCOREBOARD
  // Signals are sampled before the edge, so the model sees the cycle that ends here.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      live = 0;
      m_reset();
      if (s_ready) begin
        $display("ERROR cycle %0d: s_axis_tready high in reset", cycle);
        errors++;
      end
    end else begin
      bit excess_offered;

      live++;
      if (live == 1 && s_ready) begin
        $display("ERROR cycle %0d: s_axis_tready high in the first cycle after reset", cycle);
        errors++;
      end

      // A dropped beat enters nothing, so it is taken whatever the room of the odd line next.
      excess_offered = m_state == M_OPEN && m_drop && s_valid && !s_user[0]
          && !(m_fto != 0 && m_idle == m_fto);
      if (excess_offered && !dut.ltm_in_room) excess_no_room++;
      if (excess_offered && !s_ready) begin
        if (excess_held < 20)
          $display("ERROR cycle %0d: excess beat of a long line not taken, line %0d", cycle,
                   m_line - 1);
        excess_held++;
        errors++;
      end

      // Frame timeout, then a cut: the driver holds a frame start until it is taken, so the
      // first cycle that offers it to an open frame starts the cut.
      if (m_state == M_OPEN && m_fto != 0 && m_idle == m_fto) begin
        if (s_ready) begin
          $display("ERROR cycle %0d: timeout cycle with s_axis_tready high", cycle);
          errors++;
        end
        m_ev_cnt[LTM_EV_TIMEOUT]++;
        m_close(1);
        m_idle = 0;
      end else if (m_state == M_OPEN && s_valid && s_user[0]) begin
        if (s_ready) begin
          $display("ERROR cycle %0d: frame start taken by an open frame", cycle);
          errors++;
        end
        m_ev_cnt[LTM_EV_CUT_FRAME]++;
        m_close(0);
      end else if (s_valid && s_ready) begin
        m_accept(s_data, s_user, s_last);
      end else if (m_state == M_OPEN && s_ready && !s_valid) begin
        m_idle++;
      end

      if (expect_full_rate && s_valid && !s_ready) stuck_ready++;
      if (m_state == M_OPEN && !credit) stall_run++;
      else stall_run = 0;
      if (m_fto != 0 && stall_run == m_fto + 1) long_stalls++;
      if (open_pulse !== (s_valid && s_ready && s_user[0] && cfg_en)) begin
        $display("ERROR cycle %0d: ltm_in_open %b", cycle, open_pulse);
        errors++;
      end

      // Output beats
      if (out_valid) begin
        if (!credit) begin
          $display("ERROR cycle %0d: beat without credit", cycle);
          errors++;
        end
        if (expq.size() == 0) begin
          $display("ERROR cycle %0d: unexpected beat sb %h", cycle, out_sb);
          errors++;
        end else begin
          out_t o;
          o = expq.pop_front();
          checked++;
          if (o.sb !== out_sb || o.top !== out_top || o.bot !== out_bot) begin
            if (errors < 20)
              $display(
                  "ERROR cycle %0d: beat mismatch sb %h exp %h, line %0d beat %0d kind %0d",
                  cycle,
                  out_sb,
                  o.sb,
                  o.sb[LTM_SB_LINE_LSB+:LTM_Y_W],
                  o.sb[LTM_SB_BEAT_LSB+:LTM_BEAT_IDX_W],
                  o.sb[LTM_SB_KIND]
              );
            errors++;
          end
        end
      end

      for (int i = 0; i < LTM_EV_N; i++) if (ev[i]) d_ev_cnt[i]++;
      if (open_pulse) begin
        d_opens++;
        if (open_par !== m_par) begin
          $display("ERROR cycle %0d: frame parity %b, model %b", cycle, open_par, m_par);
          errors++;
        end
      end
      if (extra !== ev[LTM_EV_EXTRA_BEAT]) begin
        $display("ERROR cycle %0d: ltm_in_extra differs from the event", cycle);
        errors++;
      end
    end
  end

  // DRIVER
  // A beat stays offered, payload included, until it is taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      s_valid <= 1'b0;
      offering = 1'b0;
    end else begin
      if (offering && s_valid && s_ready) begin
        offering = 1'b0;
        void'(stim.pop_front());
      end
      if (!offering && stim.size() != 0) begin
        if (gap_left > 0) begin
          gap_left--;
        end else if (stim[0].gap > 0) begin
          gap_left = stim[0].gap - 1;
          stim[0].gap = 0;
        end
        if (gap_left == 0 && stim[0].gap == 0) begin
          offering = 1'b1;
          if (stim[0].set_cfg) begin
            cfg_w   <= stim[0].w;
            cfg_h   <= stim[0].h;
            cfg_fto <= stim[0].fto;
            cfg_en  <= stim[0].en;
          end
        end
      end
      s_valid <= offering;
      if (offering) begin
        s_data <= stim[0].data;
        s_user <= stim[0].user;
        s_last <= stim[0].last;
      end else begin
        // Payload of an idle cycle is noise, frame starts included.
        s_data <= {$urandom, $urandom, $urandom};
        s_user <= 8'($urandom);
        s_last <= 1'($urandom);
      end
    end
  end

  always @(posedge clk) begin
    if (credit_hold) begin
      credit <= 1'b0;
    end else if (stall_len > 0) begin
      stall_len--;
      credit <= 1'b0;
    end else if (stall_pct_per_k != 0 && $urandom_range(999) < stall_pct_per_k) begin
      stall_len = $urandom_range(stall_max);
      credit <= 1'b0;
    end else begin
      credit <= ($urandom_range(99) < credit_pct);
    end
  end

  // STREAM BUILDERS
  function automatic logic [LTM_BEAT_W-1:0] pixels();
    return {$urandom, $urandom, $urandom};
  endfunction

  // One line of n beats; the last carries TLAST unless no_last.
  task automatic push_line(int n, bit first, bit no_last, int gap_pct, int gap_max);
    logic [6:0] carry = 7'($urandom);
    for (int j = 0; j < n; j++) begin
      beat_t b;
      b.data = pixels();
      b.user = {carry, 1'b0};
      if (j != 0) b.user[7:1] = 7'($urandom);
      b.user[0] = first && j == 0;
      b.last = (j == n - 1) && !no_last;
      b.gap = ($urandom_range(99) < gap_pct) ? $urandom_range(gap_max) : 0;
      b.set_cfg = b.user[0];
      b.w = next_w;
      b.h = next_h;
      b.fto = next_fto;
      b.en = next_en;
      stim.push_back(b);
    end
  endtask

  task automatic push_clean_frame(int w, int h, int gap_pct, int gap_max);
    for (int y = 0; y < h; y++) push_line(w / 4, y == 0, 0, gap_pct, gap_max);
  endtask

  // A frame with random faults of every kind in the repair table.
  task automatic push_faulty_frame(int w, int h, int fault_pct, int gap_pct, int gap_max,
                                   int fto);
    int b = w / 4;
    int lines = h;
    int kind = $urandom_range(9);
    if ($urandom_range(99) < fault_pct) begin
      if (kind < 3) lines = $urandom_range(h - 1);  // cut or timeout later
      else if (kind < 5) lines = h + $urandom_range(2);  // extra lines
    end
    for (int y = 0; y < lines; y++) begin
      int n = b;
      bit no_last = 0;
      if ($urandom_range(99) < fault_pct / 2) begin
        case ($urandom_range(3))
          0: n = $urandom_range(1, b - 1);
          1: n = b + $urandom_range(1, 5);
          2: no_last = 1;
          default: n = b;
        endcase
      end
      push_line(n, y == 0, no_last, gap_pct, gap_max);
    end
    if (lines < h && kind == 1 && fto != 0) begin
      // A partial line, then silence longer than the timeout.
      push_line($urandom_range(1, b - 1), 0, 1, gap_pct, gap_max);
      begin
        beat_t s = '{default: 0};
        s.data = pixels();
        s.user = 8'h00;
        s.last = 1'b0;
        s.gap = fto + 10 + $urandom_range(20);
        stim.push_back(s);  // lands outside the frame
      end
    end
  endtask

  task automatic wait_drain(int limit);
    int t = 0;
    while ((stim.size() != 0 || expq.size() != 0) && t < limit) begin
      @(posedge clk);
      t++;
    end
    repeat (20) @(posedge clk);
    if (stim.size() != 0 || expq.size() != 0) begin
      $display("ERROR: not drained after %0d cycles, %0d beats to send, %0d expected", limit,
               stim.size(), expq.size());
      errors++;
    end
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // TESTS
  string test;
  int seed;

  task automatic random_sizes_small(output int w, output int h);
    w = 16 * $urandom_range(1, 4);
    h = 2 * $urandom_range(1, 4);
  endtask

  task automatic random_sizes_legal(output int w, output int h);
    w = 16 * $urandom_range(16, 24);
    h = 64;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      // Back-to-back lines and frames at full width: the input never waits.
      "full_rate": begin
        next_w = 3840;
        next_h = 64;
        next_fto = 5000;
        repeat (3) @(posedge clk);
        expect_full_rate = 1'b1;
        repeat (3) push_clean_frame(3840, 64, 0, 0);
        wait_drain(1000000);
        expect_full_rate = 1'b0;
      end

      // Every legal width, back-to-back frames in rising order, each at full rate.
      "all_widths": begin
        next_h = 64;
        next_fto = 0;
        repeat (3) @(posedge clk);
        expect_full_rate = 1'b1;
        for (int w = LTM_MIN_WIDTH; w <= LTM_MAX_WIDTH; w += 16) begin
          while (stim.size() > 4096) @(posedge clk);
          next_w = w;
          push_clean_frame(w, 64, 0, 0);
        end
        wait_drain(2000000);
        expect_full_rate = 1'b0;
      end

      // Random faults at small sizes, random gaps and credit stalls, changing geometry.
      "faults_small", "faults_legal": begin
        int frames;
        frames = (test == "faults_small") ? 300 : 12;
        credit_pct = 70;
        stall_pct_per_k = 5;
        stall_max = 300;
        for (int f = 0; f < frames; f++) begin
          int w, h;
          if (test == "faults_small") random_sizes_small(w, h);
          else random_sizes_legal(w, h);
          while (stim.size() > 64) @(posedge clk);
          next_w = w;
          next_h = h;
          next_fto = ($urandom_range(3) == 0) ? 0 : $urandom_range(40, 200);
          next_en = ($urandom_range(19) != 0);
          push_faulty_frame(w, h, 40, 20, 12, next_fto);
          if ($urandom_range(9) == 0) begin
            beat_t s;
            s = '{default: 0};
            s.data = pixels();
            s.user = 8'($urandom) & 8'hFE;
            s.last = 1'($urandom);
            s.gap = $urandom_range(50);
            stim.push_back(s);
          end
        end
        next_en = 1'b1;
        push_clean_frame(64, 2, 0, 0);
        push_clean_frame(64, 2, 0, 0);
        wait_drain(4000000);
      end

      // Output stalls longer than the timeout never close a frame.
      "long_stall": begin
        next_w = 256;
        next_h = 64;
        next_fto = 100;
        credit_pct = 100;
        stall_pct_per_k = 2;
        stall_max = 2000;
        repeat (4) push_clean_frame(256, 64, 10, 30);
        wait_drain(4000000);
      end

      // A long even line while the odd line after it has no room: the readout of the odd line
      // before it holds the buffer, because the credit is withheld from the end of that line.
      "long_line_no_room": begin
        int excess_total = 0;

        next_w   = 64;
        next_h   = 8;
        next_fto = 0;
        for (int f = 0; f < 6; f++) begin
          int excess = $urandom_range(1, 24);
          int even_line = 2 * $urandom_range(1, 3);
          int wait_limit = 40 * (excess + 16);

          excess_total += excess;
          for (int y = 0; y < 8; y++) begin
            push_line((y == even_line) ? 16 + excess : 16, y == 0, 0, 0, 0);
          end
          wait (m_state == M_OPEN && m_line == even_line);
          credit_hold = 1'b1;
          for (int t = 0; t < wait_limit && !(m_line > even_line && !m_drop); t++) @(posedge clk);
          credit_hold = 1'b0;
          wait_drain(20000);
        end
        $display("%0d excess beats pushed, %0d cycles with one offered and no room", excess_total,
                 excess_no_room);
        if (excess_no_room < excess_total) begin
          $display("ERROR: excess beats offered while the odd line had room");
          errors++;
        end
        if (d_ev_cnt[LTM_EV_LONG_LINE] != 6) begin
          $display("ERROR: %0d long lines, 6 pushed", d_ev_cnt[LTM_EV_LONG_LINE]);
          errors++;
        end
      end

      // Reset in mid-traffic, then clean and faulty frames.
      "reset": begin
        credit_pct = 80;
        for (int r = 0; r < 6; r++) begin
          int w, h;
          random_sizes_small(w, h);
          next_w = w;
          next_h = h;
          next_fto = 60;
          push_faulty_frame(w, h, 30, 10, 5, 60);
          push_clean_frame(w, h, 10, 5);
          repeat ($urandom_range(10, 200)) @(posedge clk);
          do_reset($urandom_range(1, 4));
          stim.delete();
          gap_left = 0;
          push_clean_frame(w, h, 10, 5);
          push_faulty_frame(w, h, 30, 10, 5, 60);
          push_clean_frame(w, h, 0, 0);
          wait_drain(200000);
        end
      end

      default: begin
        $display("ERROR: unknown test %s", test);
        errors++;
      end
    endcase

    for (int i = 1; i < LTM_EV_N; i++) begin
      if (i == LTM_EV_GRID_DROP) continue;
      if (m_ev_cnt[i] != d_ev_cnt[i] && test != "reset") begin
        $display("ERROR: event %0d counted %0d, model %0d", i, d_ev_cnt[i], m_ev_cnt[i]);
        errors++;
      end
    end
    if (d_ev_cnt[LTM_EV_FRAME_DONE] != 0 || d_ev_cnt[LTM_EV_GRID_DROP] != 0) begin
      $display("ERROR: events raised that belong to other units");
      errors++;
    end
    if (m_opens != d_opens && test != "reset") begin
      $display("ERROR: %0d frames opened, model %0d", d_opens, m_opens);
      errors++;
    end
    if (stuck_ready != 0) begin
      $display("ERROR: s_axis_tready low on %0d offered beats at full rate", stuck_ready);
      errors++;
    end
    if (test == "long_stall" && (long_stalls == 0 || d_ev_cnt[LTM_EV_TIMEOUT] != 0)) begin
      $display("ERROR: %0d stalls past the timeout, %0d timeouts", long_stalls,
               d_ev_cnt[LTM_EV_TIMEOUT]);
      errors++;
    end
    if (checked == 0) begin
      $display("ERROR: no beat checked");
      errors++;
    end
    if (excess_held != 0) $display("%0d cycles with an excess beat held", excess_held);
    $display("%s: %0d beats checked, %0d frames, events short %0d long %0d cut %0d timeout %0d extra %0d outside %0d",
             test, checked, d_opens, d_ev_cnt[1], d_ev_cnt[2], d_ev_cnt[3], d_ev_cnt[4],
             d_ev_cnt[5], d_ev_cnt[6]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
