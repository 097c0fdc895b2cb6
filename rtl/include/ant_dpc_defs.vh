// Private sizes, modes and pipeline depths of ant_dpc.

// LINE WINDOW BANKS
localparam integer ANT_DPC_BEATS_PER_WORD = 4;
localparam integer ANT_DPC_DEPTH = ANT_MAX_BEATS / ANT_DPC_BEATS_PER_WORD;
localparam integer ANT_DPC_ADDR_W = 8;
localparam integer ANT_DPC_LANE_WORD_W = ANT_IN_DATA_W * ANT_DPC_BEATS_PER_WORD;
localparam integer ANT_DPC_WORD_W = ANT_DPC_LANE_WORD_W * ANT_EXP_N;
localparam integer ANT_DPC_WORD_PIX = ANT_LANES * ANT_DPC_BEATS_PER_WORD;
localparam integer ANT_DPC_BANK_W = 3;  // bank index 0 to ANT_DPC_LINES-1
localparam [2:0] ANT_DPC_LAST_BANK = 3'd5;  // ANT_DPC_LINES - 1
localparam integer ANT_DPC_AHEAD_W = 3;  // lines held ahead of the read side, 0 to 5
localparam integer ANT_DPC_WRITE_AHEAD = 4;  // writer may share a bank with line y-2 of the read side

// TURNS ON A BANK
localparam [1:0] ANT_DPC_WRITE_PHASE = 2'd0;  // input words are written only in this phase

// OUTPUT QUEUE
localparam integer ANT_DPC_QUEUE_DEPTH = 3;
localparam integer ANT_DPC_QUEUE_PTR_W = 2;
localparam [1:0] ANT_DPC_QUEUE_LAST = 2'd2;  // ANT_DPC_QUEUE_DEPTH - 1

// CONCEALMENT MODES, PER LANE AND LINE
localparam integer ANT_DPC_MODE_W = 3;
localparam [2:0] ANT_DPC_MODE_RAW = 3'd0;  // trusted line, passed through
localparam [2:0] ANT_DPC_MODE_MEAN = 3'd1;  // rounded mean of y-2 and y+2
localparam [2:0] ANT_DPC_MODE_ABOVE = 3'd2;  // copy of concealed y-2
localparam [2:0] ANT_DPC_MODE_BELOW = 3'd3;  // copy of raw y+2
localparam [2:0] ANT_DPC_MODE_ZERO = 3'd4;  // no neighbour in the frame

// DETECTION ROW SOURCES, PER LANE AND LINE
localparam integer ANT_DPC_ROW_W = 2;
localparam [1:0] ANT_DPC_ROW_ABOVE = 2'd0;  // concealed line y-2 from its bank
localparam [1:0] ANT_DPC_ROW_CUR = 2'd1;  // concealed line y itself
localparam [1:0] ANT_DPC_ROW_BELOW = 2'd2;  // trusted line y+2 from its bank
localparam integer ANT_DPC_ROWS_W = 2;  // outer rows in use
localparam integer ANT_DPC_ROWS_TOP = 0;
localparam integer ANT_DPC_ROWS_BOTTOM = 1;

// PIXEL PIPELINE
localparam integer ANT_DPC_WIN_PIX = ANT_LANES + 4;  // columns x-2 to x+5 of a beat
localparam integer ANT_DPC_ROW_BITS = ANT_DPC_WIN_PIX * ANT_PIX_W;
localparam integer ANT_DPC_NB = 8;  // neighbour taps of a pixel, fewer in use at the frame edges
localparam integer ANT_DPC_COUNT_W = 4;  // neighbours in use, 0 to 8
localparam integer ANT_DPC_PICK_W = 3;  // sorted places read, by neighbours in use
localparam [2:0] ANT_DPC_PICK_8 = 3'd0;
localparam [2:0] ANT_DPC_PICK_5 = 3'd1;
localparam [2:0] ANT_DPC_PICK_3 = 3'd2;
localparam [2:0] ANT_DPC_PICK_2 = 3'd3;
localparam [2:0] ANT_DPC_PICK_1 = 3'd4;
localparam integer ANT_DPC_SUM_W = ANT_PIX_W + 1;
localparam integer ANT_DPC_PIPE = 7;  // beats in flight from the window to the output FIFO
localparam integer ANT_DPC_OUT_DEPTH = 10;
localparam integer ANT_DPC_OUT_CNT_W = 4;
localparam integer ANT_DPC_OUT_W = ANT_TRIPLE_W + ANT_SB_W + 2;

// STATIC MAP
localparam integer ANT_DPC_MAP_RAMS = 4;  // entries per map word
localparam integer ANT_DPC_MAP_DEPTH = ANT_DPC_MAP_ENTRIES / ANT_DPC_MAP_RAMS;
localparam integer ANT_DPC_MAP_ADDR_W = 10;
localparam integer ANT_DPC_MAP_ENTRY_W = 2 * ANT_Y_W;
localparam integer ANT_DPC_MAP_POS_W = ANT_Y_W + ANT_BEAT_W;  // line and beat of an entry
localparam integer ANT_DPC_MASK_DEPTH = 4;
localparam integer ANT_DPC_MASK_CNT_W = 3;

// FRAME COPY PER PARITY
localparam integer ANT_DPC_FC_DPCS = 0;
localparam integer ANT_DPC_FC_DPCD = 1;
localparam integer ANT_DPC_FC_EXPN_LSB = 2;
localparam integer ANT_DPC_FC_THR_LSB = ANT_DPC_FC_EXPN_LSB + ANT_CFG_EXPN_W;
localparam integer ANT_DPC_FC_WIDTH_LSB = ANT_DPC_FC_THR_LSB + ANT_CFG_DPC_THR_W;
localparam integer ANT_DPC_FC_HEIGHT_LSB = ANT_DPC_FC_WIDTH_LSB + ANT_CFG_WIDTH_W;
localparam integer ANT_DPC_FC_COUNT_LSB = ANT_DPC_FC_HEIGHT_LSB + ANT_CFG_HEIGHT_W;
localparam integer ANT_DPC_FC_W = ANT_DPC_FC_COUNT_LSB + ANT_DPC_MAP_IDX_W + 1;
