// Frame constants of the merge, derived at each frame start and kept per frame parity.
module ant_mrg_setup (
    clk,
    rst_n,
    csr_cfg_bank0,
    csr_cfg_bank1,
    mrg_noise_tbl,
    mrg_sof_valid,
    mrg_sof_par,
    mrg_sof_take,
    mrg_setup_done,
    mrg_fc0,
    mrg_fc1
);

  // The shared include files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_mrg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank1;
  input wire [1535:0] mrg_noise_tbl;
  input wire mrg_sof_valid;
  input wire mrg_sof_par;
  input wire mrg_sof_take;
  output wire mrg_setup_done;
  output wire [ANT_MRG_FC_W-1:0] mrg_fc0;
  output wire [ANT_MRG_FC_W-1:0] mrg_fc1;

  // SEQUENCE
  reg mrg_busy_q;
  reg mrg_done_q;
  reg mrg_par_q;
  reg [ANT_MRG_SETUP_CNT_W-1:0] mrg_cnt_q;

  wire mrg_start = mrg_sof_valid && !mrg_busy_q && !mrg_done_q;
  wire mrg_copy = mrg_busy_q && (mrg_cnt_q == ANT_MRG_SETUP_LAST[ANT_MRG_SETUP_CNT_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_busy_q <= 1'b0;
      mrg_done_q <= 1'b0;
      mrg_par_q  <= 1'b0;
      mrg_cnt_q  <= {ANT_MRG_SETUP_CNT_W{1'b0}};
    end else begin
      if (mrg_start) begin
        mrg_busy_q <= 1'b1;
        mrg_par_q  <= mrg_sof_par;
        mrg_cnt_q  <= {{(ANT_MRG_SETUP_CNT_W - 1) {1'b0}}, 1'b1};
      end else if (mrg_copy) begin
        mrg_busy_q <= 1'b0;
        mrg_done_q <= 1'b1;
        mrg_cnt_q  <= {ANT_MRG_SETUP_CNT_W{1'b0}};
      end else if (mrg_busy_q) begin
        mrg_cnt_q <= mrg_cnt_q + {{(ANT_MRG_SETUP_CNT_W - 1) {1'b0}}, 1'b1};
      end
      if (mrg_sof_take) begin
        mrg_done_q <= 1'b0;
      end
    end
  end

  assign mrg_setup_done = mrg_done_q;

  // FRAME VALUES
  wire [ANT_CFG_W-1:0] mrg_cfg = mrg_sof_par ? csr_cfg_bank1 : csr_cfg_bank0;
  wire [          1:0] mrg_cfg_expn = mrg_cfg[ANT_CFG_EXPN_LSB+:ANT_CFG_EXPN_W];
  wire [          1:0] mrg_cfg_frac = mrg_cfg[ANT_CFG_FRAC_LSB+:ANT_CFG_FRAC_W];
  reg  [          1:0] mrg_n_q;
  reg  [          1:0] mrg_f_q;
  reg                  mrg_nbank_q;
  reg  [         15:0] mrg_floor_q;
  reg  [         35:0] mrg_bl_q;
  reg  [         35:0] mrg_knee_q;
  reg  [         35:0] mrg_sat_q;
  reg  [         47:0] mrg_r_q;
  reg  [          8:0] mrg_gain_q;
  reg                  mrg_gen_q;
  reg  [         15:0] mrg_k2_q;

  always @(posedge clk) begin
    if (mrg_start) begin
      mrg_n_q <= (mrg_cfg_expn == 2'd0) ? 2'd1 : mrg_cfg_expn;
      mrg_f_q <= (mrg_cfg_frac == 2'd3) ? 2'd2 : mrg_cfg_frac;
      mrg_nbank_q <= mrg_cfg[ANT_CFG_NBANK_LSB];
      mrg_floor_q <= mrg_cfg[ANT_CFG_FLOOR_LSB+:ANT_CFG_FLOOR_W];
      mrg_bl_q <= {
        mrg_cfg[ANT_CFG_BLACK2_LSB+:12],
        mrg_cfg[ANT_CFG_BLACK1_LSB+:12],
        mrg_cfg[ANT_CFG_BLACK0_LSB+:12]
      };
      mrg_knee_q <= {
        mrg_cfg[ANT_CFG_KNEE2_LSB+:12],
        mrg_cfg[ANT_CFG_KNEE1_LSB+:12],
        mrg_cfg[ANT_CFG_KNEE0_LSB+:12]
      };
      mrg_sat_q <= {
        mrg_cfg[ANT_CFG_SAT2_LSB+:12], mrg_cfg[ANT_CFG_SAT1_LSB+:12], mrg_cfg[ANT_CFG_SAT0_LSB+:12]
      };
      mrg_r_q <= {mrg_cfg[ANT_CFG_RATIO2_LSB+:16], mrg_cfg[ANT_CFG_RATIO1_LSB+:16], 16'd256};
      mrg_gain_q <= {
        mrg_cfg[ANT_CFG_GAIN2_LSB+:3], mrg_cfg[ANT_CFG_GAIN1_LSB+:3], mrg_cfg[ANT_CFG_GAIN0_LSB+:3]
      };
      mrg_gen_q <= mrg_cfg[ANT_CFG_GHOST_EN_LSB];
      mrg_k2_q <= mrg_cfg[ANT_CFG_GHOST_K2_LSB+:ANT_CFG_GHOST_K2_W];
    end
  end

  // PER-EXPOSURE DERIVATION
  wire [15:0] mrg_floor_cut = (mrg_floor_q > ANT_MRG_ROLL_ONE) ? ANT_MRG_ROLL_ONE :
      (mrg_floor_q == 16'd0) ? 16'd1 : mrg_floor_q;
  wire [5:0] mrg_nbase = mrg_nbank_q ? 6'd24 : 6'd0;
  wire [47:0] mrg_a_all;
  wire [47:0] mrg_b_all;
  wire [47:0] mrg_fl_all;
  wire [14:0] mrg_kr2_all;
  wire [11:0] mrg_ks_all;
  // The shortest exposure needs no flat level, so its ratio terms stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] mrg_kr_all;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [59:0] mrg_cf_all;
  wire [47:0] mrg_mr_all;
  wire [2:0] mrg_r2z_all;
  wire [47:0] mrg_ms_all;
  // The shortest exposure needs no flat level and R_0 is never zero, so some ratio terms stay
  // unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] mrg_mrr_all;
  wire [2:0] mrg_rz_all;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar e;
  generate
    for (e = 0; e < ANT_EXP_N; e = e + 1) begin : g_exp
      wire [11:0] mrg_bl = mrg_bl_q[12*e+:12];
      wire [11:0] mrg_sat = mrg_sat_q[12*e+:12];
      wire [11:0] mrg_knee = mrg_knee_q[12*e+:12];
      wire [15:0] mrg_r = mrg_r_q[16*e+:16];
      localparam [5:0] MRG_NOISE_ROW = 8 * e;
      localparam [2:0] MRG_EXP_COUNT = e + 1;
      wire [ 5:0] mrg_nidx = mrg_nbase + MRG_NOISE_ROW + {3'd0, mrg_gain_q[3*e+:3]};
      wire [11:0] mrg_clip_code = (mrg_sat > mrg_bl) ? mrg_sat - mrg_bl : 12'd0;

      // first level: table, square, span, clip product
      reg  [31:0] mrg_noise_q;
      reg  [31:0] mrg_r2_q;
      reg  [11:0] mrg_span_q;
      reg  [27:0] mrg_cfp_q;
      reg  [15:0] mrg_fl_q;

      always @(posedge clk) begin
        mrg_noise_q <= mrg_noise_tbl[32*mrg_nidx+:32];
        mrg_r2_q    <= mrg_r * mrg_r;
        mrg_span_q  <= (mrg_sat > mrg_knee) ? mrg_sat - mrg_knee : 12'd0;
        mrg_cfp_q   <= mrg_clip_code * mrg_r;
        mrg_fl_q    <= ({1'b0, mrg_n_q} == MRG_EXP_COUNT) ? mrg_floor_cut : 16'd0;
      end

      // second level: leading ones, clip floor
      reg [4:0] mrg_kr2;
      reg [3:0] mrg_ks;
      reg [3:0] mrg_kr;
      integer b;

      always @(*) begin
        mrg_kr2 = 5'd0;
        mrg_ks  = 4'd0;
        mrg_kr  = 4'd0;
        for (b = 0; b < 32; b = b + 1) begin
          if (mrg_r2_q[b]) begin
            mrg_kr2 = b[4:0];
          end
        end
        for (b = 0; b < 12; b = b + 1) begin
          if (mrg_span_q[b]) begin
            mrg_ks = b[3:0];
          end
        end
        for (b = 0; b < 16; b = b + 1) begin
          if (mrg_r[b]) begin
            mrg_kr = b[3:0];
          end
        end
      end

      wire [27:0] mrg_cfs = mrg_cfp_q >> (4'd8 - {2'd0, mrg_f_q});
      reg  [ 4:0] mrg_kr2_q;
      reg  [ 3:0] mrg_ks_q;
      reg  [ 3:0] mrg_kr_q;
      reg  [19:0] mrg_cf_q;
      reg  [31:0] mrg_r2_d;
      reg  [11:0] mrg_span_d;

      always @(posedge clk) begin
        mrg_kr2_q  <= mrg_kr2;
        mrg_ks_q   <= mrg_ks;
        mrg_kr_q   <= mrg_kr;
        mrg_cf_q   <= (mrg_cfs > {8'd0, ANT_MRG_OUT_MAX}) ? ANT_MRG_OUT_MAX : mrg_cfs[19:0];
        mrg_r2_d   <= mrg_r2_q;
        mrg_span_d <= mrg_span_q;
      end

      // third level: mantissas
      // Only the mantissa bits of the normalizing shift are kept.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [47:0] mrg_r2_wide = {mrg_r2_d, 16'd0} >> ({1'b0, mrg_kr2_q} + 6'd1);
      wire [27:0] mrg_span_wide = {mrg_span_d, 16'd0} >> (mrg_ks_q + 4'd1);
      wire [31:0] mrg_r_wide = {mrg_r, 16'd0} >> ({1'b0, mrg_kr_q} + 5'd1);
      /* verilator lint_on UNUSEDSIGNAL */
      reg [15:0] mrg_mr_q;
      reg mrg_r2z_q;
      reg [15:0] mrg_ms_q;
      reg [15:0] mrg_mrr_q;
      reg mrg_rz_q;

      always @(posedge clk) begin
        mrg_mr_q  <= mrg_r2_wide[15:0];
        mrg_r2z_q <= (mrg_r2_d == 32'd0);
        mrg_ms_q  <= mrg_span_wide[15:0];
        mrg_mrr_q <= mrg_r_wide[15:0];
        mrg_rz_q  <= (mrg_r == 16'd0);
      end

      assign mrg_a_all[16*e+:16] = mrg_noise_q[15:0];
      assign mrg_b_all[16*e+:16] = mrg_noise_q[31:16];
      assign mrg_fl_all[16*e+:16] = mrg_fl_q;
      assign mrg_kr2_all[5*e+:5] = mrg_kr2_q;
      assign mrg_ks_all[4*e+:4] = mrg_ks_q;
      assign mrg_kr_all[4*e+:4] = mrg_kr_q;
      assign mrg_cf_all[20*e+:20] = mrg_cf_q;
      assign mrg_mr_all[16*e+:16] = mrg_mr_q;
      assign mrg_r2z_all[e] = mrg_r2z_q;
      assign mrg_ms_all[16*e+:16] = mrg_ms_q;
      assign mrg_mrr_all[16*e+:16] = mrg_mrr_q;
      assign mrg_rz_all[e] = mrg_rz_q;
    end
  endgenerate

  // SHARED RECIPROCAL
  // Operands go in at counts 4 to 8 and results come back five counts later.
  reg [15:0] mrg_recip_in;
  wire [15:0] mrg_recip_out;
  reg [15:0] mrg_rs_q[0:2];
  reg [15:0] mrg_rr_q[0:1];

  always @(*) begin
    case (mrg_cnt_q)
      5'd4: mrg_recip_in = mrg_ms_all[15:0];
      5'd5: mrg_recip_in = mrg_ms_all[31:16];
      5'd6: mrg_recip_in = mrg_ms_all[47:32];
      5'd7: mrg_recip_in = mrg_mrr_all[15:0];
      default: mrg_recip_in = mrg_mrr_all[31:16];
    endcase
  end

  ant_mrg_recip u_recip (
      .clk     (clk),
      .recip_en(1'b1),
      .recip_m (mrg_recip_in),
      .recip_r (mrg_recip_out)
  );

  always @(posedge clk) begin
    case (mrg_cnt_q)
      5'd9: mrg_rs_q[0] <= mrg_recip_out;
      5'd10: mrg_rs_q[1] <= mrg_recip_out;
      5'd11: mrg_rs_q[2] <= mrg_recip_out;
      5'd12: mrg_rr_q[0] <= mrg_recip_out;
      5'd13: mrg_rr_q[1] <= mrg_recip_out;
      default: ;
    endcase
  end

  // FLAT ROLL-OFF LEVELS
  // The level uses the ratio to the shortest enabled exposure plus 1/16 of it, because the
  // shortest exposure can take the released share and the variance also rises per code.
  wire [15:0] mrg_r_short = (mrg_n_q == 2'd3) ? mrg_r_q[47:32] : mrg_r_q[31:16];
  reg  [31:0] mrg_qp0_q;
  reg  [31:0] mrg_qp1_q;
  reg  [11:0] mrg_q0_q;
  reg  [11:0] mrg_q1_q;
  wire [31:0] mrg_qs0 = mrg_qp0_q >> (5'd16 + {1'b0, mrg_kr_all[3:0]});
  wire [31:0] mrg_qs1 = mrg_qp1_q >> (5'd16 + {1'b0, mrg_kr_all[7:4]});
  // R_0 is fixed at 1.0, so the shift of exposure 0 is 24 and its level stays below 275. It is
  // never clipped and only its low bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] mrg_ql0 = mrg_qs0 + {4'd0, mrg_qs0[31:4]} + 32'd4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] mrg_ql1 = mrg_qs1 + {4'd0, mrg_qs1[31:4]} + 32'd4;

  always @(posedge clk) begin
    mrg_qp0_q <= mrg_r_short * mrg_rr_q[0];
    mrg_qp1_q <= mrg_r_short * mrg_rr_q[1];
  end

  always @(posedge clk) begin
    if (mrg_n_q < 2'd2) begin
      mrg_q0_q <= 12'd0;
    end else begin
      mrg_q0_q <= mrg_ql0[11:0];
    end
    if (mrg_n_q < 2'd3) begin
      mrg_q1_q <= 12'd0;
    end else if (mrg_rz_all[1] || (mrg_ql1 > 32'd4095)) begin
      mrg_q1_q <= 12'd4095;
    end else begin
      mrg_q1_q <= mrg_ql1[11:0];
    end
  end

  wire [35:0] mrg_q_all = {12'd0, mrg_q1_q, mrg_q0_q};

  // GHOST THRESHOLD
  reg [3:0] mrg_kk;
  integer y;

  always @(*) begin
    mrg_kk = 4'd0;
    for (y = 0; y < 16; y = y + 1) begin
      if (mrg_k2_q[y]) begin
        mrg_kk = y[3:0];
      end
    end
  end

  reg [ 3:0] mrg_kk_q;
  reg [15:0] mrg_mk_q;

  always @(posedge clk) begin
    mrg_kk_q <= mrg_kk;
    mrg_mk_q <= mrg_k2_q << (4'd15 - mrg_kk_q);
  end

  // COPY PER PARITY
  reg [ANT_MRG_FC_W-1:0] mrg_fc_new;
  reg [ANT_MRG_FC_W-1:0] mrg_fc_q[0:1];

  integer x;

  always @(*) begin
    mrg_fc_new = {ANT_MRG_FC_W{1'b0}};
    for (x = 0; x < ANT_EXP_N; x = x + 1) begin
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_BL_LSB+:12]   = mrg_bl_q[12*x+:12];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_SAT_LSB+:12]  = mrg_sat_q[12*x+:12];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_KNEE_LSB+:12] = mrg_knee_q[12*x+:12];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_Q_LSB+:12]    = mrg_q_all[12*x+:12];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_R_LSB+:16]    = mrg_r_q[16*x+:16];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_A_LSB+:16]    = mrg_a_all[16*x+:16];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_B_LSB+:16]    = mrg_b_all[16*x+:16];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_RS_LSB+:16]   = mrg_rs_q[x];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_KS_LSB+:4]    = mrg_ks_all[4*x+:4];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_FL_LSB+:16]   = mrg_fl_all[16*x+:16];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_MR_LSB+:16]   = mrg_mr_all[16*x+:16];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_KR2_LSB+:5]   = mrg_kr2_all[5*x+:5];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_R2Z_LSB]      = mrg_r2z_all[x];
      mrg_fc_new[ANT_MRG_FCE_W*x+ANT_MRG_FC_CF_LSB+:20]   = mrg_cf_all[20*x+:20];
    end
    mrg_fc_new[ANT_MRG_FC_N_LSB+:2] = mrg_n_q;
    mrg_fc_new[ANT_MRG_FC_F_LSB+:2] = mrg_f_q;
    mrg_fc_new[ANT_MRG_FC_GEN_LSB] = mrg_gen_q;
    mrg_fc_new[ANT_MRG_FC_MK_LSB+:16] = mrg_mk_q;
    mrg_fc_new[ANT_MRG_FC_KK_LSB+:4] = mrg_kk_q;
    mrg_fc_new[ANT_MRG_FC_K2Z_LSB] = (mrg_k2_q == 16'd0);
  end

  always @(posedge clk) begin
    if (mrg_copy) begin
      mrg_fc_q[mrg_par_q] <= mrg_fc_new;
    end
  end

  assign mrg_fc0 = mrg_fc_q[0];
  assign mrg_fc1 = mrg_fc_q[1];

endmodule
