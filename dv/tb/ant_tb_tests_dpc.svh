// DEFECT CORRECTION
// Defects are stuck sensor pixels and keep their value in every frame. Exposure 0 of the static
// scene lies close to saturation, so its defects are cold. Exposures 1 and 2 get both kinds.
class test_dpc extends ant_test;
  localparam bit [11:0] HOT = 12'd4095;
  localparam bit [11:0] COLD = 12'd0;
  int loaded;  // entries the map should hold

  function new(ant_env e);
    super.new(e);
  endfunction

  function void defect(int e, int y, int x, bit [11:0] value);
    scene.set_stuck(e, y, x, value);
  endfunction

  task map_access(bit [11:0] addr, bit [31:0] data, bit refused);
    bit [31:0] r;
    bit err;
    env.apb.access(1'b1, addr, data, r, err);
    if (err != refused)
      ant_log::error(
          $sformatf(
          "defect map write %03h = %08h: PSLVERR %0d, expected %0d", addr, data, err, refused));
  endtask

  task map_entry(int y, int x, bit refused = 0);
    map_access(ANT_REG_DPC_MAP_DATA, {4'd0, 12'(y), 4'd0, 12'(x)}, refused);
    if (!refused) loaded++;
  endtask

  task map_clear(bit refused = 0);
    map_access(ANT_REG_DPC_MAP_CTRL, 32'h1, refused);
    if (!refused) loaded = 0;
  endtask

  // The model applies the same writes, so the counts agree only if both took the same ones.
  task expect_map_count();
    bit [31:0] v;
    env.apb.read(ANT_REG_DPC_MAP_COUNT, v);
    if (int'(v) != env.model.csr.map.count || int'(v) != loaded)
      ant_log::error(
          $sformatf(
          "DPC_MAP_COUNT %0d, model %0d, entries written %0d", v, env.model.csr.map.count, loaded));
  endtask

  task expect_corrections();
    expect_nonzero(ANT_EV_DPC_DYNAMIC);
    if (env.model.cnt[ANT_EV_DPC_DYNAMIC] == 0)
      ant_log::error("the model corrected no pixel, the defects are not seen");
  endtask
endclass

// Clusters of two, a pair across a tile edge, defects at the frame edges and beside repaired lines.
class test_dpc_dynamic_clusters extends test_dpc;
  function new(ant_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_sensor_frame f;
    cfg.dpcd_en = 1;
    cfg.dpc_thr = 128;

    // Pairs across tile edges
    defect(1, 8, 14, HOT);
    defect(1, 8, 16, HOT);
    defect(2, 14, 40, HOT);
    defect(2, 16, 40, HOT);

    // Clusters of two
    defect(0, 5, 50, COLD);
    defect(0, 5, 52, COLD);
    defect(1, 20, 60, HOT);
    defect(1, 22, 60, HOT);
    defect(2, 24, 90, HOT);
    defect(2, 26, 92, HOT);
    defect(1, 10, 100, COLD);
    defect(1, 12, 98, COLD);

    // Frame edges
    defect(0, 0, 0, COLD);
    defect(1, 0, 0, HOT);
    defect(1, 0, 127, COLD);
    defect(1, 1, 1, COLD);
    defect(2, 31, 0, HOT);
    defect(2, 31, 127, COLD);
    defect(2, 30, 126, HOT);
    defect(0, 31, 126, COLD);

    // Beside a lost line of exposure 1 and a flagged line of exposure 2
    defect(1, 10, 70, HOT);
    defect(1, 14, 70, HOT);
    defect(1, 14, 76, COLD);
    defect(2, 18, 30, COLD);
    defect(2, 22, 30, HOT);
    defect(2, 21, 31, HOT);

    setup();
    send(frame());
    f = frame();
    f.add(ant_fault::make(FAULT_LOST, 1, 12));
    f.add(ant_fault::make(FAULT_FLAG, 2, 20, 5));
    f.add(ant_fault::make(FAULT_SHORT, 0, 30, 9));
    send(f);
    send(frame());
    env.drain();
    expect_corrections();
    expect_counter(ANT_EV_DPC_STATIC, 0);
  endtask
endclass

// A map loaded while correction is off takes effect with the commit that enables it. Writes are
// refused while either shadow bank has DPCS_EN set, and a second map is loaded once both are clear.
class test_dpc_static_map extends test_dpc;
  function new(ant_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_sensor_frame f[7];

    // Mild defects below the dynamic threshold, visible only through the map
    defect(1, 2, 3, 12'd1500);
    defect(2, 5, 41, 12'd600);
    defect(0, 31, 127, COLD);
    defect(1, 12, 72, 12'd1800);
    defect(1, 20, 10, HOT);
    defect(2, 16, 16, HOT);
    defect(1, 4, 125, COLD);

    setup();
    for (int n = 0; n < 7; n++) begin
      f[n] = frame();
      if (n == 1 || n == 5) f[n].add(ant_fault::make(FAULT_LOST, 1, 12));
      send(f[n]);
    end

    // MAP A, RASTER ORDER
    map_clear();
    map_entry(0, 0);
    map_entry(0, 127);
    map_entry(2, 3);  // last pixel of beat 0
    map_entry(2, 4);  // first pixel of beat 1
    map_entry(3, 31);
    map_entry(3, 32);
    for (int x = 40; x < 44; x++) map_entry(5, x);
    map_entry(6, 44);
    map_entry(6, 44);
    map_entry(6, 45);
    map_entry(6, 46);
    map_entry(6, 46);
    map_entry(6, 47);
    map_entry(8, 200);  // outside the frame
    map_entry(10, 70);
    map_entry(12, 72);
    map_entry(14, 70);
    map_entry(20, 8);
    map_entry(31, 0);
    map_entry(31, 127);
    map_entry(40, 5);  // below the last line
    expect_map_count();

    // Enabled from frame 1
    wait_period(f[0], 2);
    cfg.dpcs_en = 1;
    env.write_set(cfg);

    // Refused while a bank holds DPCS_EN
    wait_period(f[1], 4);
    map_entry(1, 1, 1);
    map_clear(1);
    expect_map_count();

    // Disabled from frame 3, bank 0 keeps DPCS_EN until frame 4 starts
    wait_period(f[2], 4);
    cfg.dpcs_en = 0;
    env.write_set(cfg);
    wait_period(f[3], 4);
    map_entry(1, 1, 1);
    expect_map_count();

    // MAP B WITH DYNAMIC DETECTION, FROM FRAME 5
    wait_period(f[4], 2);
    map_clear();
    map_entry(1, 1);
    map_entry(1, 5);
    for (int x = 124; x < 128; x++) map_entry(4, x);
    map_entry(7, 64);
    map_entry(12, 72);
    map_entry(16, 14);
    map_entry(16, 16);
    map_entry(30, 126);
    map_entry(31, 127);
    expect_map_count();
    cfg.dpcs_en = 1;
    cfg.dpcd_en = 1;
    env.write_set(cfg);

    env.drain();
    expect_nonzero(ANT_EV_DPC_STATIC);
    expect_corrections();
  endtask
endclass

// Random defects, a random raster map with duplicates and random faults, both kinds enabled.
class test_dpc_random extends test_dpc;
  function new(ant_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_sensor_frame f;
    int w;
    int h;
    int y;
    int x;
    int entries[$];
    cfg.width   = 64 * rng.range(1, 4);
    cfg.height  = 16 * rng.range(2, 4);
    cfg.dpc_thr = rng.range(64, 400);
    cfg.dpcs_en = 1;
    cfg.dpcd_en = 1;
    cfg.derive();
    w = int'(cfg.width);
    h = int'(cfg.height);
    ant_log::info($sformatf("defect test: %s threshold %0d", cfg.describe(), cfg.dpc_thr));

    // Defects, some in same-color pairs
    repeat (24) begin
      int e = rng.range(0, 2);
      bit [11:0] v = rng.chance(40) ? (e == 0 ? COLD : HOT) : 12'(rng.range(0, 4095));
      y = rng.range(0, h - 1);
      x = rng.range(0, w - 1);
      defect(e, y, x, v);
      if (rng.chance(40)) begin
        int dy = 2 * rng.range(0, 1);
        int dx = (dy == 0 || rng.chance(50)) ? 2 * rng.range(-1, 1) : 0;
        if (dy == 0 && dx == 0) dx = 2;
        if (y + dy < h && x + dx >= 0 && x + dx < w) defect(e, y + dy, x + dx, v);
      end
    end

    // Map entries in raster order, with runs in one beat and duplicates
    repeat (40) begin
      y = rng.range(0, h - 1);
      x = rng.range(0, w - 1);
      entries.push_back(y * 4096 + x);
      if (rng.chance(25)) entries.push_back(y * 4096 + x);
      if (rng.chance(25)) entries.push_back(y * 4096 + (x ^ 1));
    end
    entries.push_back(h * 4096 + 3);
    entries.sort();
    map_clear();
    foreach (entries[i]) map_entry(entries[i] / 4096, entries[i] % 4096);
    expect_map_count();

    setup();
    for (int n = 0; n < 4; n++) begin
      f = frame();
      repeat (rng.range(
          0, 3
      )) begin
        int e = rng.range(0, 2);
        y = rng.range(1, h - 1);
        case (rng.range(
            0, 2
        ))
          0: f.add(ant_fault::make(FAULT_LOST, e, y));
          1: f.add(ant_fault::make(FAULT_FLAG, e, y, rng.range(0, w / 4 - 1)));
          default: f.add(ant_fault::make(FAULT_SHORT, e, y, rng.range(1, w / 4 - 1)));
        endcase
      end
      send(f);
    end
    env.drain();
    expect_nonzero(ANT_EV_DPC_STATIC);
  endtask
endclass
