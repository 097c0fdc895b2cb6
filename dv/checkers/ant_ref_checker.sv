// Bound assertions of the reference engine.
module ant_ref_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         ref_wr_ready,
    input logic         ref_mc_req_ready,
    input logic         ref_rf_req_ready,
    input logic         ref_dec_valid,
    input logic         ref_dec_use_ref,
    input logic         me_dec_ready,
    input logic         ref_mc_rsp_valid,
    input logic         ref_rf_rsp_valid,
    input logic         ref_fill_valid,
    input logic [ 11:0] ref_fill_line,
    input logic [  7:0] ref_fill_word,
    input logic [  1:0] ref_valid_q,
    input logic         ctx_par_q,
    input logic         ctx_use_q,
    input logic [ 31:0] ctx_base_rd_q,
    input logic [ 11:0] ctx_width_q,
    input logic [ 11:0] ctx_height_q,
    input logic [ 15:0] ctx_pitch_q,
    input logic [ 31:0] ctx_base_wr_q,
    input logic [ 15:0] ctx_wr_wdog_q,
    input logic [ 15:0] ctx_rd_wdog_q,
    input logic [  4:0] rd_ledger_count,
    input logic         fill_start,
    input logic         fill_ev_err,
    input logic         fill_ev_wdog,
    input logic [  4:0] wr_live_q,
    input logic [  4:0] wr_stale_q,
    input logic         wr_wdog_event,
    input logic         wr_giveup_q,
    input logic         wr_deadline_event,
    input logic         fill_we,
    input logic         fill_we_next,
    input logic [  5:0] fill_slot_next,
    input logic         mc_rd_en_next,
    input logic         rf_rd_en_next,
    input logic [  5:0] mc_rd_slot_next
);

  // AXI HANDSHAKE STABILITY
  ap_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  ap_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));
  ap_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));
  // B and R are driven by the subordinate; these check the environment.
  ap_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bresp
  ));
  ap_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      m_axi_rdata
  ) && $stable(
      m_axi_rresp
  ) && $stable(
      m_axi_rlast
  ));

  // BURST SHAPE
  ap_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen < 8'd16 && ({20'd0, m_axi_awaddr[11:0]} + ({24'd0, m_axi_awlen} + 32'd1) * 32) <= 32'd4096);
  ap_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen < 8'd16 && ({20'd0, m_axi_araddr[11:0]} + ({24'd0, m_axi_arlen} + 32'd1) * 32) <= 32'd4096);
  ap_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awid == 4'd0);

  // W BEATS PER OFFERED AW
  // W beats can lead their AW handshake by one burst, so bursts are counted from AW offers, the
  // first cycle of each AWVALID, and W beats are paired with them in order.
  logic       aw_held_q;
  logic [7:0] aw_len_q                               [0:31];
  logic [31:0] aw_addr_q                             [0:31];
  logic [5:0] aw_wr_q;
  logic [5:0] aw_hs_q;
  logic [5:0] aw_rd_q;
  logic [7:0] w_beat_q;
  wire        aw_hs = m_axi_awvalid && m_axi_awready;
  wire        aw_offer = m_axi_awvalid && !aw_held_q;
  wire        w_hs = m_axi_wvalid && m_axi_wready;
  wire        aw_pending = aw_wr_q != aw_rd_q;
  wire  [7:0] w_burst_len = aw_pending ? aw_len_q[aw_rd_q[4:0]] : m_axi_awlen;
  wire  [31:0] w_burst_addr = aw_pending ? aw_addr_q[aw_rd_q[4:0]] : m_axi_awaddr;
  wire  [5:0] w_lead = aw_rd_q - aw_hs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_wr_q   <= '0;
      aw_hs_q   <= '0;
      aw_rd_q   <= '0;
      w_beat_q  <= '0;
    end else begin
      aw_held_q <= m_axi_awvalid && !m_axi_awready;
      if (aw_offer) begin
        aw_len_q[aw_wr_q[4:0]] <= m_axi_awlen;
        aw_addr_q[aw_wr_q[4:0]] <= m_axi_awaddr;
        aw_wr_q <= aw_wr_q + 1'b1;
      end
      if (aw_hs) aw_hs_q <= aw_hs_q + 1'b1;
      if (w_hs) begin
        if (m_axi_wlast) begin
          w_beat_q <= '0;
          aw_rd_q  <= aw_rd_q + 1'b1;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
    end
  end

  ap_w_after_aw_offer :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_pending || aw_offer);
  // The burst of a W beat may wait for its own AW handshake, never for an earlier one.
  ap_w_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_lead == 6'd0 || w_lead[5]);
  // W beats are queued with their AW, so once an AW is offered its first W beat follows within a
  // few cycles whatever AWREADY does, and the W channel never idles while an offered burst owes
  // beats.
  logic [2:0] w_idle_q;
  wire        w_owed = aw_pending || aw_offer;
  wire  [2:0] w_idle = (w_owed && !m_axi_wvalid) ? w_idle_q + {2'd0, w_idle_q != 3'd7} : 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_idle_q <= '0;
    else w_idle_q <= w_idle;
  end

  ap_w_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) w_idle <= 3'd4);
  ap_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_hs |-> m_axi_wlast == (w_beat_q == w_burst_len));
  ap_aw_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    (aw_wr_q - aw_rd_q) <= 6'd17 && (w_lead <= 6'd1 || (aw_hs_q - aw_rd_q) <= 6'd16));

  // OUTSTANDING READS
  logic [5:0] rd_out_q;
  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_out_q <= '0;
    else rd_out_q <= rd_out_q + {5'd0, ar_hs} - {5'd0, r_end && rd_out_q != 6'd0};
  end

  ap_rd_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out_q <= 6'd16);
  ap_rd_ledger :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, rd_ledger_count} == rd_out_q);
  ap_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> rd_out_q != 6'd0);
  ap_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> rd_ledger_count < 5'd16);
  ap_wr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ({1'b0, wr_live_q} + {1'b0, wr_stale_q}) <= 6'd16);

  // WRITE WATCHDOG
  // The ledger is counted from AW and B handshakes. The frame's deadline runs from the cycle after
  // the later of the last W beat and the AW handshake of its last burst, unless a give-up has
  // started, to the B of that burst or the expiry, which the deadline event follows by one cycle.
  logic [ 5:0] wr_out_q;
  logic        wr_tail_w_q;
  logic        wr_tail_aw_q;
  logic        wr_tail_q;
  logic        wr_dl_q;
  logic [ 5:0] wr_dl_left_q;
  logic [16:0] wr_run_q;
  logic [16:0] wr_ledger_run_q;
  wire         b_hs = m_axi_bvalid && m_axi_bready;
  wire  [ 7:0] wr_line_words = ctx_width_q[11:4];
  wire  [31:0] wr_tail_addr = ctx_base_wr_q + {20'd0, ctx_height_q - 12'd1} * {16'd0, ctx_pitch_q}
      + {19'd0, (wr_line_words - 8'd1) & 8'hF0, 5'd0};
  wire         wr_tail_w = w_hs && m_axi_wlast && w_burst_addr == wr_tail_addr;
  wire         wr_tail_aw = aw_hs && m_axi_awaddr == wr_tail_addr;
  wire         wr_tail = (wr_tail_w || wr_tail_w_q) && (wr_tail_aw || wr_tail_aw_q);
  wire         wr_dl_start = wr_tail_q && !wr_giveup_q;
  wire         wr_dl = (wr_dl_start || wr_dl_q) && !wr_deadline_event;
  wire  [ 5:0] wr_dl_left = (wr_dl_start ? wr_out_q : wr_dl_left_q) - {5'd0, b_hs};

  // Blocked cycles
  wire         wr_moving = aw_hs || w_hs;
  wire         wr_ledger_wait = !wr_moving && wr_out_q == 6'd16 && !b_hs && !wr_dl;
  wire         wr_blocked = wr_ledger_wait || (!wr_moving && (m_axi_awvalid || m_axi_wvalid));
  wire  [16:0] wr_run = wr_blocked ? wr_run_q + {16'd0, wr_run_q != 17'h1FFFF} : 17'd0;
  wire  [16:0] wr_ledger_run = wr_ledger_wait ? wr_ledger_run_q + {16'd0, wr_ledger_run_q != 17'h1FFFF} : 17'd0;
  wire  [16:0] wr_limit = (ctx_wr_wdog_q == 16'd0) ? 17'd1 : {1'b0, ctx_wr_wdog_q};
  wire         wr_due = wr_blocked && wr_run >= wr_limit && !wr_giveup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_q        <= '0;
      wr_tail_w_q     <= 1'b0;
      wr_tail_aw_q    <= 1'b0;
      wr_tail_q       <= 1'b0;
      wr_dl_q         <= 1'b0;
      wr_dl_left_q    <= '0;
      wr_run_q        <= '0;
      wr_ledger_run_q <= '0;
    end else begin
      wr_out_q        <= wr_out_q + {5'd0, aw_hs} - {5'd0, b_hs && wr_out_q != 6'd0};
      wr_tail_w_q     <= (wr_tail_w || wr_tail_w_q) && !wr_tail;
      wr_tail_aw_q    <= (wr_tail_aw || wr_tail_aw_q) && !wr_tail;
      wr_tail_q       <= wr_tail;
      wr_dl_q         <= wr_dl && wr_dl_left != 6'd0;
      wr_dl_left_q    <= wr_dl_left;
      wr_run_q        <= wr_run;
      wr_ledger_run_q <= wr_ledger_run;
    end
  end

  ap_wr_ledger :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, wr_live_q} + {1'b0, wr_stale_q} == wr_out_q);
  ap_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> wr_out_q != 6'd0);
  ap_wr_ledger_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_ledger_wait && wr_ledger_run >= wr_limit && !wr_giveup_q |=> wr_wdog_event);
  ap_wr_wdog_due :
  assert property (@(posedge clk) disable iff (!rst_n) wr_due |=> wr_wdog_event);
  ap_wr_wdog_cause :
  assert property (@(posedge clk) disable iff (!rst_n) wr_wdog_event |-> $past(wr_due));

  // REFERENCE READ ONLY WHILE VALID
  // A new AR needs a valid reference buffer for the reading frame, so after an error the
  // reference is never read until it has been rewritten.
  logic ar_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_held_q <= 1'b0;
    else ar_held_q <= m_axi_arvalid && !m_axi_arready;
  end

  ap_ar_valid_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !ar_held_q |-> ctx_use_q && ref_valid_q[!ctx_par_q]);
  // An AR offered at a read give-up can still wait for ARREADY when the next frame's decision
  // changes the context, so each AR is checked when it is first offered.
  ap_ar_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !ar_held_q |-> m_axi_araddr >= ctx_base_rd_q
      && m_axi_araddr < ctx_base_rd_q + {20'd0, ctx_height_q} * {16'd0, ctx_pitch_q});

  // NOTHING NEW AFTER A GIVE-UP OR A READ ABORT
  // A give-up lasts from the watchdog event until no read is outstanding or offered. After a read
  // error or expiry the frame reads nothing more until the next fill start, and an abort in a
  // fill start cycle, whose event comes one cycle later, belongs to the new frame. A band write
  // follows its R beat by one cycle.
  logic giveup_q;
  logic aborted_q;
  logic fill_start_q;
  wire  giveup = fill_ev_wdog || giveup_q;
  wire  aborted = fill_ev_err || fill_ev_wdog || aborted_q;
  wire  new_ar = m_axi_arvalid && !ar_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      giveup_q     <= 1'b0;
      aborted_q    <= 1'b0;
      fill_start_q <= 1'b0;
    end else begin
      giveup_q     <= giveup && !(rd_out_q == 6'd0 && !m_axi_arvalid);
      aborted_q    <= aborted && !fill_start;
      fill_start_q <= fill_start;
    end
  end

  ap_no_ar_in_giveup :
  assert property (@(posedge clk) disable iff (!rst_n) new_ar |-> !giveup);
  ap_no_fill_in_giveup :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && giveup |=> !fill_we);
  ap_no_ar_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) new_ar |-> !aborted);
  ap_no_fill_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && aborted && !fill_start |=> !fill_we);

  // A frame with a read abort from its fill start on never validates its buffer. A validation
  // shows one cycle late, and an abort in its cycle wins.
  logic [1:0] valid_before_q;
  logic       aborted_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_before_q   <= 2'b00;
      aborted_before_q <= 1'b0;
    end else begin
      valid_before_q   <= ref_valid_q;
      aborted_before_q <= aborted;
    end
  end

  ap_no_valid_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_valid_q[ctx_par_q] && !valid_before_q[ctx_par_q] |-> !aborted_before_q);

  // READ WATCHDOG
  // A cycle waits when an AR is offered or reads are outstanding and neither an AR handshake nor
  // an R beat happens. The expiry is the cycle in which the run of waiting cycles reaches the
  // limit, and its event follows one cycle later. No expiry while a give-up is pending.
  logic [16:0] rd_run_q;
  wire         r_beat = m_axi_rvalid && m_axi_rready;
  wire         rd_waiting = (m_axi_arvalid || rd_out_q != 6'd0) && !ar_hs && !r_beat;
  wire  [16:0] rd_run = rd_waiting ? rd_run_q + {16'd0, rd_run_q != 17'h1FFFF} : 17'd0;
  wire  [16:0] rd_limit = (ctx_rd_wdog_q == 16'd0) ? 17'd1 : {1'b0, ctx_rd_wdog_q};
  wire         rd_due = rd_run >= rd_limit && !giveup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_run_q <= '0;
    else rd_run_q <= rd_run;
  end

  ap_rd_wdog_due :
  assert property (@(posedge clk) disable iff (!rst_n) rd_due |=> fill_ev_wdog);
  ap_rd_wdog_cause :
  assert property (@(posedge clk) disable iff (!rst_n) fill_ev_wdog |-> $past(rd_due));

  // NO NEW AW IN A WRITE GIVE-UP
  // The watchdog event comes one cycle after the expiry, in the first cycle of the give-up. An AW
  // offered then or later was decided in the give-up unless it was already held before.
  ap_no_aw_in_wr_giveup :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !aw_held_q |-> !wr_wdog_event && !wr_giveup_q);

  // FILL STOP BEAT
  // A fill fails one cycle before its error or watchdog event, and the stop beat follows the
  // failure by one cycle, so beat and event coincide. A watchdog expiry fails the fill only while
  // it runs: with a reference, lines still owed and no stop sent. An error or expiry in a fill
  // start cycle fails the new fill at line 0 if it uses its reference, and never the fill before.
  // Lines count as filled in order, at the beat of their last word.
  logic [12:0] fill_lines_q;
  logic        fill_live_q;
  logic        fill_stopped_q;
  wire         fill_stop_beat = ref_fill_valid && ref_fill_word == 8'hFF;
  wire         fill_line_end = fill_we && ref_fill_word == ctx_width_q[11:4] - 8'd1;
  wire         fill_fail_seen = fill_start_q ? (fill_ev_err || fill_ev_wdog) && fill_live_q
      : fill_ev_err || (fill_ev_wdog && fill_live_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_lines_q   <= '0;
      fill_live_q    <= 1'b0;
      fill_stopped_q <= 1'b0;
    end else if (fill_start) begin
      fill_lines_q   <= '0;
      fill_live_q    <= ctx_use_q && ctx_height_q != 12'd0;
      fill_stopped_q <= 1'b0;
    end else begin
      fill_lines_q <= fill_lines_q + {12'd0, fill_line_end};
      if (fill_stop_beat || (fill_line_end && fill_lines_q + 13'd1 == {1'b0, ctx_height_q}))
        fill_live_q <= 1'b0;
      if (fill_stop_beat) fill_stopped_q <= 1'b1;
    end
  end

  ap_fill_stop_cause :
  assert property (@(posedge clk) disable iff (!rst_n) fill_stop_beat |-> fill_fail_seen);
  ap_fill_stop_owed :
  assert property (@(posedge clk) disable iff (!rst_n) fill_fail_seen |-> fill_stop_beat);
  ap_fill_stop_once :
  assert property (@(posedge clk) disable iff (!rst_n) fill_stop_beat |-> !fill_stopped_q);
  ap_fill_stop_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_stop_beat |-> !fill_we && ref_fill_line == fill_lines_q[11:0]);
  ap_fill_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_we |-> ref_fill_word < ctx_width_q[11:4] && !fill_stopped_q);

  // INTERNAL HANDSHAKES AND BANK USE
  ap_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ref_dec_valid && !me_dec_ready |=> ref_dec_valid && $stable(
      ref_dec_use_ref
  ));
  // The band checks look at each request in the cycle before the band registers it.
  ap_band_ports :
  assert property (@(posedge clk) disable iff (!rst_n) !(mc_rd_en_next && rf_rd_en_next));
  ap_band_fill_mc :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fill_we_next && mc_rd_en_next && fill_slot_next == mc_rd_slot_next));

  // RESET
  // Random initial state gives the reset no falling edge at power-on, so the flops are cleared
  // only at the first clock edge and the check starts at the second.
  logic [1:0] powered_q = 2'b00;

  always_ff @(posedge clk) powered_q <= {powered_q[0], 1'b1};

  ap_reset_quiet :
  assert property (@(posedge clk)
    powered_q[1] && !rst_n |-> !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready
      || ref_wr_ready || ref_mc_req_ready || ref_rf_req_ready || ref_dec_valid || ref_mc_rsp_valid
      || ref_rf_rsp_valid || ref_fill_valid));

