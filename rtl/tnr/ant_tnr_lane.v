// Per-pixel path choice, blend and spatial fallback, twenty stages without stall.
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
    tnr_edge_s5,
    tnr_occ_s5,
    tnr_alpha_tab_s6,
    tnr_wc_s6,
    tnr_we_s6,
    tnr_wd_s6,
    tnr_cap_s7,
    tnr_en_s19,
    tnr_alpha_s8_out,
    tnr_spatial_s8_out,
    tnr_pix_s20
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PixW = ANT_MPIX_W;
  localparam integer TabW = ANT_ALPHA_ENTRIES * TNR_ALPHA_W;
  localparam integer RefProdW = PixW + TNR_ALPHA_W;
  localparam integer CurProdW = PixW + TNR_ALPHA_W + 1;
  localparam integer TapsW = 8 * PixW;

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
  input wire [ANT_CFG_EDGE_W-1:0] tnr_edge_s5;
  input wire [ANT_CFG_OCC_W-1:0] tnr_occ_s5;
  input wire [TabW-1:0] tnr_alpha_tab_s6;
  input wire [ANT_CFG_SPW_W-1:0] tnr_wc_s6;
  input wire [ANT_CFG_SPW_W-1:0] tnr_we_s6;
  input wire [ANT_CFG_SPW_W-1:0] tnr_wd_s6;
  input wire [ANT_CFG_CAP_W-1:0] tnr_cap_s7;
  input wire tnr_en_s19;
  output wire [TNR_ALPHA_W-1:0] tnr_alpha_s8_out;
  output wire tnr_spatial_s8_out;
  output wire [PixW-1:0] tnr_pix_s20;

  // STAGE 1, WINDOW AND REFERENCE
  // Taps are packed edge first (north, south, west, east), then the diagonals.
  reg [PixW-1:0] tnr_c_s1;
  reg [TapsW-1:0] tnr_taps_s1;
  reg [PixW-1:0] tnr_r_s1;
  reg tnr_ok_s1;
  reg [TNR_ISG_W-1:0] tnr_isg_s1;

  always @(posedge clk) begin
    tnr_c_s1 <= tnr_win_c;
    tnr_taps_s1 <= {
      tnr_win_se, tnr_win_sw, tnr_win_ne, tnr_win_nw, tnr_win_e, tnr_win_w, tnr_win_s, tnr_win_n
    };
    tnr_r_s1 <= tnr_mc_ref;
    tnr_ok_s1 <= tnr_mc_ok;
    tnr_isg_s1 <= tnr_isg;
  end

  // STAGES 2 TO 5, NORMALIZED DIFFERENCES
  wire [  TNR_NDF_W-1:0] tnr_nd_s5;
  wire [8*TNR_NDF_W-1:0] tnr_tap_nd_s5;

  ant_tnr_norm u_ref_norm (
      .clk       (clk),
      .tnr_a_s1  (tnr_r_s1),
      .tnr_b_s1  (tnr_c_s1),
      .tnr_isg_s1(tnr_isg_s1),
      .tnr_nd_s5 (tnr_nd_s5)
  );

  genvar tap;
  generate
    for (tap = 0; tap < 8; tap = tap + 1) begin : g_tap_norm
      ant_tnr_norm u_tap_norm (
          .clk       (clk),
          .tnr_a_s1  (tnr_taps_s1[tap*PixW+:PixW]),
          .tnr_b_s1  (tnr_c_s1),
          .tnr_isg_s1(tnr_isg_s1),
          .tnr_nd_s5 (tnr_tap_nd_s5[tap*TNR_NDF_W+:TNR_NDF_W])
      );
    end
  endgenerate

  // VALUES ALONG THE DIFFERENCES
  wire [PixW-1:0] tnr_c_s6;
  wire [TapsW-1:0] tnr_taps_s6;
  wire [PixW-1:0] tnr_r_s8;
  wire tnr_ok_s5;

  ant_tnr_delay #(
      .WIDTH (PixW + TapsW),
      .STAGES(5)
  ) u_window_delay (
      .clk      (clk),
      .delay_in ({tnr_taps_s1, tnr_c_s1}),
      .delay_out({tnr_taps_s6, tnr_c_s6})
  );

  ant_tnr_delay #(
      .WIDTH (PixW),
      .STAGES(7)
  ) u_ref_delay (
      .clk      (clk),
      .delay_in (tnr_r_s1),
      .delay_out(tnr_r_s8)
  );

  ant_tnr_delay #(
      .WIDTH (1),
      .STAGES(4)
  ) u_ok_delay (
      .clk      (clk),
      .delay_in (tnr_ok_s1),
      .delay_out(tnr_ok_s5)
  );

  // STAGE 6, EDGE TEST, PATH CHOICE AND ALPHA INDEX
  // Both thresholds compare the difference saturated at TNR_ND_MAX, so a threshold of 1023
  // takes every neighbour and occludes no pixel. The alpha index saturates at 63 below 1023.
  function [TNR_ND_W-1:0] tnr_nd_sat;
    input [TNR_NDF_W-1:0] nd;
    begin
      tnr_nd_sat = (|nd[TNR_NDF_W-1:TNR_ND_W]) ? TNR_ND_MAX : nd[TNR_ND_W-1:0];
    end
  endfunction

  reg [7:0] tnr_take_s6;
  reg tnr_spatial_s6;
  reg [TNR_SIDX_W-1:0] tnr_ai_s6;

  integer tap_index;

  always @(posedge clk) begin
    for (tap_index = 0; tap_index < 8; tap_index = tap_index + 1) begin
      tnr_take_s6[tap_index] <= tnr_nd_sat(tnr_tap_nd_s5[tap_index*TNR_NDF_W+:TNR_NDF_W]) <=
          tnr_edge_s5;
    end
    tnr_spatial_s6 <= !tnr_ok_s5 || (tnr_nd_sat(tnr_nd_s5) > tnr_occ_s5);
    tnr_ai_s6 <= (|tnr_nd_s5[TNR_NDF_W-1:TNR_AI_SHIFT+TNR_SIDX_W]) ? TNR_SIDX_MAX
        : tnr_nd_s5[TNR_AI_SHIFT+:TNR_SIDX_W];
  end

  // STAGES 7 TO 19, SPATIAL KERNEL
  wire [PixW-1:0] tnr_sp_s19;

  ant_tnr_spatial u_spatial (
      .clk             (clk),
      .tnr_c_s6        (tnr_c_s6),
      .tnr_edge_taps_s6(tnr_taps_s6[0+:4*PixW]),
      .tnr_diag_taps_s6(tnr_taps_s6[4*PixW+:4*PixW]),
      .tnr_edge_take_s6(tnr_take_s6[3:0]),
      .tnr_diag_take_s6(tnr_take_s6[7:4]),
      .tnr_wc_s6       (tnr_wc_s6),
      .tnr_we_s6       (tnr_we_s6),
      .tnr_wd_s6       (tnr_wd_s6),
      .tnr_sp_s19      (tnr_sp_s19)
  );

  // STAGE 7, ALPHA LOOKUP
  reg [TNR_ALPHA_W-1:0] tnr_atab_s7;
  reg tnr_spatial_s7;
  reg [PixW-1:0] tnr_c_s7;

  always @(posedge clk) begin
    tnr_atab_s7    <= tnr_alpha_tab_s6[tnr_ai_s6*TNR_ALPHA_W+:TNR_ALPHA_W];
    tnr_spatial_s7 <= tnr_spatial_s6;
    tnr_c_s7       <= tnr_c_s6;
  end

  // STAGE 8, CAP
  reg [TNR_ALPHA_W-1:0] tnr_alpha_s8;
  reg [TNR_ALPHA_W:0] tnr_alpha_inv_s8;
  reg tnr_spatial_s8;
  reg [PixW-1:0] tnr_c_s8;

  always @(posedge clk) begin
    tnr_alpha_s8 <= (tnr_atab_s7 > tnr_cap_s7) ? tnr_cap_s7 : tnr_atab_s7;
    tnr_alpha_inv_s8 <= TNR_ALPHA_ONE
        - {1'b0, ((tnr_atab_s7 > tnr_cap_s7) ? tnr_cap_s7 : tnr_atab_s7)};
    tnr_spatial_s8 <= tnr_spatial_s7;
    tnr_c_s8 <= tnr_c_s7;
  end

  assign tnr_alpha_s8_out   = tnr_alpha_s8;
  assign tnr_spatial_s8_out = tnr_spatial_s8;

  // STAGES 9 AND 10, BLEND PRODUCTS
  wire [RefProdW-1:0] tnr_pr_s10;
  wire [CurProdW-1:0] tnr_pc_s10;

  ant_tnr_mul #(
      .A_W(PixW),
      .B_W(TNR_ALPHA_W)
  ) u_ref_mul (
      .clk  (clk),
      .mul_a(tnr_r_s8),
      .mul_b(tnr_alpha_s8),
      .mul_p(tnr_pr_s10)
  );

  ant_tnr_mul #(
      .A_W(PixW),
      .B_W(TNR_ALPHA_W + 1)
  ) u_cur_mul (
      .clk  (clk),
      .mul_a(tnr_c_s8),
      .mul_b(tnr_alpha_inv_s8),
      .mul_p(tnr_pc_s10)
  );

  // STAGES 11 AND 12, BLEND SUM AND ROUNDING
  // The sum is at most 256 (2^20 - 1), so the rounded value needs no clamp.
  reg [CurProdW-1:0] tnr_bsum_s11;
  reg [PixW-1:0] tnr_b_s12;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [CurProdW-1:0] tnr_brnd_s11;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tnr_brnd_s11 = tnr_bsum_s11 + TNR_BLEND_HALF;

  always @(posedge clk) begin
    tnr_bsum_s11 <= {1'b0, tnr_pr_s10} + tnr_pc_s10;
    tnr_b_s12 <= tnr_brnd_s11[TNR_ALPHA_W+:PixW];
  end

  // ALIGN BOTH PATHS WITH THE KERNEL
  wire [PixW-1:0] tnr_b_s19;
  wire [PixW-1:0] tnr_c_s19;
  wire tnr_spatial_s19;

  ant_tnr_delay #(
      .WIDTH (PixW),
      .STAGES(7)
  ) u_blend_delay (
      .clk      (clk),
      .delay_in (tnr_b_s12),
      .delay_out(tnr_b_s19)
  );

  ant_tnr_delay #(
      .WIDTH (PixW + 1),
      .STAGES(11)
  ) u_choice_delay (
      .clk      (clk),
      .delay_in ({tnr_spatial_s8, tnr_c_s8}),
      .delay_out({tnr_spatial_s19, tnr_c_s19})
  );

  // STAGE 20, SELECT
  reg [PixW-1:0] tnr_out_s20;

  always @(posedge clk) begin
    if (!tnr_en_s19) begin
      tnr_out_s20 <= tnr_c_s19;
    end else if (tnr_spatial_s19) begin
      tnr_out_s20 <= tnr_sp_s19;
    end else begin
      tnr_out_s20 <= tnr_b_s19;
    end
  end

  assign tnr_pix_s20 = tnr_out_s20;

endmodule
