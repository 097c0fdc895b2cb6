// FRAME SETTINGS AS A TEST WRITES THEM
class ant_ltm_setup;
  bit en = 1;
  bit local_mode = 1;
  int cfa = 0;
  int s_sel = 1;
  int bw_sel = 2;
  int curve_bank = 0;
  int width = 256;
  int height = 64;
  int fto = 'h100000;
  int cr = 54;
  int cg = 183;
  int cb = 19;
  int lfloor = 0;
  int k = 64;
  int rate = 128;

  function ant_ltm_setup copy();
    ant_ltm_setup c = new this;
    return c;
  endfunction

  function bit [31:0] ctrl();
    bit [31:0] v = '0;
    v[LTM_CTRL_EN] = en;
    v[LTM_CTRL_LOCAL] = local_mode;
    v[LTM_CTRL_CFA_LSB+:2] = 2'(cfa);
    v[LTM_CTRL_S_LSB+:2] = 2'(s_sel);
    v[LTM_CTRL_BW_LSB+:2] = 2'(bw_sel);
    v[LTM_CTRL_CURVE_BANK] = 1'(curve_bank);
    return v;
  endfunction

  function string show();
    return $sformatf("%0dx%0d S=%0d %s cfa=%0d bw=%0d bank=%0d lfloor=%0d k=%0d r=%0d fto=%0d",
                     width, height, 32 << s_sel, local_mode ? "local" : "global", cfa, bw_sel,
                     curve_bank, lfloor, k, rate, fto);
  endfunction
endclass

