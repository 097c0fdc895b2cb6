// Sideband carried with every beat between units.

// FIELDS
localparam integer ANT_SB_SOF = 0;  // first beat of the frame
localparam integer ANT_SB_SOL = 1;  // first beat of a line
localparam integer ANT_SB_EOL = 2;  // last beat of a line
localparam integer ANT_SB_EOF = 3;  // last beat of the frame
localparam integer ANT_SB_PAR = 4;  // frame number parity, selects the shadow bank
localparam integer ANT_SB_LINE_LSB = 5;  // line number
localparam integer ANT_SB_LINE_W = 12;
localparam integer ANT_SB_REP_LSB = ANT_SB_LINE_LSB + ANT_SB_LINE_W;  // repaired, per exposure
localparam integer ANT_SB_UNT_LSB = ANT_SB_REP_LSB + 3;  // untrusted or missing, per exposure
localparam integer ANT_SB_FAULT = ANT_SB_UNT_LSB + 3;  // frame had an ingress fault, on the EOF beat
localparam integer ANT_SB_W = ANT_SB_FAULT + 1;

// ANT_ME TO ANT_TNR EXTRAS
localparam integer ANT_MEV_USE_REF = 0;  // frame runs with a valid reference
localparam integer ANT_MEV_MVX_LSB = 1;  // signed vector x, in pixels
localparam integer ANT_MEV_MVY_LSB = 7;  // signed vector y, in lines
localparam integer ANT_MEV_W = 13;
