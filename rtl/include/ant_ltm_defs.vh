// Widths, formats and sideband fields of the local tone mapper.

// PIXELS AND BEATS
localparam integer LTM_PIX_W = 20;  // linear input pixel
localparam integer LTM_LANES = 4;  // pixels per beat
localparam integer LTM_BEAT_W = LTM_PIX_W * LTM_LANES;
localparam integer LTM_OUT_PIX_W = 12;  // tone-mapped output pixel
localparam integer LTM_OUT_BEAT_W = LTM_OUT_PIX_W * LTM_LANES;
localparam integer LTM_TUSER_IN_W = 8;  // bit 0 frame start, bits 7:1 carried
localparam integer LTM_CARRY_W = 7;  // TUSER bits carried per line
localparam integer LTM_TUSER_OUT_W = 9;  // bit 0 frame start, 7:1 carried, 8 repaired
localparam integer LTM_QUADS = 2;  // quads per pair beat

// FRAME GEOMETRY
localparam integer LTM_MIN_WIDTH = 256;
localparam integer LTM_MAX_WIDTH = 3840;
localparam integer LTM_MIN_HEIGHT = 64;
localparam integer LTM_MAX_HEIGHT = 2160;
localparam integer LTM_X_W = 12;  // column or width
localparam integer LTM_Y_W = 12;  // line number or height
localparam integer LTM_MAX_BEATS = LTM_MAX_WIDTH / LTM_LANES;
localparam integer LTM_BEAT_IDX_W = 10;  // beat index in a line
localparam integer LTM_QX_W = 11;  // quad column, up to 1919
localparam integer LTM_FTO_W = 24;  // frame timeout in cycles

// LOG FORMAT
// Unsigned Q5.8 log2, 13 bits. Signed log differences carry two more integer bits and a sign.
localparam integer LTM_LOG_W = 13;
localparam integer LTM_LOG_FRAC = 8;
localparam integer LTM_SLOG_W = 16;  // signed Q7.8

// LUMA
localparam integer LTM_COEF_W = 9;  // luma coefficient, unsigned, 1/256 steps
localparam integer LTM_COEF_FRAC = 8;
localparam integer LTM_Y_FIX_W = 31;  // Y in 1/256 code steps

// GRID
localparam integer LTM_GRID_X_MAX = 64;  // spatial vertices per row
localparam integer LTM_GRID_Y_MAX = 40;  // spatial vertex rows
localparam integer LTM_GX_W = 6;
localparam integer LTM_GY_W = 6;
localparam integer LTM_BINS = 16;  // intensity vertices
localparam integer LTM_BIN_W = 4;
localparam integer LTM_GRID_WORD_W = LTM_BINS * LTM_LOG_W;  // one spatial vertex
localparam integer LTM_GRID_WORDS = LTM_GRID_X_MAX * LTM_GRID_Y_MAX;
localparam integer LTM_GRID_BANK_WORDS = LTM_GRID_WORDS / 2;  // one row parity
localparam integer LTM_GRID_ADDR_W = 11;  // word address inside one parity bank
localparam integer LTM_S_SEL_W = 2;  // 0: S = 32, 1: 64, 2: 128
localparam integer LTM_BW_SEL_W = 2;  // 0: 1/4 stop, 1: 1/2, 2: 1, 3: 2

// SPLAT AND BLUR
localparam integer LTM_SUM_W = 25;  // sum of L over one vertex cell
localparam integer LTM_CNT_W = 13;  // quads of one vertex cell
localparam integer LTM_ACC_W = LTM_SUM_W + LTM_CNT_W;
localparam integer LTM_SPLAT_SLOTS = 4;  // vertex rows held by the splat
localparam integer LTM_SLOT_W = 2;
localparam integer LTM_BSUM_W = 31;  // sum after the three [1 2 1] passes
localparam integer LTM_BCNT_W = 19;  // count after the three [1 2 1] passes

// CURVE, DETAIL AND TEMPORAL RATE
localparam integer LTM_CURVE_N = 81;  // one entry per 1/4 stop, 0 to 20 stops
localparam integer LTM_CURVE_IDX_W = 7;
localparam integer LTM_CURVE_W = 12;  // unsigned Q4.8 output log2
localparam integer LTM_K_W = 9;  // detail gain, 1/64 steps, 0 to 256
localparam integer LTM_RATE_W = 9;  // temporal rate, 1/256 steps, 0 to 256
localparam integer LTM_ODD_W = 16;  // stored out_log - Lf, signed Q5.10

// INTERNAL BEAT KINDS
// A pair beat carries the even line with the odd line below it and emits the even line. An odd
// beat carries the odd line again and emits it.
localparam integer LTM_KIND_PAIR = 0;
localparam integer LTM_KIND_ODD = 1;

