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
