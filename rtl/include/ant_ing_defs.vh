// Private sizes and limits of the ingress unit.

// NUMBERING
localparam integer ING_C0_W = ANT_Y_W + 1;  // exposure-0 line starts, saturating
localparam integer ING_BAL_W = 7;  // signed line balance of exposures 1 and 2
localparam [ING_C0_W-1:0] ING_WINDOW1 = 13'd17;  // 16e+1, the last C0 taking a frame start
localparam [ING_C0_W-1:0] ING_WINDOW2 = 13'd33;
localparam [ING_C0_W-1:0] ING_BACKSTOP1 = 13'd19;  // 16e+3, line y missing at C0 = y + this
localparam [ING_C0_W-1:0] ING_BACKSTOP2 = 13'd35;
localparam integer ING_COUNT_W = ANT_BEAT_W;  // beats received, saturating

// LINE TAGS IN THE SLOT TABLE
localparam integer ING_TAG_REP = 0;
localparam integer ING_TAG_UNT = 1;
localparam integer ING_TAG_W = 2;
