// ant_ltm_slice, for the reset-value proofs of its mutants.
`include "ant_ltm_defs.vh"
`include "ant_ltm_regs.vh"

module mut_ltm_slice_unit (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [            LTM_CFG_W-1:0] ltm_csr_bank0,
    input  logic [            LTM_CFG_W-1:0] ltm_csr_bank1,
    input  logic                             ltm_guide_valid,
    input  logic [             LTM_SB_W-1:0] ltm_guide_sb,
    input  logic [ LTM_QUADS*LTM_LOG_W-1:0] ltm_guide_l,
    input  logic [LTM_QUADS*LTM_LOGF_W-1:0] ltm_guide_lf,
    input  logic [LTM_LANES*LTM_LOGF_W-1:0] ltm_guide_lp,
    output logic                             ltm_slice_sof,
    output logic                             ltm_slice_par,
    output logic                             ltm_slice_eof,
    output logic                             ltm_slice_fault,
    input  logic                             ltm_grid_valid,
    output logic                             ltm_slice_rd_en,
    output logic [             LTM_GX_W-1:0] ltm_slice_rd_col,
    output logic [             LTM_GY_W-1:0] ltm_slice_rd_row,
    input  logic [      LTM_GRID_WORD_W-1:0] ltm_grid_rd_upper,
    input  logic [      LTM_GRID_WORD_W-1:0] ltm_grid_rd_lower,
    output logic                             ltm_slice_valid,
    output logic [             LTM_SB_W-1:0] ltm_slice_sb,
    output logic [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_l,
    output logic [LTM_LANES*LTM_LOGF_W-1:0] ltm_slice_lp,
    output logic [LTM_QUADS*LTM_LOGF_W-1:0] ltm_slice_b
);

  ant_ltm_slice dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ltm_csr_bank0    (ltm_csr_bank0),
      .ltm_csr_bank1    (ltm_csr_bank1),
      .ltm_guide_valid  (ltm_guide_valid),
      .ltm_guide_sb     (ltm_guide_sb),
      .ltm_guide_l      (ltm_guide_l),
      .ltm_guide_lf     (ltm_guide_lf),
      .ltm_guide_lp     (ltm_guide_lp),
      .ltm_slice_sof    (ltm_slice_sof),
      .ltm_slice_par    (ltm_slice_par),
      .ltm_slice_eof    (ltm_slice_eof),
      .ltm_slice_fault  (ltm_slice_fault),
      .ltm_grid_valid   (ltm_grid_valid),
      .ltm_slice_rd_en  (ltm_slice_rd_en),
      .ltm_slice_rd_col (ltm_slice_rd_col),
      .ltm_slice_rd_row (ltm_slice_rd_row),
      .ltm_grid_rd_upper(ltm_grid_rd_upper),
      .ltm_grid_rd_lower(ltm_grid_rd_lower),
      .ltm_slice_valid  (ltm_slice_valid),
      .ltm_slice_sb     (ltm_slice_sb),
      .ltm_slice_l      (ltm_slice_l),
      .ltm_slice_lp     (ltm_slice_lp),
      .ltm_slice_b      (ltm_slice_b)
  );

endmodule
