// READ ERROR INSIDE ONE TILE ROW'S WINDOW, MOTION SEARCH ON
// The error sits on the middle words of one reference line, so the fill of frame hit stops
// there. Tile rows whose window ends above the line keep their vectors, the rest go spatial.
// The window is removed once that fill is over, so the frames after the restart run clean.
class test_fault_me_row extends test_motion;
  bit [1:0] resp;
  int buffer;  // 0 reads in frame 1, 1 in frame 2
  int error_line;
  int hit;

  function new(ant_env e, bit [1:0] response, int buffer_index, int line);
    super.new(e);
    resp = response;
    buffer = buffer_index;
    error_line = line;
    hit = buffer_index + 1;
    cfg.height = 96;
    cfg.derive();
  endfunction

  virtual task body();
    ant_sensor_frame f[$];
    ant_frame_result_t r;
    bit [31:0] line_base;
    int words = int'(cfg.width) / 16;
    longint unsigned refine_start;
    longint unsigned refine_hit;
    longint error_cycle;
    longint resume_cycle;
    int late_reads;
    bit [31:0] v;

    setup();
    scene = shift_scene(32'hfa17, '{6, -4, -10, 8, 12, 2, -2, -14, 16, 6, -8, -8});
    line_base = (buffer == 0 ? cfg.base_a : cfg.base_b) + 32'(error_line) * 32'(cfg.pitch);
    env.read_error(line_base + 32'(32 * (words / 2 - 1)), line_base + 32'(32 * (words / 2 + 1)) - 1,
                   resp);
    ant_log::info($sformatf("read error %0d on line %0d words %0d to %0d of buffer %s, frame %0d",
                            resp, error_line, words / 2 - 1, words / 2, buffer == 0 ? "A" : "B",
                            hit));
    for (int n = 0; n < hit + 5; n++) begin
      f.push_back(frame());
      send(f[n]);
    end

    wait_period(f[hit], 0);
    refine_start = env.sys.refine_cycles;
    wait_period(f[hit+1], 1);
    refine_hit = env.sys.refine_cycles - refine_start;
    env.clear_errors();
    env.drain();

    ant_log::info($sformatf("%0d refine cycles in frame %0d, %0d error beats, %0d reads in all",
                            refine_hit, hit, env.axi.rd_err_cycles.size(), env.axi.ar_log.size()));

    // THE ERROR CAME WHERE IT WAS PLACED
    env.apb.read(ANT_REG_CNT_BASE + 12'(4 * ANT_EV_RD_ERR), v);
    if (v[15:0] != 1) ant_log::error($sformatf("RD_ERR counted %0d times, expected once", v[15:0]));
    if (env.axi.rd_err_cycles.size() == 0) ant_log::error("no read beat was answered with an error");
    if (refine_hit == 0)
      ant_log::error("no refine request in the frame with the error, rows above it need the search");

    // NO READ ISSUED AFTER THE ERROR UNTIL FRAME hit+2
    if (env.axi.rd_err_cycles.size() > 0) begin
      error_cycle = env.axi.rd_err_cycles[0];
      resume_cycle = f[hit+2].start_cycle;
      late_reads = 0;
      foreach (env.axi.ar_log[i])
      if (env.axi.ar_log[i].offered > error_cycle && env.axi.ar_log[i].cycle < resume_cycle) begin
        late_reads++;
        if (late_reads <= 3)
          ant_log::error($sformatf("read of %08h offered in cycle %0d, after the error beat of cycle %0d",
                                   env.axi.ar_log[i].addr, env.axi.ar_log[i].offered, error_cycle));
      end
    end

    // FRAME hit KEEPS ITS REFERENCE, THE NEXT ONE RESTARTS, THE REST RECOVER
    for (int n = 1; n < hit + 5; n++) begin
      if (!env.sb.result_of(env.sb.epoch, n, r)) begin
        ant_log::error($sformatf("frame %0d never closed", n));
        continue;
      end
      if (r.restarted != (n == hit + 1))
        ant_log::error($sformatf("frame %0d restarted %0d, expected %0d", n, r.restarted, n == hit + 1));
      if (!r.whole || r.errors != 0 || r.unpredictable)
        ant_log::error($sformatf("frame %0d did not match", n));
    end
  endtask
endclass

// RECOVERY CAMPAIGN
// Every input and bus fault once per seed, in random order. Each fault frame is followed by a
// clean frame, and the episode ends when that frame has left. The first frame accepted after
// the fault must match the model, restart where the specification makes it restart, and the
// counters must show that the fault took place.
typedef enum int {
  RECOVER_FLAG,
  RECOVER_LOST_SOF0,
  RECOVER_LOST_SOF1,
  RECOVER_LOST_SOF2,
  RECOVER_SHORT,
  RECOVER_NO_TLAST,
  RECOVER_LONG,
  RECOVER_EXTRA,
  RECOVER_INDEX3,
  RECOVER_LOST,
  RECOVER_TIMEOUT,
  RECOVER_RUNT,
  RECOVER_RUNT_DROP,
  RECOVER_RESET,
  RECOVER_READ_SLVERR,
  RECOVER_READ_DECERR,
  RECOVER_WRITE_SLVERR,
  RECOVER_WRITE_DECERR,
  RECOVER_STOP_READ,
  RECOVER_STOP_WRITE,
  RECOVER_STOP_RESPONSE
} ant_recover_e;

typedef struct {
  ant_recover_e kind;
  int epoch;
  int number;  // first frame accepted after the fault frame
  int restart;  // 1 must restart, 0 must not, -1 either
} ant_episode_t;

class test_fault_recovery extends test_motion;
  ant_episode_t episodes[$];
  int unsigned counts_before[ANT_EV_N];
  int unsigned counts_after[ANT_EV_N];
  int unsigned model_before[ANT_EV_N];

  function new(ant_env e);
    int unsigned v;
    super.new(e);
    cfg.width = (e.seed % 2 == 1) ? 256 : 512;
    cfg.height = 16 * rng.range(2, 3);
    cfg.ghost_en = 1;
    cfg.dpcd_en = 1;
    if ($value$plusargs("WIDTH=%d", v)) cfg.width = v;
    if ($value$plusargs("DPCD_EN=%d", v)) cfg.dpcd_en = v[0];
    cfg.derive();
    cfg.rd_wdog = 800;
    cfg.wr_wdog = 800;
    cfg.deadline = 1500;
  endfunction

  function int delta(int ev);
    return int'(counts_after[ev]) - int'(counts_before[ev]);
  endfunction

  // The model times the watchdogs and the deadline at the bus. The stop episodes need the model
  // to see their event, and every episode compares the block's count of the three with the
  // model's, because the final comparison starts at the last reset.
  function void expect_model_delta(ant_recover_e kind, int ev);
    if (env.model.cnt[ev] == model_before[ev])
      ant_log::error($sformatf("%s: the model saw no event %0d, the stop was too short", kind.name(),
                               ev));
  endfunction

  function void compare_bus_events(ant_recover_e kind);
    int expected;
    for (int ev = ANT_EV_RD_WDOG; ev <= ANT_EV_B_DEADLINE; ev++) begin
      expected = int'(env.model.cnt[ev]) - int'(model_before[ev]);
      if (env.model.cnt_exact[ev] && delta(ev) != expected)
        ant_log::error($sformatf("%s: event %0d counted %0d times by the block, %0d by the model",
                                 kind.name(), ev, delta(ev), expected));
    end
  endfunction

  task expect_delta(ant_recover_e kind, int ev, int least);
    if (delta(ev) < least)
      ant_log::error($sformatf("%s: event %0d counted %0d times, expected at least %0d", kind.name(),
                               ev, delta(ev), least));
  endtask

  // Waits until the frame of the given number has left, in the current epoch.
  task wait_output(int number, string what);
    longint t0 = env.now();
    while (!env.sb.frame_end.exists(number) && env.now() - t0 < 200000) env.wait_cycles(1);
    if (!env.sb.frame_end.exists(number))
      ant_log::error($sformatf("%s: frame %0d did not leave within 200000 cycles", what, number));
  endtask

  function bit [31:0] buffer_base(int b);
    return b == 0 ? cfg.base_a : cfg.base_b;
  endfunction

  // Number the block gives sensor frame f, or -1 if it does not accept the frame.
  task accepted(ant_sensor_frame f, output int number);
    int count;
    if (env.now() >= f.start_cycle)
      ant_log::error($sformatf("episode ran into the start of sensor frame %0d", f.number));
    env.wait_until(f.start_cycle - 1);
    count = int'(env.model.next_frame_number());
    wait_period(f, 1);
    number = int'(env.model.next_frame_number()) == count + 1 ? count : -1;
  endtask

  task episode(ant_recover_e kind);
    ant_sensor_frame f;
    ant_sensor_frame g;
    ant_sensor_frame h;
    ant_episode_t ep;
    int w = int'(cfg.width);
    int ht = int'(cfg.height);
    int count;
    int parity;
    int number_f;
    int number_next;
    int restart = 1;
    int e = rng.range(0, 2);
    int y = rng.range(1, ht - 2);
    bit [31:0] addr;
    longint t0;
    longint start = env.now();

    env.clear_errors();
    model_before = env.model.cnt;
    env.read_counters(counts_before);
    count = int'(env.model.next_frame_number());
    parity = count % 2;
    f = frame();
    g = frame();

    // FAULT ON THE WIRE OR ON THE BUS
    case (kind)
      RECOVER_FLAG: f.add(ant_fault::make(FAULT_FLAG, e, y, rng.range(0, w / 4 - 1)));
      RECOVER_LOST_SOF0: begin
        f.add(ant_fault::make(FAULT_LOST_SOF, 0, 0));
        restart = 0;
      end
      RECOVER_LOST_SOF1: f.add(ant_fault::make(FAULT_LOST_SOF, 1, 0));
      RECOVER_LOST_SOF2: f.add(ant_fault::make(FAULT_LOST_SOF, 2, 0));
      RECOVER_SHORT: f.add(ant_fault::make(FAULT_SHORT, e, y, rng.range(1, w / 4 - 1)));
      RECOVER_NO_TLAST: begin
        // The port sees a line start only where the exposure changes, so the next line on the
        // wire must be another exposure's. Exposure 0 is followed by exposure 1 from period s1 on,
        // and a later exposure by exposure 0 in every period up to H-1.
        if (e == 0 || ht - 2 - f.offset(e) < 1) begin
          e = 0;
          y = rng.range(f.stagger[1], ht - 2);
        end else begin
          y = rng.range(1, ht - 2 - f.offset(e));
        end
        f.add(ant_fault::make(FAULT_NO_TLAST, e, y, rng.range(1, w / 4)));
      end
      RECOVER_LONG: f.add(ant_fault::make(FAULT_LONG, e, y, rng.range(1, 8)));
      RECOVER_EXTRA: begin
        f.add(ant_fault::make(FAULT_EXTRA, e, 0));
        restart = -1;
      end
      RECOVER_INDEX3: begin
        f.add(ant_fault::make(FAULT_IDX3, 0, y));
        restart = -1;
      end
      RECOVER_LOST: f.add(ant_fault::make(FAULT_LOST, e, y));
      RECOVER_TIMEOUT: f.add(ant_fault::make(FAULT_PAUSE, 0, y, int'(cfg.fto) + rng.range(100, 3000)));
      RECOVER_RUNT: f.add(ant_fault::make(FAULT_CUT, 0, rng.range(2, ht - 2)));
      RECOVER_RUNT_DROP: begin
        f.add(ant_fault::make(FAULT_CUT, 0, rng.range(2, ht - 2)));
        f.vblank = 0;
        h = frame();
      end
      RECOVER_READ_SLVERR, RECOVER_READ_DECERR: begin
        addr = buffer_base(1 - parity) + 32'(rng.range(0, ht - 1)) * 32'(cfg.pitch) +
            32'(32 * rng.range(0, w / 16 - 1));
        env.read_error(addr, addr + 31, kind == RECOVER_READ_SLVERR ? ANT_AXI_RESP_SLVERR :
                                                                      ANT_AXI_RESP_DECERR);
      end
      RECOVER_WRITE_SLVERR, RECOVER_WRITE_DECERR: begin
        addr = buffer_base(parity) + 32'(rng.range(0, ht - 1)) * 32'(cfg.pitch) +
            32'(32 * rng.range(0, w / 16 - 1));
        env.write_error(addr, addr + 31, kind == RECOVER_WRITE_SLVERR ? ANT_AXI_RESP_SLVERR :
                                                                        ANT_AXI_RESP_DECERR);
      end
      RECOVER_STOP_READ, RECOVER_STOP_WRITE, RECOVER_STOP_RESPONSE: begin
        // The model is told before the frame closes, because the response stop comes only after
        // the frame has left. A shallow pool and a longer blanking keep the stop inside the frame.
        env.model.frame_unpredictable(count);
        f = frame(4, 4);
        f.vblank += 40;
        env.axi.b_lat_min = kind == RECOVER_STOP_RESPONSE ? 150 : 4;
        env.axi.b_lat_max = kind == RECOVER_STOP_RESPONSE ? 250 : 60;
      end
      default: ;
    endcase
    send(f);
    send(g);
    if (h != null) send(h);
    ant_log::info($sformatf("episode %s from frame number %0d", kind.name(), count));

    // ACTIONS WHILE THE FAULT FRAME RUNS
    number_f = count;
    case (kind)
      RECOVER_RESET: begin
        wait_period(f, rng.range(2, ht - 2));
        env.wait_cycles(rng.range(0, 60));
        env.reset_dut(5);
        first_access_after_reset();
        setup();
      end
      RECOVER_STOP_READ: begin
        wait_period(f, 0);
        t0 = env.now();
        while (env.axi.rd_q.size() == 0 && env.now() - t0 < 20000) env.wait_cycles(1);
        stop(number_f, int'(cfg.rd_wdog) + 400, env.axi.rd_q.size() > 0, "reads");
      end
      RECOVER_STOP_WRITE: begin
        wait_period(f, 0);
        t0 = env.now();
        while (!(env.sink.frames_started > number_f && (env.axi_vif.awvalid || env.axi_vif.wvalid)) &&
               env.now() - t0 < 40000)
          env.wait_cycles(1);
        stop(number_f, int'(cfg.wr_wdog) + 400, env.axi_vif.awvalid || env.axi_vif.wvalid, "writes");
      end
      RECOVER_STOP_RESPONSE: begin
        // Bursts leave in address order, so the frame's last W beat writes its last word.
        addr = buffer_base(parity) + 32'(ht - 1) * 32'(cfg.pitch) + 32'(32 * (w / 16 - 1));
        while (env.axi.written(addr, start, env.now() + 1) == null && env.now() - start < 400000)
          env.wait_cycles(1);
        stop(number_f, int'(cfg.deadline) + 400, env.axi.b_q.size() > 0, "write responses");
      end
      default: ;
    endcase

    // FIRST FRAME ACCEPTED AFTER THE FAULT
    accepted(g, number_next);
    if (h != null && number_next < 0) accepted(h, number_next);
    if (number_next < 0) begin
      ant_log::error($sformatf("%s: no frame accepted after the fault frame", kind.name()));
      return;
    end
    ep.kind = kind;
    ep.epoch = env.sb.epoch;
    ep.number = number_next;
    ep.restart = restart;
    episodes.push_back(ep);
    wait_output(number_next, kind.name());
    env.axi.b_lat_min = 4;
    env.axi.b_lat_max = 60;
    env.read_counters(counts_after);

    // THE FAULT TOOK PLACE
    case (kind)
      RECOVER_FLAG: expect_delta(kind, ANT_EV_LINE_FLAG, 1);
      RECOVER_LOST_SOF0: expect_delta(kind, ANT_EV_LINE_DROP, 1);
      RECOVER_LOST_SOF1, RECOVER_LOST_SOF2: begin
        expect_delta(kind, ANT_EV_LINE_DROP, 1);
        expect_delta(kind, ANT_EV_LINE_MISSING, ht);
      end
      RECOVER_SHORT, RECOVER_NO_TLAST: expect_delta(kind, ANT_EV_LINE_PAD, 1);
      RECOVER_LONG: expect_delta(kind, ANT_EV_LINE_TRUNC, 1);
      RECOVER_EXTRA, RECOVER_INDEX3: expect_delta(kind, ANT_EV_LINE_DROP, 1);
      RECOVER_LOST: expect_delta(kind, ANT_EV_LINE_MISSING, 1);
      RECOVER_TIMEOUT: expect_delta(kind, ANT_EV_FRAME_TIMEOUT, 1);
      RECOVER_RUNT: expect_delta(kind, ANT_EV_LINE_MISSING, 1);
      RECOVER_RUNT_DROP: begin
        expect_delta(kind, ANT_EV_LINE_MISSING, 1);
        expect_delta(kind, ANT_EV_FRAME_DROP, 1);
      end
      RECOVER_READ_SLVERR, RECOVER_READ_DECERR:
      if (delta(ANT_EV_RD_ERR) != 1)
        ant_log::error($sformatf("%s: RD_ERR counted %0d times, expected once", kind.name(),
                                 delta(ANT_EV_RD_ERR)));
      RECOVER_WRITE_SLVERR, RECOVER_WRITE_DECERR: expect_delta(kind, ANT_EV_WR_ERR, 1);
      RECOVER_STOP_READ: expect_model_delta(kind, ANT_EV_RD_WDOG);
      RECOVER_STOP_WRITE: expect_model_delta(kind, ANT_EV_WR_WDOG);
      RECOVER_STOP_RESPONSE: expect_model_delta(kind, ANT_EV_B_DEADLINE);
      default: ;
    endcase
    if (kind != RECOVER_RESET) compare_bus_events(kind);
  endtask

  // The DRAM answers nothing for the given cycles.
  task stop(int number, int cycles, bit ready, string owed);
    if (!ready) ant_log::error($sformatf("frame %0d: no %s owed when the DRAM stopped", number, owed));
    env.axi.stop_window(env.now(), env.now() + cycles);
    ant_log::info($sformatf("DRAM silent for %0d cycles in frame %0d with %0d reads and %0d bursts owed",
                            cycles, number, env.axi.rd_q.size(), env.axi.aw_q.size() + env.axi.b_q.size()));
  endtask

  virtual task body();
    ant_recover_e order[$];
    ant_frame_result_t r;
    ant_sensor_frame f;
    int steps[$];
    env.max_cycles = 6000000;
    for (int i = 0; i < 60; i++) steps.push_back(2 * rng.range(-4, 4));
    setup();
    scene = shift_scene(32'hca4e, steps);
    ant_log::info({"recovery campaign: ", cfg.describe()});

    // A clean frame gives the first fault frame its reference.
    f = frame();
    send(f);
    wait_output(0, "first frame");

    for (int k = 0; k <= int'(RECOVER_STOP_RESPONSE); k++) order.push_back(ant_recover_e'(k));
    order.shuffle();
    foreach (order[i]) episode(order[i]);
    env.drain();

    // THE FRAME AFTER EACH FAULT
    foreach (episodes[i]) begin
      ant_episode_t ep = episodes[i];
      if (!env.sb.result_of(ep.epoch, ep.number, r)) begin
        ant_log::error($sformatf("%s: frame %0d of epoch %0d never closed", ep.kind.name(), ep.number,
                                 ep.epoch));
        continue;
      end
      ant_log::info($sformatf("%s: next frame %0d restarted %0d, %0d mismatching beats",
                              ep.kind.name(), ep.number, r.restarted, r.errors));
      if (!r.whole || r.errors != 0 || r.unpredictable)
        ant_log::error($sformatf("%s: frame %0d after the fault did not match", ep.kind.name(),
                                 ep.number));
      if (ep.restart >= 0 && int'(r.restarted) != ep.restart)
        ant_log::error($sformatf("%s: frame %0d after the fault restarted %0d, expected %0d",
                                 ep.kind.name(), ep.number, r.restarted, ep.restart));
    end
    if (episodes.size() != order.size())
      ant_log::error($sformatf("%0d of %0d episodes reached their next frame", episodes.size(),
                               order.size()));
  endtask
endclass

// WRITE RESPONSES HELD BACK
// From burst hold_line of frame hold_frame on, the DRAM takes every AW and W beat but sends no
// B until the first output beat of frame release_frame has left. Which frames lose their writes
// follows from the rule: the frame whose burst fills the 16-entry ledger gives up, a held frame
// that sends its last W beat first misses its deadline, and every frame that starts while the
// give-up is pending is discarded. The give-up ends within frame release_frame, so the next frame
// writes in full and restarts, and the one after it runs with its reference again.
class test_fault_b_hold extends test_motion;
  localparam int LEDGER = 16;
  // The event pulses two cycles after the WR_WDOG-th blocked cycle and irq follows the pulse
  // by one, so irq rises WR_WDOG + 2 cycles after the first blocked cycle.
  localparam int IRQ_LAG = 2;
  int hold_frame;
  int hold_line;
  int release_frame;
  int frames;
  int giveup_frame;
  int deadline_frame;  // -1 when the ledger fills inside the held frame

  // Ledger and event times at the bus, from the watcher
  int outstanding;
  longint full_cycle = -1;  // AW handshake that made the ledger full
  longint last_w = -1;
  longint irq_cycle = -1;
  longint full_at_irq;
  longint last_w_at_irq;
  int outstanding_at_irq;
  int aw_after_giveup;
  bit released;

  function new(ant_env e, int width, int height, int period, int lto, int fto, int line);
    super.new(e);
    cfg.width = width;
    cfg.height = height;
    cfg.expn = 1;
    cfg.tnr_en = 1;
    cfg.me_en = 1;
    cfg.period = period;
    cfg.derive();
    cfg.lto = lto;
    cfg.fto = fto;
    cfg.pitch = 512 * rng.range(2, 4);
    cfg.wr_wdog = 300;
    cfg.deadline = 600;
    hold_frame = 2;
    hold_line = line;
    release_frame = 5;
    frames = 8;
  endfunction

  // A paced stream with every ready high, so that the only stall is the held responses.
  virtual function void knobs();
    env.sink.ready_percent = 100;
    env.sink.stall_permille = 0;
    env.sensor.gap_max = 0;
    env.axi.aw_ready_percent = 100;
    env.axi.w_ready_percent = 100;
    env.axi.ar_ready_percent = 100;
    env.axi.r_gap_percent = 0;
    env.axi.lat_min = 20;
    env.axi.lat_max = 40;
    env.axi.b_lat_min = 5;
    env.axi.b_lat_max = 30;
  endfunction

  task watch_bus();
    longint c;
    forever begin
      @(posedge env.sys.clk);
      c = env.now();
      if (env.axi_vif.awvalid && env.axi_vif.awready) begin
        outstanding++;
        if (irq_cycle >= 0 && !released) aw_after_giveup++;
      end
      if (env.axi_vif.bvalid && env.axi_vif.bready) outstanding--;
      if (outstanding < LEDGER) full_cycle = -1;
      else if (full_cycle < 0) full_cycle = c;
      if (env.axi_vif.wvalid && env.axi_vif.wready) last_w = c;
      if (irq_cycle < 0 && env.apb_vif.irq) begin
        irq_cycle = c;
        full_at_irq = full_cycle;
        last_w_at_irq = last_w;
        outstanding_at_irq = outstanding;
      end
    end
  endtask

  task wait_started(int number, string what);
    longint t0 = env.now();
    while (env.sink.frames_started <= number && env.now() - t0 < 200000) env.wait_cycles(1);
    if (env.sink.frames_started <= number)
      ant_log::error($sformatf("%s: frame %0d did not start within 200000 cycles", what, number));
  endtask

  task expect_ref_valid(bit [1:0] expected, string when);
    bit [31:0] v;
    env.apb.read(ANT_REG_STATUS, v);
    if (v[3:2] != expected)
      ant_log::error($sformatf("%s: REF_VALID {B, A} %02b, expected %02b", when, v[3:2], expected));
  endtask

  function bit restarts(int n);
    return n == 0 || (n > hold_frame && n <= release_frame + 1);
  endfunction

  virtual task body();
    ant_sensor_frame f;
    ant_frame_result_t r;
    int unsigned counts[ANT_EV_N];
    int per_line = (int'(cfg.width) / 16 + ANT_AXI_MAX_BURST - 1) / ANT_AXI_MAX_BURST;
    int held = (int'(cfg.height) - hold_line) * per_line;
    longint start;
    longint blocked_from;
    longint model_cycle;
    bit [1:0] giveup_valid;

    deadline_frame = held < LEDGER ? hold_frame : -1;
    giveup_frame = held < LEDGER ? hold_frame + 1 : hold_frame;
    setup();
    env.apb.write(ANT_REG_IRQ_ENABLE, 32'(1) << ANT_EV_WR_WDOG);
    scene = shift_scene(32'hb401d, '{4, -2, -6, 2, 8, 0, -2, -4, 6, 6, -8, 2, 2, -2, 0, 4});
    ant_log::info($sformatf("responses held from frame %0d line %0d: %s", hold_frame, hold_line,
                            cfg.describe()));

    // FRAMES THAT LOSE THEIR WRITES
    if (deadline_frame >= 0 && !env.model.buffer_lost(deadline_frame, WRITES_ALL))
      ant_log::error("the model closed the deadline frame before it was told");
    if (!env.model.buffer_lost(giveup_frame, WRITES_CUT))
      ant_log::error("the model closed the give-up frame before it was told");
    for (int n = giveup_frame + 1; n <= release_frame; n++)
    if (!env.model.buffer_lost(n, WRITES_NONE))
      ant_log::error($sformatf("the model closed frame %0d before it was told", n));

    env.axi.hold_b(longint'((hold_frame * int'(cfg.height) + hold_line) * per_line));
    fork
      watch_bus();
    join_none
    for (int n = 0; n < frames; n++) begin
      f = frame(0, 0);
      f.gap_max = 0;
      f.vblank = f.min_vblank();
      send(f);
    end

    // GIVE-UP OF THE FRAME THAT FILLS THE LEDGER
    // With no B, no deadline and every ready high, the only cycles that restart the count after
    // the ledger fills are W handshakes.
    start = env.now();
    while (irq_cycle < 0 && env.now() - start < 200000) env.wait_cycles(1);
    if (irq_cycle < 0) begin
      ant_log::error("no EV_WR_WDOG within 200000 cycles of the start");
    end else begin
      blocked_from = (last_w_at_irq > full_at_irq ? last_w_at_irq : full_at_irq) + 1;
      model_cycle = env.model.ev_cycle[ANT_EV_WR_WDOG];
      ant_log::info($sformatf("EV_WR_WDOG seen in cycle %0d, %0d cycles after the ledger filled in cycle %0d, last W beat in cycle %0d, model event in cycle %0d",
                              irq_cycle, irq_cycle - full_at_irq, full_at_irq, last_w_at_irq,
                              model_cycle));
      if (full_at_irq < 0 || outstanding_at_irq != LEDGER)
        ant_log::error($sformatf("EV_WR_WDOG with %0d bursts waiting for B, expected a full ledger of %0d",
                                 outstanding_at_irq, LEDGER));
      else if (irq_cycle != blocked_from + longint'(cfg.wr_wdog) + IRQ_LAG)
        ant_log::error($sformatf("EV_WR_WDOG seen %0d cycles after the path blocked, expected %0d",
                                 irq_cycle - blocked_from, cfg.wr_wdog + IRQ_LAG));
      if (model_cycle < 0 || irq_cycle - model_cycle != IRQ_LAG + 1)
        ant_log::error($sformatf("EV_WR_WDOG seen in cycle %0d, the model counted it in cycle %0d",
                                 irq_cycle, model_cycle));
      if (env.sink.frames_started != giveup_frame + 1)
        ant_log::error($sformatf("EV_WR_WDOG with %0d output frames started, expected it inside frame %0d",
                                 env.sink.frames_started, giveup_frame));
    end
    giveup_valid = giveup_frame % 2 == 0 ? 2'b10 : 2'b01;
    if (deadline_frame >= 0) giveup_valid = 2'b00;
    expect_ref_valid(giveup_valid, "after the give-up");

    // FRAMES WHILE THE RESPONSES ARE HELD
    wait_started(release_frame, "responses held");
    env.wait_cycles(4 * cfg.line_period());
    expect_ref_valid(2'b00, "responses held");
    if (env.axi.b_held() != LEDGER)
      ant_log::error($sformatf("%0d responses held, expected the full ledger of %0d",
                               env.axi.b_held(), LEDGER));
    if (aw_after_giveup != 0)
      ant_log::error($sformatf("%0d AW handshakes after the give-up with every response held",
                               aw_after_giveup));

    // RELEASE
    released = 1;
    env.axi.release_b();
    start = env.now();
    while (env.axi.b_q.size() != 0 && env.now() - start < 2000) env.wait_cycles(1);
    if (env.axi.b_q.size() != 0)
      ant_log::error($sformatf("%0d held responses not taken within 2000 cycles of the release",
                               env.axi.b_q.size()));
    if (env.sink.frames_started != release_frame + 1)
      ant_log::error($sformatf("held responses taken by cycle %0d with %0d output frames started, expected %0d",
                               env.now(), env.sink.frames_started, release_frame + 1));
    ant_log::info($sformatf("held responses released in cycle %0d, the last taken in cycle %0d",
                            start, env.axi.b_last_cycle));
    wait_started(frames - 1, "after the release");
    env.drain();

    // EVERY FRAME
    for (int n = 0; n < frames; n++) begin
      if (!env.sb.result_of(env.sb.epoch, n, r)) begin
        ant_log::error($sformatf("frame %0d never closed", n));
        continue;
      end
      if (r.restarted != restarts(n))
        ant_log::error($sformatf("frame %0d restarted %0d, expected %0d", n, r.restarted, restarts(n)));
      if (!r.whole || r.errors != 0 || r.unpredictable)
        ant_log::error($sformatf("frame %0d did not match", n));
    end

    // EVENTS AND BUFFERS AT THE END
    env.read_counters(counts);
    if (counts[ANT_EV_WR_WDOG] != 1)
      ant_log::error($sformatf("WR_WDOG counted %0d times, expected once", counts[ANT_EV_WR_WDOG]));
    if (counts[ANT_EV_B_DEADLINE] != (deadline_frame >= 0 ? 1 : 0))
      ant_log::error($sformatf("B_DEADLINE counted %0d times, expected %0d", counts[ANT_EV_B_DEADLINE],
                               deadline_frame >= 0 ? 1 : 0));
    if (counts[ANT_EV_REF_RESTART] != release_frame - hold_frame + 2)
      ant_log::error($sformatf("REF_RESTART counted %0d times, expected %0d",
                               counts[ANT_EV_REF_RESTART], release_frame - hold_frame + 2));
    if (counts[ANT_EV_FRAME_DONE] != frames)
      ant_log::error($sformatf("FRAME_DONE counted %0d times, expected %0d", counts[ANT_EV_FRAME_DONE],
                               frames));
    for (int ev = ANT_EV_RD_ERR; ev <= ANT_EV_RD_WDOG; ev++)
    if (counts[ev] != 0) ant_log::error($sformatf("event %0d counted %0d times", ev, counts[ev]));
    expect_ref_valid(2'b11, "at the end");
  endtask
endclass

// TEST FACTORY
function automatic ant_test make_test_fault(string name, ant_env env);
  case (name)
    "fault_slverr_me_row": begin
      test_fault_me_row t = new(env, ANT_AXI_RESP_SLVERR, 0, 56);
      return t;
    end
    "fault_decerr_me_row": begin
      test_fault_me_row t = new(env, ANT_AXI_RESP_DECERR, 1, 40);
      return t;
    end
    "fault_b_hold_mid_frame": begin
      test_fault_b_hold t = new(env, 512, 64, 150, 225, 600, 0);
      return t;
    end
    "fault_b_hold_frame_end": begin
      test_fault_b_hold t = new(env, 64, 32, 40, 60, 160, 17);
      return t;
    end
    "fault_recovery": begin
      test_fault_recovery t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
