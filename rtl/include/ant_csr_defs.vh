// Register fields, reset values and read-decode slots of ant_csr.

// CTRL FIELDS
localparam integer ANT_CSR_CTRL_EN_LSB = 0;
localparam integer ANT_CSR_CTRL_EN_W = 1;
localparam integer ANT_CSR_CTRL_EXPN_LSB = 1;
localparam integer ANT_CSR_CTRL_EXPN_W = 2;
localparam integer ANT_CSR_CTRL_FRAC_LSB = 3;
localparam integer ANT_CSR_CTRL_FRAC_W = 2;
localparam integer ANT_CSR_CTRL_NBANK_LSB = 5;
localparam integer ANT_CSR_CTRL_NBANK_W = 1;
localparam integer ANT_CSR_CTRL_SBANK_LSB = 6;
localparam integer ANT_CSR_CTRL_SBANK_W = 1;
localparam integer ANT_CSR_CTRL_ABANK_LSB = 7;
localparam integer ANT_CSR_CTRL_ABANK_W = 1;
localparam integer ANT_CSR_CTRL_TNR_EN_LSB = 8;
localparam integer ANT_CSR_CTRL_TNR_EN_W = 1;
localparam integer ANT_CSR_CTRL_ME_EN_LSB = 9;
localparam integer ANT_CSR_CTRL_ME_EN_W = 1;
localparam integer ANT_CSR_CTRL_GHOST_EN_LSB = 10;
localparam integer ANT_CSR_CTRL_GHOST_EN_W = 1;
localparam integer ANT_CSR_CTRL_DPCS_EN_LSB = 11;
localparam integer ANT_CSR_CTRL_DPCS_EN_W = 1;
localparam integer ANT_CSR_CTRL_DPCD_EN_LSB = 12;
localparam integer ANT_CSR_CTRL_DPCD_EN_W = 1;

// COMMAND FIELDS
localparam integer ANT_CSR_COMMAND_COMMIT_LSB = ANT_CMD_COMMIT;
localparam integer ANT_CSR_COMMAND_COMMIT_W = 1;
localparam integer ANT_CSR_COMMAND_RESTART_LSB = ANT_CMD_RESTART;
localparam integer ANT_CSR_COMMAND_RESTART_W = 1;

// FRAME FIELDS
localparam integer ANT_CSR_FRAME_SIZE_WIDTH_LSB = 0;
localparam integer ANT_CSR_FRAME_SIZE_WIDTH_W = 12;
localparam integer ANT_CSR_FRAME_SIZE_HEIGHT_LSB = 16;
localparam integer ANT_CSR_FRAME_SIZE_HEIGHT_W = 12;
localparam integer ANT_CSR_FRAME_TIMEOUT_CYCLES_LSB = 0;
localparam integer ANT_CSR_FRAME_TIMEOUT_CYCLES_W = 24;
localparam integer ANT_CSR_LINE_TIMEOUT_CYCLES_LSB = 0;
localparam integer ANT_CSR_LINE_TIMEOUT_CYCLES_W = 16;

// MERGE FIELDS
localparam integer ANT_CSR_BLACK_LEVEL_LSB = 0;
localparam integer ANT_CSR_BLACK_LEVEL_W = 12;
localparam integer ANT_CSR_RATIO_RATIO_LSB = 0;
localparam integer ANT_CSR_RATIO_RATIO_W = 16;
localparam integer ANT_CSR_GAIN_GAIN0_LSB = 0;
localparam integer ANT_CSR_GAIN_GAIN0_W = 3;
localparam integer ANT_CSR_GAIN_GAIN1_LSB = 4;
localparam integer ANT_CSR_GAIN_GAIN1_W = 3;
localparam integer ANT_CSR_GAIN_GAIN2_LSB = 8;
localparam integer ANT_CSR_GAIN_GAIN2_W = 3;
localparam integer ANT_CSR_KNEE_KNEE_LSB = 0;
localparam integer ANT_CSR_KNEE_KNEE_W = 12;
localparam integer ANT_CSR_KNEE_SAT_LSB = 16;
localparam integer ANT_CSR_KNEE_SAT_W = 12;
localparam integer ANT_CSR_FLOOR_FLOOR_LSB = 0;
localparam integer ANT_CSR_FLOOR_FLOOR_W = 16;
localparam integer ANT_CSR_GHOST_K2_LSB = 0;
localparam integer ANT_CSR_GHOST_K2_W = 16;

// MOTION FIELDS
localparam integer ANT_CSR_ME_ZERO_COARSE_LSB = 0;
localparam integer ANT_CSR_ME_ZERO_COARSE_W = 12;
localparam integer ANT_CSR_ME_ZERO_REFINE_LSB = 16;
localparam integer ANT_CSR_ME_ZERO_REFINE_W = 12;
localparam integer ANT_CSR_ME_ZERO_SHIFT_LSB = 28;
localparam integer ANT_CSR_ME_ZERO_SHIFT_W = 3;

