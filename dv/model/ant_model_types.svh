// The linter reports members reached only through class handles as unused.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

// AXI HANDSHAKES OF ONE EDGE AT THE MANAGER PORT
typedef struct packed {
  bit ar_offered;  // ARVALID
  bit ar;  // AR handshake
  bit [31:0] ar_addr;
  bit r;  // R beat taken
  bit r_last;
  bit r_error;  // SLVERR or DECERR
  bit aw_offered;  // AWVALID
  bit aw;
  bit [31:0] aw_addr;
  bit w_offered;  // WVALID
  bit w;
  bit w_last;
  bit b;
} ant_bus_edge_t;

// FRAME-LEVEL SETTINGS
class ant_cfg;
  bit en;
  int expn;
  int frac;
  bit nbank;
  bit sbank;
  bit abank;
  bit tnr_en;
  bit me_en;
  bit ghost_en;
  bit dpcs_en;
  bit dpcd_en;
  bit restart;
  int width;
  int height;
  longint fto;
  longint lto;
  int black[3];
  int ratio[3];
  int gain[3];
  int knee[3];
  int sat[3];
  int floor_level;
  int ghost_k2;
  int cap;
  int occ;
  int spwc;
  int spwe;
  int spwd;
  int edge_limit;
  int zero_coarse;
  int zero_refine;
  int zero_shift;
  bit [31:0] base[2];
  int pitch;
  int rd_wdog;
  int wr_wdog;
  int deadline;
  int dpc_thr;
endclass

// TABLES
class ant_tables;
  bit [31:0] noise[2][24];
  bit [15:0] sigma[2][64];
  bit [7:0] alpha[2][64];

  function ant_tables copy();
    ant_tables t = new this;
    return t;
  endfunction
endclass

// STATIC DEFECT MAP
class ant_defect_map;
  bit [11:0] x[4096];
  bit [11:0] y[4096];
  int count;
endclass

// EXPECTED OUTPUT FRAME
class ant_out_frame;
  int width;
  int height;
  bit restarted;
  bit [19:0] pix[][];
  bit [2:0] rep[];
  bit [2:0] unt[];
  int unsigned number;
  bit unpredictable;
  int moved_tiles;  // tiles whose vector is not zero
endclass

// WRITES OF A FRAME WHOSE BUFFER A GIVE-UP OR A MISSED DEADLINE LEAVES INVALID
typedef enum int {
  WRITES_ALL,  // every word written
  WRITES_CUT,  // the words up to a give-up
  WRITES_NONE  // discarded whole while a give-up was pending
} ant_write_fate_e;

// EXPECTED REFERENCE WRITE
class ant_ref_frame;
  bit [31:0] base;
  int pitch;
  int width;
  int height;
  bit [255:0] words[][];
  int unsigned number;
  bit unpredictable;
  bit write_error;
  ant_write_fate_e fate;
endclass

// ALIGNED FRAME FROM INGRESS
class ant_ing_frame;
  int unsigned number;
  bit parity;
  ant_cfg cfg;
  int width;
  int height;
  int expn;
  bit [11:0] pix[3][][];
  bit [2:0] rep[];
  bit [2:0] unt[];
  bit line_rep[3][];
  bit line_unt[3][];
  bit fault;
  ant_tables tables;

  function new(ant_cfg c, int unsigned n);
    cfg = c;
    number = n;
    parity = n[0];
    width = c.width;
    height = c.height;
    expn = c.expn;
    for (int e = 0; e < 3; e++) begin
      pix[e] = new[height];
      for (int y = 0; y < height; y++) pix[e][y] = new[width];
      line_rep[e] = new[height];
      line_unt[e] = new[height];
    end
    rep = new[height];
    unt = new[height];
  endfunction

  function ant_ing_frame copy();
    ant_ing_frame c = new(cfg, number);
    for (int e = 0; e < 3; e++)
    for (int y = 0; y < height; y++) c.pix[e][y] = pix[e][y];
    c.rep = rep;
    c.unt = unt;
    c.fault = fault;
    c.tables = tables;
    return c;
  endfunction
endclass

/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
