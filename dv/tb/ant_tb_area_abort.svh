// READ GIVE-UP AGAINST A FILL START
// Frame 2's fill meets SLVERR on the first beat of line 8 with 16 reads owed, and the DRAM then
// holds every R beat, so the read watchdog expires RD_WDOG cycles after the error beat. Frame 3
// restarts and writes in full, and frame 4 follows it after the shortest blanking. Each position
// of the sweep resets the block and moves frame 4's start beat by one cycle against the expiry.
// The held beats come back once frame 5's output has started.
//
// The ports place frame 4's decision only between two cycles after its start beat and its first
// output beat, so the model lists every outcome the specification allows for that window and the
// block must show one of them. A later start cannot give an earlier decision, so across the
// sweep the block must keep the reference up to one position and restart from the next.
typedef struct {
  int offset;  // frame 4's start beat minus the expiry
  bit resolved;
  bit restarted;
  int allowed;  // outcomes the model allowed
} ant_abort_position_t;

class test_abort_fill_start extends test_motion;
  localparam int READS = 16;
  localparam int ERROR_LINE = 8;
  localparam int FRAMES = 8;
  localparam int IRQ_LAG = 3;  // expiry to irq: event pulse two cycles later, irq one more
  localparam int GATE_LIMIT = 200;
  int first_offset;
  int last_offset;
  ant_abort_position_t positions[$];

  // Read steering, at the negative edge
  bit [31:0] error_addr;
  bit gate;
  bit withhold;
  int gate_cycles;
  longint error_cycle;
  int reads_at_error;

  // Ports of the current epoch
  longint sof[$];
  longint out_first[$];
  bit out_restart[$];
  longint irq_rise;
  bit irq_last;
  int resolved_count;
  ant_ref_outcome_t resolved_choices[$];
  bit resolved_restart;
  int unsigned resolved_number;

  function new(ant_env e, int first, int last);
    super.new(e);
    first_offset = first;
    last_offset = last;
    cfg.width = 64;
    cfg.height = 32;
    cfg.expn = 1;
    cfg.frac = 2;
    cfg.tnr_en = 1;
    cfg.me_en = 1;
    cfg.period = 40;
    cfg.derive();
    cfg.lto = 60;
    cfg.fto = 160;
    cfg.rd_wdog = 6000;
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

  // READ STEERING
  // The responder picks its next R beat at the positive edge, so the knob is set half a cycle
  // ahead. The error beat waits until 16 reads are owed, because a frame with a free read slot
  // would issue an AR, which restarts the watchdog count.
  task steer();
    bit next_error;
    int owed;
    forever begin
      @(negedge env.sys.clk);
      if (!env.sys.rst_n) continue;
      if (withhold) begin
        env.axi.r_gap_percent = 100;
        continue;
      end
      if (!gate) begin
        env.axi.r_gap_percent = 0;
        continue;
      end
      if (env.axi_vif.rvalid && env.axi_vif.rready && env.axi_vif.rresp != ANT_AXI_RESP_OKAY) begin
        error_cycle = env.now();
        reads_at_error = env.axi.rd_q.size() + int'(env.axi_vif.arvalid && env.axi_vif.arready);
        gate = 0;
        withhold = 1;
        env.axi.r_gap_percent = 100;
        continue;
      end
      next_error = env.axi_vif.rvalid ?
          (env.axi_vif.rlast && env.axi.rd_q.size() > 1 && env.axi.rd_q[1].addr == error_addr) :
          (env.axi.rd_q.size() > 0 && env.axi.rd_q[0].addr == error_addr && env.axi.r_beat == 0);
      owed = env.axi.rd_q.size() - int'(env.axi_vif.rvalid && env.axi_vif.rlast) +
          int'(env.axi_vif.arvalid && env.axi_vif.arready);
      if (next_error && owed < READS && gate_cycles < GATE_LIMIT) begin
        gate_cycles++;
        env.axi.r_gap_percent = 100;
      end else begin
        env.axi.r_gap_percent = 0;
      end
    end
  endtask

  // PORT WATCH
  // Frame starts, each output frame's first beat and restart bit, and the rise of irq. The first
  // output beat bounds the frame's decision, and names the outcome of a frame the model holds.
  task watch();
    longint c;
    int unsigned number;
    forever begin
      @(posedge env.sys.clk);
      c = env.now();
      if (!env.sys.rst_n) begin
        sof.delete();
        out_first.delete();
        out_restart.delete();
        irq_rise = -1;
        irq_last = 0;
        continue;
      end
      if (env.sen.tvalid && env.sen.tuser[ANT_S_TUSER_SOF] &&
          env.sen.tuser[ANT_S_TUSER_EXP_LSB+:2] == 2'd0)
        sof.push_back(c);
      if (env.out.tvalid && env.out.tready && env.out.tuser[0]) begin
        env.model.decision_by(out_first.size(), c - 1);
        out_first.push_back(c);
        out_restart.push_back(env.out.tuser[7]);
      end
      if (env.apb_vif.irq && !irq_last && irq_rise < 0) irq_rise = c;
      irq_last = env.apb_vif.irq;
      if (env.model.held != null) begin
        number = env.model.held.f.number;
        if (out_restart.size() > int'(number)) begin
          resolved_number = number;
          resolved_choices = env.model.held.choices;
          resolved_restart = out_restart[number];
          resolved_count = env.model.resolve(out_restart[number]);
          ant_log::info($sformatf("frame %0d shows restart %0d, %0d of the %0d allowed outcomes match",
                                  number, resolved_restart, resolved_count,
                                  resolved_choices.size()));
        end
      end
    end
  endtask

  function string describe(ant_ref_outcome_t o);
    string decision = o.use_ref ? "reference" : "restart";
    string window = o.aborted ? "aborted" : "clean";
    if (o.fail_line >= 0) decision = $sformatf("%s failed at line %0d", decision, o.fail_line);
    return $sformatf("%s, own window %s, decided %0d to %0d", decision, window, o.first, o.last);
  endfunction

  task position(int offset, bit reset);
    ant_sensor_frame f[FRAMES];
    ant_frame_result_t r;
    ant_abort_position_t pos;
    int unsigned counts[ANT_EV_N];
    longint expiry;
    longint start;
    longint t0;
    int seen;
    bit [31:0] v;
    bit expect_restart;

    cfg.pitch = 512 * rng.range(1, 3);
    if (reset) begin
      env.reset_dut();
      first_access_after_reset();
    end
    setup();
    env.apb.write(ANT_REG_IRQ_ENABLE, 32'(1) << ANT_EV_RD_WDOG);
    error_addr = cfg.base_b + 32'(ERROR_LINE) * 32'(cfg.pitch);
    env.read_error(error_addr, error_addr + 31, ANT_AXI_RESP_SLVERR);
    error_cycle = -1;
    irq_rise = -1;
    reads_at_error = 0;
    gate_cycles = 0;
    resolved_count = -1;
    resolved_choices.delete();
    withhold = 0;
    gate = 1;
    pos.offset = offset;
    pos.resolved = 0;
    pos.allowed = 0;

    // FRAMES 0 TO 2, ERROR IN FRAME 2
    for (int n = 0; n < FRAMES; n++) begin
      f[n] = frame(0, 0);
      f[n].gap_max = 0;
      f[n].vblank = f[n].min_vblank();
    end
    for (int n = 0; n < 3; n++) send(f[n]);
    t0 = env.now();
    while (error_cycle < 0 && env.now() - t0 < 20000) env.wait_cycles(1);
    if (error_cycle < 0) begin
      ant_log::error($sformatf("offset %0d: no error beat on line %0d of frame 2", offset,
                               ERROR_LINE));
      gate = 0;
      env.clear_errors();
      env.drain();
      return;
    end
    expiry = error_cycle + longint'(cfg.rd_wdog);
    if (reads_at_error != READS)
      ant_log::error($sformatf("offset %0d: %0d reads owed at the error beat in cycle %0d, expected %0d",
                               offset, reads_at_error, error_cycle, READS));

    // The window goes once the model has taken frame 2, so no later fill meets it.
    t0 = env.now();
    while (env.model.last_processed < 2 && env.now() - t0 < 20000) env.wait_cycles(1);
    env.clear_errors();

    // FRAMES 3 AND 4 PLACED AGAINST THE EXPIRY
    // A frame's start beat comes in the cycle after its start cycle.
    start = expiry + offset - 1 - longint'((cfg.height + f[3].vblank) * cfg.line_period());
    if (start < env.sensor.next_start || start < env.now() + 4)
      ant_log::error($sformatf("offset %0d: frame 3 would start in cycle %0d, before frame 2 ends",
                               offset, start));
    env.sensor.start_at(start);
    for (int n = 3; n < FRAMES; n++) send(f[n]);

    // RELEASE ONCE FRAME 5 HAS DECIDED
    t0 = env.now();
    while (out_first.size() < 6 && env.now() - t0 < 20000) env.wait_cycles(1);
    if (out_first.size() < 6)
      ant_log::error($sformatf("offset %0d: only %0d output frames started within 20000 cycles, the R beats are released anyway",
                               offset, out_first.size()));
    env.wait_cycles(2 * cfg.line_period());
    withhold = 0;
    env.drain();

    // THE CASE TOOK PLACE
    ant_log::info($sformatf("offset %0d: error beat in cycle %0d with %0d reads owed after %0d held cycles, expiry in cycle %0d, frame 4 started in cycle %0d and left from cycle %0d",
                            offset, error_cycle, reads_at_error, gate_cycles, expiry,
                            sof.size() > 4 ? sof[4] : -1, out_first.size() > 4 ? out_first[4] : -1));
    if (env.model.ev_cycle[ANT_EV_RD_WDOG] != expiry)
      ant_log::error($sformatf("offset %0d: the model saw the read watchdog in cycle %0d, expected %0d",
                               offset, env.model.ev_cycle[ANT_EV_RD_WDOG], expiry));
    if (irq_rise != expiry + IRQ_LAG)
      ant_log::error($sformatf("offset %0d: irq rose in cycle %0d, expected %0d after the expiry in cycle %0d",
                               offset, irq_rise, expiry + IRQ_LAG, expiry));
    if (sof.size() != FRAMES) begin
      ant_log::error($sformatf("offset %0d: %0d frame starts, expected %0d", offset, sof.size(),
                               FRAMES));
      return;
    end
    if (sof[4] != expiry + offset)
      ant_log::error($sformatf("offset %0d: frame 4 started in cycle %0d, %0d after the expiry",
                               offset, sof[4], sof[4] - expiry));
    if (env.model.refm.giveups.size() != 1 || env.model.refm.giveups[0].ended < 0 ||
        out_first.size() < 6 || env.model.refm.giveups[0].ended <= out_first[5])
      ant_log::error($sformatf("offset %0d: the give-up did not end after frame 5's first output beat",
                               offset));

    // NO AR FROM THE ERROR BEAT UNTIL FRAME 6
    seen = 0;
    foreach (env.axi.ar_log[i])
    if (env.axi.ar_log[i].offered > error_cycle && env.axi.ar_log[i].offered < sof[6]) begin
      seen++;
      if (seen <= 3)
        ant_log::error($sformatf("offset %0d: AR of %08h offered in cycle %0d, after the error beat and before frame 6",
                                 offset, env.axi.ar_log[i].addr, env.axi.ar_log[i].offered));
    end

    // FRAME 4'S OUTCOME AMONG THOSE ALLOWED
    // With a single outcome the model did not hold the frame, and the scoreboard compares it.
    if (out_restart.size() <= 4) begin
      ant_log::error($sformatf("offset %0d: frame 4 did not leave", offset));
    end else if (resolved_count < 0) begin
      pos.resolved = 1;
      pos.restarted = out_restart[4];
      pos.allowed = 1;
    end else begin
      pos.resolved = 1;
      pos.restarted = resolved_restart;
      pos.allowed = resolved_choices.size();
      foreach (resolved_choices[i])
        ant_log::info($sformatf("offset %0d: frame 4 may show %s", offset,
                                describe(resolved_choices[i])));
      if (resolved_number != 4)
        ant_log::error($sformatf("offset %0d: the model held frame %0d, not frame 4", offset,
                                 resolved_number));
      if (resolved_count != 1)
        ant_log::error($sformatf("offset %0d: frame 4 showed restart %0d, which %0d allowed outcomes have",
                                 offset, resolved_restart, resolved_count));
    end

    // A start beat two cycles or less before the expiry puts the decision at or after it.
    if (sof[4] + 2 >= expiry && pos.resolved && !pos.restarted)
      ant_log::error($sformatf("offset %0d: frame 4 kept its reference with its decision at or after the expiry",
                               offset));

    // EVERY FRAME
    for (int n = 0; n < FRAMES; n++) begin
      if (!env.sb.result_of(env.sb.epoch, n, r)) begin
        ant_log::error($sformatf("offset %0d: frame %0d never closed", offset, n));
        continue;
      end
      expect_restart = n == 0 || n == 3 || n == 5;
      if (n == 4) expect_restart = pos.restarted;
      if (r.restarted != expect_restart)
        ant_log::error($sformatf("offset %0d: frame %0d restarted %0d, expected %0d", offset, n,
                                 r.restarted, expect_restart));
      if (!r.whole || r.errors != 0 || r.unpredictable)
        ant_log::error($sformatf("offset %0d: frame %0d did not match", offset, n));
    end

    // EVENTS AND BUFFERS
    env.check_counters();
    env.read_counters(counts);
    if (counts[ANT_EV_RD_ERR] != 1)
      ant_log::error($sformatf("offset %0d: RD_ERR counted %0d times, expected once", offset,
                               counts[ANT_EV_RD_ERR]));
    if (counts[ANT_EV_RD_WDOG] != 1)
      ant_log::error($sformatf("offset %0d: RD_WDOG counted %0d times, expected once", offset,
                               counts[ANT_EV_RD_WDOG]));
    if (counts[ANT_EV_REF_RESTART] != 3 + int'(pos.restarted))
      ant_log::error($sformatf("offset %0d: REF_RESTART counted %0d times, expected %0d", offset,
                               counts[ANT_EV_REF_RESTART], 3 + int'(pos.restarted)));
    if (counts[ANT_EV_FRAME_DONE] != FRAMES)
      ant_log::error($sformatf("offset %0d: FRAME_DONE counted %0d times, expected %0d", offset,
                               counts[ANT_EV_FRAME_DONE], FRAMES));
    for (int ev = ANT_EV_WR_ERR; ev <= ANT_EV_B_DEADLINE; ev++)
    if (ev != ANT_EV_RD_WDOG && counts[ev] != 0)
      ant_log::error($sformatf("offset %0d: event %0d counted %0d times", offset, ev, counts[ev]));
    env.apb.read(ANT_REG_STATUS, v);
    if (v[3:2] != 2'b11)
      ant_log::error($sformatf("offset %0d: REF_VALID {B, A} %02b at the end, expected 11", offset,
                               v[3:2]));
    positions.push_back(pos);
  endtask

  virtual task body();
    bit kept = 0;
    bit restarted = 0;
    int last_kept = 0;
    int first_restart = 0;
    env.model.outcome_by_test = 1;
    env.max_cycles = 4000000;
    scene = shift_scene(32'hab07, '{4, -2, -6, 2, 8, 0, -2, -4, 6, 6, -8, 2, 2, -2, 0, 4});
    fork
      steer();
      watch();
    join_none
    ant_log::info($sformatf("frame 4 started from %0d to %0d cycles after the read watchdog expiry: %s",
                            first_offset, last_offset, cfg.describe()));
    for (int k = first_offset; k <= last_offset; k++) position(k, k != first_offset);

    // ONE SWITCH ACROSS THE SWEEP
    foreach (positions[i]) begin
      string shown = positions[i].restarted ? "restarted" : "kept its reference";
      if (!positions[i].resolved) continue;
      ant_log::info($sformatf("offset %0d: frame 4 %s, %0d outcomes allowed", positions[i].offset,
                              shown, positions[i].allowed));
      if (positions[i].restarted) begin
        if (!restarted) first_restart = positions[i].offset;
        restarted = 1;
      end else begin
        if (restarted)
          ant_log::error($sformatf("frame 4 kept its reference at offset %0d after restarting at offset %0d",
                                   positions[i].offset, first_restart));
        kept = 1;
        last_kept = positions[i].offset;
      end
    end
    if (!kept || !restarted)
      ant_log::error($sformatf("the sweep from offset %0d to %0d %s, so no fill start met the expiry",
                               first_offset, last_offset,
                               kept ? "never restarted frame 4" : "never kept frame 4's reference"));
    else
      ant_log::info($sformatf("frame 4 kept its reference up to offset %0d and restarted from offset %0d, so its fill started in the expiry cycle at offset %0d",
                              last_kept, first_restart, last_kept));
  endtask
endclass

// TEST FACTORY
function automatic ant_test make_test_abort(string name, ant_env env);
  case (name)
    "abort_fill_start": begin
      test_abort_fill_start t = new(env, -18, 2);
      return t;
    end
    default: return null;
  endcase
endfunction
