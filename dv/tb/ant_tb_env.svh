// ENVIRONMENT
// One monitor process samples every port at each edge, feeds the model exactly what the block
// takes, and runs the scoreboard and the progress watchdog.
class ant_env;
  virtual ant_sys_if sys;
  virtual ant_sensor_if sen;
  virtual ant_out_if out;
  virtual ant_axi_if axi_vif;
  virtual ant_apb_if apb_vif;
  longint unsigned seed;
  string test_name;
  ant_rng rng;

  ant_model model;
  ant_sensor_driver sensor;
  ant_axi_responder axi;
  ant_apb_driver apb;
  ant_out_sink sink;
  ant_scoreboard sb;

  int live_edges;  // edges since rst_n rose
  int resets;
  longint release_cycle;  // edge after which rst_n is high
  longint progress_limit = 60000;
  longint max_cycles = 2000000;
  bit counter_check[ANT_EV_N];
  bit finished;

  function new(virtual ant_sys_if s, virtual ant_sensor_if se, virtual ant_out_if o,
               virtual ant_axi_if a, virtual ant_apb_if p, longint unsigned seed_value,
               string name);
    sys = s;
    sen = se;
    out = o;
    axi_vif = a;
    apb_vif = p;
    seed = seed_value;
    test_name = name;
    rng = new(seed, 1);
    model = new();
    sensor = new(sen, sys, ant_rng::make(seed, 2));
    axi = new(axi_vif, sys, ant_rng::make(seed, 3));
    apb = new(apb_vif, sys);
    sink = new(out, sys, ant_rng::make(seed, 4));
    sb = new(model, axi, sink);
    foreach (counter_check[i]) counter_check[i] = 1;
    void'($value$plusargs("PROGRESS_LIMIT=%d", progress_limit));
    trace_events = $test$plusargs("TRACE_EVENTS");
    axi.trace = $test$plusargs("TRACE_AXI");
  endfunction

  function longint now();
    return longint'(sys.cycle);
  endfunction

  function bit live();
    return sys.rst_n && live_edges >= 3;
  endfunction

  task start();
    apb.idle();
    fork
      sensor.run();
      axi.run();
      sink.run();
      monitor();
    join_none
  endtask

  // MONITOR
  task monitor();
    bit in_reset = 1;
    longint c;
    model.reset();
    forever begin
      @(posedge sys.clk);
      c = longint'(sys.cycle);
      if (!sys.rst_n) begin
        if (!in_reset) begin
          ant_log::info($sformatf("reset asserted at cycle %0d", c));
          sb.on_reset(c, model.split());
        end
        in_reset = 1;
        live_edges = 0;
        feed_cuts(c);
        continue;
      end
      feed_cuts(c);
      in_reset = 0;
      if (live_edges < 3) live_edges++;
      if (live_edges >= 3) begin
        if (apb_vif.psel && apb_vif.penable && apb_vif.pready && apb_vif.pwrite)
          model.apb_write(apb_vif.paddr, apb_vif.pwdata, c);
        if (sen.tvalid) model.sensor_beat(c, sen.tdata, sen.tuser, sen.tlast);
        else model.advance(c);
        model.bus_edge(bus_edge());
      end
      if (trace_events) trace(c);
      sb.step(c);
      watchdog(c);
    end
  endtask

  // The sensor runs on through a reset, so the models of cut frames take its beats as they come.
  function void feed_cuts(longint c);
    foreach (sb.cuts[i])
    if (sen.tvalid) sb.cuts[i].model.sensor_beat(c, sen.tdata, sen.tuser, sen.tlast);
    else sb.cuts[i].model.advance(c);
  endfunction

  function ant_bus_edge_t bus_edge();
    ant_bus_edge_t e;
    e.ar_offered = axi_vif.arvalid;
    e.ar = axi_vif.arvalid && axi_vif.arready;
    e.ar_addr = axi_vif.araddr;
    e.r = axi_vif.rvalid && axi_vif.rready;
    e.r_last = axi_vif.rlast;
    e.r_error = axi_vif.rresp[1];
    e.aw_offered = axi_vif.awvalid;
    e.aw = axi_vif.awvalid && axi_vif.awready;
    e.aw_addr = axi_vif.awaddr;
    e.w_offered = axi_vif.wvalid;
    e.w = axi_vif.wvalid && axi_vif.wready;
    e.w_last = axi_vif.wlast;
    e.b = axi_vif.bvalid && axi_vif.bready;
    return e;
  endfunction

  // EVENT TRACE
  bit trace_events;
  int unsigned traced[ANT_EV_N];

  function void trace(longint c);
    for (int i = 0; i < ANT_EV_N; i++)
    if (model.cnt[i] != traced[i]) begin
      ant_log::info($sformatf("model event %0d at cycle %0d, count %0d", i, c, model.cnt[i]));
      traced[i] = model.cnt[i];
    end
  endfunction

  function void watchdog(longint c);
    if (finished) return;
    if (sb.pending() && c - sink.last_cycle > progress_limit && c - sb.epoch_start > progress_limit)
      abort($sformatf("no output for %0d cycles while frame %0d is expected", progress_limit,
                      sb.cur != null ? sb.cur.number : model.out_q[0].number));
    if (c > max_cycles) abort($sformatf("test ran past %0d cycles", max_cycles));
  endfunction

  function void abort(string why);
    ant_log::error({"watchdog: ", why});
    report();
    $finish;
  endfunction

  // RESET
  task reset_dut(int cycles = 8);
    @(posedge sys.clk);
    sys.rst_n <= 1'b0;
    repeat (cycles) @(posedge sys.clk);
    sys.rst_n <= 1'b1;
    release_cycle = now();
    resets++;
  endtask

  task wait_cycles(longint n);
    repeat (n) @(posedge sys.clk);
  endtask

  task wait_until(longint cycle);
    while (now() < cycle) @(posedge sys.clk);
  endtask

  task wait_sensor_idle();
    while (!sensor.idle()) @(posedge sys.clk);
  endtask

  // REGISTERS
  task write_set(ant_tb_cfg cfg, bit commit = 1);
    ant_reg_write_t q[$];
    cfg.writes(q);
    foreach (q[i]) apb.write(q[i].addr, q[i].data);
    if (commit) apb.write(ANT_REG_COMMAND, 32'h1);
  endtask

  task write_tables(ant_tb_tables t);
    for (int b = 0; b < 2; b++) begin
      apb.write(ANT_REG_TBL_CTRL, {18'd0, 2'(ANT_TBL_NOISE), 3'd0, 1'(b), 8'd0});
      for (int i = 0; i < 24; i++) apb.write(ANT_REG_TBL_DATA, t.noise[b][i]);
      apb.write(ANT_REG_TBL_CTRL, {18'd0, 2'(ANT_TBL_SIGMA), 3'd0, 1'(b), 8'd0});
      for (int i = 0; i < 64; i++) apb.write(ANT_REG_TBL_DATA, {16'd0, t.sigma[b][i]});
      apb.write(ANT_REG_TBL_CTRL, {18'd0, 2'(ANT_TBL_ALPHA), 3'd0, 1'(b), 8'd0});
      for (int i = 0; i < 64; i++) apb.write(ANT_REG_TBL_DATA, {24'd0, t.alpha[b][i]});
    end
  endtask

  // ERRORS BY ADDRESS
  function void read_error(bit [31:0] lo, bit [31:0] hi, bit [1:0] resp);
    axi.rd_err.push_back('{lo, hi, resp});
    model.set_read_error(lo, hi, resp);
  endfunction

  function void write_error(bit [31:0] lo, bit [31:0] hi, bit [1:0] resp);
    axi.wr_err.push_back('{lo, hi, resp});
    model.set_write_error(lo, hi, resp);
  endfunction

  // Errors end for the responder and the model together.
  function void clear_errors();
    axi.rd_err.delete();
    axi.wr_err.delete();
    model.clear_errors();
  endfunction

  task read_counters(output int unsigned v[ANT_EV_N]);
    bit [31:0] r;
    for (int i = 0; i < ANT_EV_N; i++) begin
      apb.read(ANT_REG_CNT_BASE + 12'(4 * i), r);
      v[i] = r[15:0];
    end
  endtask

  // END OF TEST
  // Waits until the sensor is done, every expected frame is out and the bus is quiet.
  task drain(longint limit = 400000);
    longint t0;
    wait_sensor_idle();
    t0 = now();
    while (now() - t0 < limit) begin
      @(posedge sys.clk);
      if (!sb.pending() && !sb.cut_pending() && axi.idle() && sink.beats.size() == 0 &&
          now() - sink.last_cycle > 2000 && now() - t0 > 4000)
        break;
    end
    wait_cycles(200);
  endtask

  task check_counters();
    bit [31:0] v;
    for (int i = 0; i < ANT_EV_N; i++) begin
      apb.read(ANT_REG_CNT_BASE + 12'(4 * i), v);
      if (counter_check[i] && model.cnt_exact[i] && v[15:0] != 16'(model.cnt[i]))
        ant_log::error_always($sformatf("event counter %0d: block %0d, model %0d", i, v[15:0],
                                 model.cnt[i]));
      else if (v[15:0] != 0 || model.cnt[i] != 0)
        ant_log::info($sformatf("event counter %0d: block %0d, model %0d%s", i, v[15:0],
                                model.cnt[i], (counter_check[i] && model.cnt_exact[i]) ? "" :
                                " (not compared)"));
    end
  endtask

  function void report();
    if (finished) return;
    finished = 1;
    sb.final_check(now());
    if (axi.unwritten_reads != 0)
      ant_log::error($sformatf("%0d read beats of memory never written", axi.unwritten_reads));
    ant_log::info({"scoreboard: ", sb.summary()});
    ant_log::info($sformatf(
                  "bus: %0d read bursts (max %0d queued), %0d write beats, %0d read and %0d write errors answered",
                  axi.reads, axi.max_reads_out, axi.writes, axi.read_errors, axi.write_errors));
    ant_log::info($sformatf("sensor beats %0d, output beats %0d, cycles %0d", sensor.beats_sent,
                            sink.count, now()));
    if (sb.frames_checked == 0) ant_log::error("no output frame was checked");
    if (ant_log::errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else
      $display("TEST FAILED %s seed %0d: %0d errors, first: %s", test_name, seed, ant_log::errors,
               ant_log::first_error);
  endfunction
endclass
