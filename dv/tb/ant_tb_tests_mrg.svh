// MERGE AND TABLE CASES
// Model checks run on the model's own merge of the aligned frames it kept, never on the block.
class ant_merge_test extends ant_test;
  function new(ant_env e);
    super.new(e);
  endfunction

  function ant_ing_frame aligned(int unsigned number);
    foreach (env.model.aligned_q[i])
    if (env.model.aligned_q[i].number == number) return env.model.aligned_q[i];
    ant_log::error($sformatf("the model kept no aligned frame %0d", number));
    return null;
  endfunction

  // Concealment, correction and merge of the model, with GHOST_EN flipped on request.
  function ant_ing_frame merge(ant_ing_frame a, bit flip_ghost, ref bit [19:0] merged[][]);
    ant_ing_frame c = a.copy();
    ant_cfg settings = new a.cfg;
    int unsigned corrected_static;
    int unsigned corrected_dynamic;
    if (flip_ghost) settings.ghost_en = !settings.ghost_en;
    ant_model_dpc::conceal(c);
    ant_model_dpc::correct(c, env.model.csr.map, corrected_static, corrected_dynamic);
    ant_model_mrg::run(settings, a.tables, c, merged);
    return c;
  endfunction

  // Pixels whose merge changes with GHOST_EN.
  function int ghost_changes(int unsigned number);
    ant_ing_frame a = aligned(number);
    bit [19:0] with_setting[][];
    bit [19:0] flipped[][];
    int changed = 0;
    if (a == null) return 0;
    void'(merge(a, 0, with_setting));
    void'(merge(a, 1, flipped));
    foreach (with_setting[y])
    foreach (with_setting[y][x]) if (with_setting[y][x] != flipped[y][x]) changed++;
    return changed;
  endfunction

  static function real normalized(int unsigned code, int unsigned black, int unsigned ratio);
    return code > black ? real'(code - black) * real'(ratio) / 256.0 : 0.0;
  endfunction
endclass

