// Temporal denoiser: motion-compensated recursive blend with a spatial fallback.
module ant_tnr (
    clk,
    rst_n,
    csr_cfg_bank0,
    csr_cfg_bank1,
    csr_tbl_we,
    csr_tbl_sel,
    csr_tbl_bank,
    csr_tbl_idx,
    csr_tbl_data,
    me_out_valid,
    me_out_row0,
    me_out_row2,
    me_out_sb,
    me_out_mev,
    tnr_pix_ready,
    tnr_mc_req_valid,
    tnr_mc_req_line,
    tnr_mc_req_beat,
    tnr_mc_req_mvx,
    tnr_mc_req_mvy,
    ref_mc_req_ready,
    ref_mc_rsp_valid,
    ref_mc_rsp_data,
    ref_mc_rsp_ok,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    tnr_wr_valid,
    tnr_wr_data,
    tnr_wr_sb,
    ref_wr_ready,
    tnr_ev_frame_done
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PixW = ANT_MPIX_W;
  localparam integer BeatW = ANT_MDATA_W;
  localparam integer SigmaW = ANT_SIGMA_ENTRIES * TNR_ISG_W;
  localparam integer AlphaW = ANT_ALPHA_ENTRIES * TNR_ALPHA_W;
  localparam integer BeatEntryW = 2 * BeatW + ANT_SB_W + 1 + ANT_BEAT_W + 2;
  localparam integer ReqEntryW = ANT_Y_W + ANT_BEAT_W + 2 * ANT_MV_W;
  localparam integer RspEntryW = BeatW + 1;
  localparam integer Stages = TNR_PIPE_STAGES;

  input wire clk;
  input wire rst_n;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank0;
  input wire [ANT_CFG_W-1:0] csr_cfg_bank1;
  input wire csr_tbl_we;
  input wire [1:0] csr_tbl_sel;
  input wire csr_tbl_bank;
  input wire [ANT_TBL_IDX_W-1:0] csr_tbl_idx;
  input wire [31:0] csr_tbl_data;
  input wire me_out_valid;
  input wire [BeatW-1:0] me_out_row0;
  input wire [BeatW-1:0] me_out_row2;
  input wire [ANT_SB_W-1:0] me_out_sb;
  input wire [ANT_MEV_W-1:0] me_out_mev;
  output wire tnr_pix_ready;
  output wire tnr_mc_req_valid;
  output wire [ANT_Y_W-1:0] tnr_mc_req_line;
  output wire [ANT_BEAT_W-1:0] tnr_mc_req_beat;
  output wire [ANT_MV_W-1:0] tnr_mc_req_mvx;
  output wire [ANT_MV_W-1:0] tnr_mc_req_mvy;
  input wire ref_mc_req_ready;
  input wire ref_mc_rsp_valid;
  input wire [BeatW-1:0] ref_mc_rsp_data;
  input wire ref_mc_rsp_ok;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [BeatW-1:0] m_axis_tdata;
  output wire [ANT_M_TUSER_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;
  output wire tnr_wr_valid;
  output wire [BeatW-1:0] tnr_wr_data;
  output wire [ANT_SB_W-1:0] tnr_wr_sb;
  input wire ref_wr_ready;
  output wire tnr_ev_frame_done;

  // OUT OF RESET
  // Input ready stays low until the first edge after reset, because the FIFOs report
  // room while they are held in reset.
  reg tnr_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_live_q <= 1'b0;
    end else begin
      tnr_live_q <= 1'b1;
    end
  end

  // FRAME-LEVEL VALUES PER PARITY
  // Two copies, one per frame parity, since the tail of one frame is still in the
  // pipeline when the next frame's first beat is taken.
  wire tnr_in_fire;
  wire tnr_in_par;
  wire [ANT_CFG_W-1:0] tnr_in_bank;
  wire [TNR_FC_W-1:0] tnr_fc_in;

  reg [TNR_FC_W-1:0] tnr_fc0_q;
  reg [TNR_FC_W-1:0] tnr_fc1_q;

  assign tnr_in_par = me_out_sb[ANT_SB_PAR];
  assign tnr_in_bank = tnr_in_par ? csr_cfg_bank1 : csr_cfg_bank0;
  assign tnr_fc_in = {
    tnr_in_bank[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W],
    tnr_in_bank[ANT_CFG_EDGE_LSB+:ANT_CFG_EDGE_W],
    tnr_in_bank[ANT_CFG_SPWD_LSB+:ANT_CFG_SPW_W],
    tnr_in_bank[ANT_CFG_SPWE_LSB+:ANT_CFG_SPW_W],
    tnr_in_bank[ANT_CFG_SPWC_LSB+:ANT_CFG_SPW_W],
    tnr_in_bank[ANT_CFG_OCC_LSB+:ANT_CFG_OCC_W],
    tnr_in_bank[ANT_CFG_CAP_LSB+:ANT_CFG_CAP_W],
    tnr_in_bank[ANT_CFG_ABANK_LSB],
    tnr_in_bank[ANT_CFG_SBANK_LSB],
    tnr_in_bank[ANT_CFG_TNR_EN_LSB]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_fc0_q <= {TNR_FC_W{1'b0}};
      tnr_fc1_q <= {TNR_FC_W{1'b0}};
    end else if (tnr_in_fire && me_out_sb[ANT_SB_SOF]) begin
      if (tnr_in_par) begin
        tnr_fc1_q <= tnr_fc_in;
      end else begin
        tnr_fc0_q <= tnr_fc_in;
      end
    end
  end

  // INPUT BEAT
  wire tnr_bf_in_ready;
  wire tnr_req_in_ready;
  wire tnr_in_use_ref;
  wire [ANT_Y_W-1:0] tnr_in_line;
  wire [ANT_BEAT_W-1:0] tnr_in_beat;
  wire [ANT_CFG_HEIGHT_W-1:0] tnr_in_height;
  wire [ANT_Y_W:0] tnr_in_line_next2;
  wire tnr_in_top_sel;
  wire tnr_in_bot_sel;

  reg [ANT_BEAT_W-1:0] tnr_in_beat_q;

  assign tnr_pix_ready = tnr_live_q && tnr_bf_in_ready && tnr_req_in_ready;
  assign tnr_in_fire = me_out_valid && tnr_pix_ready;
  assign tnr_in_use_ref = me_out_mev[ANT_MEV_USE_REF];
  assign tnr_in_line = me_out_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W];
  assign tnr_in_beat = me_out_sb[ANT_SB_SOL] ? {ANT_BEAT_W{1'b0}} : tnr_in_beat_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_in_beat_q <= {ANT_BEAT_W{1'b0}};
    end else if (tnr_in_fire) begin
      tnr_in_beat_q <= tnr_in_beat;
    end
  end

  // ROW SOURCES AFTER REFLECTION
  // Lines 0 and 1 take line y+2 for their upper row, and lines H-2 and H-1 take line y-2
  // from the history for their lower row, so the centre line never stands in for a tap.
  assign tnr_in_height = me_out_sb[ANT_SB_SOF] ? tnr_fc_in[TNR_FC_H_LSB+:ANT_CFG_HEIGHT_W]
      : tnr_in_par ? tnr_fc1_q[TNR_FC_H_LSB+:ANT_CFG_HEIGHT_W]
      : tnr_fc0_q[TNR_FC_H_LSB+:ANT_CFG_HEIGHT_W];
  assign tnr_in_line_next2 = {1'b0, tnr_in_line} + {{(ANT_Y_W - 1) {1'b0}}, 2'd2};
  assign tnr_in_top_sel = (tnr_in_line < {{(ANT_Y_W - 2) {1'b0}}, 2'd2}) ? TNR_ROW_NEXT
      : TNR_ROW_HIST;
  assign tnr_in_bot_sel = (tnr_in_line_next2 < {1'b0, tnr_in_height}) ? TNR_ROW_NEXT : TNR_ROW_HIST;

  // BEAT QUEUE
  // Holds beats while their reference pixels are fetched, so requests run ahead of the
  // window by up to the credit count.
  wire tnr_bf_valid;
  wire tnr_bf_ready;
  wire [BeatEntryW-1:0] tnr_bf_in;
  wire [BeatEntryW-1:0] tnr_bf_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only.
  wire [TNR_BEAT_CNT_W-1:0] tnr_bf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tnr_bf_in = {
    tnr_in_top_sel, tnr_in_bot_sel, tnr_in_beat, tnr_in_use_ref, me_out_sb, me_out_row2, me_out_row0
  };

  ant_fifo #(
      .WIDTH  (BeatEntryW),
      .DEPTH  (TNR_BEAT_DEPTH),
      .COUNT_W(TNR_BEAT_CNT_W)
  ) u_beat_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (tnr_in_fire),
      .fifo_in_ready (tnr_bf_in_ready),
      .fifo_in_data  (tnr_bf_in),
      .fifo_out_valid(tnr_bf_valid),
      .fifo_out_ready(tnr_bf_ready),
      .fifo_out_data (tnr_bf_out),
      .fifo_count    (tnr_bf_count)
  );

  // MOTION-COMPENSATED REQUESTS AND RESPONSES
  wire tnr_rsp_valid;
  wire tnr_rsp_pop;
  wire [ReqEntryW-1:0] tnr_req_in;
  wire [RspEntryW-1:0] tnr_rsp_out;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only.
  wire [TNR_REQ_CNT_W-1:0] tnr_req_count;
  wire tnr_rsp_in_ready;
  wire [TNR_MC_CNT_W-1:0] tnr_rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tnr_req_in = {
    me_out_mev[ANT_MEV_MVY_LSB+:ANT_MV_W],
    me_out_mev[ANT_MEV_MVX_LSB+:ANT_MV_W],
    tnr_in_beat,
    tnr_in_line
  };

  ant_tnr_mc u_mc (
      .clk             (clk),
      .rst_n           (rst_n),
      .tnr_req_push    (tnr_in_fire && tnr_in_use_ref),
      .tnr_req_in_ready(tnr_req_in_ready),
      .tnr_req_in      (tnr_req_in),
      .tnr_mc_req_valid(tnr_mc_req_valid),
      .tnr_mc_req_line (tnr_mc_req_line),
      .tnr_mc_req_beat (tnr_mc_req_beat),
      .tnr_mc_req_mvx  (tnr_mc_req_mvx),
      .tnr_mc_req_mvy  (tnr_mc_req_mvy),
      .ref_mc_req_ready(ref_mc_req_ready),
      .ref_mc_rsp_valid(ref_mc_rsp_valid),
      .ref_mc_rsp_data (ref_mc_rsp_data),
      .ref_mc_rsp_ok   (ref_mc_rsp_ok),
      .tnr_rsp_valid   (tnr_rsp_valid),
      .tnr_rsp_pop     (tnr_rsp_pop),
      .tnr_rsp_out     (tnr_rsp_out),
      .tnr_req_count   (tnr_req_count),
      .tnr_rsp_in_ready(tnr_rsp_in_ready),
      .tnr_rsp_count   (tnr_rsp_count)
  );

  // WINDOW
  wire tnr_win_fire;
  wire tnr_cur_valid;
  wire tnr_next_valid;
  wire [ANT_SB_W-1:0] tnr_cur_sb;
  wire tnr_cur_use_ref;
  wire [ANT_LANES*TNR_SIDX_W-1:0] tnr_cur_sidx;
  wire [BeatW-1:0] tnr_tap_c;
  wire [BeatW-1:0] tnr_tap_n;
  wire [BeatW-1:0] tnr_tap_s;
  wire [BeatW-1:0] tnr_tap_w;
  wire [BeatW-1:0] tnr_tap_e;
  wire [BeatW-1:0] tnr_tap_nw;
  wire [BeatW-1:0] tnr_tap_ne;
  wire [BeatW-1:0] tnr_tap_sw;
  wire [BeatW-1:0] tnr_tap_se;

  ant_tnr_window u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .tnr_bf_valid   (tnr_bf_valid),
      .tnr_bf_ready   (tnr_bf_ready),
      .tnr_bf_row0    (tnr_bf_out[0+:BeatW]),
      .tnr_bf_row2    (tnr_bf_out[BeatW+:BeatW]),
      .tnr_bf_sb      (tnr_bf_out[2*BeatW+:ANT_SB_W]),
      .tnr_bf_use_ref (tnr_bf_out[2*BeatW+ANT_SB_W]),
      .tnr_bf_beat    (tnr_bf_out[2*BeatW+ANT_SB_W+1+:ANT_BEAT_W]),
      .tnr_bf_bot_sel (tnr_bf_out[2*BeatW+ANT_SB_W+1+ANT_BEAT_W]),
      .tnr_bf_top_sel (tnr_bf_out[2*BeatW+ANT_SB_W+2+ANT_BEAT_W]),
      .tnr_win_fire   (tnr_win_fire),
      .tnr_cur_valid  (tnr_cur_valid),
      .tnr_next_valid (tnr_next_valid),
      .tnr_cur_sb     (tnr_cur_sb),
      .tnr_cur_use_ref(tnr_cur_use_ref),
      .tnr_cur_sidx   (tnr_cur_sidx),
      .tnr_tap_c      (tnr_tap_c),
      .tnr_tap_n      (tnr_tap_n),
      .tnr_tap_s      (tnr_tap_s),
      .tnr_tap_w      (tnr_tap_w),
      .tnr_tap_e      (tnr_tap_e),
      .tnr_tap_nw     (tnr_tap_nw),
      .tnr_tap_ne     (tnr_tap_ne),
      .tnr_tap_sw     (tnr_tap_sw),
      .tnr_tap_se     (tnr_tap_se)
  );

  // FIRE
  // A beat enters the pixel pipeline once its right neighbour is in the window (or it
  // ends the line), its reference response is here, and a slot of the output queue is
  // reserved for it. The pipeline itself never stalls.
  wire tnr_out_credit;
  wire tnr_retire;

  reg [TNR_OUT_CNT_W-1:0] tnr_out_cnt_q;

  assign tnr_out_credit = (tnr_out_cnt_q != TNR_OUT_DEPTH[TNR_OUT_CNT_W-1:0]);
  assign tnr_win_fire = tnr_cur_valid && (tnr_cur_sb[ANT_SB_EOL] || tnr_next_valid)
      && (!tnr_cur_use_ref || tnr_rsp_valid) && tnr_out_credit;
  assign tnr_rsp_pop = tnr_win_fire && tnr_cur_use_ref;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_out_cnt_q <= {TNR_OUT_CNT_W{1'b0}};
    end else if (tnr_win_fire && !tnr_retire) begin
      tnr_out_cnt_q <= tnr_out_cnt_q + 1'b1;
    end else if (tnr_retire && !tnr_win_fire) begin
      tnr_out_cnt_q <= tnr_out_cnt_q - 1'b1;
    end
  end

  // PIPELINE CONTROL
  reg [Stages:1] tnr_valid_s;
  reg [ANT_SB_W-1:0] tnr_sb_s[1:Stages];
  reg [Stages:1] tnr_restart_s;

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_valid_s <= {Stages{1'b0}};
    end else begin
      tnr_valid_s <= {tnr_valid_s[Stages-1:1], tnr_win_fire};
    end
  end

  always @(posedge clk) begin
    tnr_sb_s[1] <= tnr_cur_sb;
    tnr_restart_s[1] <= !tnr_cur_use_ref;
    for (stage = 2; stage <= Stages; stage = stage + 1) begin
      tnr_sb_s[stage] <= tnr_sb_s[stage-1];
      tnr_restart_s[stage] <= tnr_restart_s[stage-1];
    end
  end

  // FRAME VALUES BY STAGE
  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage reads only the fields it needs from its frame's bundle.
  wire [TNR_FC_W-1:0] tnr_fc_cur;
  wire [TNR_FC_W-1:0] tnr_fc_s5;
  wire [TNR_FC_W-1:0] tnr_fc_s6;
  wire [TNR_FC_W-1:0] tnr_fc_s7;
  wire [TNR_FC_W-1:0] tnr_fc_s19;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tnr_sbank_cur;
  wire [ANT_CFG_EDGE_W-1:0] tnr_edge_s5;
  wire [ANT_CFG_OCC_W-1:0] tnr_occ_s5;
  wire tnr_abank_s6;
  wire [ANT_CFG_SPW_W-1:0] tnr_wc_s6;
  wire [ANT_CFG_SPW_W-1:0] tnr_we_s6;
  wire [ANT_CFG_SPW_W-1:0] tnr_wd_s6;
  wire [ANT_CFG_CAP_W-1:0] tnr_cap_s7;
  wire tnr_en_s19;

  assign tnr_fc_cur = tnr_cur_sb[ANT_SB_PAR] ? tnr_fc1_q : tnr_fc0_q;
  assign tnr_fc_s5 = tnr_sb_s[5][ANT_SB_PAR] ? tnr_fc1_q : tnr_fc0_q;
  assign tnr_fc_s6 = tnr_sb_s[6][ANT_SB_PAR] ? tnr_fc1_q : tnr_fc0_q;
  assign tnr_fc_s7 = tnr_sb_s[7][ANT_SB_PAR] ? tnr_fc1_q : tnr_fc0_q;
  assign tnr_fc_s19 = tnr_sb_s[19][ANT_SB_PAR] ? tnr_fc1_q : tnr_fc0_q;
  assign tnr_sbank_cur = tnr_fc_cur[TNR_FC_SBANK];
  assign tnr_edge_s5 = tnr_fc_s5[TNR_FC_EDGE_LSB+:ANT_CFG_EDGE_W];
  assign tnr_occ_s5 = tnr_fc_s5[TNR_FC_OCC_LSB+:ANT_CFG_OCC_W];
  assign tnr_abank_s6 = tnr_fc_s6[TNR_FC_ABANK];
  assign tnr_wc_s6 = tnr_fc_s6[TNR_FC_WC_LSB+:ANT_CFG_SPW_W];
  assign tnr_we_s6 = tnr_fc_s6[TNR_FC_WE_LSB+:ANT_CFG_SPW_W];
  assign tnr_wd_s6 = tnr_fc_s6[TNR_FC_WD_LSB+:ANT_CFG_SPW_W];
  assign tnr_cap_s7 = tnr_fc_s7[TNR_FC_CAP_LSB+:ANT_CFG_CAP_W];
  assign tnr_en_s19 = tnr_fc_s19[TNR_FC_TNR_EN];

  // TABLES
  wire [SigmaW-1:0] tnr_sigma_bank0;
  wire [SigmaW-1:0] tnr_sigma_bank1;
  wire [AlphaW-1:0] tnr_alpha_bank0;
  wire [AlphaW-1:0] tnr_alpha_bank1;
  wire [SigmaW-1:0] tnr_sigma_cur;
  wire [AlphaW-1:0] tnr_alpha_s6;

  ant_tnr_tables u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_tbl_we     (csr_tbl_we),
      .csr_tbl_sel    (csr_tbl_sel),
      .csr_tbl_bank   (csr_tbl_bank),
      .csr_tbl_idx    (csr_tbl_idx),
      .csr_tbl_data   (csr_tbl_data),
      .tnr_sigma_bank0(tnr_sigma_bank0),
      .tnr_sigma_bank1(tnr_sigma_bank1),
      .tnr_alpha_bank0(tnr_alpha_bank0),
      .tnr_alpha_bank1(tnr_alpha_bank1)
  );

  assign tnr_sigma_cur = tnr_sbank_cur ? tnr_sigma_bank1 : tnr_sigma_bank0;
  assign tnr_alpha_s6  = tnr_abank_s6 ? tnr_alpha_bank1 : tnr_alpha_bank0;

  // PIXEL LANES
  wire [BeatW-1:0] tnr_pix_s20;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only.
  wire [ANT_LANES*TNR_ALPHA_W-1:0] tnr_alpha_s8;
  wire [ANT_LANES-1:0] tnr_spatial_s8;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  generate
    for (lane = 0; lane < ANT_LANES; lane = lane + 1) begin : g_lane
      wire [TNR_SIDX_W-1:0] tnr_sidx_lane;

      assign tnr_sidx_lane = tnr_cur_sidx[lane*TNR_SIDX_W+:TNR_SIDX_W];

      ant_tnr_lane u_lane (
          .clk               (clk),
          .tnr_win_c         (tnr_tap_c[lane*PixW+:PixW]),
          .tnr_win_n         (tnr_tap_n[lane*PixW+:PixW]),
          .tnr_win_s         (tnr_tap_s[lane*PixW+:PixW]),
          .tnr_win_w         (tnr_tap_w[lane*PixW+:PixW]),
          .tnr_win_e         (tnr_tap_e[lane*PixW+:PixW]),
          .tnr_win_nw        (tnr_tap_nw[lane*PixW+:PixW]),
          .tnr_win_ne        (tnr_tap_ne[lane*PixW+:PixW]),
          .tnr_win_sw        (tnr_tap_sw[lane*PixW+:PixW]),
          .tnr_win_se        (tnr_tap_se[lane*PixW+:PixW]),
          .tnr_mc_ref        (tnr_rsp_out[lane*PixW+:PixW]),
          .tnr_mc_ok         (tnr_cur_use_ref && tnr_rsp_out[BeatW]),
          .tnr_isg           (tnr_sigma_cur[tnr_sidx_lane*TNR_ISG_W+:TNR_ISG_W]),
          .tnr_edge_s5       (tnr_edge_s5),
          .tnr_occ_s5        (tnr_occ_s5),
          .tnr_alpha_tab_s6  (tnr_alpha_s6),
          .tnr_wc_s6         (tnr_wc_s6),
          .tnr_we_s6         (tnr_we_s6),
          .tnr_wd_s6         (tnr_wd_s6),
          .tnr_cap_s7        (tnr_cap_s7),
          .tnr_en_s19        (tnr_en_s19),
          .tnr_alpha_s8_out  (tnr_alpha_s8[lane*TNR_ALPHA_W+:TNR_ALPHA_W]),
          .tnr_spatial_s8_out(tnr_spatial_s8[lane]),
          .tnr_pix_s20       (tnr_pix_s20[lane*PixW+:PixW])
      );
    end
  endgenerate

  // OUTPUT QUEUE AND FORK
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only.
  wire tnr_out_in_ready;
  wire [TNR_OUT_CNT_W-1:0] tnr_out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ant_tnr_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .tnr_out_push     (tnr_valid_s[Stages]),
      .tnr_out_in       ({tnr_restart_s[Stages], tnr_sb_s[Stages], tnr_pix_s20}),
      .tnr_out_in_ready (tnr_out_in_ready),
      .tnr_out_count    (tnr_out_count),
      .tnr_retire       (tnr_retire),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tuser     (m_axis_tuser),
      .m_axis_tlast     (m_axis_tlast),
      .tnr_wr_valid     (tnr_wr_valid),
      .tnr_wr_data      (tnr_wr_data),
      .tnr_wr_sb        (tnr_wr_sb),
      .ref_wr_ready     (ref_wr_ready),
      .tnr_ev_frame_done(tnr_ev_frame_done)
  );

endmodule
