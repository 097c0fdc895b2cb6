// Private sizes and pipeline depths of ant_me.

// DELAY LINE BANKS
localparam integer ANT_ME_ADDR_W = 8;
localparam integer ANT_ME_BANK_W = 4;  // line y sits in bank y mod 16
localparam integer ANT_ME_AHEAD_W = 5;  // lines held ahead of the read side, 0 to 17
localparam integer ANT_ME_WRITE_AHEAD = 16;  // writer may share a bank with row0 of the read side

// TURNS ON A BANK
localparam [1:0] ANT_ME_WRITE_PHASE = 2'd0;  // input words are written only in this phase

// OUTPUT QUEUE
localparam integer ANT_ME_QUEUE_DEPTH = 2;
localparam integer ANT_ME_QUEUE_PTR_W = 1;

// BINNED LUMA
localparam integer ANT_ME_GREENS = 8;  // green codes of a 16-pixel word
localparam integer ANT_ME_BVAL_W = 16;  // binned value, eight greens >> 3
localparam integer ANT_ME_BWORD_W = 4 * ANT_ME_BVAL_W;  // four blocks, one tile wide
localparam integer ANT_ME_PAIR_W = 17;  // sum of two green codes
localparam integer ANT_ME_PART_W = 4 * ANT_ME_PAIR_W;
localparam integer ANT_ME_BROWS = 16;  // reference binned rows, one bank each
localparam integer ANT_ME_BROW_W = 4;
localparam integer ANT_ME_BCOL_W = 10;  // binned column or row index, up to 960
localparam integer ANT_ME_TILE_W = 8;  // tile column, up to 239
localparam integer ANT_ME_BIN_STAGES = 4;  // binning, input beat to binned row

// SEARCH
localparam integer ANT_ME_WIN = 12;  // binned window rows and columns of one tile
localparam integer ANT_ME_CAND = 9;  // candidates per search row
localparam integer ANT_ME_CSAD_W = 20;
localparam integer ANT_ME_RSAD_W = 23;
localparam integer ANT_ME_NORM_W = 6;
localparam integer ANT_ME_TILE_CYCLES = 16;
localparam integer ANT_ME_CREDITS = 4;  // coarse results ahead of the refine
localparam integer ANT_ME_RF_REQS = 10;  // two reference lines per request
localparam integer ANT_ME_RF_COLS = 20;  // reference columns a refine row needs
localparam integer ANT_ME_RF_PIX = 48;
localparam integer ANT_ME_DL_GROUPS = 4;  // delay-line reads per tile, four lines each
localparam integer ANT_ME_VEC_W = 2 * ANT_MV_W;
localparam integer ANT_ME_VEC_DEPTH = 2 * ((ANT_BAND_DEPTH + 1) / 2);  // tile pairs of both row parities
localparam integer ANT_ME_VEC_ADDR_W = 8;
localparam integer ANT_ME_ZERO_CAND = 4;  // dx = 0 within a candidate row, and the refine centre
localparam integer ANT_ME_ZERO_ROW = 4;  // coarse candidate row with dy = 0

// LAYOUT GROUPS
localparam integer ANT_ME_CRS_GROUP = 3;  // coarse candidates per group
localparam integer ANT_ME_CRS_GROUPS = ANT_ME_CAND / ANT_ME_CRS_GROUP;
localparam integer ANT_ME_CRS_GROUP_COLS = ANT_ME_CRS_GROUP + 3;  // window columns a group reads
localparam integer ANT_ME_RF_GROUPS = 2;  // refine groups, one per current line parity
localparam integer ANT_ME_RF_GROUP_COLS = ANT_ME_RF_COLS / 2;  // columns of one parity a group reads

// FILL STREAM
localparam [ANT_BAND_ADDR_W-1:0] ANT_ME_FILL_STOP = 8'hFF;  // word index marking a stopped fill