// Line y of the long exposure carries a CRC error at a horizontal edge, so its concealment
// averages a dark and a bright line while the intact exposures show line y as it is.
class test_ghost_crc_long extends ant_merge_test;
  int lines[2] = '{10, 21};
  function new(ant_env e);
    super.new(e);
  endfunction

  function void check_line(ant_ing_frame a, int y);
    bit [19:0] merged[][];
    ant_ing_frame c;
    ant_cfg s = a.cfg;
    real intact;
    real concealed;
    real out;
    real gap;
    real worst = 0.0;
    real sum_intact = 0.0;
    real sum_concealed = 0.0;
    real sum_out = 0.0;
    int bad = 0;
    if (a.unt[y] != 3'b001) begin
      ant_log::error($sformatf(
                     "line %0d untrusted %03b, the test needs only exposure 0", y, a.unt[y]));
      return;
    end
    c = merge(a, 0, merged);
    for (int x = 0; x < a.width; x++) begin
      intact = (normalized(a.pix[1][y][x], s.black[1], s.ratio[1]) +
                normalized(a.pix[2][y][x], s.black[2], s.ratio[2])) / 2.0;
      concealed = normalized(c.pix[0][y][x], s.black[0], s.ratio[0]);
      out = real'(merged[y][x]) / real'(1 << s.frac);
      gap = concealed > intact ? concealed - intact : intact - concealed;
      sum_intact += intact;
      sum_concealed += concealed;
      sum_out += out;
      if (gap < 500.0) begin
        bad++;
        if (bad <= 3)
          ant_log::error($sformatf(
                         "line %0d x=%0d: concealed %0.1f and intact %0.1f lie too close for the test",
                         y,
                         x,
                         concealed,
                         intact
                         ));
        continue;
      end
      if ((out > intact ? out - intact : intact - out) / gap > worst)
        worst = (out > intact ? out - intact : intact - out) / gap;
      if ((out > intact ? out - intact : intact - out) > 0.1 * gap) begin
        bad++;
        if (bad <= 3)
          ant_log::error($sformatf(
                         "model merge of line %0d x=%0d is %0.1f, intact exposures %0.1f, concealed %0.1f",
                         y,
                         x,
                         out,
                         intact,
                         concealed
                         ));
      end
    end
    ant_log::info($sformatf(
                  "line %0d means: intact %0.1f, concealed %0.1f, merged %0.1f, worst distance %0.3f of the gap",
                  y,
                  sum_intact / a.width,
                  sum_concealed / a.width,
                  sum_out / a.width,
                  worst
                  ));
  endfunction

  virtual task body();
    ant_sensor_frame f;
    ant_ing_frame a;
    cfg.ghost_en = 1;
    scene = new(SCENE_EDGE, 32'(env.seed) ^ 32'h0ed6e);
    scene.noise = 3;
    foreach (lines[i]) scene.edges.push_back(lines[i]);
    env.model.keep_stages = 1;
    setup();
    send(frame());
    f = frame();
    f.add(ant_fault::make(FAULT_FLAG, 0, lines[0], 5));
    f.add(ant_fault::make(FAULT_FLAG, 0, lines[1], 0));
    send(f);
    send_clean(2);
    env.drain();
    a = aligned(1);
    if (a != null) foreach (lines[i]) check_line(a, lines[i]);
  endtask
endclass

// An object sits at another place in each exposure, once below and once above the long
// exposure's saturation, first with the ghost test on and then with it off.
class test_ghost_motion extends ant_merge_test;
  function new(ant_env e);
    super.new(e);
  endfunction

  function ant_sensor_frame object_frame(int n);
    ant_sensor_frame f;
    scene = new(SCENE_GHOST, 32'(env.seed) ^ 32'h6057);
    scene.follow(cfg);
    scene.object_level = (n % 2 == 0) ? 2500.0 : 10000.0;
    f = frame();
    return f;
  endfunction

  virtual task body();
    ant_sensor_frame f;
    int changed;
    cfg.ghost_en = 1;
    env.model.keep_stages = 1;
    setup();
    for (int n = 0; n < 3; n++) begin
      f = object_frame(n);
      send(f);
    end
    cfg.ghost_en = 0;
    wait_period(f, int'(cfg.height) + 2);
    env.write_set(cfg);
    for (int n = 3; n < 6; n++) send(object_frame(n));
    env.drain();
    for (int n = 0; n < 6; n++) begin
      changed = ghost_changes(n);
      ant_log::info($sformatf("frame %0d: %0d pixels change with GHOST_EN", n, changed));
      if (changed == 0) ant_log::error($sformatf("frame %0d: the ghost test decides no pixel", n));
    end
  endtask
endclass

// A noise-free horizontal ramp in groups of four lines. Group e runs through the knee and the
// saturation of exposure e, the last group runs from one code to past every saturation.
class test_merge_knee_ramp extends ant_merge_test;
  function new(ant_env e);
    super.new(e);
  endfunction

  function void draw_settings(int exposures);
    if (!cfg.randomize()) ant_log::error("configuration randomize failed");
    cfg.width = 256;
    cfg.height = 32;
    cfg.expn = exposures;
    cfg.ghost_en = env.seed[0];
    cfg.derive();
    ant_log::info({
                  "configuration: ",
                  cfg.describe(),
                  $sformatf(
                      " black %0d/%0d/%0d knee %0d/%0d/%0d sat %0d/%0d/%0d ghost %0d",
                      cfg.black[0],
                      cfg.black[1],
                      cfg.black[2],
                      cfg.knee[0],
                      cfg.knee[1],
                      cfg.knee[2],
                      cfg.sat[0],
                      cfg.sat[1],
                      cfg.sat[2],
                      cfg.ghost_en
                  )
                  });
    scene = new(SCENE_HRAMP, 32'(env.seed));
    scene.follow(cfg);
    for (int e = 0; e < exposures; e++) begin
      scene.segment_lo.push_back(real'(int'(cfg.knee[e]) - 48 - int'(cfg.black[e])) * cfg.ratio(e));
      scene.segment_hi.push_back(real'(int'(cfg.sat[e]) + 16 - int'(cfg.black[e])) * cfg.ratio(e));
      scene.segment_log.push_back(0);
    end
    scene.segment_lo.push_back(1.0);
    scene.segment_hi.push_back(1.2 * real'(4095 - int'(cfg.black[exposures-1])) * cfg.ratio(
                               exposures - 1));
    scene.segment_log.push_back(1);
  endfunction

  // Every enabled exposure has pixels between its knee and its saturation.
  function void check_roll_off(int unsigned number);
    ant_ing_frame a = aligned(number);
    int in_roll_off;
    if (a == null) return;
    for (int e = 0; e < a.expn; e++) begin
      in_roll_off = 0;
      foreach (a.pix[e][y])
      foreach (a.pix[e][y][x])
      if (int'(a.pix[e][y][x]) > a.cfg.knee[e] && int'(a.pix[e][y][x]) < a.cfg.sat[e])
        in_roll_off++;
      ant_log::info(
          $sformatf(
          "frame %0d exposure %0d: %0d pixels between knee and saturation", number, e, in_roll_off
          ));
      if (in_roll_off < 256)
        ant_log::error(
            $sformatf(
            "frame %0d exposure %0d: only %0d pixels in the roll-off", number, e, in_roll_off));
    end
  endfunction

  virtual task body();
    ant_sensor_frame f;
    int changed;
    env.model.keep_stages = 1;
    cfg.srandom(32'(env.seed));
    draw_settings(3);
    setup();
    send(frame());
    f = frame();
    f.add(ant_fault::make(FAULT_FLAG, 0, 5, 3));
    f.add(ant_fault::make(FAULT_FLAG, 1, 18, 0));
    f.add(ant_fault::make(FAULT_LOST, 2, 9));
    f.add(ant_fault::make(FAULT_FLAG, 0, 22, 63));
    f.add(ant_fault::make(FAULT_FLAG, 1, 22, 7));
    send(f);
    draw_settings(2);
    wait_period(f, int'(cfg.height) + 2);
    env.write_set(cfg);
    send(frame());
    f = frame();
    f.add(ant_fault::make(FAULT_FLAG, 1, 6, 12));
    f.add(ant_fault::make(FAULT_LOST, 0, 13));
    f.add(ant_fault::make(FAULT_FLAG, 0, 26, 40));
    f.add(ant_fault::make(FAULT_FLAG, 1, 26, 41));
    send(f);
    env.drain();

    // No ghost on a noise-free ramp with K2 of at least 0x0100 and read noise of at least one
    for (int n = 0; n < 4; n++) begin
      check_roll_off(n);
      changed = ghost_changes(n);
      if (changed != 0)
        ant_log::error(
            $sformatf(
            "frame %0d: the model merge changes on %0d ramp pixels with GHOST_EN", n, changed));
    end
  endtask
endclass

// The sigma and alpha tables are never written before frames with a reference run, then only
// bank 1 is written while bank 0 is selected, then bank 1 is selected.
class test_tables_reset extends ant_merge_test;
  function new(ant_env e);
    super.new(e);
  endfunction

  task write_table(int sel, int bank, int entries);
    env.apb.write(ANT_REG_TBL_CTRL, {18'd0, 2'(sel), 3'd0, 1'(bank), 8'd0});
    for (int i = 0; i < entries; i++)
      case (sel)
        ANT_TBL_NOISE: env.apb.write(ANT_REG_TBL_DATA, tables.noise[bank][i]);
        ANT_TBL_SIGMA: env.apb.write(ANT_REG_TBL_DATA, {16'd0, tables.sigma[bank][i]});
        default: env.apb.write(ANT_REG_TBL_DATA, {24'd0, tables.alpha[bank][i]});
      endcase
  endtask

  virtual task body();
    ant_sensor_frame f[6];
    env.write_set(cfg);
    scene.follow(cfg);
    foreach (f[n]) begin
      f[n] = frame();
      if (n == 1) f[n].vblank += 60;
      send(f[n]);
    end

    // Noise bank 0 between frames 1 and 2, once frame 1 has left
    while (env.sb.frames_checked < 2) env.wait_cycles(1);
    write_table(ANT_TBL_NOISE, 0, 24);
    if (env.model.next_frame_number() != 2)
      ant_log::error("frame 2 started before the noise table was written");

    // Bank 1 during frame 2, which runs on bank 0 like frame 3
    wait_period(f[2], 10);
    write_table(ANT_TBL_NOISE, 1, 24);
    write_table(ANT_TBL_SIGMA, 1, 64);
    write_table(ANT_TBL_ALPHA, 1, 64);
    if (env.model.next_frame_number() != 3) ant_log::error("bank 1 was not written during frame 2");

    // Frames 4 and 5 on bank 1
    wait_period(f[3], int'(cfg.height) + 2);
    cfg.nbank = 1;
    cfg.sbank = 1;
    cfg.abank = 1;
    env.write_set(cfg);
    env.drain();
    expect_reference_used(5);
  endtask
endclass

// The knee ramp with RATIO1 = 0 in the first pair of frames and RATIO2 = 0 in the second. The
// scene keeps the drawn ratio of the zeroed exposure, since the sensor pixels divide by it.
class test_merge_zero_ratio extends test_merge_knee_ramp;
  function new(ant_env e);
    super.new(e);
  endfunction

  virtual task body();
    ant_sensor_frame f;
    real kept;
    cfg.srandom(32'(env.seed));
    draw_settings(3);
    kept = scene.ratio[1];
    cfg.ratio1 = 0;
    setup();
    scene.ratio[1] = kept;
    ant_log::info($sformatf("frames 0 and 1: RATIO1 0 RATIO2 %0h", cfg.ratio2));
    send(frame());
    f = frame();
    send(f);

    draw_settings(3);
    cfg.ratio2 = 0;
    wait_period(f, int'(cfg.height) + 2);
    env.write_set(cfg);
    ant_log::info($sformatf("frames 2 and 3: RATIO1 %0h RATIO2 0", cfg.ratio1));
    send(frame());
    f = frame();
    f.add(ant_fault::make(FAULT_FLAG, 1, 10, 4));
    send(f);
  endtask
endclass
