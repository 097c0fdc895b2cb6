// Private stage numbers and frame-constant layout of ant_mrg.

// PIPELINE
localparam integer ANT_MRG_STAGES = 35;  // input register to output register
localparam integer ANT_MRG_SETUP_LAST = 16;  // setup counter value of the copy cycle
localparam integer ANT_MRG_SETUP_CNT_W = 5;

// ARITHMETIC WIDTHS
localparam [15:0] ANT_MRG_ROLL_ONE = 16'h8000;
localparam integer ANT_MRG_S_W = 29;  // a P + 256 b
localparam integer ANT_MRG_EV_W = 6;  // variance exponent plus 15, 0 to 36
localparam [19:0] ANT_MRG_OUT_MAX = 20'hFFFFF;

// FRAME CONSTANTS, PER EXPOSURE
localparam integer ANT_MRG_FC_BL_LSB = 0;
localparam integer ANT_MRG_FC_SAT_LSB = ANT_MRG_FC_BL_LSB + 12;
localparam integer ANT_MRG_FC_KNEE_LSB = ANT_MRG_FC_SAT_LSB + 12;
localparam integer ANT_MRG_FC_Q_LSB = ANT_MRG_FC_KNEE_LSB + 12;  // flat roll-off level
localparam integer ANT_MRG_FC_R_LSB = ANT_MRG_FC_Q_LSB + 12;  // ratio Q8.8
localparam integer ANT_MRG_FC_A_LSB = ANT_MRG_FC_R_LSB + 16;
localparam integer ANT_MRG_FC_B_LSB = ANT_MRG_FC_A_LSB + 16;
localparam integer ANT_MRG_FC_RS_LSB = ANT_MRG_FC_B_LSB + 16;  // reciprocal of the span
localparam integer ANT_MRG_FC_KS_LSB = ANT_MRG_FC_RS_LSB + 16;
localparam integer ANT_MRG_FC_FL_LSB = ANT_MRG_FC_KS_LSB + 4;  // roll-off floor
localparam integer ANT_MRG_FC_MR_LSB = ANT_MRG_FC_FL_LSB + 16;  // ratio squared, mantissa
localparam integer ANT_MRG_FC_KR2_LSB = ANT_MRG_FC_MR_LSB + 16;
localparam integer ANT_MRG_FC_R2Z_LSB = ANT_MRG_FC_KR2_LSB + 5;
localparam integer ANT_MRG_FC_CF_LSB = ANT_MRG_FC_R2Z_LSB + 1;  // clip floor, output scale
localparam integer ANT_MRG_FCE_W = ANT_MRG_FC_CF_LSB + 20;

// FRAME CONSTANTS, WHOLE FRAME
localparam integer ANT_MRG_FC_N_LSB = 3 * ANT_MRG_FCE_W;  // enabled exposures, 1 to 3
localparam integer ANT_MRG_FC_F_LSB = ANT_MRG_FC_N_LSB + 2;
localparam integer ANT_MRG_FC_GEN_LSB = ANT_MRG_FC_F_LSB + 2;  // ghost test enable
localparam integer ANT_MRG_FC_MK_LSB = ANT_MRG_FC_GEN_LSB + 1;  // k squared, mantissa
localparam integer ANT_MRG_FC_KK_LSB = ANT_MRG_FC_MK_LSB + 16;
localparam integer ANT_MRG_FC_K2Z_LSB = ANT_MRG_FC_KK_LSB + 4;
localparam integer ANT_MRG_FC_W = ANT_MRG_FC_K2Z_LSB + 1;
