// Fill path of ant_ref for proofs: read bound and ledger, read watchdog, give-up order and stop beat.
module ant_ref_fill_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         fill_start,
    input logic         fill_use,
    input logic [ 11:0] ctx_width,
    input logic [ 11:0] ctx_height,
    input logic [ 31:0] ctx_base_rd,
    input logic [ 15:0] ctx_pitch,
    input logic [ 15:0] ctx_rd_wdog,
    input logic         wr_eol_take,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid
);

  logic         fill_we;
  logic [ 11:0] fill_line;
  logic [  7:0] fill_word;
  logic         fill_stop;
  logic         fill_use_q;
  logic         fill_failed_q;
  logic [  7:0] fill_fail_row_q;
  logic         fill_all_q;
  logic         fill_lim_ok_q;
  logic [  7:0] fill_lim_row_q;
  logic         fill_giveup_q;
  logic         fill_abort;
  logic         fill_ev_err;
  logic         fill_ev_wdog;
  logic [  4:0] fill_rd_count;
  logic [  3:0] m_axi_arid;
  logic [ 31:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_rready;

  ant_ref_fill u_fill (
      .clk            (clk),
      .rst_n          (rst_n),
      .ref_active     (1'b1),
      .fill_start     (fill_start),
      .fill_use       (fill_use),
      .ctx_width      (ctx_width),
      .ctx_height     (ctx_height),
      .ctx_base_rd    (ctx_base_rd),
      .ctx_pitch      (ctx_pitch),
      .ctx_rd_wdog    (ctx_rd_wdog),
      .wr_eol_take    (wr_eol_take),
      .fill_we        (fill_we),
      .fill_we_next   (),
      .fill_slot_next (),
      .fill_sub_next  (),
      .fill_addr_next (),
      .fill_line      (fill_line),
      .fill_word      (fill_word),
      .fill_data      (),
      .fill_stop      (fill_stop),
      .fill_use_q     (fill_use_q),
      .fill_failed_q  (fill_failed_q),
      .fill_fail_row_q(fill_fail_row_q),
      .fill_all_q     (fill_all_q),
      .fill_lim_ok_q  (fill_lim_ok_q),
      .fill_lim_row_q (fill_lim_row_q),
      .fill_giveup_q  (fill_giveup_q),
      .fill_abort     (fill_abort),
      .fill_ev_err    (fill_ev_err),
      .fill_ev_wdog   (fill_ev_wdog),
      .fill_rd_count  (fill_rd_count),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready)
  );

  // IN-FLIGHT COUNT FROM THE HANDSHAKES
  logic [5:0] out_q;
  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_q <= 6'd0;
    else out_q <= out_q + {5'd0, ar_hs} - {5'd0, r_end};
  end

  // ENVIRONMENT
  // Reset is asserted in the first cycle and may come again at any time; it resets the
  // subordinate too, so nothing is in flight after it.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  // The subordinate returns R beats only for accepted AR bursts, in order, ARLEN + 1 beats each
  // with RLAST on the last, and RID = ARID = 0.
  logic [3:0] len_q[16];
  logic [3:0] len_wr_q;
  logic [3:0] len_rd_q;
  logic [3:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_wr_q <= '0;
      len_rd_q <= '0;
      beat_q   <= '0;
    end else begin
      if (ar_hs) begin
        len_q[len_wr_q] <= m_axi_arlen[3:0];
        len_wr_q <= len_wr_q + 1'b1;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        beat_q <= m_axi_rlast ? 4'd0 : beat_q + 1'b1;
        if (m_axi_rlast) len_rd_q <= len_rd_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (m_axi_rvalid) begin
      assume (out_q != 6'd0 && m_axi_rid == 4'd0);
      assume (m_axi_rlast == (beat_q == len_q[len_rd_q]));
    end
  end

  // The frame context changes only with the fill start that takes it, as in ant_ref.
  logic [11:0] width_q;
  logic [11:0] height_q;
  logic [31:0] base_q;
  logic [15:0] pitch_q;
  logic [15:0] wdog_q;

  always_ff @(posedge clk) begin
    width_q  <= ctx_width;
    height_q <= ctx_height;
    base_q   <= ctx_base_rd;
    pitch_q  <= ctx_pitch;
    wdog_q   <= ctx_rd_wdog;
  end

  always_comb begin
    if (!init_q && !fill_start) begin
      assume (ctx_width == width_q && ctx_height == height_q && ctx_base_rd == base_q);
      assume (ctx_pitch == pitch_q && ctx_rd_wdog == wdog_q);
    end
  end

  // Small legal frames: width a multiple of 16 up to 48 pixels (one to three words a line),
  // one to eight lines, 4 KB aligned base, pitch of 512 bytes, watchdog limits up to 7 cycles.
  always_comb begin
    assume (ctx_width >= 12'd16 && ctx_width <= 12'd48 && ctx_width[3:0] == 4'd0);
    assume (ctx_height >= 12'd1 && ctx_height <= 12'd8);
    assume (ctx_base_rd[11:0] == 12'd0 && ctx_pitch == 16'd512);
    assume (ctx_rd_wdog <= 16'd7);
  end

  // READ WATCHDOG FROM THE BUS
  // The read path waits in a cycle without an R beat while a read is outstanding, or while an
  // offered AR with nothing outstanding is not accepted. The events follow their cycle by one.
  logic [15:0] rd_run_q;
  logic [15:0] ar_run_q;
  logic        rd_due_q;
  logic        ar_due_q;
  logic        giveup_q;
  wire         r_hs = m_axi_rvalid && m_axi_rready;
  wire         giveup = fill_ev_wdog || giveup_q;
  wire         rd_waiting = !r_hs && (out_q != 6'd0 || (m_axi_arvalid && !ar_hs));
  wire  [15:0] rd_run = !rd_waiting ? 16'd0 : (rd_run_q == 16'hFFFF) ? rd_run_q : rd_run_q + 16'd1;
  wire  [15:0] rd_limit = (ctx_rd_wdog == 16'd0) ? 16'd1 : ctx_rd_wdog;
  wire         rd_due = rd_waiting && rd_run >= rd_limit && !giveup;
  wire         ar_alone = m_axi_arvalid && !m_axi_arready && out_q == 6'd0;
  wire  [15:0] ar_run = !ar_alone ? 16'd0 : (ar_run_q == 16'hFFFF) ? ar_run_q : ar_run_q + 16'd1;
  wire         ar_due = ar_alone && ar_run >= rd_limit && !giveup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_run_q <= 16'd0;
      ar_run_q <= 16'd0;
      rd_due_q <= 1'b0;
      ar_due_q <= 1'b0;
    end else begin
      rd_run_q <= rd_run;
      ar_run_q <= ar_run;
      rd_due_q <= rd_due;
      ar_due_q <= ar_due;
    end
  end

  // GIVE-UP AND FAILURE TRACKING
  // A give-up lasts from the cycle after the watchdog fires until no AR is offered and none is
  // outstanding; a new AR is one that was not already offered in the cycle before. An abort
  // belongs to the fill that started in its cycle or before, so an error pulse in the cycle
  // after a fill start fails the new fill if it uses its reference, and so does an expiry.
  logic ar_held_q;
  logic failed_q;
  logic start_q;
  logic start_use_q;
  logic giveup_d_q;
  logic failed_d_q;
  logic giveup_end_q;
  logic giveup_hold_q;
  wire  start_abort = start_q && (fill_ev_err || fill_ev_wdog);
  wire  start_fail = start_abort && start_use_q;
  wire  failed = (fill_ev_err && !start_q) || start_fail || failed_q;
  wire  new_ar = m_axi_arvalid && !ar_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      giveup_q <= 1'b0;
      failed_q <= 1'b0;
      start_q <= 1'b0;
      start_use_q <= 1'b0;
      giveup_d_q <= 1'b0;
      failed_d_q <= 1'b0;
      giveup_end_q <= 1'b0;
      giveup_hold_q <= 1'b0;
    end else begin
      ar_held_q <= m_axi_arvalid && !m_axi_arready;
      giveup_q <= giveup && !(out_q == 6'd0 && !m_axi_arvalid);
      failed_q <= failed && !fill_start;
      start_q <= fill_start;
      start_use_q <= fill_start && fill_use;
      giveup_d_q <= giveup && m_axi_rvalid;
      failed_d_q <= failed && !fill_start && m_axi_rvalid;
      giveup_end_q <= fill_giveup_q && out_q == 6'd0 && !m_axi_arvalid;
      giveup_hold_q <= fill_giveup_q && (out_q != 6'd0 || m_axi_arvalid);
    end
  end

  // STOP BEAT TRACKING
  // A fill is live from a start with a reference until its last line is filled or it stops.
  // Failure and stop both follow the failing cycle by one, so the event and the beat coincide.
  logic [12:0] lines_q;
  logic        live_q;
  logic        stopped_q;
  logic        stop_seen_q;
  logic        giveup_seen_q;
  wire         line_end = fill_we && fill_word == ctx_width[11:4] - 8'd1;
  wire         fail_seen = start_q ? (start_abort && live_q) : (fill_ev_err || (fill_ev_wdog && live_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_q   <= '0;
      live_q    <= 1'b0;
      stopped_q <= 1'b0;
    end else if (fill_start) begin
      lines_q   <= '0;
      live_q    <= fill_use;
      stopped_q <= 1'b0;
    end else begin
      lines_q <= lines_q + {12'd0, line_end};
      if (fill_stop || (line_end && lines_q + 13'd1 == {1'b0, ctx_height})) live_q <= 1'b0;
      if (fill_stop) stopped_q <= 1'b1;
    end
  end

  // In ant_ref a fill starts only after the previous frame's writes, which needed every line of
  // its fill unless that fill stopped, so no live read is left at a start.
`ifdef REF_STOP
  always_comb if (fill_start) assume (!live_q);
`elsif REF_COVER
  always_comb if (fill_start) assume (!live_q);
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_seen_q   <= 1'b0;
      giveup_seen_q <= 1'b0;
    end else begin
      stop_seen_q   <= stop_seen_q || fill_stop;
      giveup_seen_q <= giveup_seen_q || giveup;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && !init_q) begin
      a_rd_bound : assert (out_q <= 6'd16);
      a_rd_ledger : assert ({1'b0, fill_rd_count} == out_q);
      if (m_axi_arvalid) a_ar_room : assert (fill_rd_count < 5'd16);
`ifdef REF_COUNT
      // The count and give-up checks hold the induction.
      a_rd_wdog_rule : assert (fill_ev_wdog == rd_due_q);
      if (ar_due_q) a_ar_wait_fires : assert (fill_ev_wdog);
      a_rd_wdog_count : assert (rd_run_q == u_fill.rd_wdog_cnt_q);
      a_ar_run_count : assert (ar_run_q <= rd_run_q);
      a_giveup_model : assert (giveup == fill_giveup_q);
`endif
`ifdef REF_GIVEUP
      a_giveup_track : assert (giveup == fill_giveup_q);
      a_failed_track : assert (!failed || fill_failed_q);
      if (fill_giveup_q || fill_failed_q) begin
        a_abandon_stale : assert (u_fill.rd_stale_q == fill_rd_count);
        a_abandon_ar_stale : assert (!m_axi_arvalid || u_fill.fl_ar_stale_q);
      end
      if (fill_failed_q) a_failed_stop : assert (!u_fill.fl_run_q);
      if (new_ar) a_no_ar_in_giveup : assert (!giveup);
      if (fill_we) a_no_fill_in_giveup : assert (!giveup_d_q);
      if (new_ar) a_no_ar_after_error : assert (!failed);
      if (fill_we) a_no_fill_after_error : assert (!failed_d_q);
      if (giveup_end_q) a_giveup_end : assert (!fill_giveup_q);
      if (giveup_hold_q) a_giveup_hold : assert (fill_giveup_q);
      if (start_fail) begin
        a_start_fail : assert (fill_failed_q && fill_fail_row_q == 8'd0);
        a_start_stop : assert (fill_stop && fill_line == 12'd0 && fill_word == 8'hFF);
      end
      if (start_q && !start_use_q) a_start_no_use : assert (!fill_stop);
`endif
`ifdef REF_STOP
      a_stop_cause : assert (!fill_stop || fail_seen);
      a_stop_owed : assert (!fail_seen || fill_stop);
      a_stop_once : assert (!fill_stop || !stopped_q);
      if (fill_stop) begin
        a_stop_beat : assert (!fill_we && fill_word == 8'hFF);
        a_stop_line : assert (fill_line == lines_q[11:0]);
      end
      if (fill_we) a_word_range : assert (fill_word < ctx_width[11:4] && !stopped_q);
`endif
`ifdef REF_COVER
      c_stop_err : cover (fill_stop && fill_ev_err && lines_q != '0);
      c_stop_wdog : cover (fill_stop && fill_ev_wdog);
      c_giveup_no_stop : cover (fill_ev_wdog && !live_q && !start_q);
      c_ar_after_giveup : cover (new_ar && giveup_seen_q && !giveup);
      c_fill_after_giveup : cover (fill_we && giveup_seen_q && !giveup);
      c_fill_after_stop : cover (fill_we && stop_seen_q && !stopped_q);
      c_ar_queued : cover (m_axi_arvalid && fill_rd_count == 5'd4);
      c_ar_wait_fires : cover (ar_due_q && fill_ev_wdog);
      c_start_fail : cover (start_fail && fill_stop);
`endif
    end
  end

endmodule
