// Event pulses from the units to ant_csr, one counter and one interrupt bit each.

localparam integer ANT_EV_FRAME_DROP = 0;  // frame start while the previous frame owes lines
localparam integer ANT_EV_LINE_DROP = 1;  // line dropped at the port
localparam integer ANT_EV_SOF_REJECT = 2;  // exposure frame start outside its window
localparam integer ANT_EV_LINE_PAD = 3;  // short line padded
localparam integer ANT_EV_LINE_TRUNC = 4;  // long line truncated
localparam integer ANT_EV_LINE_FLAG = 5;  // line error flag seen
localparam integer ANT_EV_LINE_MISSING = 6;  // line declared missing
localparam integer ANT_EV_POOL_FULL = 7;  // line dropped for lack of a slot
localparam integer ANT_EV_FRAME_TIMEOUT = 8;  // frame closed by the timeout
localparam integer ANT_EV_RD_ERR = 9;  // SLVERR or DECERR on a read
localparam integer ANT_EV_WR_ERR = 10;  // SLVERR or DECERR on a write
localparam integer ANT_EV_RD_WDOG = 11;  // fill watchdog expired
localparam integer ANT_EV_WR_WDOG = 12;  // write path stalled past the watchdog
localparam integer ANT_EV_B_DEADLINE = 13;  // last write response missed its deadline
localparam integer ANT_EV_REF_RESTART = 14;  // frame runs with a restarted reference
localparam integer ANT_EV_FRAME_DONE = 15;  // output frame complete
localparam integer ANT_EV_DPC_STATIC = 16;  // pixel corrected from the static map
localparam integer ANT_EV_DPC_DYNAMIC = 17;  // pixel corrected by dynamic detection
localparam integer ANT_EV_N = 18;
