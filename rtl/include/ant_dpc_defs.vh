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
