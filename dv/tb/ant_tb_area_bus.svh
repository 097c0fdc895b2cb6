// PACED STREAM AND A QUICK DRAM
// One exposure with a line start every 40 cycles and the shortest blanking, every ready high,
// reads answered 20 to 40 cycles after the AR and writes 5 to 30 cycles after the last W beat, so
// the only stall is the one the test makes.
class test_bus extends test_motion;
  int frames;

  function new(ant_env e, int width, int height);
    super.new(e);
    cfg.width = width;
    cfg.height = height;
    cfg.expn = 1;
    cfg.frac = 2;
    cfg.tnr_en = 1;
    cfg.me_en = 1;
    cfg.period = 40;
    cfg.derive();
    cfg.lto = 60;
    cfg.fto = 160;
    cfg.pitch = 512 * rng.range(1, 3);
  endfunction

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

  virtual function bit restarts(int n);
    return n == 0;
  endfunction

  task send_frames(ref ant_sensor_frame f[$]);
    for (int n = 0; n < frames; n++) begin
      f.push_back(frame(0, 0));
      f[n].gap_max = 0;
      f[n].vblank = f[n].min_vblank();
      send(f[n]);
    end
  endtask

  task expect_ref_valid(bit [1:0] expected, string when);
    bit [31:0] v;
    env.apb.read(ANT_REG_STATUS, v);
    if (v[3:2] != expected)
      ant_log::error($sformatf("%s: REF_VALID {B, A} %02b, expected %02b", when, v[3:2], expected));
  endtask

  task wait_started(int number, string what);
    longint t0 = env.now();
    while (env.sink.frames_started <= number && env.now() - t0 < 100000) env.wait_cycles(1);
    if (env.sink.frames_started <= number)
      ant_log::error($sformatf("%s: frame %0d did not start within 100000 cycles", what, number));
  endtask

  task expect_count(int unsigned counts[ANT_EV_N], int ev, int expected, string name);
    if (int'(counts[ev]) != expected)
      ant_log::error($sformatf("%s counted %0d times, expected %0d", name, counts[ev], expected));
  endtask

  function void check_frames();
    ant_frame_result_t r;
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
  endfunction
endclass

// READ ADDRESS NEVER ACCEPTED
// ARREADY goes low before frame 2 opens, with no read outstanding, so the first AR of frame 2's
// fill waits alone. The read watchdog counts its cycles, the fill fails at line 0, and every frame
// decided while the give-up is pending restarts. ARREADY comes back once frame release_frame has
// started to leave. The waiting AR is then taken and its data discarded, the give-up ends, and
// the next frame runs with release_frame's buffer.
class test_bus_ar_hold extends test_bus;
  // The event pulses two cycles after the RD_WDOG-th waiting cycle and irq follows by one.
  localparam int IRQ_LAG = 2;
  int hold_frame;
  int release_frame;

  // AR watch
  bit watching;  // from the hold until the held AR is taken
  longint offered = -1;  // first cycle of the held AR
  bit [31:0] held_addr;
  bit [7:0] held_len;
  int unstable;
  longint accepted = -1;
  longint held_done = -1;  // its last R beat
  int ar_in_giveup;
  longint next_ar = -1;  // first AR offered after that
  bit [31:0] next_addr;
  longint irq_cycle = -1;

  function new(ant_env e);
    super.new(e, 64, 64);
    cfg.rd_wdog = 300;
    hold_frame = 2;
    release_frame = rng.range(hold_frame + 2, hold_frame + 3);
    frames = release_frame + 3;
  endfunction

  virtual function bit restarts(int n);
    return n == 0 || (n > hold_frame && n <= release_frame);
  endfunction

  task watch_bus();
    longint c;
    forever begin
      @(posedge env.sys.clk);
      c = env.now();
      if (irq_cycle < 0 && env.apb_vif.irq) irq_cycle = c;
      if (watching && accepted < 0) begin
        if (env.axi_vif.arvalid && offered < 0) begin
          offered = c;
          held_addr = env.axi_vif.araddr;
          held_len = env.axi_vif.arlen;
        end else if (offered >= 0 && (!env.axi_vif.arvalid || env.axi_vif.araddr != held_addr ||
                                      env.axi_vif.arlen != held_len)) begin
          unstable++;
        end
        if (env.axi_vif.arvalid && env.axi_vif.arready) accepted = c;
      end else if (accepted >= 0 && held_done < 0) begin
        if (env.axi_vif.arvalid) ar_in_giveup++;
        if (env.axi_vif.rvalid && env.axi_vif.rready && env.axi_vif.rlast) held_done = c;
      end else if (held_done >= 0 && next_ar < 0 && env.axi_vif.arvalid) begin
        next_ar = c;
        next_addr = env.axi_vif.araddr;
      end
    end
  endtask

  virtual task body();
    ant_sensor_frame f[$];
    int unsigned counts[ANT_EV_N];
    bit [31:0] line0 = cfg.base_b;
    bit [31:0] next_line0 = release_frame % 2 == 0 ? cfg.base_a : cfg.base_b;
    longint model_cycle;
    longint t0;

    setup();
    env.apb.write(ANT_REG_IRQ_ENABLE, 32'(1) << ANT_EV_RD_WDOG);
    scene = shift_scene(32'hab0d, '{2, -2, -4, 4, 6, 0, 0, -6, 4, 2, -2, 2, 2, 0, -4, 4});
    ant_log::info($sformatf("ARREADY low from frame %0d to frame %0d: %s", hold_frame, release_frame,
                            cfg.describe()));

    fork
      watch_bus();
    join_none
    send_frames(f);

    // HOLD BEFORE FRAME hold_frame OPENS
    env.wait_until(f[hold_frame].start_cycle - 1 - rng.range(0, 2 * int'(cfg.period)));
    if (env.axi.rd_q.size() != 0 || env.axi_vif.arvalid)
      ant_log::error($sformatf("%0d reads outstanding and ARVALID %0d when ARREADY went low, expected none",
                               env.axi.rd_q.size(), env.axi_vif.arvalid));
    env.axi.hold_ar();
    watching = 1;
    ant_log::info($sformatf("ARREADY low from cycle %0d", env.now()));

    // WATCHDOG ON THE WAITING AR
    t0 = env.now();
    while (irq_cycle < 0 && env.now() - t0 < 20000) env.wait_cycles(1);
    model_cycle = env.model.ev_cycle[ANT_EV_RD_WDOG];
    if (offered < 0) begin
      ant_log::error("no AR offered after ARREADY went low");
    end else begin
      ant_log::info($sformatf("AR %08h len %0d offered from cycle %0d, EV_RD_WDOG seen in cycle %0d, model event in cycle %0d",
                              held_addr, held_len, offered, irq_cycle, model_cycle));
      if (held_addr != line0 || held_len != 8'(cfg.width / 16 - 1))
        ant_log::error($sformatf("held AR %08h len %0d, expected line 0 of buffer B at %08h len %0d",
                                 held_addr, held_len, line0, cfg.width / 16 - 1));
      if (irq_cycle < 0)
        ant_log::error("no EV_RD_WDOG within 20000 cycles of ARREADY going low");
      else if (irq_cycle != offered + longint'(cfg.rd_wdog) + IRQ_LAG)
        ant_log::error($sformatf("EV_RD_WDOG seen %0d cycles after the AR was offered, expected %0d",
                                 irq_cycle - offered, cfg.rd_wdog + IRQ_LAG));
      if (model_cycle < 0 || irq_cycle - model_cycle != IRQ_LAG + 1)
        ant_log::error($sformatf("EV_RD_WDOG seen in cycle %0d, the model counted it in cycle %0d",
                                 irq_cycle, model_cycle));
    end
    expect_ref_valid(2'b00, "after the read give-up");

    // RELEASE ONCE FRAME release_frame LEAVES
    // Its decision precedes its output and the next decision follows its writes, so the release
    // falls between the two.
    wait_started(release_frame, "ARREADY held");
    env.wait_cycles(rng.range(0, 4 * int'(cfg.period)));
    expect_ref_valid(2'b01 << ((release_frame - 1) % 2), "before the release");
    if (accepted >= 0)
      ant_log::error($sformatf("held AR taken in cycle %0d with ARREADY low", accepted));
    env.axi.release_ar();
    ant_log::info($sformatf("ARREADY released in cycle %0d", env.now()));
    t0 = env.now();
    while (held_done < 0 && env.now() - t0 < 2000) env.wait_cycles(1);
    if (held_done < 0)
      ant_log::error("held AR not taken and answered within 2000 cycles of the release");
    else
      ant_log::info($sformatf("held AR taken in cycle %0d, its last beat in cycle %0d", accepted,
                              held_done));
    wait_started(frames - 1, "after the release");
    env.drain();

    // THE AR WAITED ALONE AND NONE FOLLOWED DURING THE GIVE-UP
    if (unstable != 0)
      ant_log::error($sformatf("held AR dropped or changed in %0d cycles before it was taken", unstable));
    if (ar_in_giveup != 0)
      ant_log::error($sformatf("ARVALID high in %0d cycles between the held AR's handshake and its last beat",
                               ar_in_giveup));
    if (next_ar < 0)
      ant_log::error("no AR after the give-up ended");
    else if (next_ar < f[release_frame+1].start_cycle || next_addr != next_line0)
      ant_log::error($sformatf("first AR after the give-up %08h in cycle %0d, expected %08h after frame %0d opened in cycle %0d",
                               next_addr, next_ar, next_line0, release_frame + 1,
                               f[release_frame+1].start_cycle));

    // FRAMES AND EVENTS
    check_frames();
    env.read_counters(counts);
    expect_count(counts, ANT_EV_RD_WDOG, 1, "RD_WDOG");
    expect_count(counts, ANT_EV_RD_ERR, 0, "RD_ERR");
    expect_count(counts, ANT_EV_WR_WDOG, 0, "WR_WDOG");
    expect_count(counts, ANT_EV_B_DEADLINE, 0, "B_DEADLINE");
    expect_count(counts, ANT_EV_REF_RESTART, release_frame - hold_frame + 1, "REF_RESTART");
    expect_count(counts, ANT_EV_FRAME_DONE, frames, "FRAME_DONE");
    expect_ref_valid(2'b11, "at the end");
  endtask
endclass

// W BEFORE AW
// The DRAM raises AWREADY only after it has seen WVALID for the burst, as AXI4 allows. The seed
// picks how: at once, at a random rate, or eight cycles later, so that the burst's W beats are all
// taken before its AW. In the last case the frame's last AW handshake follows its last W beat, and
// B comes 28 to 30 cycles after the AW, which is in time for B_DEADLINE 32 only when the deadline
// starts at the AW.
class test_bus_w_first extends test_bus;
  int aw_percent = 100;
  int aw_wait = 1;

  // Bursts in AW order, from the watcher
  longint aw_cycles[$];
  bit [31:0] aw_addrs[$];
  longint w_last_cycles[$];

  function new(ant_env e);
    super.new(e, 64, 32);
    cfg.wr_wdog = 300;
    cfg.deadline = 32;
    if (e.seed % 3 == 1) aw_wait = 8;
    if (e.seed % 3 == 2) aw_percent = 40;
    frames = 4;
  endfunction

  virtual function void knobs();
    super.knobs();
    env.axi.aw_after_w = 1;
    env.axi.aw_wait = aw_wait;
    env.axi.aw_ready_percent = aw_percent;
    if (aw_wait > 1) begin
      env.axi.b_lat_min = 28;
      env.axi.b_lat_max = 30;
    end
  endfunction

  task watch_bus();
    forever begin
      @(posedge env.sys.clk);
      if (env.axi_vif.awvalid && env.axi_vif.awready) begin
        aw_cycles.push_back(env.now());
        aw_addrs.push_back(env.axi_vif.awaddr);
      end
      if (env.axi_vif.wvalid && env.axi_vif.wready && env.axi_vif.wlast)
        w_last_cycles.push_back(env.now());
    end
  endtask

  virtual task body();
    ant_sensor_frame f[$];
    int unsigned counts[ANT_EV_N];
    int bursts = frames * int'(cfg.height) * ((int'(cfg.width) / 16 + ANT_AXI_MAX_BURST - 1) /
                                              ANT_AXI_MAX_BURST);
    int aw_last = 0;
    bit [31:0] last_line;

    setup();
    scene = shift_scene(32'hf157, '{4, 2, -2, -4, 6, 2});
    ant_log::info($sformatf("AWREADY from %0d cycles after WVALID at %0d%%: %s", aw_wait, aw_percent,
                            cfg.describe()));
    fork
      watch_bus();
    join_none
    send_frames(f);
    wait_started(frames - 1, "W before AW");
    env.drain();

    // EVERY BURST LED BY W
    ant_log::info($sformatf("%0d W beats taken before their AW, %0d bursts", env.axi.w_early_beats,
                            aw_cycles.size()));
    if (aw_cycles.size() != bursts || w_last_cycles.size() != bursts)
      ant_log::error($sformatf("%0d AW handshakes and %0d last W beats, expected %0d bursts",
                               aw_cycles.size(), w_last_cycles.size(), bursts));
    if (env.axi.w_early_beats < bursts)
      ant_log::error($sformatf("%0d W beats taken before their AW, expected at least one per burst",
                               env.axi.w_early_beats));
    for (int i = 0; i < aw_cycles.size() && i < w_last_cycles.size(); i++) begin
      last_line = (aw_addrs[i] >= cfg.base_b ? cfg.base_b : cfg.base_a) +
          32'(cfg.height - 1) * 32'(cfg.pitch);
      if (aw_addrs[i] == last_line && aw_cycles[i] > w_last_cycles[i]) aw_last++;
    end
    ant_log::info($sformatf("%0d of %0d frames with their last AW after their last W beat", aw_last,
                            frames));
    if (aw_wait > 1 && aw_last == 0)
      ant_log::error("no frame had its last AW after its last W beat, the deadline case was not reached");

    // FRAMES AND EVENTS
    check_frames();
    env.read_counters(counts);
    expect_count(counts, ANT_EV_WR_WDOG, 0, "WR_WDOG");
    expect_count(counts, ANT_EV_B_DEADLINE, 0, "B_DEADLINE");
    expect_count(counts, ANT_EV_REF_RESTART, 1, "REF_RESTART");
    expect_count(counts, ANT_EV_FRAME_DONE, frames, "FRAME_DONE");
    expect_ref_valid(2'b11, "at the end");
  endtask
endclass

// READ DATA WITHHELD WHILE ARS ARE TAKEN
// From the AR of line hold_line of frame 2's reference on, the DRAM sends no R beat and raises
// ARREADY one cycle in 100 to 250. The reads stay outstanding, so the read watchdog runs from the
// last R beat and the AR handshakes that follow do not restart it. The fill fails at hold_line
// and frame 2 leaves whole. The data comes back once frame release_frame has started to leave and
// is discarded. Every frame decided while the give-up is pending restarts, and so does the one
// after frame 2 whatever the release, because frame 2's buffer is invalid.
class test_bus_r_hold extends test_bus;
  // The event pulses two cycles after the RD_WDOG-th waiting cycle and irq follows by one.
  localparam int IRQ_LAG = 2;
  int hold_frame;
  int hold_line;
  int release_frame;
  int first_ref;  // first frame after the hold that runs with its reference
  bit [31:0] hold_addr;

  // Bus watch
  longint irq_cycle = -1;
  longint held_ar = -1;  // handshake of the AR from which R is withheld
  longint r_last = -1;  // last R beat before irq
  int outstanding;
  bit released;
  longint held_done = -1;  // last R beat of the withheld reads
  longint ar_cycles[$];
  longint offer_cycles[$];  // first cycle of every AR offer
  bit [31:0] offer_addrs[$];

  function new(ant_env e);
    super.new(e, 64, 64);
    cfg.rd_wdog = 300;
    hold_frame = 2;
    hold_line = rng.range(1, 30);
    release_frame = hold_frame + e.seed % 3;
    first_ref = (release_frame > hold_frame ? release_frame : hold_frame + 1) + 1;
    frames = first_ref + 2;
  endfunction

  virtual function void knobs();
    super.knobs();
    env.axi.ar_pace_min = 100;
    env.axi.ar_pace_max = 250;
  endfunction

  virtual function bit restarts(int n);
    return n == 0 || (n > hold_frame && n < first_ref);
  endfunction

  task watch_bus();
    longint c;
    bit waiting = 0;  // an AR offered and not yet taken
    forever begin
      @(posedge env.sys.clk);
      c = env.now();
      if (irq_cycle < 0 && env.apb_vif.irq) irq_cycle = c;
      if (env.axi_vif.arvalid && !waiting) begin
        offer_cycles.push_back(c);
        offer_addrs.push_back(env.axi_vif.araddr);
      end
      waiting = env.axi_vif.arvalid && !env.axi_vif.arready;
      if (env.axi_vif.arvalid && env.axi_vif.arready) begin
        ar_cycles.push_back(c);
        if (held_ar < 0 && env.axi_vif.araddr == hold_addr) held_ar = c;
        outstanding++;
      end
      if (env.axi_vif.rvalid && env.axi_vif.rready) begin
        if (irq_cycle < 0) r_last = c;
        if (env.axi_vif.rlast) begin
          outstanding--;
          if (released && outstanding == 0 && held_done < 0) held_done = c;
        end
      end
    end
  endtask

  virtual task body();
    ant_sensor_frame f[$];
    int unsigned counts[ANT_EV_N];
    bit [31:0] next_line0 = first_ref % 2 == 0 ? cfg.base_b : cfg.base_a;
    longint expiry;
    longint model_cycle;
    longint t0;
    int held_reads;
    int ar_counted = 0;
    int first_after = -1;

    hold_addr = cfg.base_b + 32'(hold_line) * 32'(cfg.pitch);
    setup();
    env.apb.write(ANT_REG_IRQ_ENABLE, 32'(1) << ANT_EV_RD_WDOG);
    scene = shift_scene(32'h4e1d, '{-2, 4, 2, -4, 0, 6, -6, 2, 4, -2, 2, 0});
    ant_log::info($sformatf("R withheld from line %0d of frame %0d's reference until frame %0d: %s",
                            hold_line, hold_frame, release_frame, cfg.describe()));

    // Frame hold_frame is the first to read buffer B, so the address marks its fill.
    env.axi.hold_r_at(hold_addr);
    fork
      watch_bus();
    join_none
    send_frames(f);

    // WATCHDOG FROM THE LAST R BEAT
    t0 = env.now();
    while (irq_cycle < 0 && env.now() - t0 < 40000) env.wait_cycles(1);
    expiry = r_last + longint'(cfg.rd_wdog);
    model_cycle = env.model.ev_cycle[ANT_EV_RD_WDOG];
    foreach (ar_cycles[i]) if (ar_cycles[i] > r_last && ar_cycles[i] <= expiry) ar_counted++;
    if (held_ar < 0) begin
      ant_log::error($sformatf("no AR for line %0d of buffer B at %08h", hold_line, hold_addr));
    end else begin
      ant_log::info($sformatf("R withheld from the AR in cycle %0d, last R beat in cycle %0d, %0d AR handshakes in the next %0d cycles, EV_RD_WDOG seen in cycle %0d, model event in cycle %0d",
                              held_ar, r_last, ar_counted, cfg.rd_wdog, irq_cycle, model_cycle));
      if (ar_counted == 0)
        ant_log::error("no AR handshake while the watchdog ran, the case was not reached");
      if (irq_cycle < 0)
        ant_log::error("no EV_RD_WDOG within 40000 cycles");
      else if (irq_cycle != expiry + IRQ_LAG + 1)
        ant_log::error($sformatf("EV_RD_WDOG seen %0d cycles after the last R beat, expected %0d",
                                 irq_cycle - r_last, cfg.rd_wdog + IRQ_LAG + 1));
      if (model_cycle < 0 || irq_cycle - model_cycle != IRQ_LAG + 1)
        ant_log::error($sformatf("EV_RD_WDOG seen in cycle %0d, the model counted it in cycle %0d",
                                 irq_cycle, model_cycle));
    end
    expect_ref_valid(2'b00, "after the read give-up");

    // RELEASE ONCE FRAME release_frame LEAVES
    // Its decision precedes its output and the next decision follows its writes, so the release
    // falls between the two.
    wait_started(release_frame, "R withheld");
    env.wait_cycles(rng.range(0, 4 * int'(cfg.period)));
    expect_ref_valid(release_frame - 1 > hold_frame ? 2'b01 << ((release_frame - 1) % 2) : 2'b00,
                     "before the release");
    held_reads = outstanding;
    released = 1;
    env.axi.release_r();
    ant_log::info($sformatf("R released in cycle %0d with %0d reads outstanding", env.now(),
                            held_reads));
    t0 = env.now();
    while (held_done < 0 && env.now() - t0 < 2000) env.wait_cycles(1);
    if (held_done < 0)
      ant_log::error("withheld reads not answered within 2000 cycles of the release");
    wait_started(frames - 1, "after the release");
    env.drain();

    // NO AR FROM THE EXPIRY UNTIL THE NEXT FILL
    // An AR offered in the expiry cycle may stay until it is taken. The first one offered later
    // opens the fill of frame first_ref.
    foreach (offer_cycles[i])
    if (offer_cycles[i] > expiry) begin
      first_after = i;
      break;
    end
    if (first_after < 0)
      ant_log::error("no AR after the give-up ended");
    else if (offer_cycles[first_after] <= held_done ||
             offer_cycles[first_after] < f[first_ref].start_cycle ||
             offer_addrs[first_after] != next_line0)
      ant_log::error($sformatf("first AR after the expiry %08h in cycle %0d, expected %08h after the withheld data came back in cycle %0d and frame %0d opened in cycle %0d",
                               offer_addrs[first_after], offer_cycles[first_after], next_line0,
                               held_done, first_ref, f[first_ref].start_cycle));

    // FRAMES AND EVENTS
    check_frames();
    env.read_counters(counts);
    expect_count(counts, ANT_EV_RD_WDOG, 1, "RD_WDOG");
    expect_count(counts, ANT_EV_RD_ERR, 0, "RD_ERR");
    expect_count(counts, ANT_EV_WR_WDOG, 0, "WR_WDOG");
    expect_count(counts, ANT_EV_B_DEADLINE, 0, "B_DEADLINE");
    expect_count(counts, ANT_EV_REF_RESTART, first_ref - hold_frame, "REF_RESTART");
    expect_count(counts, ANT_EV_FRAME_DONE, frames, "FRAME_DONE");
    expect_ref_valid(2'b11, "at the end");
  endtask
endclass

// TEST FACTORY
function automatic ant_test make_test_bus(string name, ant_env env);
  case (name)
    "bus_ar_never_accepted": begin
      test_bus_ar_hold t = new(env);
      return t;
    end
    "bus_w_before_aw": begin
      test_bus_w_first t = new(env);
      return t;
    end
    "bus_r_withheld": begin
      test_bus_r_hold t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
