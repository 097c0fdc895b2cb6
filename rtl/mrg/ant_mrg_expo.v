// One exposure of one merge pixel: black level, roll-off, variance, weight and ghost test.
module ant_mrg_expo #(
    parameter integer UNIT_RATIO = 0  // ratio fixed at 1.0, as for exposure 0
) (
    input  wire        clk,
    input  wire        mrg_en,
    input  wire [11:0] mrg_x,
    // constants for the stage written next, selected by that beat's parity
    input  wire [11:0] mrg_bl_c0,
    input  wire [11:0] mrg_sat_c0,
    input  wire [11:0] mrg_knee_c0,
    input  wire [11:0] mrg_q_c0,
    input  wire [15:0] mrg_a_c1,
    input  wire [15:0] mrg_rs_c1,
    input  wire [15:0] mrg_b_c2,
    input  wire [ 3:0] mrg_ks_c2,
    input  wire [15:0] mrg_fl_c2,
    input  wire [15:0] mrg_mr_c5,
    input  wire [ 4:0] mrg_kr2_c6,
    input  wire        mrg_r2z_c6,
    input  wire [15:0] mrg_r_c7,
    input  wire [15:0] mrg_mk_c11,
    input  wire [ 3:0] mrg_kk_c11,
    input  wire        mrg_k2z_c11,
    input  wire        mrg_excl_s1,
    input  wire        mrg_test_s1,
    // reference exposure values, selected by the lane
    input  wire [27:0] mrg_yref_s8,
    input  wire [15:0] mrg_mvref_s7,
    input  wire [ 5:0] mrg_evref_s7,
    output reg         mrg_satf_s1,
    output reg  [27:0] mrg_y_s8,
    output reg  [15:0] mrg_mv_s7,
    output reg  [ 5:0] mrg_ev_s7,
    output reg  [11:0] mrg_p_s15,
    output reg  [15:0] mrg_wn_s15,
    output reg  [ 6:0] mrg_ew_s15,
    output reg         mrg_wz_s15,
    output reg         mrg_gh_s15
);

  // The shared include files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_mrg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // BLACK LEVEL AND ROLL-OFF POSITION
  wire [  ANT_PIX_W:0] mrg_pdiff = {1'b0, mrg_x} - {1'b0, mrg_bl_c0};
  wire [ANT_PIX_W-1:0] mrg_to_sat = mrg_sat_c0 - mrg_x;
  reg  [ANT_PIX_W-1:0] mrg_p_s1;
  reg                  mrg_knee_s1;
  reg  [ANT_PIX_W-1:0] mrg_c_s1;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s1    <= mrg_pdiff[ANT_PIX_W] ? {ANT_PIX_W{1'b0}} : mrg_pdiff[ANT_PIX_W-1:0];
      mrg_satf_s1 <= (mrg_x >= mrg_sat_c0);
      mrg_knee_s1 <= (mrg_x <= mrg_knee_c0);
      mrg_c_s1    <= (mrg_to_sat > mrg_q_c0) ? mrg_to_sat : mrg_q_c0;
    end
  end

  // SHOT TERM AND RAMP PRODUCT
  reg [ANT_PIX_W-1:0] mrg_p_s2;
  reg [         27:0] mrg_ap_s2;
  reg [         27:0] mrg_cr_s2;
  reg                 mrg_satf_s2;
  reg                 mrg_knee_s2;
  reg                 mrg_excl_s2;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s2    <= mrg_p_s1;
      mrg_ap_s2   <= mrg_a_c1 * mrg_p_s1;
      mrg_cr_s2   <= mrg_c_s1 * mrg_rs_c1;
      mrg_satf_s2 <= mrg_satf_s1;
      mrg_knee_s2 <= mrg_knee_s1;
      mrg_excl_s2 <= mrg_excl_s1;
    end
  end

  // VARIANCE SUM AND ROLL-OFF
  wire [27:0] mrg_ramp = mrg_cr_s2 >> (mrg_ks_c2 + 4'd1);
  wire [15:0] mrg_ramp_cut = (mrg_ramp >= {12'd0, ANT_MRG_ROLL_ONE}) ? ANT_MRG_ROLL_ONE :
      mrg_ramp[15:0];
  wire [15:0] mrg_roll_base = mrg_satf_s2 ? 16'd0 : mrg_knee_s2 ? ANT_MRG_ROLL_ONE : mrg_ramp_cut;
  reg [ANT_PIX_W-1:0] mrg_p_s3;
  reg [ANT_MRG_S_W-1:0] mrg_sv_s3;
  reg [15:0] mrg_ro_s3;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s3  <= mrg_p_s2;
      mrg_sv_s3 <= {1'b0, mrg_ap_s2} + {5'd0, mrg_b_c2, 8'd0};
      if (mrg_excl_s2) begin
        mrg_ro_s3 <= 16'd0;
      end else begin
        mrg_ro_s3 <= (mrg_roll_base > mrg_fl_c2) ? mrg_roll_base : mrg_fl_c2;
      end
    end
  end

  // VARIANCE SUM, LEADING ONE
  reg [4:0] mrg_ksv;
  integer i;

  always @(*) begin
    mrg_ksv = 5'd0;
    for (i = 0; i < ANT_MRG_S_W; i = i + 1) begin
      if (mrg_sv_s3[i]) begin
        mrg_ksv = i[4:0];
      end
    end
  end

  reg [ANT_PIX_W-1:0] mrg_p_s4;
  reg [ANT_MRG_S_W-1:0] mrg_sv_s4;
  reg [4:0] mrg_ksv_s4;
  reg mrg_svz_s4;
  reg [15:0] mrg_ro_s4;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s4   <= mrg_p_s3;
      mrg_sv_s4  <= mrg_sv_s3;
      mrg_ksv_s4 <= mrg_ksv;
      mrg_svz_s4 <= (mrg_sv_s3 == {ANT_MRG_S_W{1'b0}});
      mrg_ro_s4  <= mrg_ro_s3;
    end
  end

  // VARIANCE SUM, MANTISSA
  wire [ANT_MRG_S_W+15:0] mrg_sv_wide = {mrg_sv_s4, 16'd0};
  // Only the mantissa bits of the normalizing shift are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANT_MRG_S_W+15:0] mrg_sv_shift = mrg_sv_wide >> (mrg_ksv_s4 + 5'd1);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ANT_PIX_W-1:0] mrg_p_s5;
  reg [15:0] mrg_msv_s5;
  reg [4:0] mrg_ksv_s5;
  reg mrg_svz_s5;
  reg [15:0] mrg_ro_s5;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s5   <= mrg_p_s4;
      mrg_msv_s5 <= mrg_sv_shift[15:0];
      mrg_ksv_s5 <= mrg_ksv_s4;
      mrg_svz_s5 <= mrg_svz_s4;
      mrg_ro_s5  <= mrg_ro_s4;
    end
  end

  // VARIANCE PRODUCT
  reg [ANT_PIX_W-1:0] mrg_p_s6;
  // The low product bits fall below the 16-bit mantissa.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] mrg_pv_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4:0] mrg_ksv_s6;
  reg mrg_svz_s6;
  reg [15:0] mrg_ro_s6;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s6   <= mrg_p_s5;
      mrg_pv_s6  <= (UNIT_RATIO != 0) ? {1'b0, mrg_msv_s5, 15'd0} : mrg_msv_s5 * mrg_mr_c5;
      mrg_ksv_s6 <= mrg_ksv_s5;
      mrg_svz_s6 <= mrg_svz_s5;
      mrg_ro_s6  <= mrg_ro_s5;
    end
  end

  // VARIANCE PSEUDO-FLOAT AND CLAMP
  // Exponent plus 15 is ksv + kr2 + t - 39 with t the product's top bit position minus 15.
  wire [4:0] mrg_kr2 = (UNIT_RATIO != 0) ? 5'd16 : mrg_kr2_c6;
  wire mrg_r2z = (UNIT_RATIO == 0) && mrg_r2z_c6;
  wire [6:0] mrg_ev_sum = {2'd0, mrg_ksv_s6} + {2'd0, mrg_kr2} + (mrg_pv_s6[31] ? 7'd16 : 7'd15);
  wire mrg_var_one = mrg_svz_s6 || mrg_r2z || (mrg_ev_sum < 7'd39);
  // The offset exponent never exceeds 36 once the clamp has passed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] mrg_ev_off = mrg_ev_sum - 7'd39;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ANT_PIX_W-1:0] mrg_p_s7;
  reg [15:0] mrg_ro_s7;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s7 <= mrg_p_s6;
      if (mrg_var_one) begin
        mrg_mv_s7 <= 16'h8000;
        mrg_ev_s7 <= {ANT_MRG_EV_W{1'b0}};
      end else begin
        mrg_mv_s7 <= mrg_pv_s6[31] ? mrg_pv_s6[31:16] : mrg_pv_s6[30:15];
        mrg_ev_s7 <= mrg_ev_off[ANT_MRG_EV_W-1:0];
      end
      mrg_ro_s7 <= mrg_ro_s6;
    end
  end

  // RECIPROCAL OF THE VARIANCE
  wire [15:0] mrg_rv_s12;

  ant_mrg_recip u_recip (
      .clk     (clk),
      .recip_en(mrg_en),
      .recip_m (mrg_mv_s7),
      .recip_r (mrg_rv_s12)
  );

  reg [ANT_PIX_W-1:0] mrg_p_d[8:12];
  reg [ANT_MRG_EV_W-1:0] mrg_ev_d[8:12];
  reg [15:0] mrg_ro_d[8:12];
  integer k;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_d[8]  <= mrg_p_s7;
      mrg_ev_d[8] <= mrg_ev_s7;
      mrg_ro_d[8] <= mrg_ro_s7;
      for (k = 9; k <= 12; k = k + 1) begin
        mrg_p_d[k]  <= mrg_p_d[k-1];
        mrg_ev_d[k] <= mrg_ev_d[k-1];
        mrg_ro_d[k] <= mrg_ro_d[k-1];
      end
    end
  end

  // WEIGHT PRODUCT
  reg [ANT_PIX_W-1:0] mrg_p_s13;
  reg [30:0] mrg_wp_s13;
  reg [ANT_MRG_EV_W-1:0] mrg_ev_s13;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s13  <= mrg_p_d[12];
      mrg_wp_s13 <= mrg_ro_d[12] * mrg_rv_s12;
      mrg_ev_s13 <= mrg_ev_d[12];
    end
  end

  // WEIGHT, LEADING ONE
  reg [4:0] mrg_kw;
  integer j;

  always @(*) begin
    mrg_kw = 5'd0;
    for (j = 0; j < 31; j = j + 1) begin
      if (mrg_wp_s13[j]) begin
        mrg_kw = j[4:0];
      end
    end
  end

  reg [ANT_PIX_W-1:0] mrg_p_s14;
  reg [30:0] mrg_wp_s14;
  reg [4:0] mrg_kw_s14;
  reg mrg_wz_s14;
  reg [ANT_MRG_EV_W-1:0] mrg_ev_s14;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s14  <= mrg_p_s13;
      mrg_wp_s14 <= mrg_wp_s13;
      mrg_kw_s14 <= mrg_kw;
      mrg_wz_s14 <= (mrg_wp_s13 == 31'd0);
      mrg_ev_s14 <= mrg_ev_s13;
    end
  end

  // WEIGHT PSEUDO-FLOAT
  wire [46:0] mrg_wp_wide = {mrg_wp_s14, 16'd0};
  // Only the mantissa bits of the normalizing shift are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [46:0] mrg_wp_shift = mrg_wp_wide >> (mrg_kw_s14 + 5'd1);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_p_s15  <= mrg_p_s14;
      mrg_wn_s15 <= mrg_wp_shift[15:0];
      mrg_ew_s15 <= {2'd0, mrg_kw_s14} + 7'd36 - {1'b0, mrg_ev_s14};
      mrg_wz_s15 <= mrg_wz_s14;
    end
  end

  // GHOST TEST, FLAGS UP TO THE NORMALIZED VALUE
  // The difference starts from the carried pixel at stage 8 and meets the threshold at stage 13,
  // to avoid delaying its mantissa and exponent beside the threshold path.
  reg [7:2] mrg_test_d;
  reg [7:2] mrg_satf_d;
  integer q;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_test_d[2] <= mrg_test_s1;
      mrg_satf_d[2] <= mrg_satf_s1;
      for (q = 3; q <= 7; q = q + 1) begin
        mrg_test_d[q] <= mrg_test_d[q-1];
        mrg_satf_d[q] <= mrg_satf_d[q-1];
      end
    end
  end

  // GHOST TEST, NORMALIZED VALUE
  reg mrg_test_s8;
  reg mrg_satf_s8;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_y_s8    <= (UNIT_RATIO != 0) ? {8'd0, mrg_p_s7, 8'd0} : mrg_p_s7 * mrg_r_c7;
      mrg_test_s8 <= mrg_test_d[7];
      mrg_satf_s8 <= mrg_satf_d[7];
    end
  end

  // GHOST TEST, DIFFERENCE TO THE REFERENCE
  // A saturated exposure only bounds the value from below, so it is tested only when above.
  wire mrg_above = (mrg_y_s8 > mrg_yref_s8);
  reg [27:0] mrg_d_s9;
  reg mrg_test_s9;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_d_s9    <= mrg_above ? mrg_y_s8 - mrg_yref_s8 : mrg_yref_s8 - mrg_y_s8;
      mrg_test_s9 <= mrg_test_s8 && (mrg_above || !mrg_satf_s8);
    end
  end

  // GHOST TEST, DIFFERENCE LEADING ONE
  reg [4:0] mrg_kd;
  integer g;

  always @(*) begin
    mrg_kd = 5'd0;
    for (g = 0; g < 28; g = g + 1) begin
      if (mrg_d_s9[g]) begin
        mrg_kd = g[4:0];
      end
    end
  end

  reg [27:0] mrg_d_s10;
  reg [ 4:0] mrg_kd_s10;
  reg        mrg_test_s10;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_d_s10    <= mrg_d_s9;
      mrg_kd_s10   <= mrg_kd;
      mrg_test_s10 <= mrg_test_s9 && (mrg_d_s9 != 28'd0);
    end
  end

  // GHOST TEST, DIFFERENCE MANTISSA
  // Only the mantissa bits of the normalizing shift are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [43:0] mrg_d_shift = {mrg_d_s10, 16'd0} >> (mrg_kd_s10 + 5'd1);
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [15:0] mrg_md_s11;
  reg  [ 4:0] mrg_kd_s11;
  reg         mrg_test_s11;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_md_s11   <= mrg_d_shift[15:0];
      mrg_kd_s11   <= mrg_kd_s10;
      mrg_test_s11 <= mrg_test_s10;
    end
  end

  // GHOST TEST, SQUARED DIFFERENCE
  // The square is taken on the 16-bit mantissa, not on the 28-bit difference. The
  // truncation is far below the resolution of the threshold.
  // The low product bits fall below the 16-bit mantissa.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] mrg_sq_s12;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ 4:0] mrg_kd_s12;
  reg        mrg_test_s12;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_sq_s12   <= mrg_md_s11 * mrg_md_s11;
      mrg_kd_s12   <= mrg_kd_s11;
      mrg_test_s12 <= mrg_test_s11;
    end
  end

  // Exponent plus 46 of the squared difference: 2 kd + t.
  reg [15:0] mrg_ml_s13;
  reg [ 6:0] mrg_el_s13;
  reg        mrg_test_s13;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_ml_s13   <= mrg_sq_s12[31] ? mrg_sq_s12[31:16] : mrg_sq_s12[30:15];
      mrg_el_s13   <= {1'b0, mrg_kd_s12, 1'b0} + (mrg_sq_s12[31] ? 7'd16 : 7'd15);
      mrg_test_s13 <= mrg_test_s12;
    end
  end

  // GHOST TEST, VARIANCE SUM ALIGNMENT
  wire mrg_own_big = (mrg_ev_s7 >= mrg_evref_s7);
  reg [15:0] mrg_mb_s8;
  reg [15:0] mrg_mo_s8;
  reg [5:0] mrg_de_s8;
  reg [5:0] mrg_eb_s8;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_mb_s8   <= mrg_own_big ? mrg_mv_s7 : mrg_mvref_s7;
      mrg_mo_s8   <= mrg_own_big ? mrg_mvref_s7 : mrg_mv_s7;
      mrg_de_s8   <= mrg_own_big ? mrg_ev_s7 - mrg_evref_s7 : mrg_evref_s7 - mrg_ev_s7;
      mrg_eb_s8   <= mrg_own_big ? mrg_ev_s7 : mrg_evref_s7;
    end
  end

  reg [15:0] mrg_mb_s9;
  reg [15:0] mrg_mo_s9;
  reg [ 5:0] mrg_eb_s9;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_mb_s9   <= mrg_mb_s8;
      mrg_mo_s9   <= (mrg_de_s8 >= 6'd16) ? 16'd0 : mrg_mo_s8 >> mrg_de_s8[3:0];
      mrg_eb_s9   <= mrg_eb_s8;
    end
  end

  // GHOST TEST, VARIANCE SUM
  reg [16:0] mrg_vs_s10;
  reg [ 5:0] mrg_eb_s10;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_vs_s10   <= {1'b0, mrg_mb_s9} + {1'b0, mrg_mo_s9};
      mrg_eb_s10   <= mrg_eb_s9;
    end
  end

  reg [15:0] mrg_msum_s11;
  reg [ 5:0] mrg_es_s11;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_msum_s11 <= mrg_vs_s10[16] ? mrg_vs_s10[16:1] : mrg_vs_s10[15:0];
      mrg_es_s11   <= mrg_eb_s10 + {5'd0, mrg_vs_s10[16]};
    end
  end

  // GHOST TEST, THRESHOLD
  // The low product bits fall below the 16-bit mantissa.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] mrg_tp_s12;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ 6:0] mrg_er_s12;
  reg        mrg_k2z_s12;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_tp_s12   <= mrg_msum_s11 * mrg_mk_c11;
      mrg_er_s12   <= {1'b0, mrg_es_s11} + {3'd0, mrg_kk_c11} + 7'd8;
      mrg_k2z_s12  <= mrg_k2z_c11;
    end
  end

  // Exponent plus 46 of the threshold: es + 15 + kk + t + 8.
  reg [15:0] mrg_mt_s13;
  reg [ 6:0] mrg_er_s13;
  reg        mrg_k2z_s13;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_mt_s13   <= mrg_tp_s12[31] ? mrg_tp_s12[31:16] : mrg_tp_s12[30:15];
      mrg_er_s13   <= mrg_er_s12 + (mrg_tp_s12[31] ? 7'd16 : 7'd15);
      mrg_k2z_s13  <= mrg_k2z_s12;
    end
  end

  // GHOST TEST, COMPARE
  reg mrg_over_s14;
  reg mrg_test_s14;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_over_s14 <= mrg_k2z_s13 || (mrg_el_s13 > mrg_er_s13) ||
          ((mrg_el_s13 == mrg_er_s13) && (mrg_ml_s13 > mrg_mt_s13));
      mrg_test_s14 <= mrg_test_s13;
    end
  end

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_gh_s15 <= mrg_test_s14 && mrg_over_s14;
    end
  end

endmodule
