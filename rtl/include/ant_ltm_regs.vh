// Register addresses, fields and the per-frame configuration bundle of the local tone mapper.

// REGISTER ADDRESSES
localparam [11:0] LTM_REG_ID = 12'h000;
localparam [11:0] LTM_REG_CTRL = 12'h004;
localparam [11:0] LTM_REG_COMMAND = 12'h008;
localparam [11:0] LTM_REG_FRAME_SIZE = 12'h00C;
localparam [11:0] LTM_REG_FRAME_TIMEOUT = 12'h010;
localparam [11:0] LTM_REG_LUMA_RB = 12'h014;
localparam [11:0] LTM_REG_LUMA_G = 12'h018;
localparam [11:0] LTM_REG_LFLOOR = 12'h01C;
localparam [11:0] LTM_REG_DETAIL = 12'h020;
localparam [11:0] LTM_REG_RATE = 12'h024;
localparam [11:0] LTM_REG_STATUS = 12'h030;
localparam [11:0] LTM_REG_IRQ_STATUS = 12'h034;
localparam [11:0] LTM_REG_IRQ_ENABLE = 12'h038;
localparam [11:0] LTM_REG_CNT_BASE = 12'h040;  // CNT[1..7] at 0x044 to 0x05C
localparam [11:0] LTM_REG_CURVE0_BASE = 12'h400;  // 81 entries
localparam [11:0] LTM_REG_CURVE1_BASE = 12'h600;  // 81 entries

localparam [31:0] LTM_ID_VALUE = 32'h4C544D31;

// CTRL FIELDS
localparam integer LTM_CTRL_EN = 0;  // open frames
localparam integer LTM_CTRL_LOCAL = 1;  // 1 local mode, 0 global
localparam integer LTM_CTRL_CFA_LSB = 2;  // quad position of R
localparam integer LTM_CTRL_S_LSB = 4;  // vertex spacing select
localparam integer LTM_CTRL_BW_LSB = 6;  // intensity bin width select
localparam integer LTM_CTRL_CURVE_BANK = 8;  // curve table bank
localparam integer LTM_CTRL_W = 9;

// COMMAND FIELDS
localparam integer LTM_CMD_COMMIT = 0;
localparam integer LTM_CMD_CLEAR_COUNTERS = 1;

// STATUS FIELDS
localparam integer LTM_STATUS_GRID_VALID = 0;
localparam integer LTM_STATUS_COMMIT_PENDING = 1;
localparam integer LTM_STATUS_FRAME_OPEN = 2;

// RESET VALUES
localparam [31:0] LTM_RST_CTRL = 32'h0000_0093;  // EN, LOCAL, CFA 0, S = 64, Bw = 1 stop, bank 0
localparam [31:0] LTM_RST_FRAME_SIZE = 32'h0870_0F00;  // 3840 x 2160
localparam [31:0] LTM_RST_FRAME_TIMEOUT = 32'h0010_0000;
localparam [31:0] LTM_RST_LUMA_RB = 32'h0013_0036;  // cB 19, cR 54
localparam [31:0] LTM_RST_LUMA_G = 32'h0000_00B7;  // cG 183
localparam [31:0] LTM_RST_LFLOOR = 32'h0000_0000;
localparam [31:0] LTM_RST_DETAIL = 32'h0000_0040;  // k = 1
localparam [31:0] LTM_RST_RATE = 32'h0000_0080;  // r = 1/2
localparam [31:0] LTM_RST_IRQ_ENABLE = 32'h0000_0000;

// CONFIGURATION BUNDLE
// One frame's registers as the shadow banks hold them.
localparam integer LTM_CFG_LOCAL = 0;
localparam integer LTM_CFG_CFA_LSB = 1;
localparam integer LTM_CFG_S_LSB = 3;
localparam integer LTM_CFG_BW_LSB = 5;
localparam integer LTM_CFG_CURVE_BANK = 7;
localparam integer LTM_CFG_W_LSB = 8;  // W, 12 bits
localparam integer LTM_CFG_H_LSB = 20;  // H, 12 bits
localparam integer LTM_CFG_FTO_LSB = 32;  // frame timeout, 24 bits
localparam integer LTM_CFG_CR_LSB = 56;  // 9 bits each
localparam integer LTM_CFG_CG_LSB = 65;
localparam integer LTM_CFG_CB_LSB = 74;
localparam integer LTM_CFG_LFLOOR_LSB = 83;  // 13 bits
localparam integer LTM_CFG_K_LSB = 96;  // 9 bits
localparam integer LTM_CFG_RATE_LSB = 105;  // 9 bits
localparam integer LTM_CFG_W = 114;

// CURVE TABLE BUNDLE
// Both banks of 81 entries, entry i of bank b at bits (b * 81 + i) * 12.
localparam integer LTM_CURVE_BUS_W = 2 * 81 * 12;

// REGISTER FIELD POSITIONS
// Fields not placed by the names above, as software sees them.
localparam integer LTM_CTRL_CFA_W = 2;
localparam integer LTM_FRAME_SIZE_W_LSB = 0;
localparam integer LTM_FRAME_SIZE_H_LSB = 16;
localparam integer LTM_LUMA_CR_LSB = 0;  // LUMA_RB
localparam integer LTM_LUMA_CB_LSB = 16;  // LUMA_RB
localparam integer LTM_LUMA_CG_LSB = 0;  // LUMA_G
