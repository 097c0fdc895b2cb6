// Bound assertions of the temporal denoiser.
module ant_tnr_checker (
    clk,
    rst_n,
    csr_cfg_bank0,
    csr_cfg_bank1,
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
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    tnr_wr_valid,
    tnr_wr_data,
    tnr_wr_sb,
    ref_wr_ready,
    tnr_ev_frame_done,
    tnr_alpha_s8,
    tnr_spatial_s8,
    tnr_valid_s8,
    tnr_par_s8,
    tnr_rsp_in_ready,
    tnr_rsp_count,
    tnr_bf_count,
    tnr_req_count,
    tnr_out_in_ready,
    tnr_out_push,
    tnr_out_count
);

  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [ANT_CFG_W-1:0] csr_cfg_bank0;
  input logic [ANT_CFG_W-1:0] csr_cfg_bank1;
  input logic me_out_valid;
  input logic [ANT_MDATA_W-1:0] me_out_row0;
  input logic [ANT_MDATA_W-1:0] me_out_row2;
  input logic [ANT_SB_W-1:0] me_out_sb;
  input logic [ANT_MEV_W-1:0] me_out_mev;
  input logic tnr_pix_ready;
  input logic tnr_mc_req_valid;
  input logic [ANT_Y_W-1:0] tnr_mc_req_line;
  input logic [ANT_BEAT_W-1:0] tnr_mc_req_beat;
  input logic [ANT_MV_W-1:0] tnr_mc_req_mvx;
  input logic [ANT_MV_W-1:0] tnr_mc_req_mvy;
  input logic ref_mc_req_ready;
  input logic ref_mc_rsp_valid;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [ANT_MDATA_W-1:0] m_axis_tdata;
  input logic [ANT_M_TUSER_W-1:0] m_axis_tuser;
  input logic m_axis_tlast;
  input logic tnr_wr_valid;
  input logic [ANT_MDATA_W-1:0] tnr_wr_data;
  input logic [ANT_SB_W-1:0] tnr_wr_sb;
  input logic ref_wr_ready;
  input logic tnr_ev_frame_done;
  input logic [ANT_LANES*TNR_ALPHA_W-1:0] tnr_alpha_s8;
  input logic [ANT_LANES-1:0] tnr_spatial_s8;
  input logic tnr_valid_s8;
  input logic tnr_par_s8;
  input logic tnr_rsp_in_ready;
  input logic [TNR_MC_CNT_W-1:0] tnr_rsp_count;
  input logic [TNR_BEAT_CNT_W-1:0] tnr_bf_count;
  input logic [TNR_REQ_CNT_W-1:0] tnr_req_count;
  input logic tnr_out_in_ready;
  input logic tnr_out_push;
  input logic [TNR_OUT_CNT_W-1:0] tnr_out_count;

  // FRAME VALUES, LATCHED AT THE INPUT SOF
  logic in_fire;
  logic [ANT_CFG_W-1:0] in_bank;
  logic [ANT_CFG_CAP_W-1:0] cap_q[2];
  logic [ANT_CFG_WIDTH_W-1:0] width_q[2];
  logic [ANT_CFG_HEIGHT_W-1:0] height_q[2];

  assign in_fire = me_out_valid && tnr_pix_ready;
  assign in_bank = me_out_sb[ANT_SB_PAR] ? csr_cfg_bank1 : csr_cfg_bank0;

  always_ff @(posedge clk) begin
    if (in_fire && me_out_sb[ANT_SB_SOF]) begin
      cap_q[me_out_sb[ANT_SB_PAR]] <= in_bank[ANT_CFG_CAP_LSB+:ANT_CFG_CAP_W];
      width_q[me_out_sb[ANT_SB_PAR]] <= in_bank[ANT_CFG_WIDTH_LSB+:ANT_CFG_WIDTH_W];
      height_q[me_out_sb[ANT_SB_PAR]] <= in_bank[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W];
    end
  end

  // RECURSION CAP
  // Checked on both paths, since the cap holds for every table content.
  for (genvar lane = 0; lane < ANT_LANES; lane++) begin : g_cap
    a_alpha_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        tnr_valid_s8 |-> tnr_alpha_s8[lane*TNR_ALPHA_W+:TNR_ALPHA_W] <= cap_q[tnr_par_s8]);
  end

  // HANDSHAKE STABILITY
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_out_valid && !tnr_pix_ready |=> me_out_valid
      && $stable(
      me_out_row0
  ) && $stable(
      me_out_row2
  ) && $stable(
      me_out_sb
  ) && $stable(
      me_out_mev
  ));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tnr_mc_req_valid && !ref_mc_req_ready |=> tnr_mc_req_valid
      && $stable(
      tnr_mc_req_line
  ) && $stable(
      tnr_mc_req_beat
  ) && $stable(
      tnr_mc_req_mvx
  ) && $stable(
      tnr_mc_req_mvy
  ));

  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid
      && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tnr_wr_valid && !ref_wr_ready |=> tnr_wr_valid && $stable(
      tnr_wr_data
  ) && $stable(
      tnr_wr_sb
  ));

  // The flops clear on the level of rst_n, but a simulation that starts with rst_n low
  // sees no falling edge, so the check begins at the second edge of a reset.
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n && reset_seen_q |-> !tnr_pix_ready && !tnr_mc_req_valid && !m_axis_tvalid
      && !tnr_wr_valid);

  // MOTION-COMPENSATED CREDITS
  logic req_fire;
  logic [4:0] outstanding_q;

  assign req_fire = tnr_mc_req_valid && ref_mc_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 5'(req_fire) - 5'(ref_mc_rsp_valid);
    end
  end

  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ref_mc_rsp_valid |-> outstanding_q != 0);

  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) ref_mc_rsp_valid |-> tnr_rsp_in_ready);

  a_outstanding_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q <= 5'(TNR_MC_MAX) && outstanding_q + 5'(tnr_rsp_count) <= 5'(TNR_MC_MAX));

  // QUEUES
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) tnr_out_push |-> tnr_out_in_ready);

  a_queue_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      tnr_bf_count <= 4'(TNR_BEAT_DEPTH) && tnr_req_count <= 4'(TNR_REQ_DEPTH)
      && tnr_rsp_count <= 4'(TNR_MC_MAX) && tnr_out_count <= 5'(TNR_OUT_DEPTH));

  // OUTPUT GEOMETRY
  logic axis_fire;
  logic wr_fire;
  logic in_frame_q;
  logic frame_par_q;
  logic [ANT_Y_W-1:0] line_q;
  logic [ANT_BEAT_W-1:0] beat_q;
  logic axis_sof;
  logic axis_eof;
  logic [ANT_CFG_WIDTH_W-1:0] axis_width;
  logic [ANT_CFG_HEIGHT_W-1:0] axis_height;
  logic [ANT_BEAT_W-1:0] last_beat;

  assign axis_fire = m_axis_tvalid && m_axis_tready;
  assign wr_fire = tnr_wr_valid && ref_wr_ready;
  assign axis_sof = m_axis_tuser[ANT_M_TUSER_SOF];
  assign axis_eof = tnr_wr_sb[ANT_SB_EOF];
  assign axis_width = width_q[axis_sof?tnr_wr_sb[ANT_SB_PAR] : frame_par_q];
  assign axis_height = height_q[axis_sof?tnr_wr_sb[ANT_SB_PAR] : frame_par_q];
  assign last_beat = ANT_BEAT_W'(axis_width >> 2) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      frame_par_q <= 1'b0;
      line_q <= '0;
      beat_q <= '0;
    end else if (axis_fire) begin
      if (axis_sof) begin
        frame_par_q <= tnr_wr_sb[ANT_SB_PAR];
      end
      in_frame_q <= !axis_eof;
      beat_q <= m_axis_tlast ? '0 : beat_q + 1'b1;
      line_q <= axis_eof ? '0 : m_axis_tlast ? line_q + 1'b1 : line_q;
    end
  end

  a_sof_once :
  assert property (@(posedge clk) disable iff (!rst_n) axis_fire |-> (axis_sof == !in_frame_q));

  a_sof_at_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis_fire && axis_sof |-> line_q == 0 && beat_q == 0);

  a_eol_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis_fire |-> (m_axis_tlast == (beat_q == last_beat)));

  a_eof_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis_fire |-> (axis_eof == (m_axis_tlast && line_q == axis_height - 1'b1)));

  a_frame_done :
  assert property (@(posedge clk) disable iff (!rst_n) tnr_ev_frame_done |-> $past(
      axis_fire && axis_eof
  ));

  a_frame_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) axis_fire && axis_eof |=> tnr_ev_frame_done);

  // FORK
  // Both sides see the same beat sequence, at most one beat apart.
  logic signed [2:0] fork_diff_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fork_diff_q <= '0;
    end else begin
      fork_diff_q <= fork_diff_q + 3'(axis_fire) - 3'(wr_fire);
    end
  end

  a_fork_close :
  assert property (@(posedge clk) disable iff (!rst_n) fork_diff_q >= -1 && fork_diff_q <= 1);

  a_fork_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && tnr_wr_valid |-> m_axis_tdata == tnr_wr_data
      && m_axis_tlast == tnr_wr_sb[ANT_SB_EOL]);

