// The linter reports members reached only through class handles as unused.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

// FRAME-LEVEL SETTINGS
// One frame's shadow bank, decoded from the committed register values.
class ant_ltm_cfg;
  bit en;
  bit local_mode;
  int cfa;
  int s_sel;
  int bw_sel;
  int curve_bank;
  int width;
  int height;
  int fto;
  int cr;
  int cg;
  int cb;
  int lfloor;
  int k;  // detail gain in 1/64 steps, above 256 taken as 256
  int rate;  // temporal rate in 1/256 steps, above 256 taken as 256

  function int spacing();
    return 32 << s_sel;
  endfunction

  // Bw in 1/256 stop steps, a power of two from 64 to 512
  function int bw_log();
    return 64 << bw_sel;
  endfunction

  function int bw_shift();
    return 6 + bw_sel;
  endfunction

  function int beats();
    return width / LTM_LANES;
  endfunction

  function int vertices_x();
    return (width - 1) / spacing() + 2;
  endfunction

  function int vertices_y();
    return (height - 1) / spacing() + 2;
  endfunction

  // Frames whose grids can serve each other
  function bit same_geometry(ant_ltm_cfg o);
    return o != null && width == o.width && height == o.height && s_sel == o.s_sel &&
        lfloor == o.lfloor && bw_sel == o.bw_sel;
  endfunction

  function string show();
    return $sformatf("%0dx%0d S=%0d %s cfa=%0d bw=%0d bank=%0d lfloor=%0d k=%0d r=%0d fto=%0d",
                     width, height, spacing(), local_mode ? "local" : "global", cfa, bw_sel,
                     curve_bank, lfloor, k, rate, fto);
  endfunction
endclass

// OUTPUT BEAT
class ant_ltm_beat;
  bit [LTM_OUT_BEAT_W-1:0] data;
  bit [LTM_OUT_BEAT_W-1:0] global_data;  // the same beat with B = L, to tell failures apart
  bit [LTM_TUSER_OUT_W-1:0] user;
  bit last;
  int frame;  // frame number since the start of the test
  int line;
  int index;

  function string show();
    return $sformatf("frame %0d line %0d beat %0d: data %012h user %03h last %0d", frame, line,
                     index, data, user, last);
  endfunction
endclass
