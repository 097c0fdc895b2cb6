// Per-pixel blend and spatial fallback, ten stages without stall.
module ant_tnr_lane (
    clk,
    tnr_win_c,
    tnr_win_n,
    tnr_win_s,
    tnr_win_w,
    tnr_win_e,
    tnr_win_nw,
    tnr_win_ne,
    tnr_win_sw,
    tnr_win_se,
    tnr_mc_ref,
    tnr_mc_ok,
    tnr_isg,
    tnr_wc_s3,
    tnr_we_s3,
    tnr_wd_s3,
    tnr_round_s4,
    tnr_occ_s5,
    tnr_alpha_tab_s5,
    tnr_shift_s6,
    tnr_cap_s6,
    tnr_en_s9,
    tnr_alpha_s7_out,
    tnr_spatial_s7_out,
    tnr_pix_s10
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PixW = ANT_MPIX_W;
  localparam integer PairW = ANT_MPIX_W + 1;
  localparam integer QuadW = ANT_MPIX_W + 2;
  localparam integer ProdW = QuadW + ANT_CFG_SPW_W;
  localparam integer TabW = ANT_ALPHA_ENTRIES * TNR_ALPHA_W;

  input wire clk;
  input wire [PixW-1:0] tnr_win_c;
  input wire [PixW-1:0] tnr_win_n;
  input wire [PixW-1:0] tnr_win_s;
  input wire [PixW-1:0] tnr_win_w;
  input wire [PixW-1:0] tnr_win_e;
  input wire [PixW-1:0] tnr_win_nw;
  input wire [PixW-1:0] tnr_win_ne;
  input wire [PixW-1:0] tnr_win_sw;
  input wire [PixW-1:0] tnr_win_se;
  input wire [PixW-1:0] tnr_mc_ref;
  input wire tnr_mc_ok;
  input wire [TNR_ISG_W-1:0] tnr_isg;
  input wire [ANT_CFG_SPW_W-1:0] tnr_wc_s3;
  input wire [ANT_CFG_SPW_W-1:0] tnr_we_s3;
  input wire [ANT_CFG_SPW_W-1:0] tnr_wd_s3;
  input wire [TNR_ROUND_W-1:0] tnr_round_s4;
  input wire [ANT_CFG_OCC_W-1:0] tnr_occ_s5;
  input wire [TabW-1:0] tnr_alpha_tab_s5;
  input wire [ANT_CFG_SPSH_W-1:0] tnr_shift_s6;
  input wire [ANT_CFG_CAP_W-1:0] tnr_cap_s6;
  input wire tnr_en_s9;
  output wire [TNR_ALPHA_W-1:0] tnr_alpha_s7_out;
  output wire tnr_spatial_s7_out;
  output wire [PixW-1:0] tnr_pix_s10;

  // STAGE 1, WINDOW AND REFERENCE
  reg [PixW-1:0] tnr_c_s1;
  reg [PixW-1:0] tnr_n_s1;
  reg [PixW-1:0] tnr_s_s1;
  reg [PixW-1:0] tnr_w_s1;
  reg [PixW-1:0] tnr_e_s1;
  reg [PixW-1:0] tnr_nw_s1;
  reg [PixW-1:0] tnr_ne_s1;
  reg [PixW-1:0] tnr_sw_s1;
  reg [PixW-1:0] tnr_se_s1;
  reg [PixW-1:0] tnr_r_s1;
  reg tnr_ok_s1;
  reg [TNR_ISG_W-1:0] tnr_isg_s1;

  always @(posedge clk) begin
    tnr_c_s1   <= tnr_win_c;
    tnr_n_s1   <= tnr_win_n;
    tnr_s_s1   <= tnr_win_s;
    tnr_w_s1   <= tnr_win_w;
    tnr_e_s1   <= tnr_win_e;
    tnr_nw_s1  <= tnr_win_nw;
    tnr_ne_s1  <= tnr_win_ne;
    tnr_sw_s1  <= tnr_win_sw;
    tnr_se_s1  <= tnr_win_se;
    tnr_r_s1   <= tnr_mc_ref;
    tnr_ok_s1  <= tnr_mc_ok;
    tnr_isg_s1 <= tnr_isg;
  end

  // STAGE 2, PAIR SUMS AND DIFFERENCES
  reg [PairW-1:0] tnr_ns_s2;
  reg [PairW-1:0] tnr_ew_s2;
  reg [PairW-1:0] tnr_dn_s2;
  reg [PairW-1:0] tnr_ds_s2;
  reg [PairW-1:0] tnr_rc_s2;
  reg [PairW-1:0] tnr_cr_s2;
  reg [PixW-1:0] tnr_c_s2;
  reg [PixW-1:0] tnr_r_s2;
  reg tnr_ok_s2;
  reg [TNR_ISG_W-1:0] tnr_isg_s2;

  always @(posedge clk) begin
    tnr_ns_s2  <= {1'b0, tnr_n_s1} + {1'b0, tnr_s_s1};
    tnr_ew_s2  <= {1'b0, tnr_w_s1} + {1'b0, tnr_e_s1};
    tnr_dn_s2  <= {1'b0, tnr_nw_s1} + {1'b0, tnr_ne_s1};
    tnr_ds_s2  <= {1'b0, tnr_sw_s1} + {1'b0, tnr_se_s1};
    tnr_rc_s2  <= {1'b0, tnr_r_s1} - {1'b0, tnr_c_s1};
    tnr_cr_s2  <= {1'b0, tnr_c_s1} - {1'b0, tnr_r_s1};
    tnr_c_s2   <= tnr_c_s1;
    tnr_r_s2   <= tnr_r_s1;
    tnr_ok_s2  <= tnr_ok_s1;
    tnr_isg_s2 <= tnr_isg_s1;
  end

  // STAGE 3, QUAD SUMS AND CLAMPED DIFFERENCE
  wire [PairW-1:0] tnr_absdiff_s2;

  reg [QuadW-1:0] tnr_esum_s3;
  reg [QuadW-1:0] tnr_dsum_s3;
  reg [TNR_DIFF_W-1:0] tnr_diff_s3;
  reg [PixW-1:0] tnr_c_s3;
  reg [PixW-1:0] tnr_r_s3;
  reg tnr_ok_s3;
  reg [TNR_ISG_W-1:0] tnr_isg_s3;

  assign tnr_absdiff_s2 = tnr_rc_s2[PairW-1] ? tnr_cr_s2 : tnr_rc_s2;

  always @(posedge clk) begin
    tnr_esum_s3 <= {1'b0, tnr_ns_s2} + {1'b0, tnr_ew_s2};
    tnr_dsum_s3 <= {1'b0, tnr_dn_s2} + {1'b0, tnr_ds_s2};
    tnr_diff_s3 <= (|tnr_absdiff_s2[PairW-1:TNR_DIFF_W]) ? {TNR_DIFF_W{1'b1}}
        : tnr_absdiff_s2[TNR_DIFF_W-1:0];
    tnr_c_s3 <= tnr_c_s2;
    tnr_r_s3 <= tnr_r_s2;
    tnr_ok_s3 <= tnr_ok_s2;
    tnr_isg_s3 <= tnr_isg_s2;
  end

  // STAGE 4, PRODUCTS
  wire [ProdW-1:0] tnr_c_wide_s3;
  wire [ProdW-1:0] tnr_esum_wide_s3;
  wire [ProdW-1:0] tnr_dsum_wide_s3;
  wire [ProdW-1:0] tnr_wc_wide_s3;
  wire [ProdW-1:0] tnr_we_wide_s3;
  wire [ProdW-1:0] tnr_wd_wide_s3;
  wire [TNR_PROD_W-1:0] tnr_diff_wide_s3;
  wire [TNR_PROD_W-1:0] tnr_isg_wide_s3;
  /* verilator lint_off UNUSEDSIGNAL */
  // The normalized difference drops the low bits of the product.
  wire [TNR_PROD_W-1:0] tnr_prod_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [ProdW-1:0] tnr_mc_s4;
  reg [ProdW-1:0] tnr_me_s4;
  reg [ProdW-1:0] tnr_md_s4;
  reg [TNR_PROD_W-1:TNR_ND_SHIFT] tnr_prod_s4;
  reg [PixW-1:0] tnr_c_s4;
  reg [PixW-1:0] tnr_r_s4;
  reg tnr_ok_s4;

  assign tnr_c_wide_s3    = {{(ProdW - PixW) {1'b0}}, tnr_c_s3};
  assign tnr_esum_wide_s3 = {{(ProdW - QuadW) {1'b0}}, tnr_esum_s3};
  assign tnr_dsum_wide_s3 = {{(ProdW - QuadW) {1'b0}}, tnr_dsum_s3};
  assign tnr_wc_wide_s3   = {{(ProdW - ANT_CFG_SPW_W) {1'b0}}, tnr_wc_s3};
  assign tnr_we_wide_s3   = {{(ProdW - ANT_CFG_SPW_W) {1'b0}}, tnr_we_s3};
  assign tnr_wd_wide_s3   = {{(ProdW - ANT_CFG_SPW_W) {1'b0}}, tnr_wd_s3};
  assign tnr_diff_wide_s3 = {{(TNR_PROD_W - TNR_DIFF_W) {1'b0}}, tnr_diff_s3};
  assign tnr_isg_wide_s3  = {{(TNR_PROD_W - TNR_ISG_W) {1'b0}}, tnr_isg_s3};
  assign tnr_prod_s3      = tnr_diff_wide_s3 * tnr_isg_wide_s3;

  always @(posedge clk) begin
    tnr_mc_s4   <= tnr_c_wide_s3 * tnr_wc_wide_s3;
    tnr_me_s4   <= tnr_esum_wide_s3 * tnr_we_wide_s3;
    tnr_md_s4   <= tnr_dsum_wide_s3 * tnr_wd_wide_s3;
    tnr_prod_s4 <= tnr_prod_s3[TNR_PROD_W-1:TNR_ND_SHIFT];
    tnr_c_s4    <= tnr_c_s3;
    tnr_r_s4    <= tnr_r_s3;
    tnr_ok_s4   <= tnr_ok_s3;
  end

  // STAGE 5, PARTIAL SUMS AND NORMALIZED DIFFERENCE
  reg [TNR_SUM_W-1:0] tnr_sum_a_s5;
  reg [TNR_SUM_W-1:0] tnr_sum_b_s5;
  reg [TNR_ND_W-1:0] tnr_nd_s5;
  reg [TNR_SIDX_W-1:0] tnr_ai_s5;
  reg [PixW-1:0] tnr_c_s5;
  reg [PixW-1:0] tnr_r_s5;
  reg tnr_ok_s5;

  always @(posedge clk) begin
    tnr_sum_a_s5 <= {{(TNR_SUM_W - ProdW) {1'b0}}, tnr_mc_s4}
        + {{(TNR_SUM_W - ProdW) {1'b0}}, tnr_me_s4};
    tnr_sum_b_s5 <= {{(TNR_SUM_W - ProdW) {1'b0}}, tnr_md_s4}
        + {{(TNR_SUM_W - TNR_ROUND_W) {1'b0}}, tnr_round_s4};
    tnr_nd_s5 <= (|tnr_prod_s4[TNR_PROD_W-1:TNR_ND_SHIFT+TNR_ND_W]) ? TNR_ND_MAX
        : tnr_prod_s4[TNR_ND_SHIFT+:TNR_ND_W];
    tnr_ai_s5 <= (|tnr_prod_s4[TNR_PROD_W-1:TNR_AI_SHIFT+TNR_SIDX_W]) ? TNR_SIDX_MAX
        : tnr_prod_s4[TNR_AI_SHIFT+:TNR_SIDX_W];
    tnr_c_s5 <= tnr_c_s4;
    tnr_r_s5 <= tnr_r_s4;
    tnr_ok_s5 <= tnr_ok_s4;
  end

  // STAGE 6, SPATIAL SUM, PATH CHOICE, ALPHA LOOKUP
  reg [TNR_SUM_W-1:0] tnr_sum_s6;
  reg tnr_spatial_s6;
  reg [TNR_ALPHA_W-1:0] tnr_atab_s6;
  reg [PixW-1:0] tnr_c_s6;
  reg [PixW-1:0] tnr_r_s6;

  always @(posedge clk) begin
    tnr_sum_s6     <= tnr_sum_a_s5 + tnr_sum_b_s5;
    tnr_spatial_s6 <= !tnr_ok_s5 || (tnr_nd_s5 > tnr_occ_s5);
    tnr_atab_s6    <= tnr_alpha_tab_s5[tnr_ai_s5*TNR_ALPHA_W+:TNR_ALPHA_W];
    tnr_c_s6       <= tnr_c_s5;
    tnr_r_s6       <= tnr_r_s5;
  end

  // STAGE 7, SHIFT, SATURATE, CAP
  wire [TNR_SUM_W-1:0] tnr_shifted_s6;
  wire [TNR_ALPHA_W-1:0] tnr_alpha_s6;

  reg [PixW-1:0] tnr_sp_s7;
  reg tnr_spatial_s7;
  reg [TNR_ALPHA_W-1:0] tnr_alpha_s7;
  reg [TNR_ALPHA_W:0] tnr_alpha_inv_s7;
  reg [PixW-1:0] tnr_c_s7;
  reg [PixW-1:0] tnr_r_s7;

  assign tnr_shifted_s6 = tnr_sum_s6 >> tnr_shift_s6;
  assign tnr_alpha_s6   = (tnr_atab_s6 > tnr_cap_s6) ? tnr_cap_s6 : tnr_atab_s6;

  always @(posedge clk) begin
    tnr_sp_s7 <= (|tnr_shifted_s6[TNR_SUM_W-1:PixW]) ? {PixW{1'b1}} : tnr_shifted_s6[PixW-1:0];
    tnr_spatial_s7 <= tnr_spatial_s6;
    tnr_alpha_s7 <= tnr_alpha_s6;
    tnr_alpha_inv_s7 <= TNR_ALPHA_ONE - {1'b0, tnr_alpha_s6};
    tnr_c_s7 <= tnr_c_s6;
    tnr_r_s7 <= tnr_r_s6;
  end

  assign tnr_alpha_s7_out   = tnr_alpha_s7;
  assign tnr_spatial_s7_out = tnr_spatial_s7;

  // STAGE 8, BLEND PRODUCTS
  wire [TNR_BLEND_W-1:0] tnr_r_wide_s7;
  wire [TNR_BLEND_W-1:0] tnr_c_wide_s7;
  wire [TNR_BLEND_W-1:0] tnr_alpha_wide_s7;
  wire [TNR_BLEND_W-1:0] tnr_alpha_inv_wide_s7;

  reg [TNR_BLEND_W-1:0] tnr_pr_s8;
  reg [TNR_BLEND_W-1:0] tnr_pc_s8;
  reg [PixW-1:0] tnr_sp_s8;
  reg tnr_spatial_s8;
  reg [PixW-1:0] tnr_c_s8;

  assign tnr_r_wide_s7         = {{(TNR_BLEND_W - PixW) {1'b0}}, tnr_r_s7};
  assign tnr_c_wide_s7         = {{(TNR_BLEND_W - PixW) {1'b0}}, tnr_c_s7};
  assign tnr_alpha_wide_s7     = {{(TNR_BLEND_W - TNR_ALPHA_W) {1'b0}}, tnr_alpha_s7};
  assign tnr_alpha_inv_wide_s7 = {{(TNR_BLEND_W - TNR_ALPHA_W - 1) {1'b0}}, tnr_alpha_inv_s7};

  always @(posedge clk) begin
    tnr_pr_s8      <= tnr_r_wide_s7 * tnr_alpha_wide_s7;
    tnr_pc_s8      <= tnr_c_wide_s7 * tnr_alpha_inv_wide_s7;
    tnr_sp_s8      <= tnr_sp_s7;
    tnr_spatial_s8 <= tnr_spatial_s7;
    tnr_c_s8       <= tnr_c_s7;
  end

  // STAGE 9, BLEND SUM
  reg [TNR_BLEND_W-1:0] tnr_bsum_s9;
  reg [PixW-1:0] tnr_sp_s9;
  reg tnr_spatial_s9;
  reg [PixW-1:0] tnr_c_s9;

  always @(posedge clk) begin
    tnr_bsum_s9    <= tnr_pr_s8 + tnr_pc_s8;
    tnr_sp_s9      <= tnr_sp_s8;
    tnr_spatial_s9 <= tnr_spatial_s8;
    tnr_c_s9       <= tnr_c_s8;
  end

  // STAGE 10, ROUND AND SELECT
  // The blend sum is at most 256 (2^20 - 1), so the rounded value needs no clamp and
  // its top bit stays clear.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TNR_BLEND_W-1:0] tnr_brnd_s9;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [PixW-1:0] tnr_out_s10;

  assign tnr_brnd_s9 = tnr_bsum_s9 + TNR_BLEND_HALF;

  always @(posedge clk) begin
    if (!tnr_en_s9) begin
      tnr_out_s10 <= tnr_c_s9;
    end else if (tnr_spatial_s9) begin
      tnr_out_s10 <= tnr_sp_s9;
    end else begin
      tnr_out_s10 <= tnr_brnd_s9[TNR_ALPHA_W+:PixW];
    end
  end

  assign tnr_pix_s10 = tnr_out_s10;

endmodule
