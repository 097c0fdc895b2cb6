// HDR merge of three exposures into 20-bit linear pixels, four lanes per beat.
module ant_mrg (
    clk,
    rst_n,
    csr_cfg_bank0,
    csr_cfg_bank1,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_bank,
    csr_tbl_idx,
    csr_tbl_data,
    dpc_out_valid,
    dpc_out_data,
    dpc_out_sb,
    mrg_tri_ready,
    mrg_pix_valid,
    mrg_pix_data,
    mrg_pix_sb,
    me_pix_ready
);

  // The shared include files define more names than this module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_mrg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank1;
  input wire csr_tbl_we;
  input wire [1:0] csr_tbl_sel;
  input wire csr_tbl_bank;
  input wire [ANT_TBL_IDX_W-1:0] csr_tbl_idx;
  input wire [31:0] csr_tbl_data;
  input wire dpc_out_valid;
  input wire [ANT_TRIPLE_W-1:0] dpc_out_data;
  input wire [ANT_SB_W-1:0] dpc_out_sb;
  output wire mrg_tri_ready;
  output wire mrg_pix_valid;
  output wire [ANT_MDATA_W-1:0] mrg_pix_data;
  output wire [ANT_SB_W-1:0] mrg_pix_sb;
  input wire me_pix_ready;

  // HANDSHAKE
  reg                     mrg_live_q;
  reg  [ANT_MRG_STAGES:1] mrg_valid_q;
  wire                    mrg_en = !mrg_valid_q[ANT_MRG_STAGES] || me_pix_ready;
  wire                    mrg_setup_done;
  wire                    mrg_sof_valid = mrg_live_q && dpc_out_valid && dpc_out_sb[ANT_SB_SOF];
  wire                    mrg_take;

  assign mrg_tri_ready = mrg_live_q && mrg_en && !(mrg_sof_valid && !mrg_setup_done);
  assign mrg_take = dpc_out_valid && mrg_tri_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_live_q  <= 1'b0;
      mrg_valid_q <= {ANT_MRG_STAGES{1'b0}};
    end else begin
      mrg_live_q <= 1'b1;
      if (mrg_en) begin
        mrg_valid_q <= {mrg_valid_q[ANT_MRG_STAGES-1:1], mrg_take};
      end
    end
  end

  // SIDEBAND
  reg [ANT_SB_W-1:0] mrg_sb_q[1:ANT_MRG_STAGES];
  integer k;

  always @(posedge clk) begin
    if (mrg_en) begin
      mrg_sb_q[1] <= dpc_out_sb;
      for (k = 2; k <= ANT_MRG_STAGES; k = k + 1) begin
        mrg_sb_q[k] <= mrg_sb_q[k-1];
      end
    end
  end

  // FRAME CONSTANTS
  wire [1535:0] mrg_noise_tbl;
  wire [ANT_MRG_FC_W-1:0] mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc1;

  ant_mrg_noise u_noise (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_tbl_we   (csr_tbl_we),
      .csr_tbl_sel  (csr_tbl_sel),
      .csr_tbl_bank (csr_tbl_bank),
      .csr_tbl_idx  (csr_tbl_idx),
      .csr_tbl_data (csr_tbl_data),
      .mrg_noise_tbl(mrg_noise_tbl)
  );

  ant_mrg_setup u_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_cfg_bank0 (csr_cfg_bank0),
      .csr_cfg_bank1 (csr_cfg_bank1),
      .mrg_noise_tbl (mrg_noise_tbl),
      .mrg_sof_valid (mrg_sof_valid),
      .mrg_sof_par   (dpc_out_sb[ANT_SB_PAR]),
      .mrg_sof_take  (mrg_take && dpc_out_sb[ANT_SB_SOF]),
      .mrg_setup_done(mrg_setup_done),
      .mrg_fc0       (mrg_fc0),
      .mrg_fc1       (mrg_fc1)
  );

  // Each stage reads the copy of its own beat's parity, so two frames can share the pipeline.
  // Each stage reads only its own fields of the frame copy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c0 = dpc_out_sb[ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c1 = mrg_sb_q[1][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c2 = mrg_sb_q[2][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c5 = mrg_sb_q[5][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c6 = mrg_sb_q[6][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c7 = mrg_sb_q[7][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c11 = mrg_sb_q[11][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c15 = mrg_sb_q[15][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c27 = mrg_sb_q[27][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c32 = mrg_sb_q[32][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  wire [ANT_MRG_FC_W-1:0] mrg_fc_c34 = mrg_sb_q[34][ANT_SB_PAR] ? mrg_fc1 : mrg_fc0;
  /* verilator lint_on UNUSEDSIGNAL */

  // FIELDS PER EXPOSURE
  wire [35:0] mrg_bl_c0;
  wire [35:0] mrg_sat_c0;
  wire [35:0] mrg_knee_c0;
  wire [35:0] mrg_q_c0;
  wire [47:0] mrg_a_c1;
  wire [47:0] mrg_rs_c1;
  wire [47:0] mrg_b_c2;
  wire [11:0] mrg_ks_c2;
  wire [47:0] mrg_fl_c2;
  wire [47:0] mrg_mr_c5;
  wire [14:0] mrg_kr2_c6;
  wire [2:0] mrg_r2z_c6;
  wire [31:0] mrg_r_c27;  // exposures 1 and 2, R_0 is fixed at 1.0
  wire [47:0] mrg_r_c7;
  wire [59:0] mrg_cf_c34;

  genvar e;
  generate
    for (e = 0; e < ANT_EXP_N; e = e + 1) begin : g_field
      localparam integer B = ANT_MRG_FCE_W * e;
      assign mrg_bl_c0[12*e+:12]   = mrg_fc_c0[B+ANT_MRG_FC_BL_LSB+:12];
      assign mrg_sat_c0[12*e+:12]  = mrg_fc_c0[B+ANT_MRG_FC_SAT_LSB+:12];
      assign mrg_knee_c0[12*e+:12] = mrg_fc_c0[B+ANT_MRG_FC_KNEE_LSB+:12];
      assign mrg_q_c0[12*e+:12]    = mrg_fc_c0[B+ANT_MRG_FC_Q_LSB+:12];
      assign mrg_a_c1[16*e+:16]    = mrg_fc_c1[B+ANT_MRG_FC_A_LSB+:16];
      assign mrg_rs_c1[16*e+:16]   = mrg_fc_c1[B+ANT_MRG_FC_RS_LSB+:16];
      assign mrg_b_c2[16*e+:16]    = mrg_fc_c2[B+ANT_MRG_FC_B_LSB+:16];
      assign mrg_ks_c2[4*e+:4]     = mrg_fc_c2[B+ANT_MRG_FC_KS_LSB+:4];
      assign mrg_fl_c2[16*e+:16]   = mrg_fc_c2[B+ANT_MRG_FC_FL_LSB+:16];
      assign mrg_mr_c5[16*e+:16]   = mrg_fc_c5[B+ANT_MRG_FC_MR_LSB+:16];
      assign mrg_kr2_c6[5*e+:5]    = mrg_fc_c6[B+ANT_MRG_FC_KR2_LSB+:5];
      assign mrg_r2z_c6[e]         = mrg_fc_c6[B+ANT_MRG_FC_R2Z_LSB];
      assign mrg_r_c7[16*e+:16]    = mrg_fc_c7[B+ANT_MRG_FC_R_LSB+:16];
      assign mrg_cf_c34[20*e+:20]  = mrg_fc_c34[B+ANT_MRG_FC_CF_LSB+:20];
      if (e > 0) begin : g_ratio
        assign mrg_r_c27[16*e-16+:16] = mrg_fc_c27[B+ANT_MRG_FC_R_LSB+:16];
      end
    end
  endgenerate

  // LANES
  genvar l;
  generate
    for (l = 0; l < ANT_LANES; l = l + 1) begin : g_lane
      ant_mrg_lane u_lane (
          .clk(clk),
          .mrg_en(mrg_en),
          .mrg_x({
            dpc_out_data[2*ANT_IN_DATA_W+12*l+:12],
            dpc_out_data[ANT_IN_DATA_W+12*l+:12],
            dpc_out_data[12*l+:12]
          }),
          .mrg_unt_s1(mrg_sb_q[1][ANT_SB_UNT_LSB+:3]),
          .mrg_n_c1(mrg_fc_c1[ANT_MRG_FC_N_LSB+:2]),
          .mrg_gen_c1(mrg_fc_c1[ANT_MRG_FC_GEN_LSB]),
          .mrg_bl_c0(mrg_bl_c0),
          .mrg_sat_c0(mrg_sat_c0),
          .mrg_knee_c0(mrg_knee_c0),
          .mrg_q_c0(mrg_q_c0),
          .mrg_a_c1(mrg_a_c1),
          .mrg_rs_c1(mrg_rs_c1),
          .mrg_b_c2(mrg_b_c2),
          .mrg_ks_c2(mrg_ks_c2),
          .mrg_fl_c2(mrg_fl_c2),
          .mrg_mr_c5(mrg_mr_c5),
          .mrg_kr2_c6(mrg_kr2_c6),
          .mrg_r2z_c6(mrg_r2z_c6),
          .mrg_r_c7(mrg_r_c7),
          .mrg_mk_c11(mrg_fc_c11[ANT_MRG_FC_MK_LSB+:16]),
          .mrg_kk_c11(mrg_fc_c11[ANT_MRG_FC_KK_LSB+:4]),
          .mrg_k2z_c11(mrg_fc_c11[ANT_MRG_FC_K2Z_LSB]),
          .mrg_r_c27(mrg_r_c27),
          .mrg_f_c32(mrg_fc_c32[ANT_MRG_FC_F_LSB+:2]),
          .mrg_cf_c34(mrg_cf_c34),
          .mrg_out_s35(mrg_pix_data[ANT_MPIX_W*l+:ANT_MPIX_W])
      );
    end
  endgenerate

  // OUTPUT
  assign mrg_pix_valid = mrg_valid_q[ANT_MRG_STAGES];
  assign mrg_pix_sb    = mrg_sb_q[ANT_MRG_STAGES];

endmodule
