// Port protocol and geometry checks of ant_top.
module ant_top_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axis_tvalid,
    input logic [ 47:0] s_axis_tdata,
    input logic [  3:0] s_axis_tuser,
    input logic         s_axis_tlast,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [ 79:0] m_axis_tdata,
    input logic [  7:0] m_axis_tuser,
    input logic         m_axis_tlast,
    input logic [  3:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_arid,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         irq
);

  // HANDSHAKES
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire out_fire = m_axis_tvalid && m_axis_tready;

  // RESET QUIET
  // The block releases its reset two edges after rst_n rises, so the ports stay quiet through
  // the cycle after that release (t0+2 of the Reset section).
  logic [2:0] rst_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_seen_q <= 3'b000;
    else rst_seen_q <= {rst_seen_q[1:0], 1'b1};
  end
  wire in_reset = !rst_n || !rst_seen_q[2];

  // Random initial state gives the internal reset no falling edge at power-on, so flops are
  // cleared only at the first clock edge; the quiet check starts after it.
  logic [1:0] powered_q = 2'b00;
  always_ff @(posedge clk) powered_q <= {powered_q[0], 1'b1};

  a_quiet_in_reset :
  assert property (@(posedge clk) powered_q[1] && in_reset |->
      !m_axis_tvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
      !m_axi_bready && !m_axi_rready && !pready)
  else
    $error(
        "valid or ready in reset: tvalid %b awvalid %b wvalid %b arvalid %b bready %b rready %b pready %b",
        m_axis_tvalid, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready,
        pready
    );

  a_pready_low_in_reset :
  assert property (@(posedge clk) powered_q[1] && !rst_n |-> !pready)
  else $error("pready high while rst_n is low");

  // AXI STABILITY
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
               m_axi_awcache, m_axi_awprot}))
  else $error("AW changed or dropped before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  else $error("W changed or dropped before WREADY");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable({m_axi_bid, m_axi_bresp}))
  else $error("B changed or dropped before BREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
               m_axi_arcache, m_axi_arprot}))
  else $error("AR changed or dropped before ARREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
      $stable({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}))
  else $error("R changed or dropped before RREADY");

  // AXI REQUEST FIELDS
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == 4'd0 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awlen <= 8'd15 &&
      m_axi_awaddr[4:0] == 5'd0)
  else $error("AW fields out of the interface rules");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid == 4'd0 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_arlen <= 8'd15 &&
      m_axi_araddr[4:0] == 5'd0)
  else $error("AR fields out of the interface rules");

  // 4 KB BOUNDARY
  wire [12:0] aw_end = {1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen[7:0], 5'd0};
  wire [12:0] ar_end = {1'b0, m_axi_araddr[11:0]} + {m_axi_arlen[7:0], 5'd0};

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !aw_end[12])
  else $error("write burst crosses 4 KB");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !ar_end[12])
  else $error("read burst crosses 4 KB");

  // WLAST ON THE LAST BEAT
  // W may run ahead of AW, so burst lengths are matched in order from both sides.
  int unsigned aw_len_q[$];
  int unsigned w_len_q[$];
  int unsigned w_beats;
  logic wlast_error;
  logic wlen_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_q.delete();
      w_len_q.delete();
      w_beats <= 0;
      wlast_error <= 1'b0;
      wlen_over <= 1'b0;
    end else begin
      wlast_error <= 1'b0;
      wlen_over <= 1'b0;
      if (aw_fire) aw_len_q.push_back(int'(m_axi_awlen) + 1);
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_len_q.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
          if (w_beats + 1 >= 16) wlen_over <= 1'b1;
        end
      end
      if (aw_len_q.size() > 0 && w_len_q.size() > 0) begin
        if (aw_len_q[0] != w_len_q[0]) wlast_error <= 1'b1;
        void'(aw_len_q.pop_front());
        void'(w_len_q.pop_front());
      end
    end
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_error)
  else $error("WLAST not on the last beat of its burst");

  a_wburst_len :
  assert property (@(posedge clk) disable iff (!rst_n) !wlen_over)
  else $error("write burst longer than 16 beats without WLAST");

  // READS IN FLIGHT
  int unsigned rd_in_flight;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_in_flight <= 0;
    else rd_in_flight <= rd_in_flight + (ar_fire ? 1 : 0) - ((r_fire && m_axi_rlast) ? 1 : 0);
  end

  a_rd_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) rd_in_flight <= 16)
  else $error("more than 16 read bursts in flight");

  a_r_unasked :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> rd_in_flight != 0)
  else $error("R beat without an outstanding read");

  // OUTPUT STREAM STABILITY
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
      $stable({m_axis_tdata, m_axis_tuser, m_axis_tlast}))
  else $error("output beat changed or dropped before TREADY");

  // OUTPUT GEOMETRY
  // Lines of a frame share one length; a frame ends at a line boundary with the next SOF. The
  // length of the frame is one of the sizes software committed recently.
  int unsigned beat_in_line;
  int unsigned line_beats;
  int unsigned lines_in_frame;
  logic [7:0] line_user;
  logic frame_restart;
  logic in_frame;
  logic sof_mid_line;
  logic line_len_error;
  logic user_change;
  logic restart_change;
  logic frame_len_error;
  logic no_sof_error;
  int unsigned done_lines;
  int unsigned done_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_in_line <= 0;
      line_beats <= 0;
      lines_in_frame <= 0;
      line_user <= 8'd0;
      frame_restart <= 1'b0;
      in_frame <= 1'b0;
      sof_mid_line <= 1'b0;
      line_len_error <= 1'b0;
      user_change <= 1'b0;
      restart_change <= 1'b0;
      frame_len_error <= 1'b0;
      no_sof_error <= 1'b0;
      done_lines <= 0;
      done_beats <= 0;
    end else begin
      sof_mid_line <= 1'b0;
      line_len_error <= 1'b0;
      user_change <= 1'b0;
      restart_change <= 1'b0;
      frame_len_error <= 1'b0;
      no_sof_error <= 1'b0;
      done_lines <= 0;
      if (out_fire) begin
        if (m_axis_tuser[0]) begin
          if (beat_in_line != 0) sof_mid_line <= 1'b1;
          if (in_frame) begin
            done_lines <= lines_in_frame;
            done_beats <= line_beats;
          end
          in_frame <= 1'b1;
          lines_in_frame <= 0;
          frame_restart <= m_axis_tuser[7];
        end else begin
          if (!in_frame) no_sof_error <= 1'b1;
          if (in_frame && m_axis_tuser[7] != frame_restart) restart_change <= 1'b1;
          if (beat_in_line != 0 && m_axis_tuser[6:1] != line_user[6:1]) user_change <= 1'b1;
        end
        if (beat_in_line == 0) line_user <= m_axis_tuser;
        if (m_axis_tlast) begin
          beat_in_line <= 0;
          if (m_axis_tuser[0] || lines_in_frame == 0) line_beats <= beat_in_line + 1;
          else if (beat_in_line + 1 != line_beats) line_len_error <= 1'b1;
          lines_in_frame <= (m_axis_tuser[0] ? 0 : lines_in_frame) + 1;
        end else begin
          beat_in_line <= beat_in_line + 1;
          if (lines_in_frame != 0 && !m_axis_tuser[0] && beat_in_line + 1 >= line_beats)
            line_len_error <= 1'b1;
        end
      end
    end
  end

  a_sof_at_line_start :
  assert property (@(posedge clk) disable iff (!rst_n) !sof_mid_line)
  else $error("output frame start inside a line");

  a_line_length :
  assert property (@(posedge clk) disable iff (!rst_n) !line_len_error)
  else $error("output line length differs within a frame");

  a_line_user :
  assert property (@(posedge clk) disable iff (!rst_n) !user_change)
  else $error("tuser[6:1] changed within a line");

  a_frame_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !restart_change)
  else $error("tuser[7] changed within a frame");

  a_first_beat_sof :
  assert property (@(posedge clk) disable iff (!rst_n) !no_sof_error)
  else $error("output beat before any frame start");

  // DECLARED SIZE
  // Committed FRAME_SIZE values are snooped from APB; a finished frame must match one of the
  // last four, because a frame captures whichever set was committed before its start.
  logic [27:0] size_working;
  logic [27:0] size_hist[4];
  logic size_error;
  wire apb_write = psel && penable && pready && pwrite && !pslverr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_working <= {12'd2160, 4'd0, 12'd3840};
      for (int i = 0; i < 4; i++) size_hist[i] <= {12'd2160, 4'd0, 12'd3840};
      size_error <= 1'b0;
    end else begin
      size_error <= 1'b0;
      if (apb_write && paddr[11:2] == 10'h003) size_working <= pwdata[27:0];
      if (apb_write && paddr[11:2] == 10'h002 && pwdata[0]) begin
        size_hist[0] <= size_working;
        for (int i = 1; i < 4; i++) size_hist[i] <= size_hist[i-1];
      end
      if (done_lines != 0) begin
        size_error <= 1'b1;
        for (int i = 0; i < 4; i++)
        if (done_lines == 32'(size_hist[i][27:16]) && done_beats * 4 == 32'(size_hist[i][11:0]))
          size_error <= 1'b0;
      end
    end
  end

  a_declared_size :
  assert property (@(posedge clk) disable iff (!rst_n) !size_error)
  else $error("output frame size is none of the committed sizes");

  // APB
  a_apb_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("pslverr outside an access cycle");

endmodule