endmodule

bind ant_tnr ant_tnr_checker u_tnr_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .csr_cfg_bank0    (csr_cfg_bank0),
    .csr_cfg_bank1    (csr_cfg_bank1),
    .me_out_valid     (me_out_valid),
    .me_out_row0      (me_out_row0),
    .me_out_row2      (me_out_row2),
    .me_out_sb        (me_out_sb),
    .me_out_mev       (me_out_mev),
    .tnr_pix_ready    (tnr_pix_ready),
    .tnr_mc_req_valid (tnr_mc_req_valid),
    .tnr_mc_req_line  (tnr_mc_req_line),
    .tnr_mc_req_beat  (tnr_mc_req_beat),
    .tnr_mc_req_mvx   (tnr_mc_req_mvx),
    .tnr_mc_req_mvy   (tnr_mc_req_mvy),
    .ref_mc_req_ready (ref_mc_req_ready),
    .ref_mc_rsp_valid (ref_mc_rsp_valid),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tuser     (m_axis_tuser),
    .m_axis_tlast     (m_axis_tlast),
    .tnr_wr_valid     (tnr_wr_valid),
    .tnr_wr_data      (tnr_wr_data),
    .tnr_wr_sb        (tnr_wr_sb),
    .ref_wr_ready     (ref_wr_ready),
    .tnr_ev_frame_done(tnr_ev_frame_done),
    .tnr_alpha_s8     (tnr_alpha_s8),
    .tnr_spatial_s8   (tnr_spatial_s8),
    .tnr_valid_s8     (tnr_valid_s[8]),
    .tnr_par_s8       (tnr_sb_s[8][ANT_SB_PAR]),
    .tnr_rsp_in_ready (tnr_rsp_in_ready),
    .tnr_rsp_count    (tnr_rsp_count),
    .tnr_bf_count     (tnr_bf_count),
    .tnr_req_count    (tnr_req_count),
    .tnr_out_in_ready (tnr_out_in_ready),
    .tnr_out_push     (tnr_valid_s[TNR_PIPE_STAGES]),
    .tnr_out_count    (tnr_out_count)
);
