// APB register block: working set, commit, shadow banks, table and map ports, counters.
module ant_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    ing_fs_valid,
    ing_fs_parity,
    ing_busy,
    ref_buf_valid,
    top_ev,
    csr_cfg_next,
    csr_cfg_bank0,
    csr_cfg_bank1,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_bank,
    csr_tbl_idx,
    csr_tbl_data,
    csr_map_we,
    csr_map_idx,
    csr_map_data,
    csr_map_count,
    irq
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_events.vh"
  `include "ant_csr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // APB
  input wire psel;
  input wire penable;
  input wire pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte lanes are not decoded: every access moves a whole word.
  input wire [11:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] pwdata;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // UNIT STATUS AND EVENTS
  input wire ing_fs_valid;
  input wire ing_fs_parity;
  input wire ing_busy;
  input wire [1:0] ref_buf_valid;
  input wire [ANT_EV_N-1:0] top_ev;

  // CONFIGURATION BUNDLES
  output wire [ANT_CFG_W-1:0] csr_cfg_next;
  output wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  output wire [ANT_CFG_W-1:0] csr_cfg_bank1;

  // TABLE AND MAP PORTS
  output wire csr_tbl_we;
  output wire [1:0] csr_tbl_sel;
  output wire csr_tbl_bank;
  output wire [ANT_TBL_IDX_W-1:0] csr_tbl_idx;
  output wire [31:0] csr_tbl_data;
  output wire csr_map_we;
  output wire [ANT_DPC_MAP_IDX_W-1:0] csr_map_idx;
  output wire [2*ANT_Y_W-1:0] csr_map_data;
  output wire [ANT_DPC_MAP_IDX_W:0] csr_map_count;

  output wire irq;

  // FRAME-LEVEL FIELD MAP
  // One table of register fields serves the APB write, the read-back and the reset value.
  function [ANT_CFG_W-1:0] cfg_write;
    input [ANT_CFG_W-1:0] cfg;
    input integer slot;
    input [31:0] data;
    begin
      cfg_write = cfg;
      case (slot)
        ANT_CSR_SEL_CTRL: begin
          cfg_write[ANT_CFG_EN_LSB+:ANT_CFG_EN_W] = data[ANT_CSR_CTRL_EN_LSB+:ANT_CSR_CTRL_EN_W];
          if (data[ANT_CSR_CTRL_EXPN_LSB+:ANT_CSR_CTRL_EXPN_W] == 2'd0) begin
            cfg_write[ANT_CFG_EXPN_LSB+:ANT_CFG_EXPN_W] = 2'd1;
          end else begin
            cfg_write[ANT_CFG_EXPN_LSB+:ANT_CFG_EXPN_W] =
                data[ANT_CSR_CTRL_EXPN_LSB+:ANT_CSR_CTRL_EXPN_W];
          end
          if (data[ANT_CSR_CTRL_FRAC_LSB+:ANT_CSR_CTRL_FRAC_W] == 2'd3) begin
            cfg_write[ANT_CFG_FRAC_LSB+:ANT_CFG_FRAC_W] = 2'd2;
          end else begin
            cfg_write[ANT_CFG_FRAC_LSB+:ANT_CFG_FRAC_W] =
                data[ANT_CSR_CTRL_FRAC_LSB+:ANT_CSR_CTRL_FRAC_W];
          end
          cfg_write[ANT_CFG_NBANK_LSB+:ANT_CFG_NBANK_W] =
              data[ANT_CSR_CTRL_NBANK_LSB+:ANT_CSR_CTRL_NBANK_W];
          cfg_write[ANT_CFG_SBANK_LSB+:ANT_CFG_SBANK_W] =
              data[ANT_CSR_CTRL_SBANK_LSB+:ANT_CSR_CTRL_SBANK_W];
          cfg_write[ANT_CFG_ABANK_LSB+:ANT_CFG_ABANK_W] =
              data[ANT_CSR_CTRL_ABANK_LSB+:ANT_CSR_CTRL_ABANK_W];
          cfg_write[ANT_CFG_TNR_EN_LSB+:ANT_CFG_TNR_EN_W] =
              data[ANT_CSR_CTRL_TNR_EN_LSB+:ANT_CSR_CTRL_TNR_EN_W];
          cfg_write[ANT_CFG_ME_EN_LSB+:ANT_CFG_ME_EN_W] =
              data[ANT_CSR_CTRL_ME_EN_LSB+:ANT_CSR_CTRL_ME_EN_W];
          cfg_write[ANT_CFG_GHOST_EN_LSB+:ANT_CFG_GHOST_EN_W] =
              data[ANT_CSR_CTRL_GHOST_EN_LSB+:ANT_CSR_CTRL_GHOST_EN_W];
          cfg_write[ANT_CFG_DPCS_EN_LSB+:ANT_CFG_DPCS_EN_W] =
              data[ANT_CSR_CTRL_DPCS_EN_LSB+:ANT_CSR_CTRL_DPCS_EN_W];
          cfg_write[ANT_CFG_DPCD_EN_LSB+:ANT_CFG_DPCD_EN_W] =
              data[ANT_CSR_CTRL_DPCD_EN_LSB+:ANT_CSR_CTRL_DPCD_EN_W];
        end
        ANT_CSR_SEL_FRAME_SIZE: begin
          cfg_write[ANT_CFG_WIDTH_LSB+:ANT_CFG_WIDTH_W] =
              data[ANT_CSR_FRAME_SIZE_WIDTH_LSB+:ANT_CSR_FRAME_SIZE_WIDTH_W];
          cfg_write[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W] =
              data[ANT_CSR_FRAME_SIZE_HEIGHT_LSB+:ANT_CSR_FRAME_SIZE_HEIGHT_W];
        end
        ANT_CSR_SEL_FRAME_TIMEOUT: begin
          cfg_write[ANT_CFG_FTO_LSB+:ANT_CFG_FTO_W] =
              data[ANT_CSR_FRAME_TIMEOUT_CYCLES_LSB+:ANT_CSR_FRAME_TIMEOUT_CYCLES_W];
        end
        ANT_CSR_SEL_LINE_TIMEOUT: begin
          cfg_write[ANT_CFG_LTO_LSB+:ANT_CFG_LTO_W] =
              data[ANT_CSR_LINE_TIMEOUT_CYCLES_LSB+:ANT_CSR_LINE_TIMEOUT_CYCLES_W];
        end
        ANT_CSR_SEL_BLACK0: begin
          cfg_write[ANT_CFG_BLACK0_LSB+:ANT_CFG_BLACK_W] =
              data[ANT_CSR_BLACK_LEVEL_LSB+:ANT_CSR_BLACK_LEVEL_W];
        end
        ANT_CSR_SEL_BLACK1: begin
          cfg_write[ANT_CFG_BLACK1_LSB+:ANT_CFG_BLACK_W] =
              data[ANT_CSR_BLACK_LEVEL_LSB+:ANT_CSR_BLACK_LEVEL_W];
        end
        ANT_CSR_SEL_BLACK2: begin
          cfg_write[ANT_CFG_BLACK2_LSB+:ANT_CFG_BLACK_W] =
              data[ANT_CSR_BLACK_LEVEL_LSB+:ANT_CSR_BLACK_LEVEL_W];
        end
        ANT_CSR_SEL_RATIO1: begin
          cfg_write[ANT_CFG_RATIO1_LSB+:ANT_CFG_RATIO_W] =
              data[ANT_CSR_RATIO_RATIO_LSB+:ANT_CSR_RATIO_RATIO_W];
        end
        ANT_CSR_SEL_RATIO2: begin
          cfg_write[ANT_CFG_RATIO2_LSB+:ANT_CFG_RATIO_W] =
              data[ANT_CSR_RATIO_RATIO_LSB+:ANT_CSR_RATIO_RATIO_W];
        end
        ANT_CSR_SEL_GAIN: begin
          cfg_write[ANT_CFG_GAIN0_LSB+:ANT_CFG_GAIN_W] =
              data[ANT_CSR_GAIN_GAIN0_LSB+:ANT_CSR_GAIN_GAIN0_W];
          cfg_write[ANT_CFG_GAIN1_LSB+:ANT_CFG_GAIN_W] =
              data[ANT_CSR_GAIN_GAIN1_LSB+:ANT_CSR_GAIN_GAIN1_W];
          cfg_write[ANT_CFG_GAIN2_LSB+:ANT_CFG_GAIN_W] =
              data[ANT_CSR_GAIN_GAIN2_LSB+:ANT_CSR_GAIN_GAIN2_W];
        end
        ANT_CSR_SEL_KNEE0: begin
          cfg_write[ANT_CFG_KNEE0_LSB+:ANT_CFG_KNEE_W] =
              data[ANT_CSR_KNEE_KNEE_LSB+:ANT_CSR_KNEE_KNEE_W];
          cfg_write[ANT_CFG_SAT0_LSB+:ANT_CFG_SAT_W] =
              data[ANT_CSR_KNEE_SAT_LSB+:ANT_CSR_KNEE_SAT_W];
        end
        ANT_CSR_SEL_KNEE1: begin
          cfg_write[ANT_CFG_KNEE1_LSB+:ANT_CFG_KNEE_W] =
              data[ANT_CSR_KNEE_KNEE_LSB+:ANT_CSR_KNEE_KNEE_W];
          cfg_write[ANT_CFG_SAT1_LSB+:ANT_CFG_SAT_W] =
              data[ANT_CSR_KNEE_SAT_LSB+:ANT_CSR_KNEE_SAT_W];
        end
        ANT_CSR_SEL_KNEE2: begin
          cfg_write[ANT_CFG_KNEE2_LSB+:ANT_CFG_KNEE_W] =
              data[ANT_CSR_KNEE_KNEE_LSB+:ANT_CSR_KNEE_KNEE_W];
          cfg_write[ANT_CFG_SAT2_LSB+:ANT_CFG_SAT_W] =
              data[ANT_CSR_KNEE_SAT_LSB+:ANT_CSR_KNEE_SAT_W];
        end
        ANT_CSR_SEL_FLOOR: begin
          cfg_write[ANT_CFG_FLOOR_LSB+:ANT_CFG_FLOOR_W] =
              data[ANT_CSR_FLOOR_FLOOR_LSB+:ANT_CSR_FLOOR_FLOOR_W];
        end
        ANT_CSR_SEL_GHOST: begin
          cfg_write[ANT_CFG_GHOST_K2_LSB+:ANT_CFG_GHOST_K2_W] =
              data[ANT_CSR_GHOST_K2_LSB+:ANT_CSR_GHOST_K2_W];
        end
        ANT_CSR_SEL_ME_ZERO: begin
          cfg_write[ANT_CFG_ZC_LSB+:ANT_CFG_ME_ZERO_W] =
              data[ANT_CSR_ME_ZERO_COARSE_LSB+:ANT_CSR_ME_ZERO_COARSE_W];
          cfg_write[ANT_CFG_ZR_LSB+:ANT_CFG_ME_ZERO_W] =
              data[ANT_CSR_ME_ZERO_REFINE_LSB+:ANT_CSR_ME_ZERO_REFINE_W];
          cfg_write[ANT_CFG_ZSH_LSB+:ANT_CFG_ZSH_W] =
              data[ANT_CSR_ME_ZERO_SHIFT_LSB+:ANT_CSR_ME_ZERO_SHIFT_W];
        end
        ANT_CSR_SEL_TNR_CAP: begin
          cfg_write[ANT_CFG_CAP_LSB+:ANT_CFG_CAP_W] =
              data[ANT_CSR_TNR_CAP_CAP_LSB+:ANT_CSR_TNR_CAP_CAP_W];
        end
        ANT_CSR_SEL_TNR_OCC: begin
          cfg_write[ANT_CFG_OCC_LSB+:ANT_CFG_OCC_W] =
              data[ANT_CSR_TNR_OCC_OCC_LSB+:ANT_CSR_TNR_OCC_OCC_W];
        end
        ANT_CSR_SEL_TNR_SPATIAL: begin
          cfg_write[ANT_CFG_SPWC_LSB+:ANT_CFG_SPW_W] =
              data[ANT_CSR_TNR_SPATIAL_WC_LSB+:ANT_CSR_TNR_SPATIAL_WC_W];
          cfg_write[ANT_CFG_SPWE_LSB+:ANT_CFG_SPW_W] =
              data[ANT_CSR_TNR_SPATIAL_WE_LSB+:ANT_CSR_TNR_SPATIAL_WE_W];
          cfg_write[ANT_CFG_SPWD_LSB+:ANT_CFG_SPW_W] =
              data[ANT_CSR_TNR_SPATIAL_WD_LSB+:ANT_CSR_TNR_SPATIAL_WD_W];
        end
        ANT_CSR_SEL_TNR_EDGE: begin
          cfg_write[ANT_CFG_EDGE_LSB+:ANT_CFG_EDGE_W] =
              data[ANT_CSR_TNR_EDGE_EDGE_LSB+:ANT_CSR_TNR_EDGE_EDGE_W];
        end
        ANT_CSR_SEL_REF_BASE_A: begin
          cfg_write[ANT_CFG_BASE_A_LSB+ANT_CSR_REF_BASE_BASE_LSB+:ANT_CSR_REF_BASE_BASE_W] =
              data[ANT_CSR_REF_BASE_BASE_LSB+:ANT_CSR_REF_BASE_BASE_W];
        end
        ANT_CSR_SEL_REF_BASE_B: begin
          cfg_write[ANT_CFG_BASE_B_LSB+ANT_CSR_REF_BASE_BASE_LSB+:ANT_CSR_REF_BASE_BASE_W] =
              data[ANT_CSR_REF_BASE_BASE_LSB+:ANT_CSR_REF_BASE_BASE_W];
        end
        ANT_CSR_SEL_REF_PITCH: begin
          cfg_write[ANT_CFG_PITCH_LSB+ANT_CSR_REF_PITCH_PITCH_LSB+:ANT_CSR_REF_PITCH_PITCH_W] =
              data[ANT_CSR_REF_PITCH_PITCH_LSB+:ANT_CSR_REF_PITCH_PITCH_W];
        end
        ANT_CSR_SEL_REF_RD_WDOG: begin
          cfg_write[ANT_CFG_RD_WDOG_LSB+:ANT_CFG_WDOG_W] =
              data[ANT_CSR_REF_WDOG_CYCLES_LSB+:ANT_CSR_REF_WDOG_CYCLES_W];
        end
        ANT_CSR_SEL_REF_WR_WDOG: begin
          cfg_write[ANT_CFG_WR_WDOG_LSB+:ANT_CFG_WDOG_W] =
              data[ANT_CSR_REF_WDOG_CYCLES_LSB+:ANT_CSR_REF_WDOG_CYCLES_W];
        end
        ANT_CSR_SEL_REF_B_DEADLINE: begin
          cfg_write[ANT_CFG_DEADLINE_LSB+:ANT_CFG_DEADLINE_W] =
              data[ANT_CSR_REF_B_DEADLINE_CYCLES_LSB+:ANT_CSR_REF_B_DEADLINE_CYCLES_W];
        end
        ANT_CSR_SEL_DPC_CTRL: begin
          cfg_write[ANT_CFG_DPC_THR_LSB+:ANT_CFG_DPC_THR_W] =
              data[ANT_CSR_DPC_CTRL_THRESHOLD_LSB+:ANT_CSR_DPC_CTRL_THRESHOLD_W];
        end
        default: begin
        end
      endcase
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // RESTART, the retired spatial shift and the zero low bits of the base addresses and pitch
  // have no register bits.
  function [31:0] cfg_read;
    input [ANT_CFG_W-1:0] cfg;
    input integer slot;
    begin
      cfg_read = 32'd0;
      case (slot)
        ANT_CSR_SEL_CTRL: begin
          cfg_read[ANT_CSR_CTRL_EN_LSB+:ANT_CSR_CTRL_EN_W] = cfg[ANT_CFG_EN_LSB+:ANT_CFG_EN_W];
          cfg_read[ANT_CSR_CTRL_EXPN_LSB+:ANT_CSR_CTRL_EXPN_W] =
              cfg[ANT_CFG_EXPN_LSB+:ANT_CFG_EXPN_W];
          cfg_read[ANT_CSR_CTRL_FRAC_LSB+:ANT_CSR_CTRL_FRAC_W] =
              cfg[ANT_CFG_FRAC_LSB+:ANT_CFG_FRAC_W];
          cfg_read[ANT_CSR_CTRL_NBANK_LSB+:ANT_CSR_CTRL_NBANK_W] =
              cfg[ANT_CFG_NBANK_LSB+:ANT_CFG_NBANK_W];
          cfg_read[ANT_CSR_CTRL_SBANK_LSB+:ANT_CSR_CTRL_SBANK_W] =
              cfg[ANT_CFG_SBANK_LSB+:ANT_CFG_SBANK_W];
          cfg_read[ANT_CSR_CTRL_ABANK_LSB+:ANT_CSR_CTRL_ABANK_W] =
              cfg[ANT_CFG_ABANK_LSB+:ANT_CFG_ABANK_W];
          cfg_read[ANT_CSR_CTRL_TNR_EN_LSB+:ANT_CSR_CTRL_TNR_EN_W] =
              cfg[ANT_CFG_TNR_EN_LSB+:ANT_CFG_TNR_EN_W];
          cfg_read[ANT_CSR_CTRL_ME_EN_LSB+:ANT_CSR_CTRL_ME_EN_W] =
              cfg[ANT_CFG_ME_EN_LSB+:ANT_CFG_ME_EN_W];
          cfg_read[ANT_CSR_CTRL_GHOST_EN_LSB+:ANT_CSR_CTRL_GHOST_EN_W] =
              cfg[ANT_CFG_GHOST_EN_LSB+:ANT_CFG_GHOST_EN_W];
          cfg_read[ANT_CSR_CTRL_DPCS_EN_LSB+:ANT_CSR_CTRL_DPCS_EN_W] =
              cfg[ANT_CFG_DPCS_EN_LSB+:ANT_CFG_DPCS_EN_W];
          cfg_read[ANT_CSR_CTRL_DPCD_EN_LSB+:ANT_CSR_CTRL_DPCD_EN_W] =
              cfg[ANT_CFG_DPCD_EN_LSB+:ANT_CFG_DPCD_EN_W];
        end
        ANT_CSR_SEL_FRAME_SIZE: begin
          cfg_read[ANT_CSR_FRAME_SIZE_WIDTH_LSB+:ANT_CSR_FRAME_SIZE_WIDTH_W] =
              cfg[ANT_CFG_WIDTH_LSB+:ANT_CFG_WIDTH_W];
          cfg_read[ANT_CSR_FRAME_SIZE_HEIGHT_LSB+:ANT_CSR_FRAME_SIZE_HEIGHT_W] =
              cfg[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W];
        end
        ANT_CSR_SEL_FRAME_TIMEOUT: begin
          cfg_read[ANT_CSR_FRAME_TIMEOUT_CYCLES_LSB+:ANT_CSR_FRAME_TIMEOUT_CYCLES_W] =
              cfg[ANT_CFG_FTO_LSB+:ANT_CFG_FTO_W];
        end
        ANT_CSR_SEL_LINE_TIMEOUT: begin
          cfg_read[ANT_CSR_LINE_TIMEOUT_CYCLES_LSB+:ANT_CSR_LINE_TIMEOUT_CYCLES_W] =
              cfg[ANT_CFG_LTO_LSB+:ANT_CFG_LTO_W];
        end
        ANT_CSR_SEL_BLACK0: begin
          cfg_read[ANT_CSR_BLACK_LEVEL_LSB+:ANT_CSR_BLACK_LEVEL_W] =
              cfg[ANT_CFG_BLACK0_LSB+:ANT_CFG_BLACK_W];
        end
        ANT_CSR_SEL_BLACK1: begin
          cfg_read[ANT_CSR_BLACK_LEVEL_LSB+:ANT_CSR_BLACK_LEVEL_W] =
              cfg[ANT_CFG_BLACK1_LSB+:ANT_CFG_BLACK_W];
        end
        ANT_CSR_SEL_BLACK2: begin
          cfg_read[ANT_CSR_BLACK_LEVEL_LSB+:ANT_CSR_BLACK_LEVEL_W] =
              cfg[ANT_CFG_BLACK2_LSB+:ANT_CFG_BLACK_W];
        end
        ANT_CSR_SEL_RATIO1: begin
          cfg_read[ANT_CSR_RATIO_RATIO_LSB+:ANT_CSR_RATIO_RATIO_W] =
              cfg[ANT_CFG_RATIO1_LSB+:ANT_CFG_RATIO_W];
        end
        ANT_CSR_SEL_RATIO2: begin
          cfg_read[ANT_CSR_RATIO_RATIO_LSB+:ANT_CSR_RATIO_RATIO_W] =
              cfg[ANT_CFG_RATIO2_LSB+:ANT_CFG_RATIO_W];
        end
        ANT_CSR_SEL_GAIN: begin
          cfg_read[ANT_CSR_GAIN_GAIN0_LSB+:ANT_CSR_GAIN_GAIN0_W] =
              cfg[ANT_CFG_GAIN0_LSB+:ANT_CFG_GAIN_W];
          cfg_read[ANT_CSR_GAIN_GAIN1_LSB+:ANT_CSR_GAIN_GAIN1_W] =
              cfg[ANT_CFG_GAIN1_LSB+:ANT_CFG_GAIN_W];
          cfg_read[ANT_CSR_GAIN_GAIN2_LSB+:ANT_CSR_GAIN_GAIN2_W] =
              cfg[ANT_CFG_GAIN2_LSB+:ANT_CFG_GAIN_W];
        end
        ANT_CSR_SEL_KNEE0: begin
          cfg_read[ANT_CSR_KNEE_KNEE_LSB+:ANT_CSR_KNEE_KNEE_W] =
              cfg[ANT_CFG_KNEE0_LSB+:ANT_CFG_KNEE_W];
          cfg_read[ANT_CSR_KNEE_SAT_LSB+:ANT_CSR_KNEE_SAT_W] = cfg[ANT_CFG_SAT0_LSB+:ANT_CFG_SAT_W];
        end
        ANT_CSR_SEL_KNEE1: begin
          cfg_read[ANT_CSR_KNEE_KNEE_LSB+:ANT_CSR_KNEE_KNEE_W] =
              cfg[ANT_CFG_KNEE1_LSB+:ANT_CFG_KNEE_W];
          cfg_read[ANT_CSR_KNEE_SAT_LSB+:ANT_CSR_KNEE_SAT_W] = cfg[ANT_CFG_SAT1_LSB+:ANT_CFG_SAT_W];
        end
        ANT_CSR_SEL_KNEE2: begin
          cfg_read[ANT_CSR_KNEE_KNEE_LSB+:ANT_CSR_KNEE_KNEE_W] =
              cfg[ANT_CFG_KNEE2_LSB+:ANT_CFG_KNEE_W];
          cfg_read[ANT_CSR_KNEE_SAT_LSB+:ANT_CSR_KNEE_SAT_W] = cfg[ANT_CFG_SAT2_LSB+:ANT_CFG_SAT_W];
        end
        ANT_CSR_SEL_FLOOR: begin
          cfg_read[ANT_CSR_FLOOR_FLOOR_LSB+:ANT_CSR_FLOOR_FLOOR_W] =
              cfg[ANT_CFG_FLOOR_LSB+:ANT_CFG_FLOOR_W];
        end
        ANT_CSR_SEL_GHOST: begin
          cfg_read[ANT_CSR_GHOST_K2_LSB+:ANT_CSR_GHOST_K2_W] =
              cfg[ANT_CFG_GHOST_K2_LSB+:ANT_CFG_GHOST_K2_W];
        end
        ANT_CSR_SEL_ME_ZERO: begin
          cfg_read[ANT_CSR_ME_ZERO_COARSE_LSB+:ANT_CSR_ME_ZERO_COARSE_W] =
              cfg[ANT_CFG_ZC_LSB+:ANT_CFG_ME_ZERO_W];
          cfg_read[ANT_CSR_ME_ZERO_REFINE_LSB+:ANT_CSR_ME_ZERO_REFINE_W] =
              cfg[ANT_CFG_ZR_LSB+:ANT_CFG_ME_ZERO_W];
          cfg_read[ANT_CSR_ME_ZERO_SHIFT_LSB+:ANT_CSR_ME_ZERO_SHIFT_W] =
              cfg[ANT_CFG_ZSH_LSB+:ANT_CFG_ZSH_W];
        end
        ANT_CSR_SEL_TNR_CAP: begin
          cfg_read[ANT_CSR_TNR_CAP_CAP_LSB+:ANT_CSR_TNR_CAP_CAP_W] =
              cfg[ANT_CFG_CAP_LSB+:ANT_CFG_CAP_W];
        end
        ANT_CSR_SEL_TNR_OCC: begin
          cfg_read[ANT_CSR_TNR_OCC_OCC_LSB+:ANT_CSR_TNR_OCC_OCC_W] =
              cfg[ANT_CFG_OCC_LSB+:ANT_CFG_OCC_W];
        end
        ANT_CSR_SEL_TNR_SPATIAL: begin
          cfg_read[ANT_CSR_TNR_SPATIAL_WC_LSB+:ANT_CSR_TNR_SPATIAL_WC_W] =
              cfg[ANT_CFG_SPWC_LSB+:ANT_CFG_SPW_W];
          cfg_read[ANT_CSR_TNR_SPATIAL_WE_LSB+:ANT_CSR_TNR_SPATIAL_WE_W] =
              cfg[ANT_CFG_SPWE_LSB+:ANT_CFG_SPW_W];
          cfg_read[ANT_CSR_TNR_SPATIAL_WD_LSB+:ANT_CSR_TNR_SPATIAL_WD_W] =
              cfg[ANT_CFG_SPWD_LSB+:ANT_CFG_SPW_W];
        end
        ANT_CSR_SEL_TNR_EDGE: begin
          cfg_read[ANT_CSR_TNR_EDGE_EDGE_LSB+:ANT_CSR_TNR_EDGE_EDGE_W] =
              cfg[ANT_CFG_EDGE_LSB+:ANT_CFG_EDGE_W];
        end
        ANT_CSR_SEL_REF_BASE_A: begin
          cfg_read[ANT_CSR_REF_BASE_BASE_LSB+:ANT_CSR_REF_BASE_BASE_W] =
              cfg[ANT_CFG_BASE_A_LSB+ANT_CSR_REF_BASE_BASE_LSB+:ANT_CSR_REF_BASE_BASE_W];
        end
        ANT_CSR_SEL_REF_BASE_B: begin
          cfg_read[ANT_CSR_REF_BASE_BASE_LSB+:ANT_CSR_REF_BASE_BASE_W] =
              cfg[ANT_CFG_BASE_B_LSB+ANT_CSR_REF_BASE_BASE_LSB+:ANT_CSR_REF_BASE_BASE_W];
        end
        ANT_CSR_SEL_REF_PITCH: begin
          cfg_read[ANT_CSR_REF_PITCH_PITCH_LSB+:ANT_CSR_REF_PITCH_PITCH_W] =
              cfg[ANT_CFG_PITCH_LSB+ANT_CSR_REF_PITCH_PITCH_LSB+:ANT_CSR_REF_PITCH_PITCH_W];
        end
        ANT_CSR_SEL_REF_RD_WDOG: begin
          cfg_read[ANT_CSR_REF_WDOG_CYCLES_LSB+:ANT_CSR_REF_WDOG_CYCLES_W] =
              cfg[ANT_CFG_RD_WDOG_LSB+:ANT_CFG_WDOG_W];
        end
        ANT_CSR_SEL_REF_WR_WDOG: begin
          cfg_read[ANT_CSR_REF_WDOG_CYCLES_LSB+:ANT_CSR_REF_WDOG_CYCLES_W] =
              cfg[ANT_CFG_WR_WDOG_LSB+:ANT_CFG_WDOG_W];
        end
        ANT_CSR_SEL_REF_B_DEADLINE: begin
          cfg_read[ANT_CSR_REF_B_DEADLINE_CYCLES_LSB+:ANT_CSR_REF_B_DEADLINE_CYCLES_W] =
              cfg[ANT_CFG_DEADLINE_LSB+:ANT_CFG_DEADLINE_W];
        end
        ANT_CSR_SEL_DPC_CTRL: begin
          cfg_read[ANT_CSR_DPC_CTRL_THRESHOLD_LSB+:ANT_CSR_DPC_CTRL_THRESHOLD_W] =
              cfg[ANT_CFG_DPC_THR_LSB+:ANT_CFG_DPC_THR_W];
        end
        default: begin
        end
      endcase
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [31:0] cfg_reset_word;
    input integer slot;
    begin
      case (slot)
        ANT_CSR_SEL_CTRL: cfg_reset_word = ANT_CSR_RST_CTRL;
        ANT_CSR_SEL_FRAME_SIZE: cfg_reset_word = ANT_CSR_RST_FRAME_SIZE;
        ANT_CSR_SEL_FRAME_TIMEOUT: cfg_reset_word = ANT_CSR_RST_FRAME_TIMEOUT;
        ANT_CSR_SEL_LINE_TIMEOUT: cfg_reset_word = ANT_CSR_RST_LINE_TIMEOUT;
        ANT_CSR_SEL_BLACK0: cfg_reset_word = ANT_CSR_RST_BLACK0;
        ANT_CSR_SEL_BLACK1: cfg_reset_word = ANT_CSR_RST_BLACK1;
        ANT_CSR_SEL_BLACK2: cfg_reset_word = ANT_CSR_RST_BLACK2;
        ANT_CSR_SEL_RATIO1: cfg_reset_word = ANT_CSR_RST_RATIO1;
        ANT_CSR_SEL_RATIO2: cfg_reset_word = ANT_CSR_RST_RATIO2;
        ANT_CSR_SEL_GAIN: cfg_reset_word = ANT_CSR_RST_GAIN;
        ANT_CSR_SEL_KNEE0: cfg_reset_word = ANT_CSR_RST_KNEE0;
        ANT_CSR_SEL_KNEE1: cfg_reset_word = ANT_CSR_RST_KNEE1;
        ANT_CSR_SEL_KNEE2: cfg_reset_word = ANT_CSR_RST_KNEE2;
        ANT_CSR_SEL_FLOOR: cfg_reset_word = ANT_CSR_RST_FLOOR;
        ANT_CSR_SEL_GHOST: cfg_reset_word = ANT_CSR_RST_GHOST;
        ANT_CSR_SEL_ME_ZERO: cfg_reset_word = ANT_CSR_RST_ME_ZERO;
        ANT_CSR_SEL_TNR_CAP: cfg_reset_word = ANT_CSR_RST_TNR_CAP;
        ANT_CSR_SEL_TNR_OCC: cfg_reset_word = ANT_CSR_RST_TNR_OCC;
        ANT_CSR_SEL_TNR_SPATIAL: cfg_reset_word = ANT_CSR_RST_TNR_SPATIAL;
        ANT_CSR_SEL_TNR_EDGE: cfg_reset_word = ANT_CSR_RST_TNR_EDGE;
        ANT_CSR_SEL_REF_BASE_A: cfg_reset_word = ANT_CSR_RST_REF_BASE_A;
        ANT_CSR_SEL_REF_BASE_B: cfg_reset_word = ANT_CSR_RST_REF_BASE_B;
        ANT_CSR_SEL_REF_PITCH: cfg_reset_word = ANT_CSR_RST_REF_PITCH;
        ANT_CSR_SEL_REF_RD_WDOG: cfg_reset_word = ANT_CSR_RST_REF_RD_WDOG;
        ANT_CSR_SEL_REF_WR_WDOG: cfg_reset_word = ANT_CSR_RST_REF_WR_WDOG;
        ANT_CSR_SEL_REF_B_DEADLINE: cfg_reset_word = ANT_CSR_RST_REF_B_DEADLINE;
        ANT_CSR_SEL_DPC_CTRL: cfg_reset_word = ANT_CSR_RST_DPC_CTRL;
        default: cfg_reset_word = 32'd0;
      endcase
    end
  endfunction

  function [ANT_CFG_W-1:0] cfg_reset_value;
    input integer first_slot;
    integer slot;
    begin
      cfg_reset_value = {ANT_CFG_W{1'b0}};
      for (slot = first_slot; slot <= ANT_CSR_SEL_DPC_CTRL; slot = slot + 1) begin
        cfg_reset_value = cfg_write(cfg_reset_value, slot, cfg_reset_word(slot));
      end
    end
  endfunction

  localparam [ANT_CFG_W-1:0] CFG_RESET = cfg_reset_value(ANT_CSR_SEL_CTRL);
  localparam [ANT_CFG_W-1:0] CFG_RESTART_BIT = {{(ANT_CFG_W - 1) {1'b0}}, 1'b1} << ANT_CFG_RESTART_LSB;
  localparam [1:0] TBL_SEL_NONE = 2'd3;
  localparam [9:0] CNT_WORDS = ANT_EV_N[9:0];

  // ADDRESS DECODE
  // The decode is taken in the setup cycle and used in the access cycle. These flops have no
  // reset, so an access whose setup cycle fell in reset still decodes.
  reg [ANT_CSR_SEL_N-1:0] apb_sel_d;
  reg [ANT_CSR_CNT_IDX_W-1:0] apb_cnt_idx_d;
  reg [ANT_CSR_SEL_N-1:0] apb_sel_q;
  reg [ANT_CSR_CNT_IDX_W-1:0] apb_cnt_idx_q;
  wire [9:0] apb_cnt_offset;

  assign apb_cnt_offset = paddr[11:2] - ANT_REG_CNT_BASE[11:2];

  always @(*) begin
    apb_sel_d = {ANT_CSR_SEL_N{1'b0}};
    apb_cnt_idx_d = {ANT_CSR_CNT_IDX_W{1'b0}};
    case ({
      paddr[11:2], 2'b00
    })
      ANT_REG_ID: apb_sel_d[ANT_CSR_SEL_ID] = 1'b1;
      ANT_REG_CTRL: apb_sel_d[ANT_CSR_SEL_CTRL] = 1'b1;
      ANT_REG_COMMAND: apb_sel_d[ANT_CSR_SEL_COMMAND] = 1'b1;
      ANT_REG_FRAME_SIZE: apb_sel_d[ANT_CSR_SEL_FRAME_SIZE] = 1'b1;
      ANT_REG_FRAME_TIMEOUT: apb_sel_d[ANT_CSR_SEL_FRAME_TIMEOUT] = 1'b1;
      ANT_REG_LINE_TIMEOUT: apb_sel_d[ANT_CSR_SEL_LINE_TIMEOUT] = 1'b1;
      ANT_REG_BLACK0: apb_sel_d[ANT_CSR_SEL_BLACK0] = 1'b1;
      ANT_REG_BLACK1: apb_sel_d[ANT_CSR_SEL_BLACK1] = 1'b1;
      ANT_REG_BLACK2: apb_sel_d[ANT_CSR_SEL_BLACK2] = 1'b1;
      ANT_REG_RATIO1: apb_sel_d[ANT_CSR_SEL_RATIO1] = 1'b1;
      ANT_REG_RATIO2: apb_sel_d[ANT_CSR_SEL_RATIO2] = 1'b1;
      ANT_REG_GAIN: apb_sel_d[ANT_CSR_SEL_GAIN] = 1'b1;
      ANT_REG_KNEE0: apb_sel_d[ANT_CSR_SEL_KNEE0] = 1'b1;
      ANT_REG_KNEE1: apb_sel_d[ANT_CSR_SEL_KNEE1] = 1'b1;
      ANT_REG_KNEE2: apb_sel_d[ANT_CSR_SEL_KNEE2] = 1'b1;
      ANT_REG_FLOOR: apb_sel_d[ANT_CSR_SEL_FLOOR] = 1'b1;
      ANT_REG_GHOST: apb_sel_d[ANT_CSR_SEL_GHOST] = 1'b1;
      ANT_REG_ME_ZERO: apb_sel_d[ANT_CSR_SEL_ME_ZERO] = 1'b1;
      ANT_REG_TNR_CAP: apb_sel_d[ANT_CSR_SEL_TNR_CAP] = 1'b1;
      ANT_REG_TNR_OCC: apb_sel_d[ANT_CSR_SEL_TNR_OCC] = 1'b1;
      ANT_REG_TNR_SPATIAL: apb_sel_d[ANT_CSR_SEL_TNR_SPATIAL] = 1'b1;
      ANT_REG_TNR_EDGE: apb_sel_d[ANT_CSR_SEL_TNR_EDGE] = 1'b1;
      ANT_REG_REF_BASE_A: apb_sel_d[ANT_CSR_SEL_REF_BASE_A] = 1'b1;
      ANT_REG_REF_BASE_B: apb_sel_d[ANT_CSR_SEL_REF_BASE_B] = 1'b1;
      ANT_REG_REF_PITCH: apb_sel_d[ANT_CSR_SEL_REF_PITCH] = 1'b1;
      ANT_REG_REF_RD_WDOG: apb_sel_d[ANT_CSR_SEL_REF_RD_WDOG] = 1'b1;
      ANT_REG_REF_WR_WDOG: apb_sel_d[ANT_CSR_SEL_REF_WR_WDOG] = 1'b1;
      ANT_REG_REF_B_DEADLINE: apb_sel_d[ANT_CSR_SEL_REF_B_DEADLINE] = 1'b1;
      ANT_REG_DPC_CTRL: apb_sel_d[ANT_CSR_SEL_DPC_CTRL] = 1'b1;
      ANT_REG_STATUS: apb_sel_d[ANT_CSR_SEL_STATUS] = 1'b1;
      ANT_REG_IRQ_STATUS: apb_sel_d[ANT_CSR_SEL_IRQ_STATUS] = 1'b1;
      ANT_REG_IRQ_ENABLE: apb_sel_d[ANT_CSR_SEL_IRQ_ENABLE] = 1'b1;
      ANT_REG_CNT_CLEAR: apb_sel_d[ANT_CSR_SEL_CNT_CLEAR] = 1'b1;
      ANT_REG_TBL_CTRL: apb_sel_d[ANT_CSR_SEL_TBL_CTRL] = 1'b1;
      ANT_REG_TBL_DATA: apb_sel_d[ANT_CSR_SEL_TBL_DATA] = 1'b1;
      ANT_REG_DPC_MAP_CTRL: apb_sel_d[ANT_CSR_SEL_DPC_MAP_CTRL] = 1'b1;
      ANT_REG_DPC_MAP_DATA: apb_sel_d[ANT_CSR_SEL_DPC_MAP_DATA] = 1'b1;
      ANT_REG_DPC_MAP_COUNT: apb_sel_d[ANT_CSR_SEL_DPC_MAP_COUNT] = 1'b1;
      default: begin
        if (apb_cnt_offset < CNT_WORDS) begin
          apb_sel_d[ANT_CSR_SEL_CNT] = 1'b1;
          apb_cnt_idx_d = apb_cnt_offset[ANT_CSR_CNT_IDX_W-1:0];
        end
      end
    endcase
  end

  always @(posedge clk) begin
    apb_sel_q <= apb_sel_d;
    apb_cnt_idx_q <= apb_cnt_idx_d;
  end

  // ACCESS AND ERRORS
  wire apb_access;
  wire apb_unmapped;
  wire apb_read_only;
  wire apb_map_reject;
  wire apb_tbl_reject;
  wire apb_error;
  wire apb_write;
  wire apb_read;
  wire map_locked;
  wire map_full;

  reg [ANT_CFG_W-1:0] cfg_work_q;
  reg [ANT_CFG_W-1:0] cfg_bank0_q;
  reg [ANT_CFG_W-1:0] cfg_bank1_q;
  reg commit_pending_q;
  reg restart_pending_q;
  reg last_parity_q;
  reg [ANT_EV_N-1:0] irq_enable_q;
  reg [ANT_TBL_IDX_W-1:0] tbl_index_q;
  reg tbl_bank_q;
  reg [1:0] tbl_sel_q;
  reg [ANT_DPC_MAP_IDX_W:0] map_count_q;

  assign map_locked = cfg_bank0_q[ANT_CFG_DPCS_EN_LSB] | cfg_bank1_q[ANT_CFG_DPCS_EN_LSB];
  assign map_full = map_count_q[ANT_DPC_MAP_IDX_W];

  assign apb_access = psel & penable;
  assign apb_unmapped = ~|apb_sel_q;
  assign apb_read_only = apb_sel_q[ANT_CSR_SEL_ID] | apb_sel_q[ANT_CSR_SEL_STATUS] |
      apb_sel_q[ANT_CSR_SEL_CNT] | apb_sel_q[ANT_CSR_SEL_DPC_MAP_COUNT];
  assign apb_map_reject = (apb_sel_q[ANT_CSR_SEL_DPC_MAP_CTRL] & map_locked) |
      (apb_sel_q[ANT_CSR_SEL_DPC_MAP_DATA] & (map_locked | map_full));
  assign apb_tbl_reject = apb_sel_q[ANT_CSR_SEL_TBL_DATA] & (tbl_sel_q == TBL_SEL_NONE);
  assign apb_error = apb_unmapped | (pwrite & (apb_read_only | apb_map_reject | apb_tbl_reject));

  // Flops below are held by the asynchronous reset, so pready need not gate these enables.
  assign apb_write = apb_access & pwrite & ~apb_error;
  assign apb_read = apb_access & ~pwrite & ~apb_error;

  assign pready = rst_n;
  assign pslverr = apb_access & apb_error & rst_n;

  // WORKING SET
  integer write_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_work_q <= CFG_RESET;
    end else if (apb_write) begin
      for (
          write_slot = ANT_CSR_SEL_CTRL;
          write_slot <= ANT_CSR_SEL_DPC_CTRL;
          write_slot = write_slot + 1
      ) begin
        if (apb_sel_q[write_slot]) begin
          cfg_work_q <= cfg_write(cfg_work_q, write_slot, pwdata);
        end
      end
    end
  end

  // COMMIT AND RESTART
  wire commit_write;
  wire restart_write;

  assign commit_write  = apb_write & apb_sel_q[ANT_CSR_SEL_COMMAND] & pwdata[ANT_CMD_COMMIT];
  assign restart_write = apb_write & apb_sel_q[ANT_CSR_SEL_COMMAND] & pwdata[ANT_CMD_RESTART];

  // A command written in the capture cycle is not seen by that capture and stays pending.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q  <= 1'b0;
      restart_pending_q <= 1'b0;
    end else begin
      if (commit_write) begin
        commit_pending_q <= 1'b1;
      end else if (ing_fs_valid) begin
        commit_pending_q <= 1'b0;
      end
      if (restart_write) begin
        restart_pending_q <= 1'b1;
      end else if (ing_fs_valid) begin
        restart_pending_q <= 1'b0;
      end
    end
  end

  // SHADOW CAPTURE
  // The active set is the bank captured last, so it needs no copy of its own.
  wire [ANT_CFG_W-1:0] cfg_active;
  wire [ANT_CFG_W-1:0] cfg_select;

  assign cfg_active = last_parity_q ? cfg_bank1_q : cfg_bank0_q;
  assign cfg_select = commit_pending_q ? cfg_work_q : cfg_active;
  assign csr_cfg_next = (cfg_select & ~CFG_RESTART_BIT) | (restart_pending_q ? CFG_RESTART_BIT : {ANT_CFG_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_bank0_q   <= CFG_RESET;
      cfg_bank1_q   <= CFG_RESET;
      last_parity_q <= 1'b0;
    end else if (ing_fs_valid) begin
      if (ing_fs_parity) begin
        cfg_bank1_q <= csr_cfg_next;
      end else begin
        cfg_bank0_q <= csr_cfg_next;
      end
      last_parity_q <= ing_fs_parity;
    end
  end

  assign csr_cfg_bank0 = cfg_bank0_q;
  assign csr_cfg_bank1 = cfg_bank1_q;

  // TABLE PORT
  wire tbl_ctrl_write;
  wire tbl_data_write;
  reg csr_tbl_we_q;
  reg [1:0] csr_tbl_sel_q;
  reg csr_tbl_bank_q;
  reg [ANT_TBL_IDX_W-1:0] csr_tbl_idx_q;
  reg [31:0] csr_tbl_data_q;

  assign tbl_ctrl_write = apb_write & apb_sel_q[ANT_CSR_SEL_TBL_CTRL];
  assign tbl_data_write = apb_write & apb_sel_q[ANT_CSR_SEL_TBL_DATA];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_index_q <= ANT_CSR_RST_TBL_CTRL[ANT_CSR_TBL_CTRL_INDEX_LSB+:ANT_CSR_TBL_CTRL_INDEX_W];
      tbl_bank_q  <= ANT_CSR_RST_TBL_CTRL[ANT_CSR_TBL_CTRL_BANK_LSB];
      tbl_sel_q   <= ANT_CSR_RST_TBL_CTRL[ANT_CSR_TBL_CTRL_SEL_LSB+:ANT_CSR_TBL_CTRL_SEL_W];
    end else if (tbl_ctrl_write) begin
      tbl_index_q <= pwdata[ANT_CSR_TBL_CTRL_INDEX_LSB+:ANT_CSR_TBL_CTRL_INDEX_W];
      tbl_bank_q  <= pwdata[ANT_CSR_TBL_CTRL_BANK_LSB];
      tbl_sel_q   <= pwdata[ANT_CSR_TBL_CTRL_SEL_LSB+:ANT_CSR_TBL_CTRL_SEL_W];
    end else if (tbl_data_write) begin
      tbl_index_q <= tbl_index_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tbl_we_q   <= 1'b0;
      csr_tbl_sel_q  <= 2'd0;
      csr_tbl_bank_q <= 1'b0;
      csr_tbl_idx_q  <= {ANT_TBL_IDX_W{1'b0}};
      csr_tbl_data_q <= 32'd0;
    end else begin
      csr_tbl_we_q <= tbl_data_write;
      if (tbl_data_write) begin
        csr_tbl_sel_q  <= tbl_sel_q;
        csr_tbl_bank_q <= tbl_bank_q;
        csr_tbl_idx_q  <= tbl_index_q;
        csr_tbl_data_q <= pwdata;
      end
    end
  end

  assign csr_tbl_we   = csr_tbl_we_q;
  assign csr_tbl_sel  = csr_tbl_sel_q;
  assign csr_tbl_bank = csr_tbl_bank_q;
  assign csr_tbl_idx  = csr_tbl_idx_q;
  assign csr_tbl_data = csr_tbl_data_q;

  // DEFECT MAP PORT
  wire map_clear;
  wire map_load;
  reg csr_map_we_q;
  reg [ANT_DPC_MAP_IDX_W-1:0] csr_map_idx_q;
  reg [2*ANT_Y_W-1:0] csr_map_data_q;

  assign map_clear = apb_write & apb_sel_q[ANT_CSR_SEL_DPC_MAP_CTRL] &
      pwdata[ANT_CSR_DPC_MAP_CTRL_CLEAR_LSB];
  assign map_load = apb_write & apb_sel_q[ANT_CSR_SEL_DPC_MAP_DATA];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_count_q <= {(ANT_DPC_MAP_IDX_W + 1) {1'b0}};
      csr_map_we_q <= 1'b0;
      csr_map_idx_q <= {ANT_DPC_MAP_IDX_W{1'b0}};
      csr_map_data_q <= {(2 * ANT_Y_W) {1'b0}};
    end else begin
      csr_map_we_q <= map_load;
      if (map_clear) begin
        map_count_q <= {(ANT_DPC_MAP_IDX_W + 1) {1'b0}};
      end else if (map_load) begin
        map_count_q <= map_count_q + 1'b1;
        csr_map_idx_q <= map_count_q[ANT_DPC_MAP_IDX_W-1:0];
        csr_map_data_q <= {
          pwdata[ANT_CSR_DPC_MAP_DATA_Y_LSB+:ANT_CSR_DPC_MAP_DATA_Y_W],
          pwdata[ANT_CSR_DPC_MAP_DATA_X_LSB+:ANT_CSR_DPC_MAP_DATA_X_W]
        };
      end
    end
  end

  assign csr_map_we = csr_map_we_q;
  assign csr_map_idx = csr_map_idx_q;
  assign csr_map_data = csr_map_data_q;
  assign csr_map_count = map_count_q;

  // COUNTERS AND INTERRUPTS
  wire [ANT_EV_N-1:0] ev_cnt_clear;
  wire [ANT_EV_N-1:0] ev_irq_clear;
  wire [ANT_EV_N*ANT_CSR_CNT_COUNT_W-1:0] ev_count;
  wire [ANT_EV_N-1:0] ev_irq_status;

  assign ev_cnt_clear = (apb_write & apb_sel_q[ANT_CSR_SEL_CNT_CLEAR]) ? pwdata[ANT_EV_N-1:0] :
      {ANT_EV_N{1'b0}};
  assign ev_irq_clear = (apb_write & apb_sel_q[ANT_CSR_SEL_IRQ_STATUS]) ? pwdata[ANT_EV_N-1:0] :
      {ANT_EV_N{1'b0}};

  ant_csr_events #(
      .EV_N (ANT_EV_N),
      .CNT_W(ANT_CSR_CNT_COUNT_W)
  ) u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .ev_pulse     (top_ev),
      .ev_cnt_clear (ev_cnt_clear),
      .ev_irq_clear (ev_irq_clear),
      .ev_count     (ev_count),
      .ev_irq_status(ev_irq_status)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= ANT_CSR_RST_IRQ_ENABLE[ANT_EV_N-1:0];
    end else if (apb_write & apb_sel_q[ANT_CSR_SEL_IRQ_ENABLE]) begin
      irq_enable_q <= pwdata[ANT_EV_N-1:0];
    end
  end

  assign irq = |(ev_irq_status & irq_enable_q);

  // READ DATA
  reg [31:0] read_word;
  reg [ANT_CSR_CNT_COUNT_W-1:0] read_count;
  integer event_index;
  integer read_slot;

  always @(*) begin
    read_count = {ANT_CSR_CNT_COUNT_W{1'b0}};
    for (event_index = 0; event_index < ANT_EV_N; event_index = event_index + 1) begin
      if (apb_cnt_idx_q == event_index[ANT_CSR_CNT_IDX_W-1:0]) begin
        read_count = ev_count[event_index*ANT_CSR_CNT_COUNT_W+:ANT_CSR_CNT_COUNT_W];
      end
    end
  end

  always @(*) begin
    read_word = 32'd0;
    for (
        read_slot = ANT_CSR_SEL_CTRL; read_slot <= ANT_CSR_SEL_DPC_CTRL; read_slot = read_slot + 1
    ) begin
      if (apb_sel_q[read_slot]) begin
        read_word = read_word | cfg_read(cfg_work_q, read_slot);
      end
    end
    if (apb_sel_q[ANT_CSR_SEL_ID]) begin
      read_word = read_word | ANT_ID_VALUE;
    end
    if (apb_sel_q[ANT_CSR_SEL_COMMAND]) begin
      read_word[ANT_CMD_COMMIT]  = commit_pending_q;
      read_word[ANT_CMD_RESTART] = restart_pending_q;
    end
    if (apb_sel_q[ANT_CSR_SEL_STATUS]) begin
      read_word[ANT_CSR_STATUS_BUSY_LSB] = ing_busy;
      read_word[ANT_CSR_STATUS_PARITY_LSB] = last_parity_q;
      read_word[ANT_CSR_STATUS_REF_VALID_LSB+:ANT_CSR_STATUS_REF_VALID_W] = ref_buf_valid;
      read_word[ANT_CSR_STATUS_COMMIT_PENDING_LSB] = commit_pending_q;
      read_word[ANT_CSR_STATUS_RESTART_PENDING_LSB] = restart_pending_q;
    end
    if (apb_sel_q[ANT_CSR_SEL_IRQ_STATUS]) begin
      read_word[ANT_CSR_IRQ_EVENTS_LSB+:ANT_CSR_IRQ_EVENTS_W] = ev_irq_status;
    end
    if (apb_sel_q[ANT_CSR_SEL_IRQ_ENABLE]) begin
      read_word[ANT_CSR_IRQ_EVENTS_LSB+:ANT_CSR_IRQ_EVENTS_W] = irq_enable_q;
    end
    if (apb_sel_q[ANT_CSR_SEL_CNT]) begin
      read_word[ANT_CSR_CNT_COUNT_LSB+:ANT_CSR_CNT_COUNT_W] = read_count;
    end
    if (apb_sel_q[ANT_CSR_SEL_TBL_CTRL]) begin
      read_word[ANT_CSR_TBL_CTRL_INDEX_LSB+:ANT_CSR_TBL_CTRL_INDEX_W] = tbl_index_q;
      read_word[ANT_CSR_TBL_CTRL_BANK_LSB] = tbl_bank_q;
      read_word[ANT_CSR_TBL_CTRL_SEL_LSB+:ANT_CSR_TBL_CTRL_SEL_W] = tbl_sel_q;
    end
    if (apb_sel_q[ANT_CSR_SEL_DPC_MAP_COUNT]) begin
      read_word[ANT_CSR_DPC_MAP_COUNT_COUNT_LSB+:ANT_CSR_DPC_MAP_COUNT_COUNT_W] = map_count_q;
    end
  end

  assign prdata = (apb_read & rst_n) ? read_word : 32'd0;

endmodule
