// One merge pixel: exposure front ends, ghost reference, weight alignment, mean and clip floor.
module ant_mrg_lane (
    input  wire        clk,
    input  wire        mrg_en,
    input  wire [35:0] mrg_x,
    input  wire [ 2:0] mrg_unt_s1,
    input  wire [ 1:0] mrg_n_c1,
    input  wire        mrg_gen_c1,
    // constants for the stage written next, per exposure, selected by that beat's parity
    input  wire [35:0] mrg_bl_c0,
    input  wire [35:0] mrg_sat_c0,
    input  wire [35:0] mrg_knee_c0,
    input  wire [35:0] mrg_q_c0,
    input  wire [47:0] mrg_a_c1,
    input  wire [47:0] mrg_rs_c1,
    input  wire [47:0] mrg_b_c2,
    input  wire [11:0] mrg_ks_c2,
    input  wire [47:0] mrg_fl_c2,
    input  wire [47:0] mrg_mr_c5,
    input  wire [14:0] mrg_kr2_c6,
    input  wire [ 2:0] mrg_r2z_c6,
    input  wire [47:0] mrg_r_c7,
    input  wire [15:0] mrg_mk_c11,
    input  wire [ 3:0] mrg_kk_c11,
    input  wire        mrg_k2z_c11,
    input  wire [31:0] mrg_r_c27,  // exposures 1 and 2
    input  wire [ 1:0] mrg_f_c32,
    input  wire [59:0] mrg_cf_c34,
    output reg  [19:0] mrg_out_s35
);

  // The shared include files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_mrg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // EXPOSURE FRONT ENDS
  wire [ 2:0] mrg_satf_s1;
  wire [ 2:0] mrg_excl_s1;
  wire [ 2:0] mrg_test_s1;
  wire [83:0] mrg_y_s8;
  wire [47:0] mrg_mv_s7;
  wire [17:0] mrg_ev_s7;
  reg  [27:0] mrg_yref_s8;
  reg  [15:0] mrg_mvref_s7;
  reg  [ 5:0] mrg_evref_s7;
  wire [35:0] mrg_p_s15;
  wire [47:0] mrg_wn_s15;
  wire [20:0] mrg_ew_s15;
  wire [ 2:0] mrg_wz_s15;
  wire [ 2:0] mrg_gh_s15;

  genvar e;
  generate
    for (e = 0; e < ANT_EXP_N; e = e + 1) begin : g_expo
      ant_mrg_expo #(
          .UNIT_RATIO((e == 0) ? 1 : 0)
      ) u_expo (
          .clk         (clk),
          .mrg_en      (mrg_en),
          .mrg_x       (mrg_x[12*e+:12]),
          .mrg_bl_c0   (mrg_bl_c0[12*e+:12]),
          .mrg_sat_c0  (mrg_sat_c0[12*e+:12]),
          .mrg_knee_c0 (mrg_knee_c0[12*e+:12]),
          .mrg_q_c0    (mrg_q_c0[12*e+:12]),
          .mrg_a_c1    (mrg_a_c1[16*e+:16]),
          .mrg_rs_c1   (mrg_rs_c1[16*e+:16]),
          .mrg_b_c2    (mrg_b_c2[16*e+:16]),
          .mrg_ks_c2   (mrg_ks_c2[4*e+:4]),
          .mrg_fl_c2   (mrg_fl_c2[16*e+:16]),
          .mrg_mr_c5   (mrg_mr_c5[16*e+:16]),
          .mrg_kr2_c6  (mrg_kr2_c6[5*e+:5]),
          .mrg_r2z_c6  (mrg_r2z_c6[e]),
          .mrg_r_c7    (mrg_r_c7[16*e+:16]),
          .mrg_mk_c11  (mrg_mk_c11),
          .mrg_kk_c11  (mrg_kk_c11),
          .mrg_k2z_c11 (mrg_k2z_c11),
          .mrg_excl_s1 (mrg_excl_s1[e]),
          .mrg_test_s1 (mrg_test_s1[e]),
          .mrg_yref_s8 (mrg_yref_s8),
          .mrg_mvref_s7(mrg_mvref_s7),
          .mrg_evref_s7(mrg_evref_s7),
          .mrg_satf_s1 (mrg_satf_s1[e]),
          .mrg_y_s8    (mrg_y_s8[28*e+:28]),
          .mrg_mv_s7   (mrg_mv_s7[16*e+:16]),
          .mrg_ev_s7   (mrg_ev_s7[6*e+:6]),
          .mrg_p_s15   (mrg_p_s15[12*e+:12]),
          .mrg_wn_s15  (mrg_wn_s15[16*e+:16]),
          .mrg_ew_s15  (mrg_ew_s15[7*e+:7]),
          .mrg_wz_s15  (mrg_wz_s15[e]),
          .mrg_gh_s15  (mrg_gh_s15[e])
      );
    end
  endgenerate

  // UNTRUSTED AND DISABLED EXPOSURES
  wire [2:0] mrg_enabled = (mrg_n_c1 == 2'd3) ? 3'b111 : (mrg_n_c1 == 2'd2) ? 3'b011 : 3'b001;
  wire [2:0] mrg_shortest = (mrg_n_c1 == 2'd3) ? 3'b100 : (mrg_n_c1 == 2'd2) ? 3'b010 : 3'b001;
  wire [2:0] mrg_good = mrg_enabled & ~mrg_unt_s1 & ~mrg_satf_s1;

  assign mrg_excl_s1[0] = !mrg_enabled[0] || (mrg_unt_s1[0] && (mrg_good[1] || mrg_good[2]));
  assign mrg_excl_s1[1] = !mrg_enabled[1] || (mrg_unt_s1[1] && (mrg_good[0] || mrg_good[2]));
  assign mrg_excl_s1[2] = !mrg_enabled[2] || (mrg_unt_s1[2] && (mrg_good[0] || mrg_good[1]));

  // GHOST REFERENCE
  // The longest intact unsaturated exposure, else the longest unsaturated one, else the shortest.
  // An untrusted reference turns the test off, so concealed data never remove intact data.
  wire [2:0] mrg_unsat = mrg_enabled & ~mrg_satf_s1;
  wire [2:0] mrg_pick = (mrg_good != 3'd0) ? mrg_good : (mrg_unsat != 3'd0) ? mrg_unsat :
      mrg_shortest;
  wire [2:0] mrg_ref_s1 = mrg_pick & {!mrg_pick[1] && !mrg_pick[0], !mrg_pick[0], 1'b1};
  wire mrg_ref_unt = ((mrg_ref_s1 & mrg_unt_s1) != 3'd0);

  assign mrg_test_s1 = (mrg_gen_c1 && !mrg_ref_unt) ? mrg_enabled & ~mrg_unt_s1 & ~mrg_ref_s1 :
      3'd0;

  reg [2:0] mrg_ref_d[2:8];
  integer r;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_ref_d[2] <= mrg_ref_s1;
      for (r = 3; r <= 8; r = r + 1) begin
        mrg_ref_d[r] <= mrg_ref_d[r-1];
      end
    end
  end

  always @(*) begin
    case (mrg_ref_d[8])
      3'b010:  mrg_yref_s8 = mrg_y_s8[55:28];
      3'b100:  mrg_yref_s8 = mrg_y_s8[83:56];
      default: mrg_yref_s8 = mrg_y_s8[27:0];
    endcase
    case (mrg_ref_d[7])
      3'b010: begin
        mrg_mvref_s7 = mrg_mv_s7[31:16];
        mrg_evref_s7 = mrg_ev_s7[11:6];
      end
      3'b100: begin
        mrg_mvref_s7 = mrg_mv_s7[47:32];
        mrg_evref_s7 = mrg_ev_s7[17:12];
      end
      default: begin
        mrg_mvref_s7 = mrg_mv_s7[15:0];
        mrg_evref_s7 = mrg_ev_s7[5:0];
      end
    endcase
  end

  // CLIP FLAGS
  wire [2:0] mrg_clip_s1 = mrg_enabled & ~mrg_shortest & mrg_satf_s1 & ~mrg_excl_s1;
  reg [2:0] mrg_clip_d[2:34];
  integer k;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_clip_d[2] <= mrg_clip_s1;
      for (k = 3; k <= 15; k = k + 1) begin
        mrg_clip_d[k] <= mrg_clip_d[k-1];
      end
      mrg_clip_d[16] <= mrg_clip_d[15] & ~mrg_gh_s15;
      for (k = 17; k <= 34; k = k + 1) begin
        mrg_clip_d[k] <= mrg_clip_d[k-1];
      end
    end
  end

  // LARGEST WEIGHT EXPONENT AND NORMALIZED VALUES
  // A disagreeing exposure drops out before the alignment, so the reference sets the scale.
  wire [ 2:0] mrg_drop = mrg_wz_s15 | mrg_gh_s15;
  wire [ 6:0] mrg_ew0 = mrg_drop[0] ? 7'd0 : mrg_ew_s15[6:0];
  wire [ 6:0] mrg_ew1 = mrg_drop[1] ? 7'd0 : mrg_ew_s15[13:7];
  wire [ 6:0] mrg_ew2 = mrg_drop[2] ? 7'd0 : mrg_ew_s15[20:14];
  wire [ 6:0] mrg_ew01 = (mrg_ew1 > mrg_ew0) ? mrg_ew1 : mrg_ew0;
  reg  [ 6:0] mrg_emax_s16;
  reg  [47:0] mrg_wn_s16;
  reg  [20:0] mrg_ew_s16;
  reg  [ 2:0] mrg_wz_s16;
  reg  [35:0] mrg_p_s16;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_emax_s16 <= (mrg_ew2 > mrg_ew01) ? mrg_ew2 : mrg_ew01;
      mrg_wn_s16   <= mrg_wn_s15;
      mrg_ew_s16   <= mrg_ew_s15;
      mrg_wz_s16   <= mrg_drop;
      mrg_p_s16    <= mrg_p_s15;
    end
  end

  // ALIGNED WEIGHTS
  reg [41:0] mrg_wa;
  reg [ 6:0] mrg_dist;
  // Aligned weights keep 14 bits by definition.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [15:0] mrg_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  integer    m;

  always @(*) begin
    mrg_wa = 42'd0;
    for (m = 0; m < ANT_EXP_N; m = m + 1) begin
      mrg_dist    = mrg_emax_s16 - mrg_ew_s16[7*m+:7];
      mrg_shifted = mrg_wn_s16[16*m+:16] >> (mrg_dist[3:0] + 4'd2);
      if (!mrg_wz_s16[m] && (mrg_dist <= 7'd13)) begin
        mrg_wa[14*m+:14] = mrg_shifted[13:0];
      end
    end
  end

  reg [41:0] mrg_wa_s17;
  reg [35:0] mrg_p_s17;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_wa_s17 <= mrg_wa;
      mrg_p_s17  <= mrg_p_s16;
    end
  end

  // WEIGHT SUM AND LARGEST WEIGHT
  wire [13:0] mrg_wa0 = mrg_wa_s17[13:0];
  wire [13:0] mrg_wa1 = mrg_wa_s17[27:14];
  wire [13:0] mrg_wa2 = mrg_wa_s17[41:28];
  wire mrg_big1 = (mrg_wa1 > mrg_wa0);
  wire [13:0] mrg_wa01 = mrg_big1 ? mrg_wa1 : mrg_wa0;
  reg [15:0] mrg_w_s18;
  reg [1:0] mrg_big_s18;
  reg [41:0] mrg_wa_s18;
  reg [35:0] mrg_p_s18;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_w_s18   <= {2'd0, mrg_wa0} + {2'd0, mrg_wa1} + {2'd0, mrg_wa2};
      mrg_big_s18 <= (mrg_wa2 > mrg_wa01) ? 2'd2 : {1'b0, mrg_big1};
      mrg_wa_s18  <= mrg_wa_s17;
      mrg_p_s18   <= mrg_p_s17;
    end
  end

  // WEIGHT SUM LEADING ONE
  reg [3:0] mrg_kws;
  integer b;

  always @(*) begin
    mrg_kws = 4'd0;
    for (b = 0; b < 16; b = b + 1) begin
      if (mrg_w_s18[b]) begin
        mrg_kws = b[3:0];
      end
    end
  end

  reg [15:0] mrg_w_s19;
  reg [ 3:0] mrg_kw_s19;
  reg [ 1:0] mrg_big_s19;
  reg [41:0] mrg_wa_s19;
  reg [35:0] mrg_p_s19;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_w_s19   <= mrg_w_s18;
      mrg_kw_s19  <= mrg_kws;
      mrg_big_s19 <= mrg_big_s18;
      mrg_wa_s19  <= mrg_wa_s18;
      mrg_p_s19   <= mrg_p_s18;
    end
  end

  // WEIGHT SUM MANTISSA
  reg [15:0] mrg_mw_s20;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_mw_s20 <= mrg_w_s19 << (4'd15 - mrg_kw_s19);
    end
  end

  // WAIT FOR THE RECIPROCAL
  wire [15:0] mrg_rw_s25;

  ant_mrg_recip u_recip (
      .clk     (clk),
      .recip_en(mrg_en),
      .recip_m (mrg_mw_s20),
      .recip_r (mrg_rw_s25)
  );

  // W lies in 2^13 to 3 * 2^14, so its leading one is bit 13, 14 or 15 and the low two bits
  // of the position name it.
  reg [ 1:0] mrg_kw_d [20:25];
  reg [ 1:0] mrg_big_d[20:25];
  reg [41:0] mrg_wa_d [20:25];
  reg [35:0] mrg_p_d  [20:25];
  integer    d;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_kw_d[20]  <= mrg_kw_s19[1:0];
      mrg_big_d[20] <= mrg_big_s19;
      mrg_wa_d[20]  <= mrg_wa_s19;
      mrg_p_d[20]   <= mrg_p_s19;
      for (d = 21; d <= 25; d = d + 1) begin
        mrg_kw_d[d]  <= mrg_kw_d[d-1];
        mrg_big_d[d] <= mrg_big_d[d-1];
        mrg_wa_d[d]  <= mrg_wa_d[d-1];
        mrg_p_d[d]   <= mrg_p_d[d-1];
      end
    end
  end

  // SHARE PRODUCTS
  // The share shift is at least 14, so only product bits 14 and up are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [89:0] mrg_pr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [47:0] mrg_pr_s26;
  reg  [ 1:0] mrg_kw_s26;
  reg  [ 1:0] mrg_big_s26;
  reg  [35:0] mrg_p_s26;
  integer     n;

  always @(*) begin
    for (n = 0; n < ANT_EXP_N; n = n + 1) begin
      mrg_pr[30*n+:30] = mrg_wa_d[25][14*n+:14] * mrg_rw_s25;
    end
  end

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_pr_s26  <= {mrg_pr[89:74], mrg_pr[59:44], mrg_pr[29:14]};
      mrg_kw_s26  <= mrg_kw_d[25];
      mrg_big_s26 <= mrg_big_d[25];
      mrg_p_s26   <= mrg_p_d[25];
    end
  end

  // SHARES
  wire [ 1:0] mrg_share_shift = mrg_kw_s26 - 2'd1;
  wire [15:0] mrg_pr0_shift = mrg_pr_s26[15:0] >> mrg_share_shift;
  wire [15:0] mrg_pr1_shift = mrg_pr_s26[31:16] >> mrg_share_shift;
  wire [15:0] mrg_pr2_shift = mrg_pr_s26[47:32] >> mrg_share_shift;
  reg  [47:0] mrg_sh_s27;
  reg  [ 1:0] mrg_big_s27;
  reg  [35:0] mrg_p_s27;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_sh_s27  <= {mrg_pr2_shift, mrg_pr1_shift, mrg_pr0_shift};
      mrg_big_s27 <= mrg_big_s26;
      mrg_p_s27   <= mrg_p_s26;
    end
  end

  // The largest share takes the remainder, so the shares add up to exactly 1.0.
  wire [15:0] mrg_rest0 = 16'h8000 - mrg_sh_s27[31:16] - mrg_sh_s27[47:32];
  wire [15:0] mrg_rest1 = 16'h8000 - mrg_sh_s27[15:0] - mrg_sh_s27[47:32];
  wire [15:0] mrg_rest2 = 16'h8000 - mrg_sh_s27[15:0] - mrg_sh_s27[31:16];
  reg  [47:0] mrg_sh_s28;
  reg  [83:0] mrg_y_s28;
  wire [27:0] mrg_y0 = {8'd0, mrg_p_s27[11:0], 8'd0};
  wire [27:0] mrg_y1 = mrg_p_s27[23:12] * mrg_r_c27[15:0];
  wire [27:0] mrg_y2 = mrg_p_s27[35:24] * mrg_r_c27[31:16];

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_sh_s28[15:0]  <= (mrg_big_s27 == 2'd0) ? mrg_rest0 : mrg_sh_s27[15:0];
      mrg_sh_s28[31:16] <= (mrg_big_s27 == 2'd1) ? mrg_rest1 : mrg_sh_s27[31:16];
      mrg_sh_s28[47:32] <= (mrg_big_s27 == 2'd2) ? mrg_rest2 : mrg_sh_s27[47:32];
      mrg_y_s28         <= {mrg_y2, mrg_y1, mrg_y0};
    end
  end

  // MEAN PARTIAL PRODUCTS
  reg [89:0] mrg_ph_s29;
  reg [89:0] mrg_pl_s29;
  integer    t;

  always @(posedge clk) begin
    if (mrg_en) begin
      for (t = 0; t < ANT_EXP_N; t = t + 1) begin
        mrg_ph_s29[30*t+:30] <= mrg_sh_s28[16*t+:16] * mrg_y_s28[28*t+14+:14];
        mrg_pl_s29[30*t+:30] <= mrg_sh_s28[16*t+:16] * mrg_y_s28[28*t+:14];
      end
    end
  end

  // MEAN SUMS
  reg [30:0] mrg_ah01_s30;
  reg [30:0] mrg_al01_s30;
  reg [29:0] mrg_ph2_s30;
  reg [29:0] mrg_pl2_s30;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_ah01_s30 <= {1'b0, mrg_ph_s29[29:0]} + {1'b0, mrg_ph_s29[59:30]};
      mrg_al01_s30 <= {1'b0, mrg_pl_s29[29:0]} + {1'b0, mrg_pl_s29[59:30]};
      mrg_ph2_s30  <= mrg_ph_s29[89:60];
      mrg_pl2_s30  <= mrg_pl_s29[89:60];
    end
  end

  reg [31:0] mrg_ah_s31;
  // Bits below 14 cannot reach the rounded output.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] mrg_al_s31;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_ah_s31 <= {1'b0, mrg_ah01_s30} + {2'd0, mrg_ph2_s30};
      mrg_al_s31 <= {1'b0, mrg_al01_s30} + {2'd0, mrg_pl2_s30};
    end
  end

  // MEAN ABOVE BIT 14
  reg [32:0] mrg_mean_s32;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_mean_s32 <= {1'b0, mrg_ah_s31} + {15'd0, mrg_al_s31[31:14]};
    end
  end

  // ROUNDING
  reg [33:0] mrg_rnd_s33;
  reg [ 1:0] mrg_f_s33;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_rnd_s33 <= {1'b0, mrg_mean_s32} + (34'd1 << (4'd8 - {2'd0, mrg_f_c32}));
      mrg_f_s33   <= mrg_f_c32;
    end
  end

  // SHIFT AND SATURATE
  wire [33:0] mrg_scaled = mrg_rnd_s33 >> (4'd9 - {2'd0, mrg_f_s33});
  reg  [19:0] mrg_out_s34;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_out_s34 <= (mrg_scaled > {14'd0, ANT_MRG_OUT_MAX}) ? ANT_MRG_OUT_MAX : mrg_scaled[19:0];
    end
  end

  // CLIP FLOOR
  wire [19:0] mrg_floor0 = mrg_clip_d[34][0] ? mrg_cf_c34[19:0] : 20'd0;
  wire [19:0] mrg_floor1 = mrg_clip_d[34][1] ? mrg_cf_c34[39:20] : 20'd0;
  wire [19:0] mrg_floor2 = mrg_clip_d[34][2] ? mrg_cf_c34[59:40] : 20'd0;
  wire [19:0] mrg_floor01 = (mrg_floor1 > mrg_floor0) ? mrg_floor1 : mrg_floor0;
  wire [19:0] mrg_floor = (mrg_floor2 > mrg_floor01) ? mrg_floor2 : mrg_floor01;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_out_s35 <= (mrg_floor > mrg_out_s34) ? mrg_floor : mrg_out_s34;
    end
  end

endmodule
