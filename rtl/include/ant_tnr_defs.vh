// Private sizes, codes and the latched frame bundle of ant_tnr.

// QUEUES AND CREDITS
localparam integer TNR_MC_MAX = 8;  // motion-compensated requests not yet used
localparam integer TNR_MC_CNT_W = 4;
localparam integer TNR_REQ_DEPTH = 8;
localparam integer TNR_REQ_CNT_W = 4;
localparam integer TNR_BEAT_DEPTH = 8;
localparam integer TNR_BEAT_CNT_W = 4;
localparam integer TNR_OUT_DEPTH = 24;  // covers the pixel pipeline plus four beats
localparam integer TNR_OUT_CNT_W = 5;

// PIXEL PIPELINE
localparam integer TNR_PIPE_STAGES = 20;
localparam integer TNR_SUM_W = 32;  // spatial sum, 9 x 255 x (2^20 - 1) fits
localparam integer TNR_ISG_W = 16;
localparam integer TNR_ND_W = 10;
localparam integer TNR_ALPHA_W = 8;
localparam integer TNR_SIDX_W = 6;
localparam [TNR_ND_W-1:0] TNR_ND_MAX = 10'd1023;
localparam [TNR_SIDX_W-1:0] TNR_SIDX_MAX = 6'd63;

// HISTORY LINES
localparam integer TNR_HIST_BEATS_PER_WORD = 4;
localparam integer TNR_HIST_DEPTH = ANT_MAX_BEATS / TNR_HIST_BEATS_PER_WORD;
localparam integer TNR_HIST_ADDR_W = 8;
localparam integer TNR_HIST_WORD_W = ANT_MDATA_W * TNR_HIST_BEATS_PER_WORD;

// ROW SOURCES AFTER REFLECTION
localparam TNR_ROW_HIST = 1'b0;  // line y-2 from the history
localparam TNR_ROW_NEXT = 1'b1;  // line y+2 from the input beat

// LATCHED FRAME BUNDLE
localparam integer TNR_FC_TNR_EN = 0;
localparam integer TNR_FC_SBANK = 1;
localparam integer TNR_FC_ABANK = 2;
localparam integer TNR_FC_CAP_LSB = 3;
localparam integer TNR_FC_OCC_LSB = TNR_FC_CAP_LSB + ANT_CFG_CAP_W;
localparam integer TNR_FC_WC_LSB = TNR_FC_OCC_LSB + ANT_CFG_OCC_W;
localparam integer TNR_FC_WE_LSB = TNR_FC_WC_LSB + ANT_CFG_SPW_W;
localparam integer TNR_FC_WD_LSB = TNR_FC_WE_LSB + ANT_CFG_SPW_W;
localparam integer TNR_FC_EDGE_LSB = TNR_FC_WD_LSB + ANT_CFG_SPW_W;
localparam integer TNR_FC_H_LSB = TNR_FC_EDGE_LSB + ANT_CFG_EDGE_W;
localparam integer TNR_FC_W = TNR_FC_H_LSB + ANT_CFG_HEIGHT_W;

// FIXED-POINT POSITIONS
localparam integer TNR_ND_SHIFT = 12;  // nd = (d * isg) >> 12
localparam integer TNR_NDF_W = ANT_MPIX_W + TNR_ISG_W - TNR_ND_SHIFT;  // nd before saturation
localparam integer TNR_AI_SHIFT = 2;  // ai = nd >> 2
localparam [ANT_MPIX_W+TNR_ALPHA_W:0] TNR_BLEND_HALF = 128;

// SPATIAL DIVISION
localparam integer TNR_W_W = 12;  // kernel weight sum
localparam integer TNR_LEAD_W = 4;  // position of its leading one
localparam integer TNR_RECIP_W = 16;  // normalized weight and its reciprocal
localparam integer TNR_SP_SHIFT_MIN = 15;  // scaled sum >> (15 + L) keeps one rounding bit
localparam [TNR_ALPHA_W:0] TNR_ALPHA_ONE = 256;