// DENOISE FIELDS
localparam integer ANT_CSR_TNR_CAP_CAP_LSB = 0;
localparam integer ANT_CSR_TNR_CAP_CAP_W = 8;
localparam integer ANT_CSR_TNR_OCC_OCC_LSB = 0;
localparam integer ANT_CSR_TNR_OCC_OCC_W = 10;
localparam integer ANT_CSR_TNR_SPATIAL_WC_LSB = 0;
localparam integer ANT_CSR_TNR_SPATIAL_WC_W = 8;
localparam integer ANT_CSR_TNR_SPATIAL_WE_LSB = 8;
localparam integer ANT_CSR_TNR_SPATIAL_WE_W = 8;
localparam integer ANT_CSR_TNR_SPATIAL_WD_LSB = 16;
localparam integer ANT_CSR_TNR_SPATIAL_WD_W = 8;
localparam integer ANT_CSR_TNR_EDGE_EDGE_LSB = 0;
localparam integer ANT_CSR_TNR_EDGE_EDGE_W = 10;

// REFERENCE FIELDS
localparam integer ANT_CSR_REF_BASE_BASE_LSB = 12;
localparam integer ANT_CSR_REF_BASE_BASE_W = 20;
localparam integer ANT_CSR_REF_PITCH_PITCH_LSB = 9;
localparam integer ANT_CSR_REF_PITCH_PITCH_W = 7;
localparam integer ANT_CSR_REF_WDOG_CYCLES_LSB = 0;
localparam integer ANT_CSR_REF_WDOG_CYCLES_W = 16;
localparam integer ANT_CSR_REF_B_DEADLINE_CYCLES_LSB = 0;
localparam integer ANT_CSR_REF_B_DEADLINE_CYCLES_W = 20;
localparam integer ANT_CSR_DPC_CTRL_THRESHOLD_LSB = 0;
localparam integer ANT_CSR_DPC_CTRL_THRESHOLD_W = 12;

// STATUS AND EVENT FIELDS
localparam integer ANT_CSR_STATUS_BUSY_LSB = 0;
localparam integer ANT_CSR_STATUS_BUSY_W = 1;
localparam integer ANT_CSR_STATUS_PARITY_LSB = 1;
localparam integer ANT_CSR_STATUS_PARITY_W = 1;
localparam integer ANT_CSR_STATUS_REF_VALID_LSB = 2;
localparam integer ANT_CSR_STATUS_REF_VALID_W = 2;
localparam integer ANT_CSR_STATUS_COMMIT_PENDING_LSB = 4;
localparam integer ANT_CSR_STATUS_COMMIT_PENDING_W = 1;
localparam integer ANT_CSR_STATUS_RESTART_PENDING_LSB = 5;
localparam integer ANT_CSR_STATUS_RESTART_PENDING_W = 1;
localparam integer ANT_CSR_IRQ_EVENTS_LSB = 0;
localparam integer ANT_CSR_IRQ_EVENTS_W = ANT_EV_N;
localparam integer ANT_CSR_CNT_COUNT_LSB = 0;
localparam integer ANT_CSR_CNT_COUNT_W = 16;

// TABLE AND MAP FIELDS
localparam integer ANT_CSR_TBL_CTRL_INDEX_LSB = 0;
localparam integer ANT_CSR_TBL_CTRL_INDEX_W = ANT_TBL_IDX_W;
localparam integer ANT_CSR_TBL_CTRL_BANK_LSB = 8;
localparam integer ANT_CSR_TBL_CTRL_BANK_W = 1;
localparam integer ANT_CSR_TBL_CTRL_SEL_LSB = 12;
localparam integer ANT_CSR_TBL_CTRL_SEL_W = 2;
localparam integer ANT_CSR_DPC_MAP_CTRL_CLEAR_LSB = 0;
localparam integer ANT_CSR_DPC_MAP_CTRL_CLEAR_W = 1;
localparam integer ANT_CSR_DPC_MAP_DATA_X_LSB = 0;
localparam integer ANT_CSR_DPC_MAP_DATA_X_W = 12;
localparam integer ANT_CSR_DPC_MAP_DATA_Y_LSB = 16;
localparam integer ANT_CSR_DPC_MAP_DATA_Y_W = 12;
localparam integer ANT_CSR_DPC_MAP_COUNT_COUNT_LSB = 0;
localparam integer ANT_CSR_DPC_MAP_COUNT_COUNT_W = 13;