endmodule

bind ant_ref ant_ref_checker u_ref_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_wdata     (m_axi_wdata),
    .m_axi_wstrb     (m_axi_wstrb),
    .m_axi_wlast     (m_axi_wlast),
    .m_axi_wvalid    (m_axi_wvalid),
    .m_axi_wready    (m_axi_wready),
    .m_axi_bresp     (m_axi_bresp),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_rdata     (m_axi_rdata),
    .m_axi_rresp     (m_axi_rresp),
    .m_axi_rlast     (m_axi_rlast),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .ref_wr_ready    (ref_wr_ready),
    .ref_mc_req_ready(ref_mc_req_ready),
    .ref_rf_req_ready(ref_rf_req_ready),
    .ref_dec_valid   (ref_dec_valid),
    .ref_dec_use_ref (ref_dec_use_ref),
    .me_dec_ready    (me_dec_ready),
    .ref_mc_rsp_valid(ref_mc_rsp_valid),
    .ref_rf_rsp_valid(ref_rf_rsp_valid),
    .ref_fill_valid  (ref_fill_valid),
    .ref_fill_line   (ref_fill_line),
    .ref_fill_word   (ref_fill_word),
    .ref_valid_q     (ref_valid_q),
    .ctx_par_q       (ctx_par_q),
    .ctx_use_q       (ctx_use_q),
    .ctx_base_rd_q   (ctx_base_rd_q),
    .ctx_width_q     (ctx_width_q),
    .ctx_height_q    (ctx_height_q),
    .ctx_pitch_q     (ctx_pitch_q),
    .ctx_base_wr_q   (ctx_base_wr_q),
    .ctx_wr_wdog_q   (ctx_wr_wdog_q),
    .ctx_rd_wdog_q   (ctx_rd_wdog_q),
    .rd_ledger_count (fill_rd_count),
    .fill_start      (ref_fill_start_q),
    .fill_ev_err     (fill_ev_err),
    .fill_ev_wdog    (fill_ev_wdog),
    .wr_live_q       (u_wr.wr_live_q),
    .wr_stale_q      (u_wr.wr_stale_q),
    .wr_wdog_event   (ref_wr_ev_wdog),
    .wr_giveup_q     (u_wr.wr_giveup_q),
    .wr_deadline_event(ref_wr_ev_deadline),
    .fill_we         (fill_we),
    .fill_we_next    (fill_we_next),
    .fill_slot_next  (fill_slot_next),
    .mc_rd_en_next   (mc_rd_en_next),
    .rf_rd_en_next   (rf_rd_en_next),
    .mc_rd_slot_next (mc_rd_slot_next)
);
