// Frame-level working set, commit and restart flags and the two shadow banks.
module ant_csr_config (
    clk,
    rst_n,
    cfg_write_en,
    cfg_sel,
    cfg_wdata,
    cfg_rdata,
    ing_fs_valid,
    ing_fs_parity,
    cfg_commit_pending,
    cfg_restart_pending,
    cfg_last_parity,
    cfg_map_locked,
    csr_cfg_next,
    csr_cfg_bank0,
    csr_cfg_bank1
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

  // REGISTER ACCESS
  input wire cfg_write_en;
  input wire [ANT_CSR_SEL_N-1:0] cfg_sel;
  input wire [31:0] cfg_wdata;
  output wire [31:0] cfg_rdata;

  // FRAME START
  input wire ing_fs_valid;
  input wire ing_fs_parity;

  // STATE
  output wire cfg_commit_pending;
  output wire cfg_restart_pending;
  output wire cfg_last_parity;
  output wire cfg_map_locked;

  // CONFIGURATION BUNDLES
  output wire [ANT_CFG_W-1:0] csr_cfg_next;
  output wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  output wire [ANT_CFG_W-1:0] csr_cfg_bank1;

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

  // RESET BUNDLE
  // Built register by register through the write map, so a field has one definition.
  localparam [ANT_CFG_W-1:0] RESET_CTRL = cfg_write(
      {ANT_CFG_W{1'b0}}, ANT_CSR_SEL_CTRL, ANT_CSR_RST_CTRL
  );
  localparam [ANT_CFG_W-1:0] RESET_FRAME_SIZE = cfg_write(
      RESET_CTRL, ANT_CSR_SEL_FRAME_SIZE, ANT_CSR_RST_FRAME_SIZE
  );
  localparam [ANT_CFG_W-1:0] RESET_FRAME_TIMEOUT = cfg_write(
      RESET_FRAME_SIZE, ANT_CSR_SEL_FRAME_TIMEOUT, ANT_CSR_RST_FRAME_TIMEOUT
  );
  localparam [ANT_CFG_W-1:0] RESET_LINE_TIMEOUT = cfg_write(
      RESET_FRAME_TIMEOUT, ANT_CSR_SEL_LINE_TIMEOUT, ANT_CSR_RST_LINE_TIMEOUT
  );
  localparam [ANT_CFG_W-1:0] RESET_BLACK0 = cfg_write(
      RESET_LINE_TIMEOUT, ANT_CSR_SEL_BLACK0, ANT_CSR_RST_BLACK0
  );
  localparam [ANT_CFG_W-1:0] RESET_BLACK1 = cfg_write(
      RESET_BLACK0, ANT_CSR_SEL_BLACK1, ANT_CSR_RST_BLACK1
  );
  localparam [ANT_CFG_W-1:0] RESET_BLACK2 = cfg_write(
      RESET_BLACK1, ANT_CSR_SEL_BLACK2, ANT_CSR_RST_BLACK2
  );
  localparam [ANT_CFG_W-1:0] RESET_RATIO1 = cfg_write(
      RESET_BLACK2, ANT_CSR_SEL_RATIO1, ANT_CSR_RST_RATIO1
  );
  localparam [ANT_CFG_W-1:0] RESET_RATIO2 = cfg_write(
      RESET_RATIO1, ANT_CSR_SEL_RATIO2, ANT_CSR_RST_RATIO2
  );
  localparam [ANT_CFG_W-1:0] RESET_GAIN = cfg_write(
      RESET_RATIO2, ANT_CSR_SEL_GAIN, ANT_CSR_RST_GAIN
  );
  localparam [ANT_CFG_W-1:0] RESET_KNEE0 = cfg_write(
      RESET_GAIN, ANT_CSR_SEL_KNEE0, ANT_CSR_RST_KNEE0
  );
  localparam [ANT_CFG_W-1:0] RESET_KNEE1 = cfg_write(
      RESET_KNEE0, ANT_CSR_SEL_KNEE1, ANT_CSR_RST_KNEE1
  );
  localparam [ANT_CFG_W-1:0] RESET_KNEE2 = cfg_write(
      RESET_KNEE1, ANT_CSR_SEL_KNEE2, ANT_CSR_RST_KNEE2
  );
  localparam [ANT_CFG_W-1:0] RESET_FLOOR = cfg_write(
      RESET_KNEE2, ANT_CSR_SEL_FLOOR, ANT_CSR_RST_FLOOR
  );
  localparam [ANT_CFG_W-1:0] RESET_GHOST = cfg_write(
      RESET_FLOOR, ANT_CSR_SEL_GHOST, ANT_CSR_RST_GHOST
  );
  localparam [ANT_CFG_W-1:0] RESET_ME_ZERO = cfg_write(
      RESET_GHOST, ANT_CSR_SEL_ME_ZERO, ANT_CSR_RST_ME_ZERO
  );
  localparam [ANT_CFG_W-1:0] RESET_TNR_CAP = cfg_write(
      RESET_ME_ZERO, ANT_CSR_SEL_TNR_CAP, ANT_CSR_RST_TNR_CAP
  );
  localparam [ANT_CFG_W-1:0] RESET_TNR_OCC = cfg_write(
      RESET_TNR_CAP, ANT_CSR_SEL_TNR_OCC, ANT_CSR_RST_TNR_OCC
  );
  localparam [ANT_CFG_W-1:0] RESET_TNR_SPATIAL = cfg_write(
      RESET_TNR_OCC, ANT_CSR_SEL_TNR_SPATIAL, ANT_CSR_RST_TNR_SPATIAL
  );
  localparam [ANT_CFG_W-1:0] RESET_TNR_EDGE = cfg_write(
      RESET_TNR_SPATIAL, ANT_CSR_SEL_TNR_EDGE, ANT_CSR_RST_TNR_EDGE
  );
  localparam [ANT_CFG_W-1:0] RESET_REF_BASE_A = cfg_write(
      RESET_TNR_EDGE, ANT_CSR_SEL_REF_BASE_A, ANT_CSR_RST_REF_BASE_A
  );
  localparam [ANT_CFG_W-1:0] RESET_REF_BASE_B = cfg_write(
      RESET_REF_BASE_A, ANT_CSR_SEL_REF_BASE_B, ANT_CSR_RST_REF_BASE_B
  );
  localparam [ANT_CFG_W-1:0] RESET_REF_PITCH = cfg_write(
      RESET_REF_BASE_B, ANT_CSR_SEL_REF_PITCH, ANT_CSR_RST_REF_PITCH
  );
  localparam [ANT_CFG_W-1:0] RESET_REF_RD_WDOG = cfg_write(
      RESET_REF_PITCH, ANT_CSR_SEL_REF_RD_WDOG, ANT_CSR_RST_REF_RD_WDOG
  );
  localparam [ANT_CFG_W-1:0] RESET_REF_WR_WDOG = cfg_write(
      RESET_REF_RD_WDOG, ANT_CSR_SEL_REF_WR_WDOG, ANT_CSR_RST_REF_WR_WDOG
  );
  localparam [ANT_CFG_W-1:0] RESET_REF_B_DEADLINE = cfg_write(
      RESET_REF_WR_WDOG, ANT_CSR_SEL_REF_B_DEADLINE, ANT_CSR_RST_REF_B_DEADLINE
  );
  localparam [ANT_CFG_W-1:0] RESET_DPC_CTRL = cfg_write(
      RESET_REF_B_DEADLINE, ANT_CSR_SEL_DPC_CTRL, ANT_CSR_RST_DPC_CTRL
  );
  localparam [ANT_CFG_W-1:0] CFG_RESET = RESET_DPC_CTRL;
  localparam [ANT_CFG_W-1:0] CFG_RESTART_BIT = {{(ANT_CFG_W - 1) {1'b0}}, 1'b1} << ANT_CFG_RESTART_LSB;

  reg [ANT_CFG_W-1:0] cfg_work_q;
  reg [ANT_CFG_W-1:0] cfg_bank0_q;
  reg [ANT_CFG_W-1:0] cfg_bank1_q;
  reg commit_pending_q;
  reg restart_pending_q;
  reg last_parity_q;

  // WORKING SET
  integer write_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_work_q <= CFG_RESET;
    end else if (cfg_write_en) begin
      for (
          write_slot = ANT_CSR_SEL_CTRL;
          write_slot <= ANT_CSR_SEL_DPC_CTRL;
          write_slot = write_slot + 1
      ) begin
        if (cfg_sel[write_slot]) begin
          cfg_work_q <= cfg_write(cfg_work_q, write_slot, cfg_wdata);
        end
      end
    end
  end

  // COMMIT AND RESTART
  wire commit_write;
  wire restart_write;

  assign commit_write  = cfg_write_en & cfg_sel[ANT_CSR_SEL_COMMAND] & cfg_wdata[ANT_CMD_COMMIT];
  assign restart_write = cfg_write_en & cfg_sel[ANT_CSR_SEL_COMMAND] & cfg_wdata[ANT_CMD_RESTART];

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

  assign cfg_commit_pending  = commit_pending_q;
  assign cfg_restart_pending = restart_pending_q;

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

  assign csr_cfg_bank0   = cfg_bank0_q;
  assign csr_cfg_bank1   = cfg_bank1_q;
  assign cfg_last_parity = last_parity_q;
  assign cfg_map_locked  = cfg_bank0_q[ANT_CFG_DPCS_EN_LSB] | cfg_bank1_q[ANT_CFG_DPCS_EN_LSB];

  // READ-BACK
  reg [31:0] read_word;
  integer read_slot;

  always @(*) begin
    read_word = 32'd0;
    for (
        read_slot = ANT_CSR_SEL_CTRL; read_slot <= ANT_CSR_SEL_DPC_CTRL; read_slot = read_slot + 1
    ) begin
      if (cfg_sel[read_slot]) begin
        read_word = read_word | cfg_read(cfg_work_q, read_slot);
      end
    end
    if (cfg_sel[ANT_CSR_SEL_COMMAND]) begin
      read_word[ANT_CMD_COMMIT]  = commit_pending_q;
      read_word[ANT_CMD_RESTART] = restart_pending_q;
    end
  end

  assign cfg_rdata = read_word;

endmodule