// RESET VALUES
localparam [31:0] ANT_CSR_RST_CTRL = 32'h0000_1716;
localparam [31:0] ANT_CSR_RST_FRAME_SIZE = 32'h0870_0F00;
localparam [31:0] ANT_CSR_RST_FRAME_TIMEOUT = 32'h0010_0000;
localparam [31:0] ANT_CSR_RST_LINE_TIMEOUT = 32'h0000_1900;
localparam [31:0] ANT_CSR_RST_BLACK0 = 32'h0000_0040;
localparam [31:0] ANT_CSR_RST_BLACK1 = 32'h0000_0040;
localparam [31:0] ANT_CSR_RST_BLACK2 = 32'h0000_0040;
localparam [31:0] ANT_CSR_RST_RATIO1 = 32'h0000_0800;
localparam [31:0] ANT_CSR_RST_RATIO2 = 32'h0000_4000;
localparam [31:0] ANT_CSR_RST_GAIN = 32'h0000_0000;
localparam [31:0] ANT_CSR_RST_KNEE0 = 32'h0FC0_0C00;
localparam [31:0] ANT_CSR_RST_KNEE1 = 32'h0FC0_0C00;
localparam [31:0] ANT_CSR_RST_KNEE2 = 32'h0FC0_0C00;
localparam [31:0] ANT_CSR_RST_FLOOR = 32'h0000_0100;
localparam [31:0] ANT_CSR_RST_GHOST = 32'h0000_0900;
localparam [31:0] ANT_CSR_RST_ME_ZERO = 32'h2400_0040;
localparam [31:0] ANT_CSR_RST_TNR_CAP = 32'h0000_00C0;
localparam [31:0] ANT_CSR_RST_TNR_OCC = 32'h0000_0030;
localparam [31:0] ANT_CSR_RST_TNR_SPATIAL = 32'h0001_0204;
localparam [31:0] ANT_CSR_RST_TNR_EDGE = 32'h0000_0010;
localparam [31:0] ANT_CSR_RST_REF_BASE_A = 32'h0000_0000;
localparam [31:0] ANT_CSR_RST_REF_BASE_B = 32'h0100_0000;
localparam [31:0] ANT_CSR_RST_REF_PITCH = 32'h0000_1E00;
localparam [31:0] ANT_CSR_RST_REF_RD_WDOG = 32'h0000_1000;
localparam [31:0] ANT_CSR_RST_REF_WR_WDOG = 32'h0000_1000;
localparam [31:0] ANT_CSR_RST_REF_B_DEADLINE = 32'h0001_0000;
localparam [31:0] ANT_CSR_RST_DPC_CTRL = 32'h0000_0280;
localparam [31:0] ANT_CSR_RST_IRQ_ENABLE = 32'h0000_0000;
localparam [31:0] ANT_CSR_RST_TBL_CTRL = 32'h0000_0000;

// READ-DECODE SLOTS
localparam integer ANT_CSR_SEL_ID = 0;
localparam integer ANT_CSR_SEL_CTRL = 1;
localparam integer ANT_CSR_SEL_COMMAND = 2;
localparam integer ANT_CSR_SEL_FRAME_SIZE = 3;
localparam integer ANT_CSR_SEL_FRAME_TIMEOUT = 4;
localparam integer ANT_CSR_SEL_LINE_TIMEOUT = 5;
localparam integer ANT_CSR_SEL_BLACK0 = 6;
localparam integer ANT_CSR_SEL_BLACK1 = 7;
localparam integer ANT_CSR_SEL_BLACK2 = 8;
localparam integer ANT_CSR_SEL_RATIO1 = 9;
localparam integer ANT_CSR_SEL_RATIO2 = 10;
localparam integer ANT_CSR_SEL_GAIN = 11;
localparam integer ANT_CSR_SEL_KNEE0 = 12;
localparam integer ANT_CSR_SEL_KNEE1 = 13;
localparam integer ANT_CSR_SEL_KNEE2 = 14;
localparam integer ANT_CSR_SEL_FLOOR = 15;
localparam integer ANT_CSR_SEL_GHOST = 16;
localparam integer ANT_CSR_SEL_ME_ZERO = 17;
localparam integer ANT_CSR_SEL_TNR_CAP = 18;
localparam integer ANT_CSR_SEL_TNR_OCC = 19;
localparam integer ANT_CSR_SEL_TNR_SPATIAL = 20;
localparam integer ANT_CSR_SEL_TNR_EDGE = 21;
localparam integer ANT_CSR_SEL_REF_BASE_A = 22;
localparam integer ANT_CSR_SEL_REF_BASE_B = 23;
localparam integer ANT_CSR_SEL_REF_PITCH = 24;
localparam integer ANT_CSR_SEL_REF_RD_WDOG = 25;
localparam integer ANT_CSR_SEL_REF_WR_WDOG = 26;
localparam integer ANT_CSR_SEL_REF_B_DEADLINE = 27;
localparam integer ANT_CSR_SEL_DPC_CTRL = 28;
localparam integer ANT_CSR_SEL_STATUS = 29;
localparam integer ANT_CSR_SEL_IRQ_STATUS = 30;
localparam integer ANT_CSR_SEL_IRQ_ENABLE = 31;
localparam integer ANT_CSR_SEL_CNT_CLEAR = 32;
localparam integer ANT_CSR_SEL_CNT = 33;
localparam integer ANT_CSR_SEL_TBL_CTRL = 34;
localparam integer ANT_CSR_SEL_TBL_DATA = 35;
localparam integer ANT_CSR_SEL_DPC_MAP_CTRL = 36;
localparam integer ANT_CSR_SEL_DPC_MAP_DATA = 37;
localparam integer ANT_CSR_SEL_DPC_MAP_COUNT = 38;
localparam integer ANT_CSR_SEL_N = 39;
localparam integer ANT_CSR_CNT_IDX_W = 5;
