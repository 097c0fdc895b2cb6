// ant_tnr for proofs: the blend weight of every beat stays within its frame's TNR_CAP.
module ant_tnr_cap_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] cap0,
    input logic [7:0] cap1,
    input logic       me_out_valid,
    input logic [4:0] me_out_flags,
    input logic       m_axis_tready,
    input logic       ref_wr_ready,
    input logic       ref_mc_req_ready,
    input logic       ref_mc_rsp_valid,
    input logic       ref_mc_rsp_ok
);

  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"

  // The window, the tables and the table index are cut in the script, so the weight from the
  // table is free in every cycle and only the frame settings and the pipeline stay.
  logic [ANT_CFG_W-1:0] bank0;
  logic [ANT_CFG_W-1:0] bank1;
  logic [ ANT_SB_W-1:0] me_out_sb;

  always_comb begin
    bank0 = '0;
    bank1 = '0;
    bank0[ANT_CFG_CAP_LSB+:ANT_CFG_CAP_W] = cap0;
    bank1[ANT_CFG_CAP_LSB+:ANT_CFG_CAP_W] = cap1;
    bank0[ANT_CFG_TNR_EN_LSB] = 1'b1;
    bank1[ANT_CFG_TNR_EN_LSB] = 1'b1;
    bank0[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W] = 12'd4;
    bank1[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W] = 12'd4;
    me_out_sb = '0;
    me_out_sb[4:0] = me_out_flags;
  end

  logic tnr_pix_ready;

  ant_tnr dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_cfg_bank0    (bank0),
      .csr_cfg_bank1    (bank1),
      .csr_tbl_we       (1'b0),
      .csr_tbl_sel      (2'd0),
      .csr_tbl_bank     (1'b0),
      .csr_tbl_idx      ('0),
      .csr_tbl_data     (32'd0),
      .me_out_valid     (me_out_valid),
      .me_out_row0      ('0),
      .me_out_row2      ('0),
      .me_out_sb        (me_out_sb),
      .me_out_mev       ('0),
      .tnr_pix_ready    (tnr_pix_ready),
      .tnr_mc_req_valid (),
      .tnr_mc_req_line  (),
      .tnr_mc_req_beat  (),
      .tnr_mc_req_mvx   (),
      .tnr_mc_req_mvy   (),
      .ref_mc_req_ready (ref_mc_req_ready),
      .ref_mc_rsp_valid (ref_mc_rsp_valid),
      .ref_mc_rsp_data  ('0),
      .ref_mc_rsp_ok    (ref_mc_rsp_ok),
      .m_axis_tvalid    (),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (),
      .m_axis_tuser     (),
      .m_axis_tlast     (),
      .tnr_wr_valid     (),
      .tnr_wr_data      (),
      .tnr_wr_sb        (),
      .ref_wr_ready     (ref_wr_ready),
      .tnr_ev_frame_done()
  );

  // ENVIRONMENT
  // Reset is asserted in the first cycle. A beat leaves the window only for a parity whose frame
  // has started at the input, the premise of the two copies per parity.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  wire        in_fire = me_out_valid && tnr_pix_ready;
  wire        in_sof = in_fire && me_out_sb[ANT_SB_SOF];
  wire        in_par = me_out_sb[ANT_SB_PAR];
  wire        win_fire = dut.tnr_win_fire;
  wire        win_par = dut.tnr_cur_sb[ANT_SB_PAR];
  logic [1:0] started_q;
  logic [7:0] cap_q      [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 2'b00;
    else if (in_sof) started_q[in_par] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (in_sof) cap_q[in_par] <= in_par ? cap1 : cap0;
  end

  always_comb if (win_fire) assume (started_q[win_par]);

  // STAGE TRACKING
  // Beats are followed from the window by their parity. The cap of a beat is the one of the last
  // frame start of its parity when the beat reaches stage 7, where the weight is capped.
  localparam int CapStage = 7;
  localparam int WeightStage = 8;
  logic [WeightStage:1] beat_q;
  logic [WeightStage:1] par_q;
  logic [        7:0] beat_cap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else begin
      beat_q <= {beat_q[WeightStage-1:1], win_fire};
    end
  end

  always_ff @(posedge clk) begin
    par_q <= {par_q[WeightStage-1:1], win_par};
    beat_cap_q <= cap_q[par_q[CapStage]];
  end

  // PROPERTIES
  wire [31:0] weight = dut.tnr_alpha_s8;

  always_comb begin
    if (rst_n && !init_q) begin
      a_stage_valid : assert (beat_q == dut.tnr_valid_s[WeightStage:1]);
      if (beat_q[WeightStage]) begin
        a_weight_cap_0 : assert (weight[7:0] <= beat_cap_q);
        a_weight_cap_1 : assert (weight[15:8] <= beat_cap_q);
        a_weight_cap_2 : assert (weight[23:16] <= beat_cap_q);
        a_weight_cap_3 : assert (weight[31:24] <= beat_cap_q);
      end
    end
  end

`ifdef TNR_CAP_COVER
  always_comb begin
    if (rst_n && !init_q) begin
      c_weight_at_cap : cover (beat_q[WeightStage] && weight[7:0] == beat_cap_q && beat_cap_q != 8'd0
          && beat_cap_q != 8'hFF);
      c_parity_1 : cover (beat_q[WeightStage] && par_q[WeightStage] && cap_q[0] != cap_q[1]);
    end
  end
`endif

endmodule
