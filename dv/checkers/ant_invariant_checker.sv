// Invariants of the reference and the blend, also proved in formal/ref and formal/tnr.
module ant_invariant_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          fill_ev_err,
    input logic          fill_ev_wdog,
    input logic          wr_ev_err,
    input logic          wr_ev_wdog,
    input logic          wr_ev_deadline,
    input logic          wr_done,
    input logic          ctx_par_q,
    input logic          ctx_use_q,
    input logic [  11:0] ctx_width_q,
    input logic [  11:0] ctx_height_q,
    input logic          fill_start,
    input logic [   1:0] ref_buf_valid,
    input logic          tnr_wr_valid,
    input logic          ref_wr_ready,
    input logic          tnr_wr_sof,
    input logic          m_axi_awvalid,
    input logic          m_axi_awready,
    input logic          m_axi_arvalid,
    input logic          m_axi_arready,
    input logic [   7:0] cap_bank0,
    input logic [   7:0] cap_bank1,
    input logic          me_out_valid,
    input logic          tnr_pix_ready,
    input logic          me_out_sof,
    input logic          me_out_par,
    input logic          tnr_win_fire,
    input logic          tnr_cur_par,
    input logic [   7:0] tnr_valid_s,
    input logic [  31:0] tnr_alpha_s8
);

  // BUFFERS NOT YET REWRITTEN
  // A read error or watchdog taints both buffers, and a write error, write watchdog or deadline
  // taints the buffer being written. Write events count only from a frame's SOF to its end, because
  // the B of a burst accepted after a write give-up can still raise EV_WR_ERR once its frame has
  // ended. A buffer is rewritten by a frame that takes its SOF after the taint, has all its write
  // bursts accepted (one per 16 words of a line) and ends with no event of either kind.
  wire       ev_rd = fill_ev_err || fill_ev_wdog;
  wire       ev_wr = wr_ev_err || wr_ev_wdog || wr_ev_deadline;
  wire       wr_par = ctx_par_q;
  wire       rd_buf = !ctx_par_q;
  logic      fr_active_q;
  wire [1:0] ev_hit = {2{ev_rd}} | ({1'b0, ev_wr && fr_active_q} << wr_par);
  wire       sof_take = tnr_wr_valid && ref_wr_ready && tnr_wr_sof;
  wire       aw_hs = m_axi_awvalid && m_axi_awready;
  logic [1:0] taint_q;
  logic       fr_clean_q;
  logic [15:0] fr_bursts_q;
  wire  [ 3:0] line_bursts = ctx_width_q[11:8] + {3'd0, |ctx_width_q[7:4]};
  wire  [15:0] frame_bursts = ctx_height_q * line_bursts;
  wire        rewritten = wr_done && fr_clean_q && !ev_hit[wr_par] && fr_bursts_q == frame_bursts;
  wire [1:0]  taint_now = taint_q | ev_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taint_q     <= 2'b00;
      fr_active_q <= 1'b0;
      fr_clean_q  <= 1'b0;
      fr_bursts_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (rewritten && wr_par == 1'(b)) taint_q[b] <= 1'b0;
        else if (ev_hit[b]) taint_q[b] <= 1'b1;
      end
      if (sof_take) fr_active_q <= 1'b1;
      else if (wr_done) fr_active_q <= 1'b0;
      if (sof_take) begin
        fr_clean_q  <= 1'b1;
        fr_bursts_q <= '0;
      end else begin
        if (ev_hit[wr_par]) fr_clean_q <= 1'b0;
        if (aw_hs) fr_bursts_q <= fr_bursts_q + 16'd1;
      end
    end
  end

  logic ar_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_held_q <= 1'b0;
    else ar_held_q <= m_axi_arvalid && !m_axi_arready;
  end

  ap_no_read_tainted :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !ar_held_q |-> !taint_now[rd_buf]);
  ap_no_use_tainted :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_start && ctx_use_q |-> !taint_now[rd_buf]);
  ap_valid_clean :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_buf_valid & taint_q) == 2'b00);

  // BLEND WEIGHT CAP
  // The cap of a beat is TNR_CAP of the last frame start of its parity at the input, taken when
  // the beat reaches stage 7, where the weight is capped.
  localparam int CapStage = 7;
  localparam int WeightStage = 8;
  logic [7:0] cap_q[2];
  logic [WeightStage:1] beat_q;
  logic [WeightStage:1] par_q;
  logic [7:0] beat_cap_q;

  always_ff @(posedge clk) begin
    if (me_out_valid && tnr_pix_ready && me_out_sof) begin
      cap_q[me_out_par] <= me_out_par ? cap_bank1 : cap_bank0;
    end
    par_q      <= {par_q[WeightStage-1:1], tnr_cur_par};
    beat_cap_q <= cap_q[par_q[CapStage]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_q <= '0;
    else beat_q <= {beat_q[WeightStage-1:1], tnr_win_fire};
  end

  ap_weight_stage :
  assert property (@(posedge clk) disable iff (!rst_n) beat_q == tnr_valid_s);
  ap_weight_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_q[WeightStage] |-> tnr_alpha_s8[7:0] <= beat_cap_q && tnr_alpha_s8[15:8] <= beat_cap_q
      && tnr_alpha_s8[23:16] <= beat_cap_q && tnr_alpha_s8[31:24] <= beat_cap_q);

endmodule

bind ant_top ant_invariant_checker u_invariant_checker (
    .clk           (clk),
    .rst_n         (top_rst_n),
    .fill_ev_err   (u_ref.fill_ev_err),
    .fill_ev_wdog  (u_ref.fill_ev_wdog),
    .wr_ev_err     (u_ref.ref_wr_ev_err),
    .wr_ev_wdog    (u_ref.ref_wr_ev_wdog),
    .wr_ev_deadline(u_ref.ref_wr_ev_deadline),
    .wr_done       (u_ref.ref_wr_done),
    .ctx_par_q     (u_ref.ctx_par_q),
    .ctx_use_q     (u_ref.ctx_use_q),
    .ctx_width_q   (u_ref.ctx_width_q),
    .ctx_height_q  (u_ref.ctx_height_q),
    .fill_start    (u_ref.ref_fill_start_q),
    .ref_buf_valid (u_ref.ref_buf_valid),
    .tnr_wr_valid  (u_ref.tnr_wr_valid),
    .ref_wr_ready  (u_ref.ref_wr_ready),
    .tnr_wr_sof    (u_ref.tnr_wr_sb[ANT_SB_SOF]),
    .m_axi_awvalid (u_ref.m_axi_awvalid),
    .m_axi_awready (u_ref.m_axi_awready),
    .m_axi_arvalid (u_ref.m_axi_arvalid),
    .m_axi_arready (u_ref.m_axi_arready),
    .cap_bank0     (u_tnr.csr_cfg_bank0[ANT_CFG_CAP_LSB+:ANT_CFG_CAP_W]),
    .cap_bank1     (u_tnr.csr_cfg_bank1[ANT_CFG_CAP_LSB+:ANT_CFG_CAP_W]),
    .me_out_valid  (u_tnr.me_out_valid),
    .tnr_pix_ready (u_tnr.tnr_pix_ready),
    .me_out_sof    (u_tnr.me_out_sb[ANT_SB_SOF]),
    .me_out_par    (u_tnr.me_out_sb[ANT_SB_PAR]),
    .tnr_win_fire  (u_tnr.tnr_win_fire),
    .tnr_cur_par   (u_tnr.tnr_cur_sb[ANT_SB_PAR]),
    .tnr_valid_s   (u_tnr.tnr_valid_s[8:1]),
    .tnr_alpha_s8  (u_tnr.tnr_alpha_s8)
);