// INTERNAL BEAT SIDEBAND
localparam integer LTM_SB_SOF = 0;  // first beat of the frame
localparam integer LTM_SB_EOF = 1;  // last beat of the frame
localparam integer LTM_SB_SOL = 2;  // first beat of an output line
localparam integer LTM_SB_EOL = 3;  // last beat of an output line
localparam integer LTM_SB_KIND = 4;  // LTM_KIND_PAIR or LTM_KIND_ODD
localparam integer LTM_SB_PAR = 5;  // frame parity, selects the shadow bank
localparam integer LTM_SB_REP = 6;  // output line repaired
localparam integer LTM_SB_FAULT = 7;  // frame had an input fault, valid on the EOF beat
localparam integer LTM_SB_LINE_LSB = 8;  // output line number
localparam integer LTM_SB_BEAT_LSB = LTM_SB_LINE_LSB + LTM_Y_W;  // beat index in the line
localparam integer LTM_SB_CARRY_LSB = LTM_SB_BEAT_LSB + LTM_BEAT_IDX_W;  // carried TUSER 7:1
localparam integer LTM_SB_W = LTM_SB_CARRY_LSB + LTM_CARRY_W;

// EVENTS
// Each event has an interrupt status bit; events 1 to 7 also have a saturating counter.
localparam integer LTM_EV_FRAME_DONE = 0;  // EOF beat entered the output FIFO
localparam integer LTM_EV_SHORT_LINE = 1;
localparam integer LTM_EV_LONG_LINE = 2;
localparam integer LTM_EV_CUT_FRAME = 3;  // frame start before H lines
localparam integer LTM_EV_TIMEOUT = 4;
localparam integer LTM_EV_EXTRA_BEAT = 5;  // beat after line H-1
localparam integer LTM_EV_OUTSIDE_BEAT = 6;  // beat with no frame open
localparam integer LTM_EV_GRID_DROP = 7;  // faulted frame's grid discarded
localparam integer LTM_EV_N = 8;
localparam integer LTM_CNT_REG_W = 16;

// GUIDE AND SPLAT
localparam integer LTM_GUIDE_LAT = 11;  // cycles from ltm_in_* to ltm_guide_*
localparam integer LTM_SPLAT_WORD_W = LTM_BINS * LTM_ACC_W;  // one vertex of a row slot
localparam integer LTM_SPLAT_RD_LAT = 1;  // cycles from ltm_grid_rd_en to ltm_splat_rd_data
localparam integer LTM_SPLAT_RD_ROWS = 3;  // row slots per grid read, rows j-1, j and j+1

// INPUT UNIT
localparam integer LTM_IN_STATE_W = 2;
localparam [LTM_IN_STATE_W-1:0] LTM_IN_NONE = 2'd0;  // no frame, after reset or a timeout
localparam [LTM_IN_STATE_W-1:0] LTM_IN_OPEN = 2'd1;
localparam [LTM_IN_STATE_W-1:0] LTM_IN_COMPLETE = 2'd2;  // line H-1 done, waiting for a start
localparam integer LTM_IN_WORD_W = 2 * LTM_BEAT_W;  // pair buffer word, two beats
localparam integer LTM_IN_WORDS = LTM_MAX_BEATS / 2;  // words per buffered line
localparam integer LTM_IN_ADDR_W = 9;
localparam integer LTM_IN_DEPTH = 4;  // beats between a credit and the pair buffer output
localparam integer LTM_IN_OCC_W = 3;

// FINE LOG FORMAT
// Unsigned Q5.10 log2 of the map's exponent path: Lf, the pixel log2 and B.
localparam integer LTM_LOGF_W = 15;
localparam integer LTM_LOGF_FRAC = 10;

// GRID BUILD
localparam integer LTM_GRID_RD_LAT = 2;  // cycles from ltm_slice_rd_en to ltm_grid_rd_upper/lower
localparam integer LTM_GRID_SPLAT_ROWS = 3;  // row slots read together, rows j-1, j and j+1
localparam integer LTM_GRID_KEY_W = 2 * LTM_X_W + LTM_S_SEL_W + LTM_LOG_W + LTM_BW_SEL_W;
localparam integer LTM_BLUR_SUM_Y_W = LTM_SUM_W + 2;  // sum after the first [1 2 1] pass
localparam integer LTM_BLUR_CNT_Y_W = LTM_CNT_W + 2;
localparam integer LTM_BLUR_SUM_I_W = LTM_SUM_W + 4;  // after the second pass
localparam integer LTM_BLUR_CNT_I_W = LTM_CNT_W + 4;
