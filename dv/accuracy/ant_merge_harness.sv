// Runs the model's merge on pixel triples read from a text file.
module ant_merge_harness;
  import ant_model_pkg::*;

  // Input lines:
  //   cfg N F BL0 BL1 BL2 R1 R2 KN0 SAT0 KN1 SAT1 KN2 SAT2 FLOOR A0 B0 A1 B1 A2 B2 GEN K2
  //   X0 X1 X2 UNT
  // A cfg line sets up the merge for the pixel lines after it. Each pixel line gives one
  // output line with the merged value in decimal. Blank lines and lines starting with # are skipped.
  initial begin
    string in_name;
    string out_name;
    string line;
    string word;
    int in_file;
    int out_file;
    int fields;
    int line_number;
    int unsigned pixels;
    int unsigned x[3];
    int unsigned unt;
    int v[22];
    bit ready;
    ant_cfg cfg;
    ant_tables tables;
    ant_model_mrg merge;

    if (!$value$plusargs("in=%s", in_name) || !$value$plusargs("out=%s", out_name)) begin
      $display("usage: Vant_merge_harness +in=FILE +out=FILE");
      $fatal(1, "missing +in or +out");
    end
    in_file = $fopen(in_name, "r");
    if (in_file == 0) $fatal(1, "cannot read %s", in_name);
    out_file = $fopen(out_name, "w");
    if (out_file == 0) $fatal(1, "cannot write %s", out_name);

    cfg = new;
    tables = new;
    merge = new;
    ready = 0;
    pixels = 0;
    line_number = 0;

    while ($fgets(
        line, in_file
    ) > 0) begin
      line_number++;
      word = "";
      void'($sscanf(line, "%s", word));
      if (word == "" || word.substr(0, 0) == "#") continue;

      // FRAME SETTINGS
      if (word == "cfg") begin
        fields = $sscanf(
            line,
            "cfg %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            v[0],
            v[1],
            v[2],
            v[3],
            v[4],
            v[5],
            v[6],
            v[7],
            v[8],
            v[9],
            v[10],
            v[11],
            v[12],
            v[13],
            v[14],
            v[15],
            v[16],
            v[17],
            v[18],
            v[19],
            v[20],
            v[21]
        );
        if (fields != 22)
          $fatal(1, "%s:%0d: cfg needs 22 values, got %0d", in_name, line_number, fields);
        cfg.expn = v[0];
        cfg.frac = v[1];
        cfg.black = '{v[2], v[3], v[4]};
        cfg.ratio = '{256, v[5], v[6]};
        cfg.knee = '{v[7], v[9], v[11]};
        cfg.sat = '{v[8], v[10], v[12]};
        cfg.floor_level = v[13];
        cfg.nbank = 0;
        cfg.gain = '{0, 0, 0};
        for (int e = 0; e < 3; e++) tables.noise[0][8*e] = {v[15+2*e][15:0], v[14+2*e][15:0]};
        cfg.ghost_en = v[20] != 0;
        cfg.ghost_k2 = v[21];
        merge.setup(cfg, tables);
        ready = 1;
        continue;
      end

      // ONE PIXEL
      fields = $sscanf(line, "%d %d %d %d", x[0], x[1], x[2], unt);
      if (fields != 4) $fatal(1, "%s:%0d: pixel line needs 4 values", in_name, line_number);
      if (!ready) $fatal(1, "%s:%0d: pixel before the first cfg line", in_name, line_number);
      for (int e = 0; e < 3; e++)
      if (x[e] > 4095) $fatal(1, "%s:%0d: pixel over 12 bits", in_name, line_number);
      if (unt > 7) $fatal(1, "%s:%0d: untrusted bits over 3 bits", in_name, line_number);
      $fdisplay(out_file, "%0d", merge.pixel(x, unt[2:0]));
      pixels++;
    end

    $fclose(in_file);
    $fclose(out_file);
    $display("merged %0d pixels", pixels);
    $finish;
  end
endmodule
