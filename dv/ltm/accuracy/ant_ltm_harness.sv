// Runs the tone mapper model alone on the frames of a scene file.
module ant_ltm_harness;
  import ant_ltm_model_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Scene file, whitespace-separated words:
  //   cfg W H LOCAL CFA S_SEL BW_SEL BANK LFLOOR K RATE CR CG CB
  //   curve BANK C0 .. C80
  //   frame P0 .. P(W*H-1)
  // A cfg word writes and commits the frame-level registers, and a frame opens with the
  // committed set. The output file holds, per frame, a header, L and B of every quad of every
  // line pair and every output line.

  ant_ltm_model model;
  int in_file;
  int out_file;
  string in_name;
  string out_name;

  function automatic int next_int(string what);
    int v;
    if ($fscanf(in_file, "%d", v) != 1) $fatal(1, "%s: %s expected", in_name, what);
    return v;
  endfunction

  function automatic void write_reg(bit [11:0] addr, bit [31:0] value);
    bit [31:0] rdata;
    bit slverr;
    model.apb(1'b1, addr, value, rdata, slverr);
    if (slverr) $fatal(1, "%s: register %03h = %08h refused", in_name, addr, value);
  endfunction

  // SETTINGS
  function automatic void read_cfg();
    int v[13];
    bit [31:0] ctrl;
    foreach (v[i]) v[i] = next_int("cfg value");
    ctrl = '0;
    ctrl[LTM_CTRL_EN] = 1'b1;
    ctrl[LTM_CTRL_LOCAL] = v[2][0];
    ctrl[LTM_CTRL_CFA_LSB+:2] = v[3][1:0];
    ctrl[LTM_CTRL_S_LSB+:2] = v[4][1:0];
    ctrl[LTM_CTRL_BW_LSB+:2] = v[5][1:0];
    ctrl[LTM_CTRL_CURVE_BANK] = v[6][0];
    write_reg(LTM_REG_CTRL, ctrl);
    write_reg(LTM_REG_FRAME_SIZE, {4'd0, v[1][11:0], 4'd0, v[0][11:0]});
    write_reg(LTM_REG_FRAME_TIMEOUT, 32'd0);
    write_reg(LTM_REG_LFLOOR, 32'(v[7]));
    write_reg(LTM_REG_DETAIL, 32'(v[8]));
    write_reg(LTM_REG_RATE, 32'(v[9]));
    write_reg(LTM_REG_LUMA_RB, {7'd0, v[12][8:0], 7'd0, v[10][8:0]});
    write_reg(LTM_REG_LUMA_G, 32'(v[11]));
    write_reg(LTM_REG_COMMAND, 32'h1 << LTM_CMD_COMMIT);
  endfunction

  function automatic void read_curve();
    int bank = next_int("curve bank");
    for (int i = 0; i < LTM_CURVE_N; i++)
    write_reg(12'(bank ? LTM_REG_CURVE1_BASE : LTM_REG_CURVE0_BASE) + 12'(4 * i), 32'(next_int(
              "curve entry")));
  endfunction

  // ONE FRAME
  function automatic void run_frame(int number);
    ant_ltm_cfg c = ant_ltm_model_csr::decode(model.csr.committed);
    int width = c.width;
    int height = c.height;
    int pix[] = new[width * height];
    int quad[4];
    bit [LTM_BEAT_W-1:0] data;
    ant_ltm_beat beat;
    int lanes[LTM_LANES];
    int l[] = new[width / 2];
    int base[] = new[width / 2];

    foreach (pix[i]) begin
      pix[i] = next_int("pixel");
      if (pix[i] < 0 || pix[i] >= (1 << LTM_PIX_W))
        $fatal(1, "%s: pixel %0d out of range", in_name, i);
    end

    // Stream
    for (int y = 0; y < height; y++)
    for (int b = 0; b < width / LTM_LANES; b++) begin
      for (int n = 0; n < LTM_LANES; n++) data[LTM_PIX_W*n+:LTM_PIX_W] = 20'(pix[y*width+4*b+n]);
      model.in_beat(data, {7'd0, y == 0 && b == 0}, b == width / LTM_LANES - 1);
    end
    if (model.state != ant_ltm_model::COMPLETE || model.cur.number != number)
      $fatal(1, "%s: frame %0d did not complete in the model", in_name, number);
    $fdisplay(out_file, "frame %0d %0d %0d %0d", number, width, height, model.cur.active != null);

    // L and B of every quad, as the guide and the slicer give them
    for (int k = 0; k < height / 2; k++) begin
      for (int j = 0; j < width / 2; j++) begin
        quad[0] = pix[2*k*width+2*j];
        quad[1] = pix[2*k*width+2*j+1];
        quad[2] = pix[(2*k+1)*width+2*j];
        quad[3] = pix[(2*k+1)*width+2*j+1];
        l[j] = ant_ltm_math::quad_log(quad, model.cur.cfg);
        if (c.local_mode && model.cur.active != null)
          base[j] = model.cur.active.slice(2 * j, 2 * k, l[j], model.cur.cfg);
        else base[j] = ant_ltm_math::quad_log_fine(quad, model.cur.cfg);
      end
      $fwrite(out_file, "L %0d", k);
      for (int j = 0; j < width / 2; j++) $fwrite(out_file, " %0d", l[j]);
      $fwrite(out_file, "\nB %0d", k);
      for (int j = 0; j < width / 2; j++) $fwrite(out_file, " %0d", base[j]);
      $fwrite(out_file, "\n");
    end

    // Output lines
    for (int y = 0; y < height; y++) begin
      $fwrite(out_file, "out %0d", y);
      for (int b = 0; b < width / LTM_LANES; b++) begin
        if (model.out_q.size() == 0) $fatal(1, "%s: frame %0d line %0d short", in_name, number, y);
        beat = model.out_q.pop_front();
        if (beat.line != y || beat.index != b)
          $fatal(1, "%s: beat out of order: %s", in_name, beat.show());
        for (int n = 0; n < LTM_LANES; n++)
        lanes[n] = int'(beat.data[LTM_OUT_PIX_W*n+:LTM_OUT_PIX_W]);
        $fwrite(out_file, " %0d %0d %0d %0d", lanes[0], lanes[1], lanes[2], lanes[3]);
      end
      $fwrite(out_file, "\n");
    end
    if (model.out_q.size() != 0) $fatal(1, "%s: frame %0d left beats over", in_name, number);
  endfunction

  initial begin
    string word;
    int frames;
    if (!$value$plusargs("in=%s", in_name) || !$value$plusargs("out=%s", out_name))
      $fatal(1, "usage: Vant_ltm_harness +in=SCENE +out=FILE");
    in_file = $fopen(in_name, "r");
    if (in_file == 0) $fatal(1, "cannot read %s", in_name);
    out_file = $fopen(out_name, "w");
    if (out_file == 0) $fatal(1, "cannot write %s", out_name);
    model  = new;
    frames = 0;

    while ($fscanf(
        in_file, "%s", word
    ) == 1) begin
      case (word)
        "cfg":   read_cfg();
        "curve": read_curve();
        "frame": begin
          run_frame(frames);
          frames++;
        end
        default: $fatal(1, "%s: unknown word %s", in_name, word);
      endcase
    end

    $fclose(in_file);
    $fclose(out_file);
    $display("harness: %0d frames", frames);
    $finish;
  end
endmodule
