// Known outputs of ant_ltm_slice with one reset value unknown, after the unit went through xprop.
`include "ant_ltm_defs.vh"
`include "ant_ltm_regs.vh"

module mut_ltm_slice_check (
    input logic                             clk,
    input logic                             rst_n,
    input logic [            LTM_CFG_W-1:0] ltm_csr_bank0,
    input logic [            LTM_CFG_W-1:0] ltm_csr_bank1,
    input logic                             ltm_guide_valid,
    input logic [             LTM_SB_W-1:0] ltm_guide_sb,
    input logic [ LTM_QUADS*LTM_LOG_W-1:0] ltm_guide_l,
    input logic [LTM_QUADS*LTM_LOGF_W-1:0] ltm_guide_lf,
    input logic [LTM_LANES*LTM_LOGF_W-1:0] ltm_guide_lp,
    input logic                             ltm_grid_valid,
    input logic [      LTM_GRID_WORD_W-1:0] ltm_grid_rd_upper,
    input logic [      LTM_GRID_WORD_W-1:0] ltm_grid_rd_lower
);

  // Reset is asserted in the first cycle; inputs are free after it, resets included.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  logic                            sof_d;
  logic                            sof_x;
  logic                            par_x;
  logic                            eof_x;
  logic                            fault_x;
  logic                            rd_en_d;
  logic                            rd_en_x;
  logic [            LTM_GX_W-1:0] rd_col_x;
  logic [            LTM_GY_W-1:0] rd_row_x;
  logic                            valid_d;
  logic                            valid_x;
  logic [            LTM_SB_W-1:0] sb_x;
  logic [LTM_QUADS*LTM_LOGF_W-1:0] l_x;
  logic [LTM_LANES*LTM_LOGF_W-1:0] lp_x;
  logic [LTM_QUADS*LTM_LOGF_W-1:0] b_x;

  mut_ltm_slice_unit unit (
      .clk              (clk),
      .rst_n            (rst_n),
      .ltm_csr_bank0    (ltm_csr_bank0),
      .ltm_csr_bank1    (ltm_csr_bank1),
      .ltm_guide_valid  (ltm_guide_valid),
      .ltm_guide_sb     (ltm_guide_sb),
      .ltm_guide_l      (ltm_guide_l),
      .ltm_guide_lf     (ltm_guide_lf),
      .ltm_guide_lp     (ltm_guide_lp),
      .ltm_grid_valid   (ltm_grid_valid),
      .ltm_grid_rd_upper(ltm_grid_rd_upper),
      .ltm_grid_rd_lower(ltm_grid_rd_lower),
      .ltm_slice_sof_d  (sof_d),
      .ltm_slice_sof_x  (sof_x),
      .ltm_slice_par_d  (),
      .ltm_slice_par_x  (par_x),
      .ltm_slice_eof_d  (),
      .ltm_slice_eof_x  (eof_x),
      .ltm_slice_fault_d(),
      .ltm_slice_fault_x(fault_x),
      .ltm_slice_rd_en_d(rd_en_d),
      .ltm_slice_rd_en_x(rd_en_x),
      .ltm_slice_rd_col_d(),
      .ltm_slice_rd_col_x(rd_col_x),
      .ltm_slice_rd_row_d(),
      .ltm_slice_rd_row_x(rd_row_x),
      .ltm_slice_valid_d(valid_d),
      .ltm_slice_valid_x(valid_x),
      .ltm_slice_sb_d   (),
      .ltm_slice_sb_x   (sb_x),
      .ltm_slice_l_d    (),
      .ltm_slice_l_x    (l_x),
      .ltm_slice_lp_d   (),
      .ltm_slice_lp_x   (lp_x),
      .ltm_slice_b_d    (),
      .ltm_slice_b_x    (b_x)
  );

  // The grid holds ltm_grid_valid low from reset until the cycle after the first frame marker it
  // is sent, which is what the grid's reset and swap decision give.
  logic sof_sent_q = 1'b0;

  always_ff @(posedge clk) sof_sent_q <= rst_n && (sof_sent_q || sof_d);

  always_comb assume (sof_sent_q || !ltm_grid_valid);

  // The stream's sideband and data mean nothing while ltm_slice_valid is low, and the grid takes
  // a read's column and row only with ltm_slice_rd_en, so those are checked with their strobe.
  // The frame markers are checked in every cycle.
  always_comb begin
    if (!init_q) begin
      a_control_known : assert (!sof_x && !par_x && !eof_x && !fault_x && !rd_en_x && !valid_x);
      a_read_known : assert (!rd_en_d || (rd_col_x == '0 && rd_row_x == '0));
      a_beat_known : assert (!valid_d || (sb_x == '0 && l_x == '0 && lp_x == '0 && b_x == '0));
    end
  end

endmodule
