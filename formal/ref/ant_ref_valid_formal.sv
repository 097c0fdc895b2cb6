// Small ant_ref for proofs: no reference read or validation after an error until the buffer is rewritten.
module ant_ref_valid_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] cfg_wide,
    input logic [  1:0] cfg_tall,
    input logic [  1:0] cfg_page,
    input logic [  1:0] cfg_restart,
    input logic [  3:0] cfg_frac,
    input logic [  5:0] cfg_rd_wdog,
    input logic [  5:0] cfg_wr_wdog,
    input logic [  5:0] cfg_deadline,
    input logic         ing_fs_valid,
    input logic         ing_fs_parity,
    input logic         tnr_wr_valid,
    input logic         tnr_wr_fault,
    input logic         me_dec_ready,
    input logic         m_axi_awready,
    input logic         m_axi_wready,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_arready,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid
);

  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"

  // FRAME SETTINGS PER BANK
  // Width 16 or 32, one or two lines, one of two buffer pages, watchdogs and deadline up to 7.
  logic [ANT_CFG_W-1:0] bank[2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank[b] = '0;
      bank[b][ANT_CFG_WIDTH_LSB+:ANT_CFG_WIDTH_W] = cfg_wide[b] ? 12'd32 : 12'd16;
      bank[b][ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W] = cfg_tall[b] ? 12'd2 : 12'd1;
      bank[b][ANT_CFG_BASE_A_LSB+12+:20] = {19'd1, cfg_page[b]};
      bank[b][ANT_CFG_BASE_B_LSB+12+:20] = 20'd8;
      bank[b][ANT_CFG_PITCH_LSB+:ANT_CFG_PITCH_W] = 16'd512;
      bank[b][ANT_CFG_RESTART_LSB] = cfg_restart[b];
      bank[b][ANT_CFG_FRAC_LSB+:ANT_CFG_FRAC_W] = cfg_frac[2*b+:2];
      bank[b][ANT_CFG_RD_WDOG_LSB+:ANT_CFG_WDOG_W] = {13'd0, cfg_rd_wdog[3*b+:3]};
      bank[b][ANT_CFG_WR_WDOG_LSB+:ANT_CFG_WDOG_W] = {13'd0, cfg_wr_wdog[3*b+:3]};
      bank[b][ANT_CFG_DEADLINE_LSB+:ANT_CFG_DEADLINE_W] = {17'd0, cfg_deadline[3*b+:3]};
    end
  end

  // DESIGN
  logic [ANT_SB_W-1:0] tnr_wr_sb;
  logic                ref_wr_ready;
  logic                ref_dec_valid;
  logic                ref_dec_use_ref;
  logic [         3:0] m_axi_awid;
  logic [        31:0] m_axi_awaddr;
  logic [         7:0] m_axi_awlen;
  logic                m_axi_awvalid;
  logic                m_axi_wlast;
  logic                m_axi_wvalid;
  logic                m_axi_bready;
  logic [         3:0] m_axi_arid;
  logic [        31:0] m_axi_araddr;
  logic [         7:0] m_axi_arlen;
  logic                m_axi_arvalid;
  logic                m_axi_rready;
  logic [         1:0] ref_buf_valid;
  logic [         5:0] ref_ev;

  ant_ref dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cfg_bank0   (bank[0]),
      .csr_cfg_bank1   (bank[1]),
      .ing_fs_valid    (ing_fs_valid),
      .ing_fs_parity   (ing_fs_parity),
      .tnr_wr_valid    (tnr_wr_valid),
      .tnr_wr_data     ('0),
      .tnr_wr_sb       (tnr_wr_sb),
      .ref_wr_ready    (ref_wr_ready),
      .tnr_mc_req_valid(1'b0),
      .tnr_mc_req_line ('0),
      .tnr_mc_req_beat ('0),
      .tnr_mc_req_mvx  ('0),
      .tnr_mc_req_mvy  ('0),
      .ref_mc_req_ready(),
      .ref_mc_rsp_valid(),
      .ref_mc_rsp_data (),
      .ref_mc_rsp_ok   (),
      .ref_dec_valid   (ref_dec_valid),
      .ref_dec_use_ref (ref_dec_use_ref),
      .me_dec_ready    (me_dec_ready),
      .ref_fill_valid  (),
      .ref_fill_line   (),
      .ref_fill_word   (),
      .ref_fill_data   (),
      .me_rf_req_valid (1'b0),
      .me_rf_req_line0 ('0),
      .me_rf_req_line1 ('0),
      .me_rf_req_x     ('0),
      .ref_rf_req_ready(),
      .ref_rf_rsp_valid(),
      .ref_rf_rsp_data0(),
      .ref_rf_rsp_data1(),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (),
      .m_axi_awburst   (),
      .m_axi_awcache   (),
      .m_axi_awprot    (),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (),
      .m_axi_wstrb     (),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (4'd0),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (),
      .m_axi_arburst   (),
      .m_axi_arcache   (),
      .m_axi_arprot    (),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (4'd0),
      .m_axi_rdata     ('0),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .ref_buf_valid   (ref_buf_valid),
      .ref_ev          (ref_ev)
  );

  // RESET
  // Reset is asserted in the first cycle only.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // FRAME OPENS
  // Frames open with alternating parity, and a frame opens only once the one before has its
  // decision.
  logic open_par_q;
  logic undecided_q;
  wire  dec_take = ref_dec_valid && me_dec_ready;
  logic dec_prev_q;
  wire  dec_new = ref_dec_valid && !dec_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_par_q  <= 1'b0;
      undecided_q <= 1'b0;
      dec_prev_q  <= 1'b0;
    end else begin
      if (ing_fs_valid) open_par_q <= !open_par_q;
      undecided_q <= (undecided_q && !dec_new) || ing_fs_valid;
      dec_prev_q  <= ref_dec_valid && !me_dec_ready;
    end
  end

  always_comb begin
    if (ing_fs_valid) assume (ing_fs_parity == open_par_q && !undecided_q && !dec_new);
  end

  // DENOISER STREAM
  // Each taken decision releases one frame of W/4 beats a line and H lines, in the geometry the
  // frame was decided with. Valid holds until ready.
  logic [1:0] owed_q;
  logic       run_q;
  logic       line_q;
  wire        line_last = (dut.ctx_height_q == 12'd2) ? line_q : 1'b1;
  wire  [2:0] line_end_col = dut.ctx_width_q[5] ? 3'd7 : 3'd3;
  logic [2:0] col_q;
  wire        wr_take = tnr_wr_valid && ref_wr_ready;
  wire        at_eol = col_q == line_end_col;
  logic       held_q;

  always_comb begin
    tnr_wr_sb = '0;
    tnr_wr_sb[ANT_SB_SOF] = !line_q && col_q == 3'd0;
    tnr_wr_sb[ANT_SB_SOL] = col_q == 3'd0;
    tnr_wr_sb[ANT_SB_EOL] = at_eol;
    tnr_wr_sb[ANT_SB_EOF] = at_eol && line_last;
    tnr_wr_sb[ANT_SB_FAULT] = at_eol && line_last && tnr_wr_fault;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 2'd0;
      run_q  <= 1'b0;
      line_q <= 1'b0;
      col_q  <= 3'd0;
      held_q <= 1'b0;
    end else begin
      held_q <= tnr_wr_valid && !ref_wr_ready;
      if (dec_take && !(wr_take && tnr_wr_sb[ANT_SB_SOF])) owed_q <= owed_q + 2'd1;
      else if (!dec_take && wr_take && tnr_wr_sb[ANT_SB_SOF]) owed_q <= owed_q - 2'd1;
      if (wr_take) begin
        col_q <= at_eol ? 3'd0 : col_q + 3'd1;
        if (at_eol) line_q <= line_last ? 1'b0 : 1'b1;
      end
    end
  end

  // The last beat of a frame needs the motion-compensated reads of its last rows, so it comes
  // only once the frame's fill has completed or failed.
  always_comb begin
    if (tnr_wr_valid && tnr_wr_sb[ANT_SB_SOF]) assume (owed_q != 2'd0);
    if (tnr_wr_valid && tnr_wr_sb[ANT_SB_EOF]) assume (dut.u_fill.fill_all_q);
    if (held_q) assume (tnr_wr_valid);
  end

  logic fault_q;

  always_ff @(posedge clk) fault_q <= tnr_wr_fault;

  always_comb if (held_q) assume (tnr_wr_fault == fault_q);

  // READ SUBORDINATE
  // R beats only for accepted AR bursts, in order, ARLEN + 1 beats each with RLAST on the last.
  logic [4:0] rd_out_q;
  logic [3:0] rd_len_q[16];
  logic [3:0] rd_wr_q;
  logic [3:0] rd_rd_q;
  logic [3:0] rd_beat_q;
  wire        ar_hs = m_axi_arvalid && m_axi_arready;
  wire        r_hs = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q  <= '0;
      rd_wr_q   <= '0;
      rd_rd_q   <= '0;
      rd_beat_q <= '0;
    end else begin
      rd_out_q <= rd_out_q + {4'd0, ar_hs} - {4'd0, r_hs && m_axi_rlast};
      if (ar_hs) begin
        rd_len_q[rd_wr_q] <= m_axi_arlen[3:0];
        rd_wr_q <= rd_wr_q + 4'd1;
      end
      if (r_hs) begin
        rd_beat_q <= m_axi_rlast ? 4'd0 : rd_beat_q + 4'd1;
        if (m_axi_rlast) rd_rd_q <= rd_rd_q + 4'd1;
      end
    end
  end

  always_comb begin
    if (m_axi_rvalid) begin
      assume (rd_out_q != 5'd0);
      assume (m_axi_rlast == (rd_beat_q == rd_len_q[rd_rd_q]));
    end
  end

  // WRITE SUBORDINATE
  // A B response only for a burst whose AW and last W beat were both accepted.
  logic [4:0] aw_done_q;
  logic [4:0] w_done_q;
  logic [4:0] b_done_q;
  wire        aw_hs = m_axi_awvalid && m_axi_awready;
  wire        wl_hs = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  wire        b_hs = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_done_q <= '0;
      w_done_q  <= '0;
      b_done_q  <= '0;
    end else begin
      aw_done_q <= aw_done_q + {4'd0, aw_hs};
      w_done_q  <= w_done_q + {4'd0, wl_hs};
      b_done_q  <= b_done_q + {4'd0, b_hs};
    end
  end

  always_comb begin
    if (m_axi_bvalid) assume (aw_done_q != b_done_q && w_done_q != b_done_q);
  end

  // BUFFERS NOT YET REWRITTEN
  // A read error or watchdog taints both buffers, and a write error, write watchdog or deadline
  // taints the buffer being written. Write events count only from a frame's SOF to its end, because
  // the B of a burst accepted after a write give-up can still raise EV_WR_ERR once its frame has
  // ended. A buffer is rewritten by a frame that takes its SOF after the taint, has one write burst
  // per line accepted, has no read abort from its fill start cycle on and ends with no event of
  // either kind.
`ifdef REF_VALID_ABORT
  // The read abort that the validity logic sees is left free, so it can fall in any cycle, a
  // fill start cycle included, and its event is the abort one cycle on.
  logic      abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= 1'b0;
    else abort_q <= dut.ref_rd_abort;
  end

  wire       ev_rd = abort_q;
`else
  wire       ev_rd = dut.fill_ev_err || dut.fill_ev_wdog;
`endif
  wire       ev_wr = dut.ref_wr_ev_err || dut.ref_wr_ev_wdog || dut.ref_wr_ev_deadline;
  wire       wr_par = dut.ctx_par_q;
  wire       rd_buf = !dut.ctx_par_q;
  logic      fr_active_q;
  wire [1:0] ev_hit = {2{ev_rd}} | ({1'b0, ev_wr && fr_active_q} << wr_par);
  logic [1:0] taint_q;
  logic       fr_clean_q;
  logic [2:0] fr_bursts_q;
  wire        sof_take = wr_take && tnr_wr_sb[ANT_SB_SOF];
  wire        rewritten;
  wire [1:0]  taint_now = taint_q | ev_hit;

  // A read abort belongs to the frame whose fill started in its cycle or before. Its event
  // follows it by one cycle, so an event in the cycle after a fill start is the new frame's.
  logic       fr_rd_fail_q;
  logic [1:0] valid_q;
  wire  [1:0] valid_rose = ref_buf_valid & ~valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_rd_fail_q <= 1'b0;
      valid_q      <= 2'b00;
    end else begin
      fr_rd_fail_q <= !dut.ref_fill_start_q && (fr_rd_fail_q || ev_rd);
      valid_q      <= ref_buf_valid;
    end
  end

  assign rewritten = dut.ref_wr_done && fr_clean_q && !fr_rd_fail_q && !ev_hit[wr_par]
      && fr_bursts_q == dut.ctx_height_q[2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taint_q     <= 2'b00;
      fr_active_q <= 1'b0;
      fr_clean_q  <= 1'b0;
      fr_bursts_q <= 3'd0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (rewritten && wr_par == b) taint_q[b] <= 1'b0;
        else if (ev_hit[b]) taint_q[b] <= 1'b1;
      end
      if (sof_take) fr_active_q <= 1'b1;
      else if (dut.ref_wr_done) fr_active_q <= 1'b0;
      if (sof_take) begin
        fr_clean_q  <= 1'b1;
        fr_bursts_q <= 3'd0;
      end else begin
        if (ev_hit[wr_par]) fr_clean_q <= 1'b0;
        if (aw_hs && fr_bursts_q != 3'd7) fr_bursts_q <= fr_bursts_q + 3'd1;
      end
    end
  end

  // A new AR is one that was not already offered in the cycle before.
  logic ar_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_held_q <= 1'b0;
    else ar_held_q <= m_axi_arvalid && !m_axi_arready;
  end

  wire new_ar = m_axi_arvalid && !ar_held_q;
  wire use_start = dut.ref_fill_start_q && dut.ctx_use_q;

  // PROPERTIES
  // With a free abort the fill does not follow it, so its reads are checked only without.
  always_comb begin
    if (!init_q) begin
      a_valid_clean : assert (!(ref_buf_valid & taint_q));
      if (ev_rd) a_abort_clears : assert (ref_buf_valid == 2'b00);
      if (valid_rose != 2'b00) a_valid_no_rd_fail : assert (!fr_rd_fail_q);
`ifndef REF_VALID_ABORT
      if (new_ar) a_no_read_tainted : assert (!taint_now[rd_buf]);
      if (use_start) a_no_use_tainted : assert (!taint_now[rd_buf]);
      if (new_ar) a_no_read_invalid : assert (ref_buf_valid[rd_buf]);
`endif
    end
  end

`ifdef REF_VALID_COVER
  // A reference read and each kind of event. The covers fix the settings and take every decision
  // at once, which only narrows the search.
  always_comb begin
    assume (cfg_wide == 2'b00 && cfg_tall == 2'b00 && cfg_page == 2'b00 && cfg_restart == 2'b00);
    assume (cfg_frac == 4'd0 && cfg_rd_wdog == 6'o22 && cfg_wr_wdog == 6'o22);
    assume (cfg_deadline == 6'o22 && me_dec_ready);
  end

  always_comb begin
    if (!init_q) begin
      c_use : cover (use_start);
      c_read : cover (new_ar);
      c_rd_err : cover (dut.fill_ev_err);
      c_rd_wdog : cover (dut.fill_ev_wdog);
      c_wr_err : cover (dut.ref_wr_ev_err);
      c_wr_wdog : cover (dut.ref_wr_ev_wdog);
      c_deadline : cover (dut.ref_wr_ev_deadline);
    end
  end
`endif

endmodule