// ENVIRONMENT
// One monitor process samples every port at each edge, feeds the model exactly what the block
// takes, compares every output beat and APB answer, checks s_axis_tready against the cases in
// which it may be low, and runs the watchdogs.
class ant_ltm_env;
  virtual ant_ltm_sys_if sys;
  virtual ant_ltm_in_if in_vif;
  virtual ant_ltm_out_if out_vif;
  virtual ant_ltm_apb_if apb_vif;
  longint unsigned seed;
  string test_name;
  ant_ltm_rng rng;

  ant_ltm_model model;
  ant_ltm_stream stream;
  ant_ltm_sink sink;
  ant_ltm_apb apb;

  // Scoreboard
  int received[int];  // beats received by frame number
  int mismatches[int];  // beats that differ from the model, by frame number
  int global_like;  // of those, beats equal to the model's beat with B = L
  int frames_checked;
  longint beats_checked;
  longint beats_lost_in_reset;
  int first_live_frame;  // first frame opened since the last reset
  bit check_rising;  // every output line must be non-decreasing from left to right
  int rising_prev;
  longint rising_pixels;

  // Reset and watchdogs
  int since_release;
  int reset_edges;  // edges seen in reset since power-on or the last assertion
  int resets;
  bit quiet;  // no stream activity, so timed registers are compared
  longint out_wait;  // ready cycles with a beat expected and none offered
  longint in_wait;  // cycles with a beat offered, the sink ready and the input not ready
  longint apb_wait;  // access cycles without pready
  bit repairing;  // generated beats may still be due
  longint ready_low_odd;  // cycles with s_axis_tready low while an odd line is due
  longint ready_low_repair;  // ... while generated beats may be due
  longint ready_low_start;  // ... with a frame start offered to an open frame
  longint ready_low_unlisted;  // ... in no listed case
  bit ready_unlisted_prev;
  longint progress_limit = 20000;
  longint max_cycles = 3000000;
  bit finished;
  bit prev_out_hold;
  bit [47:0] prev_out_data;
  bit [8:0] prev_out_user;
  bit prev_out_last;

  function new(virtual ant_ltm_sys_if s, virtual ant_ltm_in_if i, virtual ant_ltm_out_if o,
               virtual ant_ltm_apb_if p, longint unsigned seed_value, string name);
    sys = s;
    in_vif = i;
    out_vif = o;
    apb_vif = p;
    seed = seed_value;
    test_name = name;
    rng = new(seed, 1);
    model = new;
    stream = new(in_vif, sys, ant_ltm_rng::make(seed, 2));
    sink = new(out_vif, sys, ant_ltm_rng::make(seed, 3));
    apb = new(apb_vif);
    void'($value$plusargs("PROGRESS_LIMIT=%d", progress_limit));
    void'($value$plusargs("MAX_SHOWN=%d", ant_ltm_log::max_shown));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
  endfunction

  function longint now();
    return longint'(sys.cycle);
  endfunction

  task start();
    apb.idle();
    fork
      stream.run();
      sink.run();
      monitor();
    join_none
  endtask

  // MONITOR
  task monitor();
    bit in_reset = 1;
    forever begin
      @(posedge sys.clk);
      if (sys.rst_n !== 1'b1) begin
        if (!in_reset) begin
          on_reset();
          reset_edges = 1;
        end
        in_reset = 1;
        since_release = 0;
        // At power-on a flop whose random initial reset level is already low sees no edge
        // until the first clock, so the ports are checked from the second edge in reset.
        if (reset_edges++ > 0 &&
            (in_vif.tready !== 1'b0 || out_vif.tvalid !== 1'b0 || apb_vif.pready !== 1'b0))
          ant_ltm_log::error($sformatf(
                             "in reset: s_axis_tready %b, m_axis_tvalid %b, pready %b, expected 0",
                             in_vif.tready, out_vif.tvalid, apb_vif.pready));
        prev_out_hold = 0;
        continue;
      end
      in_reset = 0;
      if (since_release < 1000) since_release++;
      check_release();
      if (since_release >= 1) step();
      watchdog();
    end
  endtask

  // Reset is released through two flops, and the first cycle after that is still closed.
  function void check_release();
    if (since_release <= 3) begin
      if (in_vif.tready !== 1'b0 || out_vif.tvalid !== 1'b0 || apb_vif.pready !== 1'b0)
        ant_ltm_log::error($sformatf(
            "edge %0d after reset release: s_axis_tready %b, m_axis_tvalid %b, pready %b, expected 0",
            since_release, in_vif.tready, out_vif.tvalid, apb_vif.pready));
    end else if (apb_vif.pready !== 1'b1)
      ant_ltm_log::error($sformatf("pready %b at edge %0d after reset release, expected 1",
                                   apb_vif.pready, since_release));
  endfunction

  function void step();
    bit apb_access = apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pready === 1'b1;
    if (quiet && apb_vif.irq !== model.csr.irq())
      ant_ltm_log::error($sformatf("irq %b, model %b", apb_vif.irq, model.csr.irq()));
    if (apb_vif.prdata !== 32'd0 && !(apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 &&
                                       apb_vif.pwrite === 1'b0))
      ant_ltm_log::error($sformatf("prdata %08h outside a read access", apb_vif.prdata));
    if (apb_access && apb_vif.pwrite === 1'b0) apb_check();

    // Input
    if ($isunknown(in_vif.tready)) ant_ltm_log::error("s_axis_tready unknown");
    else begin
      int repairs = repair_events();
      if (since_release > 3) check_ready();
      if (in_vif.tready && in_vif.tvalid) model.in_beat(in_vif.tdata, in_vif.tuser, in_vif.tlast);
      else if (in_vif.tready && !in_vif.tvalid) model.in_idle();
      else if (!in_vif.tready && in_vif.tvalid && in_vif.tuser[0]) model.in_offer_start();
      if (repair_events() != repairs) repairing = 1;
    end

    if (apb_access && apb_vif.pwrite === 1'b1) apb_check();

    // Output
    if ($isunknown(out_vif.tvalid)) ant_ltm_log::error("m_axis_tvalid unknown");
    else begin
      if (prev_out_hold && (out_vif.tvalid !== 1'b1 || out_vif.tdata !== prev_out_data ||
                            out_vif.tuser !== prev_out_user || out_vif.tlast !== prev_out_last))
        ant_ltm_log::error("output beat withdrawn or changed before it was taken");
      if (out_vif.tvalid && out_vif.tready) out_beat();
      prev_out_hold = out_vif.tvalid && !out_vif.tready;
      prev_out_data = out_vif.tdata;
      prev_out_user = out_vif.tuser;
      prev_out_last = out_vif.tlast;
    end
  endfunction

  // READY MONITOR
  // The room left in the output pipeline and the read-out of the previous odd line are not
  // seen at the ports, so every cycle of an odd line that is not yet complete may be low. The
  // end of generated beats is not seen either, so a repair may hold the input low from the
  // cycle after its cause until s_axis_tready first rises again.
  function int repair_events();
    return model.csr.raised[LTM_EV_SHORT_LINE] + model.csr.raised[LTM_EV_CUT_FRAME] +
        model.csr.raised[LTM_EV_TIMEOUT];
  endfunction

  // One error per stretch of unlisted cycles, so that other checks stay in the log.
  function void check_ready();
    bit open = model.state == ant_ltm_model::OPEN;
    bit unlisted = 0;
    if (in_vif.tready === 1'b1) repairing = 0;
    else if (repairing) ready_low_repair++;
    else if (open && in_vif.tvalid === 1'b1 && in_vif.tuser[0] === 1'b1) ready_low_start++;
    else if (open && model.line % 2 == 1 && !model.dropping) ready_low_odd++;
    else begin
      unlisted = 1;
      ready_low_unlisted++;
      if (!ready_unlisted_prev)
        ant_ltm_log::error($sformatf(
                           "s_axis_tready low in no case of the back-pressure list: %s, s_axis_tvalid %b",
                           input_state(), in_vif.tvalid));
    end
    ready_unlisted_prev = unlisted;
  endfunction

  function string input_state();
    case (model.state)
      ant_ltm_model::OPEN: begin
        if (model.dropping)
          return $sformatf("frame %0d open, dropping the excess of long line %0d", model.cur.number,
                           model.line);
        return $sformatf("frame %0d open at line %0d beat %0d", model.cur.number, model.line,
                         model.beat);
      end
      ant_ltm_model::COMPLETE: return $sformatf("frame %0d complete", model.cur.number);
      default: return "no frame open";
    endcase
  endfunction

  function void apb_check();
    bit [31:0] rdata;
    bit slverr;
    model.apb(apb_vif.pwrite, apb_vif.paddr, apb_vif.pwdata, rdata, slverr);
    if (apb_vif.pslverr !== slverr)
      ant_ltm_log::error($sformatf("APB %s %03h: PSLVERR %b, model %b",
                                   apb_vif.pwrite ? "write" : "read", apb_vif.paddr,
                                   apb_vif.pslverr, slverr));
    if (!apb_vif.pwrite && (!ant_ltm_model_csr::timed(apb_vif.paddr) || quiet) &&
        apb_vif.prdata !== rdata)
      ant_ltm_log::error($sformatf("APB read %03h: %08h, model %08h", apb_vif.paddr,
                                   apb_vif.prdata, rdata));
  endfunction

  function void out_beat();
    ant_ltm_beat e;
    if (model.out_q.size() == 0) begin
      ant_ltm_log::error($sformatf("output beat %012h user %03h last %0d with none expected",
                                   out_vif.tdata, out_vif.tuser, out_vif.tlast));
      return;
    end
    e = model.out_q.pop_front();
    if (check_rising) rising(out_vif.tdata, e.index == 0);
    if (out_vif.tdata !== e.data || out_vif.tuser !== e.user || out_vif.tlast !== e.last) begin
      bit as_global = out_vif.tdata === e.global_data && e.global_data != e.data &&
          out_vif.tuser === e.user && out_vif.tlast === e.last;
      ant_ltm_log::error($sformatf("output %012h user %03h last %0d, model %s%s", out_vif.tdata,
                                   out_vif.tuser, out_vif.tlast, e.show(),
                                   as_global ? " (the block's data is that of B = L)" : ""));
      if (!mismatches.exists(e.frame)) mismatches[e.frame] = 0;
      mismatches[e.frame]++;
      if (as_global) global_like++;
    end
    beats_checked++;
    if (!received.exists(e.frame)) received[e.frame] = 0;
    received[e.frame]++;
    if (e.last && e.line == model.frames[e.frame].cfg.height - 1) frames_checked++;
  endfunction

  // Ramp property on the block's own output, apart from the model
  function void rising(bit [47:0] data, bit first);
    if (first) rising_prev = 0;
    for (int n = 0; n < LTM_LANES; n++) begin
      int p = int'(data[LTM_OUT_PIX_W*n+:LTM_OUT_PIX_W]);
      if (p < rising_prev)
        ant_ltm_log::error($sformatf("output falls from %0d to %0d along a ramp line", rising_prev, p));
      rising_prev = p;
      rising_pixels++;
    end
  endfunction

  function void on_reset();
    ant_ltm_log::info($sformatf("reset asserted at cycle %0d, %0d predicted beats not out", now(),
                                model.out_q.size()));
    beats_lost_in_reset += model.out_q.size();
    model.reset();
    repairing = 0;
    ready_unlisted_prev = 0;
    first_live_frame = model.frames.size();
    quiet = 0;
  endfunction

  function void watchdog();
    if (finished) return;
    if (out_vif.tready === 1'b1 && out_vif.tvalid !== 1'b1 && model.out_q.size() > 0) out_wait++;
    else if (out_vif.tvalid === 1'b1) out_wait = 0;
    if (in_vif.tvalid === 1'b1 && in_vif.tready !== 1'b1 && out_vif.tready === 1'b1) in_wait++;
    else if (in_vif.tready === 1'b1) in_wait = 0;
    if (apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pready !== 1'b1) apb_wait++;
    else apb_wait = 0;
    if (apb_wait > 100) abort($sformatf("APB access to %03h without pready for %0d cycles",
                                        apb_vif.paddr, apb_wait));
    if (out_wait > progress_limit)
      abort($sformatf("no output for %0d ready cycles while %0d beats are expected, next %s",
                      out_wait, model.out_q.size(), model.out_q[0].show()));
    if (in_wait > progress_limit)
      abort($sformatf("input not ready for %0d cycles with the output ready", in_wait));
    if (now() > max_cycles) abort($sformatf("test ran past %0d cycles", max_cycles));
  endfunction

  function void abort(string why);
    ant_ltm_log::error({"watchdog: ", why});
    report();
    $finish;
  endfunction

  // RESET
  // Asserted between edges, as an asynchronous reset may be, and released at an edge.
  task reset_dut(int cycles = 8);
    @(posedge sys.clk);
    #0.3;
    sys.rst_n = 1'b0;
    repeat (cycles) @(posedge sys.clk);
    sys.rst_n <= 1'b1;
    resets++;
  endtask

  task wait_cycles(longint n);
    repeat (n) @(posedge sys.clk);
  endtask

  task wait_stream_idle();
    while (!stream.idle()) @(posedge sys.clk);
  endtask

  // Until the model has opened frame n and taken the given line of it
  task wait_frame_line(int n, int line_no);
    while (!(model.frames.size() > n && (model.cur.number > n || model.state != ant_ltm_model::OPEN ||
                                          model.line >= line_no)))
      @(posedge sys.clk);
  endtask

  // REGISTERS
  task configure(ant_ltm_setup s, bit commit = 1);
    apb.write(LTM_REG_CTRL, s.ctrl());
    apb.write(LTM_REG_FRAME_SIZE, {4'd0, 12'(s.height), 4'd0, 12'(s.width)});
    apb.write(LTM_REG_FRAME_TIMEOUT, 32'(s.fto));
    apb.write(LTM_REG_LUMA_RB, {7'd0, 9'(s.cb), 7'd0, 9'(s.cr)});
    apb.write(LTM_REG_LUMA_G, 32'(s.cg));
    apb.write(LTM_REG_LFLOOR, 32'(s.lfloor));
    apb.write(LTM_REG_DETAIL, 32'(s.k));
    apb.write(LTM_REG_RATE, 32'(s.rate));
    if (commit) apb.commit();
  endtask

  // A bank is in use from the open of a frame that selects it until its last beat is out.
  function bit bank_in_use(int bank);
    for (int i = first_live_frame; i < model.frames.size(); i++) begin
      ant_ltm_frame f = model.frames[i];
      int got = received.exists(f.number) ? received[f.number] : 0;
      if (f.cfg.curve_bank == bank && got < f.cfg.height * f.cfg.beats()) return 1;
    end
    return 0;
  endfunction

  // Table writes act at once, so a test writes only a bank that no frame uses or can open with.
  task write_curve(int bank, int values[LTM_CURVE_N]);
    while (bank_in_use(bank)) @(posedge sys.clk);
    if (model.csr.committed[0][LTM_CTRL_CURVE_BANK] == bank && !stream.idle())
      ant_ltm_log::error($sformatf("test writes curve bank %0d while a frame can open with it", bank));
    for (int i = 0; i < LTM_CURVE_N; i++)
    apb.write(12'(bank ? LTM_REG_CURVE1_BASE : LTM_REG_CURVE0_BASE) + 12'(4 * i), 32'(values[i]));
  endtask

  // STREAM
  function ant_ltm_frame_spec frame_spec(ant_ltm_setup s, ant_ltm_scene scene, int scene_frame);
    ant_ltm_frame_spec f = new;
    f.width = s.width;
    f.height = s.height;
    f.scene = scene;
    f.scene_frame = scene_frame;
    return f;
  endfunction

  // END OF TEST
  task drain(longint limit = 2000000);
    longint t0;
    wait_stream_idle();
    t0 = now();
    while (model.out_q.size() > 0 && now() - t0 < limit) @(posedge sys.clk);
    wait_cycles(300);
  endtask

  // Status, interrupt status, every counter and the irq pin against the model, with no traffic
  task check_registers();
    bit [31:0] v;
    quiet = 1;
    wait_cycles(4);
    apb.read(LTM_REG_STATUS, v);
    if (v !== model.csr.status())
      ant_ltm_log::error_always($sformatf("STATUS %08h, model %08h", v, model.csr.status()));
    apb.read(LTM_REG_IRQ_STATUS, v);
    if (v !== 32'(model.csr.irq_status))
      ant_ltm_log::error_always($sformatf("IRQ_STATUS %08h, model %08h", v, model.csr.irq_status));
    for (int i = 1; i < LTM_EV_N; i++) begin
      apb.read(LTM_REG_CNT_BASE + 12'(4 * i), v);
      if (v !== 32'(model.csr.cnt[i]))
        ant_ltm_log::error_always($sformatf("CNT[%0d] %0d, model %0d", i, v, model.csr.cnt[i]));
      else if (v != 0) ant_ltm_log::info($sformatf("CNT[%0d] %0d as the model", i, v));
    end
    if (apb_vif.irq !== model.csr.irq())
      ant_ltm_log::error_always($sformatf("irq %b, model %b", apb_vif.irq, model.csr.irq()));
  endtask

  task finish();
    drain();
    check_registers();
    report();
  endtask

  function void report();
    if (finished) return;
    finished = 1;
    if (model.out_q.size() != 0)
      ant_ltm_log::error($sformatf("%0d expected output beats never left, next %s",
                                   model.out_q.size(), model.out_q[0].show()));
    ant_ltm_log::info($sformatf(
                      "scoreboard: %0d frames and %0d beats checked, %0d predicted beats lost in %0d resets",
                      frames_checked, beats_checked, beats_lost_in_reset, resets));
    ant_ltm_log::info($sformatf("stream beats %0d, frames opened %0d, cycles %0d",
                                stream.beats_sent, model.frames_opened, now()));
    ant_ltm_log::info($sformatf(
                      "s_axis_tready low: %0d cycles on an odd line, %0d in repair, %0d with a frame start offered, %0d in no listed case",
                      ready_low_odd, ready_low_repair, ready_low_start, ready_low_unlisted));
    ant_ltm_log::info($sformatf("model events: done %0d short %0d long %0d cut %0d timeout %0d extra %0d outside %0d drop %0d",
                                model.csr.raised[0], model.csr.raised[1], model.csr.raised[2],
                                model.csr.raised[3], model.csr.raised[4], model.csr.raised[5],
                                model.csr.raised[6], model.csr.raised[7]));
    ant_ltm_log::info($sformatf("model: %0d quads sliced from a grid, %0d of them with B != L",
                                model.local_quads, model.local_quads_moved));
    foreach (mismatches[f])
      ant_ltm_log::info($sformatf("frame %0d: %0d of %0d beats differ from the model", f,
                                  mismatches[f], received[f]));
    if (global_like > 0)
      ant_ltm_log::info($sformatf("%0d differing beats equal the model's beat with B = L",
                                  global_like));
    if (frames_checked == 0) ant_ltm_log::error("no output frame was checked");
    if (ant_ltm_log::errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else
      $display("TEST FAILED %s seed %0d: %0d errors, first: %s", test_name, seed,
               ant_ltm_log::errors, ant_ltm_log::first_error);
  endfunction
endclass
