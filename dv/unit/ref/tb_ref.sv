// Unit testbench of the reference engine with an AXI4 memory responder.
`timescale 1ns / 1ps
module tb_ref;

  /* verilator lint_off UNUSEDPARAM */
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_sideband.vh"
  `include "ant_events.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MaxW = 320;
  localparam int MaxH = 64;
  localparam int McLatency = 6;
  localparam logic [7:0] FillStop = 8'hFF;
  localparam logic [31:0] BaseA0 = 32'h0010_0000;
  localparam logic [31:0] BaseB0 = 32'h0020_0000;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic [ANT_CFG_W-1:0] cfg_bank[2];
  logic ing_fs_valid = 0;
  logic ing_fs_parity = 0;
  logic tnr_wr_valid = 0;
  logic [ANT_MDATA_W-1:0] tnr_wr_data = '0;
  logic [ANT_SB_W-1:0] tnr_wr_sb = '0;
  wire ref_wr_ready;
  logic tnr_mc_req_valid = 0;
  logic [ANT_Y_W-1:0] tnr_mc_req_line = '0;
  logic [ANT_BEAT_W-1:0] tnr_mc_req_beat = '0;
  logic [ANT_MV_W-1:0] tnr_mc_req_mvx = '0;
  logic [ANT_MV_W-1:0] tnr_mc_req_mvy = '0;
  wire ref_mc_req_ready;
  wire ref_mc_rsp_valid;
  wire [ANT_MDATA_W-1:0] ref_mc_rsp_data;
  wire ref_mc_rsp_ok;
  wire ref_dec_valid;
  wire ref_dec_use_ref;
  logic me_dec_ready = 0;
  wire ref_fill_valid;
  wire [ANT_Y_W-1:0] ref_fill_line;
  wire [ANT_BAND_ADDR_W-1:0] ref_fill_word;
  wire [ANT_AXI_DATA_W-1:0] ref_fill_data;
  logic me_rf_req_valid = 0;
  logic [ANT_Y_W-1:0] me_rf_req_line0 = '0;
  logic [ANT_Y_W-1:0] me_rf_req_line1 = '0;
  logic [ANT_X_W:0] me_rf_req_x = '0;
  wire ref_rf_req_ready;
  wire ref_rf_rsp_valid;
  wire [48*ANT_CPIX_W-1:0] ref_rf_rsp_data0;
  wire [48*ANT_CPIX_W-1:0] ref_rf_rsp_data1;
  wire [3:0] awid;
  wire [31:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire awvalid;
  logic awready = 0;
  wire [255:0] wdata;
  wire [31:0] wstrb;
  wire wlast;
  wire wvalid;
  logic wready = 0;
  logic [3:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 0;
  wire bready;
  wire [3:0] arid;
  wire [31:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire [3:0] arcache;
  wire [2:0] arprot;
  wire arvalid;
  logic arready = 0;
  logic [3:0] rid = '0;
  logic [255:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 0;
  logic rvalid = 0;
  wire rready;
  wire [1:0] ref_buf_valid;
  wire [5:0] ref_ev;
  logic wr_ready_w;
  logic mc_ready_w;
  logic rf_ready_w;

  always_comb wr_ready_w = ref_wr_ready;
  always_comb mc_ready_w = ref_mc_req_ready;
  always_comb rf_ready_w = ref_rf_req_ready;

  ant_ref dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cfg_bank0   (cfg_bank[0]),
      .csr_cfg_bank1   (cfg_bank[1]),
      .ing_fs_valid    (ing_fs_valid),
      .ing_fs_parity   (ing_fs_parity),
      .tnr_wr_valid    (tnr_wr_valid),
      .tnr_wr_data     (tnr_wr_data),
      .tnr_wr_sb       (tnr_wr_sb),
      .ref_wr_ready    (ref_wr_ready),
      .tnr_mc_req_valid(tnr_mc_req_valid),
      .tnr_mc_req_line (tnr_mc_req_line),
      .tnr_mc_req_beat (tnr_mc_req_beat),
      .tnr_mc_req_mvx  (tnr_mc_req_mvx),
      .tnr_mc_req_mvy  (tnr_mc_req_mvy),
      .ref_mc_req_ready(ref_mc_req_ready),
      .ref_mc_rsp_valid(ref_mc_rsp_valid),
      .ref_mc_rsp_data (ref_mc_rsp_data),
      .ref_mc_rsp_ok   (ref_mc_rsp_ok),
      .ref_dec_valid   (ref_dec_valid),
      .ref_dec_use_ref (ref_dec_use_ref),
      .me_dec_ready    (me_dec_ready),
      .ref_fill_valid  (ref_fill_valid),
      .ref_fill_line   (ref_fill_line),
      .ref_fill_word   (ref_fill_word),
      .ref_fill_data   (ref_fill_data),
      .me_rf_req_valid (me_rf_req_valid),
      .me_rf_req_line0 (me_rf_req_line0),
      .me_rf_req_line1 (me_rf_req_line1),
      .me_rf_req_x     (me_rf_req_x),
      .ref_rf_req_ready(ref_rf_req_ready),
      .ref_rf_rsp_valid(ref_rf_rsp_valid),
      .ref_rf_rsp_data0(ref_rf_rsp_data0),
      .ref_rf_rsp_data1(ref_rf_rsp_data1),
      .m_axi_awid      (awid),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_bid       (bid),
      .m_axi_bresp     (bresp),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .m_axi_arid      (arid),
      .m_axi_araddr    (araddr),
      .m_axi_arlen     (arlen),
      .m_axi_arsize    (arsize),
      .m_axi_arburst   (arburst),
      .m_axi_arcache   (arcache),
      .m_axi_arprot    (arprot),
      .m_axi_arvalid   (arvalid),
      .m_axi_arready   (arready),
      .m_axi_rid       (rid),
      .m_axi_rdata     (rdata),
      .m_axi_rresp     (rresp),
      .m_axi_rlast     (rlast),
      .m_axi_rvalid    (rvalid),
      .m_axi_rready    (rready),
      .ref_buf_valid   (ref_buf_valid),
      .ref_ev          (ref_ev)
  );

  // ERRORS
  int errors = 0;
  int max_errors = 20;

  task automatic fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors > max_errors) begin
      $display("TEST FAILED (too many errors)");
      $finish;
    end
  endtask

  // COMPANDING MODEL
  function automatic logic [15:0] compand(logic [19:0] p);
    int k;
    longint c;
    if (p < 20'h4000) return p[15:0];
    k = 19;
    while (p < (20'd1 << k)) k--;
    c = 16384 + 8192 * (k - 14) + ((longint'(p) - (longint'(1) << k) + (longint'(1) << (k - 14))) >> (k - 13));
    return (c > 65535) ? 16'hFFFF : c[15:0];
  endfunction

  function automatic logic [19:0] decompand(logic [15:0] c);
    int k;
    int m;
    if (c < 16384) return {4'd0, c};
    k = 14 + ((int'(c) - 16384) >> 13);
    m = (int'(c) - 16384) & 8191;
    return 20'((1 << k) + (m << (k - 13)));
  endfunction

  function automatic int mirror(int v, int n);
    if (v < 0) v = -v;
    else if (v >= n) v = 2 * n - 2 - v;
    if (v < 0) v = -v;
    else if (v >= n) v = 2 * n - 2 - v;
    return v;
  endfunction

  // CONFIGURATION
  typedef struct {
    int width;
    int height;
    int frac;
    bit restart;
    logic [31:0] base_a;
    logic [31:0] base_b;
    int pitch;
    int rd_wdog;
    int wr_wdog;
    int deadline;
  } cfg_t;

  function automatic logic [ANT_CFG_W-1:0] pack_cfg(cfg_t c);
    logic [ANT_CFG_W-1:0] b;
    b = '0;
    b[ANT_CFG_EN_LSB] = 1'b1;
    b[ANT_CFG_FRAC_LSB+:ANT_CFG_FRAC_W] = c.frac[1:0];
    b[ANT_CFG_RESTART_LSB] = c.restart;
    b[ANT_CFG_WIDTH_LSB+:ANT_CFG_WIDTH_W] = c.width[11:0];
    b[ANT_CFG_HEIGHT_LSB+:ANT_CFG_HEIGHT_W] = c.height[11:0];
    b[ANT_CFG_BASE_A_LSB+:ANT_CFG_BASE_W] = c.base_a;
    b[ANT_CFG_BASE_B_LSB+:ANT_CFG_BASE_W] = c.base_b;
    b[ANT_CFG_PITCH_LSB+:ANT_CFG_PITCH_W] = c.pitch[15:0];
    b[ANT_CFG_RD_WDOG_LSB+:ANT_CFG_WDOG_W] = c.rd_wdog[15:0];
    b[ANT_CFG_WR_WDOG_LSB+:ANT_CFG_WDOG_W] = c.wr_wdog[15:0];
    b[ANT_CFG_DEADLINE_LSB+:ANT_CFG_DEADLINE_W] = c.deadline[19:0];
    return b;
  endfunction

  // AXI4 MEMORY RESPONDER
  logic [255:0] mem[logic [26:0]];
  typedef struct {
    logic [31:0] addr;
    int len;
    longint due;
    logic [1:0] resp;
  } burst_t;
  typedef struct {
    logic [255:0] data;
    logic [31:0] strb;
    logic last;
  } w_beat_t;
  burst_t aw_q[$];
  w_beat_t w_held[$];
  int w_held_last = 0;  // bursts whose last W beat is held
  burst_t b_q[$];
  burst_t r_q[$];
  int w_beat = 0;
  int r_beat = 0;
  bit w_err_acc = 0;
  logic [31:0] rd_err_lo = 32'hFFFF_FFFF;
  logic [31:0] rd_err_hi = 32'h0;
  logic [31:0] wr_err_lo = 32'hFFFF_FFFF;
  logic [31:0] wr_err_hi = 32'h0;
  bit hang_r = 0;
  bit hang_w = 0;
  bit hang_b = 0;
  logic [31:0] hold_b_lo = 32'hFFFF_FFFF;  // B of a burst in this range, and all behind it, held
  logic [31:0] hold_b_hi = 32'h0;
  bit hang_aw = 0;
  bit hang_ar = 0;
  bit aw_after_w = 0;  // AWREADY only after a W beat of that burst has been offered
  bit r_one = 0;  // one R beat goes out although R hangs
  int aw_hs_count = 0;
  int w_end_count = 0;
  bit w_seen = 0;  // a W beat of the burst whose AW is next has been offered
  int aw_after_w_taken = 0;  // AW handshakes after a W beat of their burst was taken
  bit hang_w_only = 0;
  int lat_min = 100;
  int lat_max = 400;
  int stall_pct = 20;
  longint last_r_due = 0;
  longint last_b_due = 0;

  function automatic logic [1:0] err_resp(logic [31:0] a, logic [31:0] lo, logic [31:0] hi);
    if (a >= lo && a <= hi) return a[9] ? ANT_AXI_RESP_DECERR : ANT_AXI_RESP_SLVERR;
    return ANT_AXI_RESP_OKAY;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      w_held.delete();
      b_q.delete();
      r_q.delete();
      w_held_last = 0;
      w_beat = 0;
      r_beat  <= 0;
      awready <= 0;
      wready  <= 0;
      arready <= 0;
      bvalid  <= 0;
      rvalid  <= 0;
      rlast   <= 0;
      last_r_due = 0;
      last_b_due = 0;
      aw_hs_count = 0;
      w_end_count = 0;
      w_seen = 0;
    end else begin
      // AW and AR
      w_seen = w_seen || (wvalid && w_end_count == aw_hs_count);
      if (awvalid && awready) begin
        burst_t bu;
        if (w_held.size() != 0) aw_after_w_taken++;
        aw_hs_count++;
        w_seen = 0;
        bu.addr = awaddr;
        bu.len  = int'(awlen) + 1;
        bu.due  = 0;
        bu.resp = err_resp(awaddr, wr_err_lo, wr_err_hi);
        aw_q.push_back(bu);
        if (awaddr[11:0] + bu.len * 32 > 4096) fail("AW crosses 4 KB");
        if (awsize != 3'd5 || awburst != 2'b01 || awid != 0 || awcache != 4'b0011 || awprot != 0)
          fail("AW attributes");
      end
      if (arvalid && arready) begin
        burst_t bu;
        bu.addr = araddr;
        bu.len  = int'(arlen) + 1;
        bu.due  = cycle + $urandom_range(lat_max, lat_min);
        if (bu.due < last_r_due) bu.due = last_r_due;
        last_r_due = bu.due;
        bu.resp = err_resp(araddr, rd_err_lo, rd_err_hi);
        r_q.push_back(bu);
        if (araddr[11:0] + bu.len * 32 > 4096) fail("AR crosses 4 KB");
        if (arsize != 3'd5 || arburst != 2'b01 || arid != 0 || arcache != 4'b0011 || arprot != 0)
          fail("AR attributes");
      end
      awready <= !hang_w && !hang_aw && (!aw_after_w || w_seen) && ($urandom_range(99) >= stall_pct);
      arready <= !hang_ar && ($urandom_range(99) >= stall_pct);

      // W
      // W beats can come before their AW, by one burst at most, so they wait here for it.
      if (wvalid && wready) begin
        w_beat_t wb;
        if (w_held_last > 0) fail("W beat more than one burst ahead of the AW handshakes");
        wb.data = wdata;
        wb.strb = wstrb;
        wb.last = wlast;
        w_held.push_back(wb);
        if (wlast) begin
          w_held_last++;
          w_end_count++;
        end
      end
      while (aw_q.size() != 0 && w_held.size() != 0) begin
        w_beat_t wb;
        logic [26:0] idx;
        wb  = w_held.pop_front();
        idx = 27'(aw_q[0].addr >> 5) + 27'(w_beat);
        if (!mem.exists(idx)) mem[idx] = '0;
        for (int i = 0; i < 32; i++) if (wb.strb[i]) mem[idx][8*i+:8] = wb.data[8*i+:8];
        if (wb.last != (w_beat == aw_q[0].len - 1)) fail("WLAST position");
        if (wb.last) w_held_last--;
        if (w_beat == aw_q[0].len - 1) begin
          burst_t bu;
          bu = aw_q.pop_front();
          bu.due = cycle + $urandom_range(lat_max, lat_min);
          if (bu.due < last_b_due) bu.due = last_b_due;
          last_b_due = bu.due;
          b_q.push_back(bu);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      wready <= !hang_w && !hang_w_only && ($urandom_range(99) >= stall_pct);

      // B
      if (bvalid && bready) begin
        bvalid <= 0;
        void'(b_q.pop_front());
      end else if (!bvalid && !hang_b && b_q.size() > 0 && b_q[0].due <= cycle
          && !(b_q[0].addr >= hold_b_lo && b_q[0].addr <= hold_b_hi)) begin
        bvalid <= 1;
        bresp  <= b_q[0].resp;
      end

      // R
      if (rvalid && rready) begin
        rvalid <= 0;
        if (r_beat == r_q[0].len - 1) begin
          void'(r_q.pop_front());
          r_beat <= 0;
        end else begin
          r_beat <= r_beat + 1;
        end
      end else if (!rvalid && (!hang_r || r_one) && r_q.size() > 0 && r_q[0].due <= cycle && $urandom_range(
              99
          ) >= stall_pct) begin
        logic [26:0] idx;
        idx = 27'(r_q[0].addr >> 5) + 27'(r_beat);
        r_one = 0;
        rvalid <= 1;
        rdata  <= mem.exists(idx) ? mem[idx] : {8{32'hDEAD_BEEF}};
        rresp  <= r_q[0].resp;
        rlast  <= (r_beat == r_q[0].len - 1);
      end
    end
  end

  // RESET BEHAVIOUR
  always @(posedge clk) begin
    if (!rst_n) begin
      if (awvalid || wvalid || arvalid || bready || rready || ref_wr_ready || ref_mc_req_ready
          || ref_rf_req_ready || ref_dec_valid || ref_mc_rsp_valid || ref_rf_rsp_valid || ref_fill_valid)
        fail("valid or ready asserted in reset");
    end
  end

  // EVENTS
  int ev_count[6];

  always @(posedge clk) begin
    if (rst_n) for (int i = 0; i < 6; i++) if (ref_ev[i]) ev_count[i]++;
  end

  // FRAME STATE OF THE MODEL
  logic [19:0] pix[2][MaxH][MaxW];  // last frame written to each buffer
  cfg_t cur_cfg;
  int frame_no = 0;
  bit cur_use;
  int cur_fail_line = -1;  // first failing line of the current fill, -1 if none
  bit cur_fail_known = 1;  // fail line predicted exactly

  // MC RESPONSES
  typedef struct {
    longint taken;
    logic [ANT_MDATA_W-1:0] data;
    bit ok;
    bit check_ok;
  } mc_exp_t;
  mc_exp_t mc_q[$];
  int mc_checked = 0;
  int mc_ok_seen = 0;
  int mc_bad_seen = 0;

  always @(posedge clk) begin
    if (rst_n && ref_mc_rsp_valid) begin
      if (mc_q.size() == 0) begin
        fail("MC response without request");
      end else begin
        mc_exp_t e;
        e = mc_q.pop_front();
        if (cycle - e.taken != McLatency) fail($sformatf("MC latency %0d", cycle - e.taken));
        if (e.check_ok && ref_mc_rsp_ok != e.ok)
          fail($sformatf("MC ok %0b expected %0b", ref_mc_rsp_ok, e.ok));
        if (ref_mc_rsp_ok && e.ok && ref_mc_rsp_data != e.data)
          fail($sformatf("MC data %h expected %h", ref_mc_rsp_data, e.data));
        if (ref_mc_rsp_ok) mc_ok_seen++;
        else mc_bad_seen++;
        mc_checked++;
      end
    end
  end

  // FILL STREAM
  // The counts and the buffer read restart with each decision, since the fill starts with it and
  // can run on after the frame's last write beat. A line is filled when the beat of its last word
  // arrives, and a stop beat names the first line not filled.
  int fill_rd_buf = 1;
  int fill_checked = 0;
  int fill_lines = 0;
  int fill_stops = 0;
  int fill_stop_line = -1;
  longint fill_stop_cycle = -1;
  int stops_checked = 0;
  logic dec_valid_q = 0;

  always @(posedge clk) begin
    dec_valid_q <= ref_dec_valid;
    if (rst_n && ref_fill_valid && ref_fill_word == FillStop) begin
      if (!cur_use) fail("stop beat in a frame without reference");
      if (fill_stops != 0) fail("second stop beat in a frame");
      if (int'(ref_fill_line) != fill_lines)
        fail($sformatf("stop beat line %0d, %0d lines filled", ref_fill_line, fill_lines));
      fill_stops++;
      fill_stop_line  = int'(ref_fill_line);
      fill_stop_cycle = cycle;
    end else if (rst_n && ref_fill_valid) begin
      logic [255:0] exp_word;
      for (int i = 0; i < 16; i++)
      exp_word[16*i+:16] = compand(pix[fill_rd_buf][ref_fill_line][16*ref_fill_word+i]);
      if (!cur_use) fail("fill beat in a frame without reference");
      else if (ref_fill_data != exp_word)
        fail($sformatf("fill data line %0d word %0d", ref_fill_line, ref_fill_word));
      if (fill_stops != 0) fail("fill beat after the stop beat");
      if (int'(ref_fill_word) == cur_cfg.width / 16 - 1) fill_lines++;
      fill_checked++;
    end
    if (rst_n && ref_dec_valid && !dec_valid_q) begin
      fill_rd_buf = (frame_no % 2) ? 0 : 1;
      fill_lines = 0;
      fill_stops = 0;
      fill_stop_line = -1;
      fill_stop_cycle = -1;
    end
  end

  // A frame sends one stop beat when its fill fails and none otherwise.
  task automatic check_fill_stop();
    int want;
    want = (cur_use && (cur_fail_line >= 0 || !cur_fail_known)) ? 1 : 0;
    if (fill_stops != want) fail($sformatf("%0d stop beats, expected %0d", fill_stops, want));
    else if (want == 1 && cur_fail_line >= 0 && fill_stop_line != cur_fail_line)
      fail($sformatf("stop beat line %0d, fill failed at %0d", fill_stop_line, cur_fail_line));
    if (want == 1) stops_checked++;
  endtask

  // ABANDON MONITOR
  // Records, while armed, the first AR handshake, the first error beat, the last cycle a new AR
  // appeared and the band writes. A hit is a watchdog expiry or a first error in a cycle in which
  // the fill walk would otherwise have decided its next read.
  bit ab_on = 0;
  longint ab_first_ar;
  longint ab_err_cycle;
  longint ab_last_new_ar;
  int ab_fill;
  int ab_hit;
  logic ab_ar_held = 0;

  always @(posedge clk) begin
    ab_ar_held <= arvalid && !arready;
    if (rst_n && ab_on) begin
      if (arvalid && !ab_ar_held) ab_last_new_ar = cycle;
      if (arvalid && arready && ab_first_ar < 0) ab_first_ar = cycle;
      if (rvalid && rready && rresp[1] && ab_err_cycle < 0) ab_err_cycle = cycle;
      if (ref_fill_valid && ref_fill_word != FillStop) ab_fill++;
      if ((dut.u_fill.rd_wdog_fire || (dut.u_fill.rd_err && !dut.u_fill.fill_failed_q))
          && dut.u_fill.fl_run_q && !dut.u_fill.fl_arvalid_q && !dut.u_fill.fill_giveup_q
          && dut.u_fill.fl_slot_free && dut.u_fill.fl_count < 5'd16)
        ab_hit++;
    end
  end

  // WRITE GIVE-UP MONITOR
  // A new AW must not appear in a write give-up, nor in the cycle before its EV_WR_WDOG pulse,
  // which is the cycle after the expiry. A hit is an expiry in a cycle in which the write path
  // would otherwise have decided its next AW.
  logic wg_aw_q = 0;
  logic wg_new_aw_q = 0;
  int wg_hit = 0;
  longint wg_trace_end = -1;  // last cycle printed after a held beat
  wire wg_new_aw = awvalid && !wg_aw_q;
  wire wg_aw_due = !dut.u_wr.wr_awvalid_q && !dut.u_wr.wr_giveup_q && dut.u_wr.wr_job_in_ready
      && dut.u_wr.wr_burst_words != 5'd0 && dut.u_wr.wr_avail_q >= {5'd0, dut.u_wr.wr_burst_words}
      && dut.u_wr.wr_ledger_total < 6'd16;

  always @(posedge clk) begin
    wg_aw_q <= awvalid;
    wg_new_aw_q <= rst_n && wg_new_aw;
    if (rst_n && wg_new_aw && dut.u_wr.wr_giveup_q) fail("new AW in the write give-up");
    if (rst_n && ref_ev[3] && wg_new_aw_q) fail("new AW in the cycle after the write watchdog");
    if (rst_n && dut.u_wr.wr_wdog_fire && wg_aw_due) wg_hit++;
    if (rst_n && cycle <= wg_trace_end && (dut.u_wr.wr_wdog_fire || wg_aw_due))
      $display("[%0d] write path: AW due %0b, wr_aw_go %0b, wr_wdog_fire %0b, count %0d", cycle,
               wg_aw_due, dut.u_wr.wr_aw_go, dut.u_wr.wr_wdog_fire, dut.u_wr.wr_wdog_cnt_q);
  end

  // WRITE BLOCK MONITOR
  // Applies the blocked-cycle rule of the write watchdog to the bus. The ledger is counted from
  // AW and B handshakes. A deadline runs from the cycle after the later of the last W beat and the
  // AW handshake of the frame's last burst, unless a give-up is pending, up to and including the
  // cycle of that burst's B (the B that empties the ledger as it stood when the deadline started)
  // or of the expiry. Events reach ref_ev two cycles after their cause, so each cycle is judged
  // two cycles late together with the events of the current cycle.
  typedef struct {
    bit moving;
    bit offered;
    bit b;
    bit tail_w;
    int out;
    int limit;
  } wb_sample_t;
  wb_sample_t wb_hist[$];
  logic [31:0] wb_aw_addr[$];
  int wb_w_ends = 0;  // bursts whose last W beat came before their AW handshake
  int wb_out = 0;
  bit wb_tail_q = 0;
  bit wb_dl = 0;
  bit wb_pending = 0;
  int wb_run = 0;
  int wb_run_prev = 0;
  int wb_dl_left = 0;
  int wb_fires = 0;
  int wb_ledger_fires = 0;
  int wb_b_at_limit = 0;
  int wb_checked = 0;
  int aw_count = 0;
  int aw_in_range = 0;  // AW handshakes with an address from aw_lo to aw_hi
  logic [31:0] aw_lo = 32'hFFFF_FFFF;
  logic [31:0] aw_hi = 32'h0;

  function automatic logic [31:0] tail_addr();
    int words;
    words = int'(dut.ctx_width_q) / 16;
    return dut.ctx_base_wr_q + 32'((int'(dut.ctx_height_q) - 1) * int'(dut.ctx_pitch_q))
        + 32'(((words - 1) / 16) * 512);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_hist.delete();
      wb_aw_addr.delete();
      wb_w_ends = 0;
      wb_out = 0;
      wb_tail_q = 0;
      wb_dl = 0;
      wb_pending = 0;
      wb_run = 0;
    end else begin
      wb_sample_t smp;
      bit dl;
      bit blocked;
      bit fire;
      smp.moving = (awvalid && awready) || (wvalid && wready);
      smp.offered = awvalid || wvalid;
      smp.b = bvalid && bready;
      smp.out = wb_out;
      smp.limit = (dut.ctx_wr_wdog_q == 0) ? 1 : int'(dut.ctx_wr_wdog_q);
      smp.tail_w = 0;
      if (awvalid && awready) begin
        wb_aw_addr.push_back(awaddr);
        aw_count++;
        if (awaddr >= aw_lo && awaddr <= aw_hi) aw_in_range++;
      end
      if (wvalid && wready && wlast) wb_w_ends++;
      while (wb_w_ends != 0 && wb_aw_addr.size() != 0) begin
        logic [31:0] a;
        a = wb_aw_addr.pop_front();
        wb_w_ends--;
        if (a == tail_addr()) smp.tail_w = 1;
      end
      wb_out += int'(awvalid && awready) - int'(smp.b);
      wb_hist.push_back(smp);

      if (wb_hist.size() > 2) begin
        smp = wb_hist.pop_front();
        fire = ref_ev[3];
        dl = wb_dl || (wb_tail_q && !wb_pending);
        if (dl && !wb_dl) wb_dl_left = smp.out;
        if (dl && smp.b) wb_dl_left--;
        blocked = !smp.moving && (smp.offered || (smp.out == 16 && !smp.b && !dl));
        wb_run = blocked ? wb_run + 1 : 0;
        if (!smp.moving && !smp.offered && smp.out == 16 && smp.b && !dl && !wb_pending
            && wb_run_prev == smp.limit - 1)
          wb_b_at_limit++;
        if (fire && !(blocked && wb_run >= smp.limit && !wb_pending))
          fail($sformatf("EV_WR_WDOG after %0d blocked cycles, limit %0d, give-up pending %0b",
                         wb_run, smp.limit, wb_pending));
        if (!fire && blocked && wb_run >= smp.limit && !wb_pending)
          fail($sformatf("write path blocked %0d cycles (ledger %0d) without EV_WR_WDOG", wb_run,
                         smp.out));
        if (fire) begin
          wb_fires++;
          if (smp.out == 16 && !smp.offered) wb_ledger_fires++;
          wb_pending = 1;
        end else if (wb_pending && smp.out == 0 && !smp.offered) begin
          wb_pending = 0;
        end
        wb_dl = dl && wb_dl_left != 0 && !ref_ev[4];
        wb_tail_q = smp.tail_w;
        wb_run_prev = wb_run;
        wb_checked++;
      end
    end
  end

  // READ WAIT MONITOR
  // Applies the read watchdog rule to the bus. A cycle waits when an AR is offered or reads are
  // outstanding and neither an AR handshake nor an R beat happens, and the expiry is the cycle
  // in which the waiting run reaches the limit, with no give-up pending. The give-up lasts until
  // no AR is offered or outstanding. Each cycle is judged two cycles late against EV_RD_WDOG.
  int rw_out = 0;
  int rw_run = 0;
  bit rw_pending = 0;
  bit rw_hist[$];
  int rw_fires = 0;
  longint rw_expiry = -1;  // last expiry

  always @(posedge clk) begin
    if (!rst_n) begin
      rw_hist.delete();
      rw_out = 0;
      rw_run = 0;
      rw_pending = 0;
    end else begin
      bit waiting;
      bit fire;
      int limit;
      limit = (dut.ctx_rd_wdog_q == 0) ? 1 : int'(dut.ctx_rd_wdog_q);
      waiting = (arvalid || rw_out != 0) && !(arvalid && arready) && !(rvalid && rready);
      rw_run = waiting ? rw_run + 1 : 0;
      fire = waiting && rw_run >= limit && !rw_pending;
      if (fire) begin
        rw_fires++;
        rw_expiry = cycle;
      end
      rw_pending = fire || (rw_pending && (rw_out != 0 || arvalid));
      rw_out += int'(arvalid && arready) - int'(rvalid && rready && rlast);
      rw_hist.push_back(fire);
      if (rw_hist.size() > 2) begin
        bit want;
        want = rw_hist.pop_front();
        if (want && !ref_ev[2]) fail("read path waited out its watchdog without EV_RD_WDOG");
        if (!want && ref_ev[2]) fail("EV_RD_WDOG without the read path waiting out its watchdog");
      end
    end
  end

  // READ ABORT MONITOR
  // Records, while armed, the decision cycle, the first read error beat, the first AR offered
  // with its address and handshake, new ARs after the decision, band writes and stop beats.
  bit ra_on = 0;
  longint ra_dec;
  longint ra_err;
  longint ra_wdog_ev;
  int ra_ar_dropped;
  longint ra_ar_first;
  longint ra_ar_hs;
  logic [31:0] ra_ar_addr;
  logic [31:0] ra_ar_hs_addr;
  int ra_new_ar;
  int ra_new_ar_after_dec;
  int ra_fill;
  int ra_stops;
  longint ra_stop_cycle;
  int ra_stop_line;
  logic ra_ar_held = 0;

  task automatic ra_arm();
    ra_dec = -1;
    ra_err = -1;
    ra_wdog_ev = -1;
    ra_ar_dropped = 0;
    ra_ar_first = -1;
    ra_ar_hs = -1;
    ra_new_ar = 0;
    ra_new_ar_after_dec = 0;
    ra_fill = 0;
    ra_stops = 0;
    ra_stop_cycle = -1;
    ra_stop_line = -1;
    ra_on = 1;
  endtask

  always @(posedge clk) begin
    ra_ar_held <= arvalid && !arready;
    if (rst_n && ra_on) begin
      if (dut.ref_dec_go && ra_dec < 0) ra_dec = cycle;
      if (rvalid && rready && rresp[1] && ra_err < 0) ra_err = cycle;
      if (ref_ev[2] && ra_wdog_ev < 0) ra_wdog_ev = cycle;
      if (ra_ar_first >= 0 && ra_ar_hs < 0 && !arvalid) ra_ar_dropped++;
      if (arvalid && !ra_ar_held) begin
        ra_new_ar++;
        if (ra_dec >= 0) ra_new_ar_after_dec++;
        if (ra_ar_first < 0) begin
          ra_ar_first = cycle;
          ra_ar_addr  = araddr;
        end
      end
      if (arvalid && arready && ra_ar_hs < 0) begin
        ra_ar_hs = cycle;
        ra_ar_hs_addr = araddr;
      end
      if (ref_fill_valid && ref_fill_word == FillStop) begin
        ra_stops++;
        ra_stop_cycle = cycle;
        ra_stop_line  = int'(ref_fill_line);
      end else if (ref_fill_valid) begin
        ra_fill++;
      end
    end
  end

  // DECISION RACE MONITOR
  // Records whether a read abort fell in the cycle of a frame's decision.
  bit race_on = 0;
  bit race_landed = 0;

  always @(posedge clk) begin
    if (rst_n && race_on && dut.ref_dec_go && dut.ref_rd_abort) race_landed = 1;
  end

  // REFINE RESPONSES
  typedef struct {
    longint taken;
    logic [48*16-1:0] d0;
    logic [48*16-1:0] d1;
  } rf_exp_t;
  rf_exp_t rf_q[$];
  int rf_checked = 0;

  always @(posedge clk) begin
    if (rst_n && ref_rf_rsp_valid) begin
      if (rf_q.size() == 0) begin
        fail("refine response without request");
      end else begin
        rf_exp_t e;
        e = rf_q.pop_front();
        if (cycle - e.taken != McLatency) fail("refine latency");
        if (ref_rf_rsp_data0 != e.d0 || ref_rf_rsp_data1 != e.d1) fail("refine data");
        rf_checked++;
      end
    end
  end

  // DRIVERS
  // Inputs change at the falling edge; ready is sampled shortly after and holds until the rising edge.
  task automatic wait_ready(ref logic ready_sig, input string what);
    int spins;
    spins = 0;
    #0.2;
    while (!ready_sig) begin
      @(negedge clk);
      #0.2;
      spins++;
      if (spins > 200000) begin
        fail({"stuck waiting for ", what});
        $display(
            "wr used %0d avail %0d awvalid %0d wvalid %0d live %0d stale %0d giveup %0d discard %0d sof_allow %0d jobs %0d wj %0d/%0d",
            dut.u_wr.wr_used_q, dut.u_wr.wr_avail_q, awvalid, wvalid, dut.u_wr.wr_live_q,
            dut.u_wr.wr_stale_q, dut.u_wr.wr_giveup_q, dut.u_wr.wr_discard_q, dut.ref_sof_allow_q,
            dut.u_wr.wr_job_count, dut.u_wr.wr_wj_active_q, dut.u_wr.wr_wj_left_q);
        $display("sb %h valid %0d ready %0d dec_valid %0d open %0d prev_done %0d aw_q %0d b_q %0d",
                 tnr_wr_sb, tnr_wr_valid, ref_wr_ready, ref_dec_valid, dut.ref_open_q,
                 dut.ref_prev_done_q, aw_q.size(), b_q.size());
        $finish;
      end
    end
  endtask

  logic [19:0] new_pix[MaxH][MaxW];

  task automatic pulse_fs(int n, cfg_t c);
    cfg_bank[n%2] = pack_cfg(c);
    @(negedge clk);
    ing_fs_valid  = 1;
    ing_fs_parity = n[0];
    @(negedge clk);
    ing_fs_valid = 0;
  endtask

  task automatic take_decision(output bit use_ref);
    longint t0;
    t0 = cycle;
    while (!ref_dec_valid) begin
      @(negedge clk);
      if (cycle - t0 > 200000) begin
        fail("no decision");
        $finish;
      end
    end
    repeat ($urandom_range(3)) @(negedge clk);
    use_ref = ref_dec_use_ref;
    me_dec_ready = 1;
    @(negedge clk);
    me_dec_ready = 0;
  endtask

  function automatic logic [19:0] rand_pix();
    int k;
    k = $urandom_range(20, 0);
    if (k == 20) return 20'hFFFFF;
    if (k < 14) return 20'($urandom_range(16383));
    return 20'((1 << k) + $urandom_range((1 << k) - 1));
  endfunction

  // One MC request, its expectation computed from the stored previous frame.
  task automatic mc_request(int y, int b, int mvx, int mvy, int par);
    mc_exp_t e;
    int rd_buf;
    int r;
    int row;
    rd_buf = par ? 0 : 1;
    tnr_mc_req_valid = 1;
    tnr_mc_req_line = y[11:0];
    tnr_mc_req_beat = b[9:0];
    tnr_mc_req_mvx = mvx[5:0];
    tnr_mc_req_mvy = mvy[5:0];
    r = mirror(y + mvy, cur_cfg.height);
    for (int k = 0; k < 4; k++)
      e.data[20*k+:20] = decompand(compand(pix[rd_buf][r][mirror(4*b+k+mvx, cur_cfg.width)]));
    row = y / 16;
    e.ok = cur_use && (cur_fail_line < 0 || row < ((cur_fail_line < 16) ? 0 : (cur_fail_line - 16) / 16));
    e.check_ok = cur_fail_known;
    wait_ready(mc_ready_w, "MC ready");
    e.taken = cycle;
    mc_q.push_back(e);
    @(negedge clk);
    tnr_mc_req_valid = 0;
  endtask

  task automatic rf_request(int l0, int l1, int x, int par);
    rf_exp_t e;
    int rd_buf;
    rd_buf = par ? 0 : 1;
    me_rf_req_valid = 1;
    me_rf_req_line0 = l0[11:0];
    me_rf_req_line1 = l1[11:0];
    me_rf_req_x = x[12:0];
    for (int i = 0; i < 48; i++) begin
      e.d0[16*i+:16] = compand(pix[rd_buf][l0][mirror(x+i, cur_cfg.width)]);
      e.d1[16*i+:16] = compand(pix[rd_buf][l1][mirror(x+i, cur_cfg.width)]);
    end
    wait_ready(rf_ready_w, "refine ready");
    e.taken = cycle;
    rf_q.push_back(e);
    @(negedge clk);
    me_rf_req_valid = 0;
  endtask

  longint wr_wait_max = 0;  // longest wait of a beat other than SOF for ref_wr_ready

  task automatic write_line(int y, int par, bit fault);
    int beats;
    longint t_wait;
    beats = cur_cfg.width / 4;
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(99) < 15) @(negedge clk);
      if (y == hold_line && b == hold_beat) begin
        longint t0;
        t0 = cycle;
        while (dut.u_wr.wr_wdog_cnt_q != 16'(hold_count)) begin
          if (cycle - t0 > 5000) begin
            fail("held beat: write watchdog count not reached");
            break;
          end
          @(negedge clk);
        end
      end
      tnr_wr_valid = 1;
      for (int k = 0; k < 4; k++) tnr_wr_data[20*k+:20] = new_pix[y][4*b+k];
      tnr_wr_sb = '0;
      tnr_wr_sb[ANT_SB_SOF] = (y == 0 && b == 0);
      tnr_wr_sb[ANT_SB_SOL] = (b == 0);
      tnr_wr_sb[ANT_SB_EOL] = (b == beats - 1);
      tnr_wr_sb[ANT_SB_EOF] = (y == cur_cfg.height - 1 && b == beats - 1);
      tnr_wr_sb[ANT_SB_PAR] = par[0];
      tnr_wr_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W] = y[11:0];
      tnr_wr_sb[ANT_SB_FAULT] = fault && tnr_wr_sb[ANT_SB_EOF];
      t_wait = cycle;
      wait_ready(wr_ready_w, "write ready");
      if (!tnr_wr_sb[ANT_SB_SOF] && cycle - t_wait > wr_wait_max) wr_wait_max = cycle - t_wait;
      if (y == hold_line && b == hold_beat) begin
        $display("[%0d] held beat taken, write watchdog count %0d", cycle, dut.u_wr.wr_wdog_cnt_q);
        wg_trace_end = cycle + 6;
      end
      @(negedge clk);
      tnr_wr_valid = 0;
    end
  endtask

  // Runs one frame from its decision to its last write beat; opens the next frame halfway
  // unless hold_next_fs is set. With skip_mc the frame sends no MC or refine request.
  bit hold_next_fs = 0;
  bit skip_mc = 0;
  int hold_line = -1;  // beat held until the write watchdog count reaches hold_count
  int hold_beat = 0;
  int hold_count = 0;

  task automatic run_frame(cfg_t c, cfg_t next_c, bit fault, output bit use_ref);
    int par;
    int mvx;
    int mvy;
    par = frame_no % 2;
    cur_cfg = c;
    take_decision(use_ref);
    cur_use = use_ref;
    for (int y = 0; y < c.height; y++) for (int x = 0; x < c.width; x++) new_pix[y][x] = rand_pix();
    for (int y = 0; y < c.height; y++) begin
      if (y == c.height / 2 && !hold_next_fs)
        fork
          pulse_fs(frame_no + 1, next_c);
        join_none
      if (use_ref && !skip_mc) begin
        mvx = 2 * $signed($urandom_range(16)) - 16;
        mvy = 2 * $signed($urandom_range(16)) - 16;
        for (int b = 0; b < c.width / 4; b++) begin
          if (b % 8 == 0) begin
            mvx = 2 * $signed($urandom_range(16)) - 16;
            mvy = 2 * $signed($urandom_range(16)) - 16;
          end
          mc_request(y, b, mvx, mvy, par);
        end
        if (cur_fail_line < 0 && cur_fail_known && y % 5 == 0 && y + 1 < c.height)
          rf_request(y, y + 1, 16 * $signed($urandom_range(c.width / 16 - 1)) - 16, par);
      end
      write_line(y, par, fault);
    end
    check_fill_stop();
    for (int y = 0; y < c.height; y++)
      for (int x = 0; x < c.width; x++) pix[par][y][x] = new_pix[y][x];
    frame_no++;
  endtask

  // DRAM CHECK
  task automatic check_dram(int par, cfg_t c);
    logic [31:0] base;
    int bad;
    bad  = 0;
    base = par ? c.base_b : c.base_a;
    for (int y = 0; y < c.height; y++)
      for (int w = 0; w < c.width / 16; w++) begin
        logic [ 26:0] idx;
        logic [255:0] exp_word;
        idx = 27'((base + 32'(y * c.pitch)) >> 5) + 27'(w);
        for (int i = 0; i < 16; i++) exp_word[16*i+:16] = compand(pix[par][y][16*w+i]);
        if (!mem.exists(idx) || mem[idx] != exp_word) bad++;
      end
    if (bad != 0) fail($sformatf("DRAM buffer %0d has %0d wrong words", par, bad));
  endtask

  // SCENARIO HELPERS
  bit model_valid[2];
  int steps = 0;

  task automatic expect_use(string what, bit got, bit want);
    steps++;
    if (got !== want) fail($sformatf("%s: use_ref %0b expected %0b", what, got, want));
    else $display("[%0d] frame %0d %s: use_ref %0b ok", cycle, frame_no, what, got);
  endtask

  // Waits until the last frame's writes have completed and compares DRAM.
  task automatic settle_and_check(int par, cfg_t c);
    repeat (2000) @(negedge clk);
    check_dram(par, c);
  endtask

  // One frame whose fill is abandoned while the walk keeps deciding reads: either R hangs from
  // the fill start and the watchdog (limit) expires, or the first R beat carries SLVERR. The
  // responder takes every AR at once and answers after a fixed latency, so the walk decides a
  // read every other cycle. Every AR handshake restarts the watchdog count, so a limit of 1 (or
  // 0) expires in the cycle after the first handshake, in which the walk decides its next read,
  // and larger limits expire once the walk has stopped. For SLVERR the sweep over latency moves
  // the error beat onto a decision cycle. The frame before restarts, so nothing is in flight when
  // the fill starts.
  task automatic abandon_case(cfg_t c, bit use_wdog, int limit, int latency);
    cfg_t ct;
    bit use_ref;
    int ev_before[6];
    int rd_buf;
    longint t0;
    int stops;
    int stop_line;
    longint stop_cycle;
    int fires_before;
    ct = c;
    if (use_wdog) ct.rd_wdog = limit;
    run_frame(c, ct, 0, use_ref);
    expect_use("frame before the abandoned fill", use_ref, 0);

    ev_before = ev_count;
    lat_min = latency;
    lat_max = latency;
    stall_pct = 0;
    rd_buf = (frame_no % 2) ? 0 : 1;
    if (use_wdog) begin
      hang_r = 1;
    end else begin
      rd_err_lo = (rd_buf ? c.base_b : c.base_a);
      rd_err_hi = rd_err_lo + 32'(c.width * 2 - 1);
    end
    cur_fail_line = 0;
    ab_first_ar = -1;
    ab_err_cycle = -1;
    ab_last_new_ar = -1;
    ab_fill = 0;
    ab_on = 1;
    fires_before = rw_fires;
    if (use_wdog)
      fork
        begin
          t0 = cycle;
          while (ev_count[2] == ev_before[2] && cycle - t0 < 20000) @(negedge clk);
          repeat (30) @(negedge clk);
          hang_r = 0;
        end
      join_none
    run_frame(ct, c, 0, use_ref);
    expect_use(
        use_wdog ? "frame with read watchdog in a read cycle" :
                   "frame with read error in a read cycle",
        use_ref, 1);
    // Taken before the next frame's decision restarts the fill counts.
    stops = fill_stops;
    stop_line = fill_stop_line;
    stop_cycle = fill_stop_cycle;
    wait (hang_r == 0);
    while (r_q.size() != 0 || arvalid) @(negedge clk);
    repeat (10) @(negedge clk);
    ab_on = 0;

    if (ab_first_ar < 0) fail("abandoned fill issued no read");
    if (use_wdog) begin
      if (ev_count[2] - ev_before[2] != 1) fail("EV_RD_WDOG count in a read cycle");
      if (rw_fires - fires_before != 1) fail("read watchdog expiries in a read cycle");
      // No read is decided in the expiry cycle, so none appears after it.
      if (ab_last_new_ar > rw_expiry)
        fail($sformatf("AR %0d cycles after the read watchdog expiry", ab_last_new_ar - rw_expiry));
    end else begin
      if (ev_count[0] - ev_before[0] != 1) fail("EV_RD_ERR count in a read cycle");
      if (ab_err_cycle < 0) fail("no error beat");
      if (ab_last_new_ar > ab_err_cycle)
        fail($sformatf("AR %0d cycles after the error beat", ab_last_new_ar - ab_err_cycle));
    end
    if (ab_fill != 0) fail($sformatf("%0d band writes in an abandoned fill", ab_fill));
    // The fill fails at line 0 and sends its stop beat in the cycle after the error beat or the
    // watchdog expiry.
    if (stops != 1 || stop_line != 0)
      fail($sformatf("abandoned fill: %0d stop beats, line %0d", stops, stop_line));
    else if (use_wdog && stop_cycle != rw_expiry + 1)
      fail($sformatf("stop beat %0d cycles after the read watchdog expiry", stop_cycle - rw_expiry));
    else if (!use_wdog && stop_cycle != ab_err_cycle + 1)
      fail($sformatf("stop beat %0d cycles after the error beat", stop_cycle - ab_err_cycle));
    if (ref_buf_valid != 2'b00) fail("buffers valid after an abandoned fill");

    hang_r = 0;
    rd_err_lo = 32'hFFFF_FFFF;
    rd_err_hi = 0;
    cur_fail_line = -1;
    lat_min = 100;
    lat_max = 400;
    stall_pct = 20;
  endtask

  // AR NEVER ACCEPTED
  // ARREADY is held low from before the frame's first AR and no read is outstanding, so only the
  // offered AR keeps the read path waiting. The AR stays offered until ARREADY returns, some
  // cycles after EV_RD_WDOG, and its data is discarded.
  task automatic ar_refused_case(cfg_t c, int limit);
    cfg_t ct;
    bit use_ref;
    int ev_before[6];
    int fires_before;
    ct = c;
    ct.rd_wdog = limit;
    run_frame(c, c, 0, use_ref);
    hold_next_fs = 1;
    run_frame(c, c, 0, use_ref);
    hold_next_fs = 0;
    expect_use("frame before an AR never accepted", use_ref, 1);
    while (rw_out != 0 || arvalid) @(negedge clk);

    hang_ar = 1;
    ev_before = ev_count;
    fires_before = rw_fires;
    cur_fail_line = 0;
    skip_mc = 1;
    ra_arm();
    fork
      begin
        longint t0;
        t0 = cycle;
        while (ra_wdog_ev < 0 && cycle - t0 < limit + 2000) @(negedge clk);
        @(negedge clk);
        if (ref_buf_valid != 2'b00) fail("buffers valid after the read watchdog with an AR refused");
        repeat (50) @(negedge clk);
        hang_ar = 0;
      end
    join_none
    pulse_fs(frame_no, ct);
    run_frame(ct, c, 0, use_ref);
    expect_use("frame whose AR is never accepted", use_ref, 1);
    wait (hang_ar == 0);
    while (rw_out != 0 || arvalid) @(negedge clk);
    repeat (10) @(negedge clk);
    ra_on = 0;
    skip_mc = 0;
    cur_fail_line = -1;

    // The first offered cycle is the first waiting one, so the expiry is limit - 1 cycles later.
    if (ra_ar_first < 0) begin
      fail("AR refused: no AR offered");
    end else begin
      if (ev_count[2] - ev_before[2] != 1 || rw_fires - fires_before != 1)
        fail($sformatf("AR refused: %0d EV_RD_WDOG", ev_count[2] - ev_before[2]));
      else if (ra_wdog_ev != ra_ar_first + limit + 1)
        fail($sformatf("AR refused: EV_RD_WDOG %0d cycles after the AR, watchdog %0d",
                       ra_wdog_ev - ra_ar_first, limit));
      if (ra_stops != 1 || ra_stop_line != 0 || ra_stop_cycle != ra_ar_first + limit)
        fail($sformatf("AR refused: %0d stop beats, line %0d, %0d cycles after the AR", ra_stops,
                       ra_stop_line, ra_stop_cycle - ra_ar_first));
      if (ra_new_ar != 1 || ra_ar_dropped != 0)
        fail($sformatf("AR refused: %0d ARs offered, withdrawn in %0d cycles", ra_new_ar,
                       ra_ar_dropped));
      if (ra_ar_hs <= ra_wdog_ev || ra_ar_hs_addr != ra_ar_addr)
        fail("AR refused: the offered AR was not the one accepted after the give-up");
      if (ra_fill != 0) fail($sformatf("AR refused: %0d band writes", ra_fill));
    end
    if (ref_buf_valid != 2'b00) fail("buffers valid after a frame with an AR refused");
    $display("[%0d] AR refused: EV_RD_WDOG %0d cycles after the AR was offered, accepted %0d later",
             cycle, ra_wdog_ev - ra_ar_first, ra_ar_hs - ra_wdog_ev);

    run_frame(c, c, 0, use_ref);
    expect_use("after an AR never accepted", use_ref, 0);
    run_frame(c, c, 0, use_ref);
    expect_use("two frames after an AR never accepted", use_ref, 1);
  endtask

  // AWREADY AFTER WVALID
  // The subordinate raises AWREADY only in a cycle after it has seen a W beat of that burst
  // offered, as AXI allows. A manager whose W waits for AWREADY deadlocks on it.
  task automatic aw_after_w_case(cfg_t c);
    bit use_ref;
    int ev_before[6];
    ev_before = ev_count;
    aw_after_w_taken = 0;
    aw_after_w = 1;
    run_frame(c, c, 0, use_ref);
    run_frame(c, c, 0, use_ref);
    expect_use("after a frame written with AWREADY after WVALID", use_ref, 1);
    run_frame(c, c, 0, use_ref);
    expect_use("second frame with AWREADY after WVALID", use_ref, 1);
    repeat (2000) @(negedge clk);
    aw_after_w = 0;
    check_dram(0, c);
    check_dram(1, c);
    if (ev_count[3] != ev_before[3] || ev_count[4] != ev_before[4] || ev_count[1] != ev_before[1])
      fail("AWREADY after WVALID: write event");
    if (aw_after_w_taken == 0) fail("AWREADY after WVALID: no W beat taken before its AW");
    $display("[%0d] AWREADY after WVALID: %0d AWs accepted after W beats of their burst", cycle,
             aw_after_w_taken);
  endtask

  // ABORT AROUND A FILL START
  // Frame A uses its reference and sends no MC request, and its R beats hang from its fill
  // start, so its writes complete with all its reads outstanding. Frame B is then opened, and
  // the read watchdog expiry or the release of one SLVERR beat of A's first burst is moved across
  // B's decision cycle d one cycle at a time by k. B's fill starts in d+1. An abort up to d is
  // A's, one in d+1 fails B's fill at line 0 before any AR, and later B's running fill fails,
  // except that an error beat after d+1 belongs to A's abandoned fill and is discarded. The
  // frame before A must have been run with hold_next_fs set, and so is frame C after B.
  localparam int SaWdog = 600;
  int sa_pos;  // abort cycle minus frame B's decision cycle

  task automatic start_abort_case(cfg_t c, bit use_wdog, int k);
    cfg_t ct;
    bit use_ref;
    bit b_fails;
    bit b_valid;
    int ev_before[6];
    int par_b;
    int rd_buf;
    longint abort_cycle;
    int fires_before;
    ct = c;
    ct.rd_wdog = use_wdog ? SaWdog : 30000;
    fires_before = rw_fires;
    lat_min = 20;
    lat_max = 20;
    stall_pct = 0;
    while (rw_out != 0 || arvalid) @(negedge clk);
    hang_r = 1;
    rd_buf = (frame_no % 2) ? 0 : 1;
    if (!use_wdog) begin
      rd_err_lo = rd_buf ? c.base_b : c.base_a;
      rd_err_hi = rd_err_lo + 32'(c.width * 2 - 1);
    end
    skip_mc = 1;
    pulse_fs(frame_no, ct);
    run_frame(ct, ct, 0, use_ref);
    expect_use("frame A, reads hang", use_ref, 1);
    while (aw_q.size() != 0 || b_q.size() != 0 || awvalid || wvalid || bvalid) @(negedge clk);
    repeat (5) @(negedge clk);
    if (ref_buf_valid != 2'b11 || rw_fires != fires_before)
      fail("fill start abort: buffers not valid or reads aborted before frame B");

    ev_before = ev_count;
    par_b = frame_no % 2;
    ra_arm();
    if (use_wdog) begin
      longint t0;
      t0 = cycle;
      if (rw_run >= SaWdog - k) fail("fill start abort: watchdog too close before frame B");
      while (rw_run < SaWdog - k && cycle - t0 < 4 * SaWdog) @(negedge clk);
      if (rw_run != SaWdog - k) fail("fill start abort: reads of frame A not waiting");
    end
    cfg_bank[par_b] = pack_cfg(ct);
    fork
      begin
        ing_fs_valid  = 1;
        ing_fs_parity = par_b[0];
        @(negedge clk);
        ing_fs_valid = 0;
      end
      begin
        if (!use_wdog) begin
          repeat (k) @(negedge clk);
          r_one = 1;
        end
      end
    join
    fork
      begin
        longint t0;
        t0 = cycle;
        while ((ra_dec < 0 || (use_wdog ? ra_wdog_ev : ra_err) < 0) && cycle - t0 < 100)
          @(negedge clk);
        abort_cycle = use_wdog ? rw_expiry : ra_err;
        sa_pos = (ra_dec < 0 || abort_cycle < 0) ? 99 : int'(abort_cycle - ra_dec);
        b_fails = use_wdog ? (sa_pos >= 1) : (sa_pos == 1);
        cur_fail_line = b_fails ? 0 : -1;
        repeat (3) @(negedge clk);
        if (sa_pos <= 1 || use_wdog)
          if (ref_buf_valid != 2'b00) fail("fill start abort: buffers valid after the abort");
        repeat (30) @(negedge clk);
        hang_r = 0;
        r_one = 0;
        rd_err_lo = 32'hFFFF_FFFF;
        rd_err_hi = 0;
      end
    join_none
    run_frame(ct, c, 0, use_ref);
    wait (hang_r == 0);
    while (rw_out != 0 || arvalid) @(negedge clk);
    while (aw_q.size() != 0 || b_q.size() != 0 || awvalid || wvalid || bvalid) @(negedge clk);
    repeat (10) @(negedge clk);
    ra_on = 0;
    skip_mc = 0;
    cur_fail_line = -1;
    lat_min = 100;
    lat_max = 400;
    stall_pct = 20;

    b_valid = (sa_pos <= 0) || (!use_wdog && sa_pos >= 2);
    $display("[%0d] %s %0d cycles after the decision of frame B (k %0d)", cycle,
             use_wdog ? "read watchdog expiry" : "read error beat", sa_pos, k);
    if (sa_pos == 99) begin
      fail("fill start abort: no decision or no abort");
    end else begin
      expect_use(use_wdog ? "frame B, read watchdog near its fill start" :
                            "frame B, read error near its fill start", use_ref, sa_pos >= 1);
      if (ev_count[use_wdog ? 2 : 0] - ev_before[use_wdog ? 2 : 0] != ((use_wdog || sa_pos <= 1) ? 1 : 0))
        fail($sformatf("fill start abort at %0d: %0d events", sa_pos,
                       ev_count[use_wdog ? 2 : 0] - ev_before[use_wdog ? 2 : 0]));
      if (!use_wdog && sa_pos >= 2) begin
        if (ra_stops != 0) fail($sformatf("discarded error beat at %0d: stop beat", sa_pos));
        if (ra_new_ar_after_dec == 0) fail($sformatf("discarded error beat at %0d: no AR", sa_pos));
      end else begin
        if (ra_stops != 1 || ra_stop_line != 0 || ra_stop_cycle != abort_cycle + 1)
          fail($sformatf("fill start abort at %0d: %0d stop beats, last line %0d in cycle %0d, abort in %0d",
                         sa_pos, ra_stops, ra_stop_line, ra_stop_cycle, abort_cycle));
        if (ra_new_ar_after_dec != 0)
          fail($sformatf("fill start abort at %0d: %0d ARs after the decision", sa_pos,
                         ra_new_ar_after_dec));
      end
      if (ref_buf_valid[par_b] != b_valid)
        fail($sformatf("fill start abort at %0d: frame B's buffer valid %0b", sa_pos,
                       ref_buf_valid[par_b]));
    end

    pulse_fs(frame_no, c);
    run_frame(c, c, 0, use_ref);
    expect_use("frame C after a fill start abort", use_ref, b_valid);
  endtask

  task automatic do_reset(int cycles);
    rst_n = 0;
    tnr_wr_valid = 0;
    tnr_mc_req_valid = 0;
    me_rf_req_valid = 0;
    ing_fs_valid = 0;
    mc_q.delete();
    rf_q.delete();
    repeat (cycles) @(negedge clk);
    rst_n = 1;
    frame_no = 0;
    cur_use = 0;
  endtask

  // TEST SEQUENCE
  initial begin
    cfg_t c;
    cfg_t c2;
    bit   use_ref;
    int   ev_before[6];
    int   seed;
    bit   [3:0] wr_block_cases;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("wr_block=%b", wr_block_cases)) wr_block_cases = 4'b1111;
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($urandom(seed));
    c.width = 320;
    c.height = 48;
    c.frac = 2;
    c.restart = 0;
    c.base_a = BaseA0;
    c.base_b = BaseB0;
    c.pitch = 1024;
    c.rd_wdog = 2000;
    c.wr_wdog = 2000;
    c.deadline = 3000;
    cfg_bank[0] = pack_cfg(c);
    cfg_bank[1] = pack_cfg(c);
    #0.5 rst_n = 0;
    repeat (5) @(negedge clk);
    rst_n = 1;

    // Clean frames: the first restarts, the next ones use the reference.
    pulse_fs(0, c);
    run_frame(c, c, 0, use_ref);
    expect_use("first frame after reset", use_ref, 0);
    run_frame(c, c, 0, use_ref);
    expect_use("second frame", use_ref, 1);
    check_dram(0, c);
    c2 = c;
    c2.restart = 1;
    run_frame(c, c2, 0, use_ref);
    expect_use("third frame", use_ref, 1);
    check_dram(1, c);
    run_frame(c2, c, 0, use_ref);
    expect_use("restart command", use_ref, 0);
    run_frame(c, c, 0, use_ref);
    expect_use("after restart", use_ref, 1);

    // Geometry and scale changes restart.
    c2 = c;
    c2.width = 256;
    run_frame(c, c2, 0, use_ref);
    expect_use("before width change", use_ref, 1);
    run_frame(c2, c2, 0, use_ref);
    expect_use("width change", use_ref, 0);
    c = c2;
    c2.frac = 1;
    run_frame(c, c2, 0, use_ref);
    expect_use("same width again", use_ref, 1);
    run_frame(c2, c2, 0, use_ref);
    expect_use("F change", use_ref, 0);
    c = c2;
    c2.pitch = 2048;
    run_frame(c, c2, 0, use_ref);
    expect_use("same F again", use_ref, 1);
    run_frame(c2, c2, 0, use_ref);
    expect_use("pitch change", use_ref, 0);
    c = c2;
    c2.height = 32;
    run_frame(c, c2, 0, use_ref);
    expect_use("same pitch again", use_ref, 1);
    run_frame(c2, c2, 0, use_ref);
    expect_use("height change", use_ref, 0);
    c = c2;
    c2.base_a = 32'h0040_0000;
    run_frame(c, c, 0, use_ref);
    expect_use("same height again", use_ref, 1);
    // Frame n (buffer A, old base) then frame n+1 reading A with the new base.
    if (frame_no % 2 == 1) run_frame(c, c, 0, use_ref);
    run_frame(c, c2, 0, use_ref);
    run_frame(c2, c2, 0, use_ref);
    expect_use("base change", use_ref, 0);
    c = c2;
    run_frame(c, c, 0, use_ref);
    run_frame(c, c, 0, use_ref);
    expect_use("settled after base change", use_ref, 1);

    // Ingress fault on the EOF beat keeps the buffer invalid.
    run_frame(c, c, 1, use_ref);
    expect_use("frame with FAULT", use_ref, 1);
    run_frame(c, c, 0, use_ref);
    expect_use("after FAULT frame", use_ref, 0);
    run_frame(c, c, 0, use_ref);
    expect_use("clean again", use_ref, 1);

    // Read error halfway through the band fetch.
    begin
      int bad_line;
      int rd_buf;
      bad_line = 20;
      rd_buf = (frame_no % 2) ? 0 : 1;
      rd_err_lo = (rd_buf ? c.base_b : c.base_a) + 32'(bad_line * c.pitch);
      rd_err_hi = rd_err_lo + 32'(c.width * 2 - 1);
      cur_fail_line = bad_line;
      ev_before = ev_count;
      run_frame(c, c, 0, use_ref);
      expect_use("frame with read error", use_ref, 1);
      if (ev_count[0] - ev_before[0] != 1) fail("EV_RD_ERR count");
      if (ref_buf_valid != 2'b00) fail("buffers valid after read error");
      rd_err_lo = 32'hFFFF_FFFF;
      rd_err_hi = 0;
      cur_fail_line = -1;
      run_frame(c, c, 0, use_ref);
      expect_use("after read error", use_ref, 0);
      run_frame(c, c, 0, use_ref);
      expect_use("two frames after read error", use_ref, 1);
    end

    // Write error on one burst of a frame.
    begin
      int wr_buf;
      wr_buf = frame_no % 2;
      wr_err_lo = (wr_buf ? c.base_b : c.base_a) + 32'(5 * c.pitch);
      wr_err_hi = wr_err_lo + 32'd511;
      ev_before = ev_count;
      run_frame(c, c, 0, use_ref);
      repeat (1000) @(negedge clk);
      if (ev_count[1] - ev_before[1] != 1) fail("EV_WR_ERR count");
      wr_err_lo = 32'hFFFF_FFFF;
      wr_err_hi = 0;
      run_frame(c, c, 0, use_ref);
      expect_use("after write error", use_ref, 0);
      run_frame(c, c, 0, use_ref);
      expect_use("two frames after write error", use_ref, 1);
    end

    // B deadline: responses slower than the deadline.
    begin
      c2 = c;
      c2.deadline = 20;
      run_frame(c, c2, 0, use_ref);
      ev_before = ev_count;
      lat_min   = 300;
      lat_max   = 400;
      run_frame(c2, c, 0, use_ref);
      lat_min = 100;
      repeat (1000) @(negedge clk);
      if (ev_count[4] - ev_before[4] != 1) fail("EV_B_DEADLINE count");
      run_frame(c, c, 0, use_ref);
      expect_use("after B deadline", use_ref, 0);
      run_frame(c, c, 0, use_ref);
      run_frame(c, c, 0, use_ref);
      expect_use("recovered after B deadline", use_ref, 1);
    end

    // Write watchdog: the subordinate stops taking AW and W, then recovers.
    begin
      ev_before = ev_count;
      fork
        begin
          repeat (3000) @(negedge clk);
          hang_w = 1;
          repeat (6000) @(negedge clk);
          hang_w = 0;
        end
      join_none
      run_frame(c, c, 0, use_ref);
      wait (hang_w == 0);
      repeat (2000) @(negedge clk);
      if (ev_count[3] - ev_before[3] != 1) fail("EV_WR_WDOG count");
      run_frame(c, c, 0, use_ref);
      expect_use("after write watchdog", use_ref, 0);
      run_frame(c, c, 0, use_ref);
      run_frame(c, c, 0, use_ref);
      expect_use("recovered after write watchdog", use_ref, 1);
    end

    // Write watchdog with an AW held: the AW is accepted after the give-up and its SLVERR
    // response belongs to the abandoned frame, so it raises no EV_WR_ERR.
    begin
      int wr_buf;
      bit aw_done;
      ev_before = ev_count;
      wr_buf = frame_no % 2;
      aw_done = 0;
      fork
        begin
          repeat (3000) @(negedge clk);
          hang_aw = 1;
          wait (ev_count[3] != ev_before[3]);
          @(negedge clk);
          if (!awvalid) fail("no AW held at the write watchdog");
          // Set only now: no AW has been accepted since the hang, so only the held one gets it.
          wr_err_lo = wr_buf ? c.base_b : c.base_a;
          wr_err_hi = wr_err_lo + 32'(c.height * c.pitch - 1);
          repeat (5) @(negedge clk);
          hang_aw = 0;
          while (!(awvalid && awready)) @(negedge clk);
          @(negedge clk);
          wr_err_lo = 32'hFFFF_FFFF;
          wr_err_hi = 0;
          aw_done   = 1;
        end
      join_none
      run_frame(c, c, 0, use_ref);
      wait (aw_done);
      repeat (2000) @(negedge clk);
      if (ev_count[3] - ev_before[3] != 1) fail("EV_WR_WDOG count with an AW held");
      if (ev_count[1] != ev_before[1])
        fail($sformatf(
             "%0d EV_WR_ERR for the held AW of an abandoned frame", ev_count[1] - ev_before[1]));
      run_frame(c, c, 0, use_ref);
      expect_use("after write watchdog with an AW held", use_ref, 0);
      run_frame(c, c, 0, use_ref);
      run_frame(c, c, 0, use_ref);
      expect_use("recovered after write watchdog with an AW held", use_ref, 1);
    end

    // Write watchdog expiry in a cycle in which the next AW would be decided. Only W stops, from
    // the start of line 10, so that line's burst waits on W and the watchdog runs. The last beat
    // of line 11 completes the next burst and is held until the watchdog count is a few cycles
    // below the limit. The beat raises the write buffer's count three cycles after it is taken,
    // so a lead of 4 puts the AW decision into the expiry cycle. Leads 3 and 5 are run as well,
    // so a one-cycle change in that pipeline still leaves a hit.
    begin
      int hits;
      hits = 0;
      for (int lead = 3; lead <= 5; lead++) begin
        cfg_t cw;
        longint t0;
        cw = c;
        cw.wr_wdog = 1000;
        run_frame(c, cw, 0, use_ref);
        ev_before = ev_count;
        wg_hit = 0;
        hold_line = 11;
        hold_beat = cw.width / 4 - 1;
        hold_count = cw.wr_wdog - lead;
        fork
          begin
            wait (tnr_wr_valid && tnr_wr_sb[ANT_SB_SOL]
                  && tnr_wr_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W] == 12'd10);
            hang_w_only = 1;
            t0 = cycle;
            while (ev_count[3] == ev_before[3] && cycle - t0 < 20000) @(negedge clk);
            repeat (30) @(negedge clk);
            hang_w_only = 0;
          end
        join_none
        run_frame(cw, c, 0, use_ref);
        hold_line = -1;
        wait (hang_w_only == 0);
        repeat (1000) @(negedge clk);
        if (ev_count[3] - ev_before[3] != 1) fail("EV_WR_WDOG count in an AW decision");
        $display("[%0d] lead %0d: %0d write watchdog expiries in an AW decision", cycle, lead,
                 wg_hit);
        hits += wg_hit;
        run_frame(c, c, 0, use_ref);
        expect_use("after write watchdog in an AW decision", use_ref, 0);
        run_frame(c, c, 0, use_ref);
        expect_use("recovered after write watchdog in an AW decision", use_ref, 1);
      end
      if (hits == 0) fail("no write watchdog expiry in an AW decision");
    end

    // WRITE PATH BLOCKED BY A FULL LEDGER
    // Frames of 64 lines of 320 pixels, two bursts a line, so the write buffer holds 24 lines.
    begin
      cfg_t cb;
      cfg_t cm;
      cb = c;
      cb.width = 320;
      cb.height = 64;
      cb.pitch = 1024;
      cb.wr_wdog = 300;
      run_frame(c, cb, 0, use_ref);
      run_frame(cb, cb, 0, use_ref);

      // Mid-frame: B stops from line 10 on, so after 16 bursts no AW is decided. The frame sends
      // no MC request and its watchdog is longer than the write buffer takes to fill, so the
      // stream stops as well. While B stays
      // withheld the next frame is discarded whole, and once the responses are back writing
      // resumes with the frame after.
      cm = cb;
      cm.wr_wdog = 3000;
      if (wr_block_cases[0]) begin
        int aw_before;
        int ledger_before;
        int par;
        run_frame(cb, cm, 0, use_ref);
        ev_before = ev_count;
        ledger_before = wb_ledger_fires;
        wr_wait_max = 0;
        par = frame_no % 2;
        fork
          begin
            wait (tnr_wr_valid && tnr_wr_sb[ANT_SB_SOL]
                  && tnr_wr_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W] == 12'd10);
            hang_b = 1;
          end
        join_none
        skip_mc = 1;
        run_frame(cm, cm, 0, use_ref);
        skip_mc = 0;
        if (!hang_b) fail("full ledger: B never withheld");
        repeat (20) @(negedge clk);
        if (ev_count[3] - ev_before[3] != 1) fail("EV_WR_WDOG count on a full ledger mid-frame");
        if (wb_ledger_fires - ledger_before != 1) fail("write watchdog not caused by a full ledger");
        if (wr_wait_max == 0) fail("full ledger: the write stream never stopped");
        if (wr_wait_max > cm.wr_wdog + 64)
          fail($sformatf("write stream held %0d cycles, watchdog %0d", wr_wait_max, cm.wr_wdog));
        if (ref_buf_valid[par]) fail("buffer valid after a full-ledger give-up");
        $display("[%0d] full ledger mid-frame: EV_WR_WDOG, longest stream wait %0d cycles", cycle,
                 wr_wait_max);

        aw_before = aw_count;
        run_frame(cm, cm, 0, use_ref);
        expect_use("after a full-ledger give-up", use_ref, 0);
        if (aw_count != aw_before) fail("AW issued in a frame that started in the give-up");
        if (ev_count[3] - ev_before[3] != 1) fail("second EV_WR_WDOG while the give-up is pending");

        hang_b = 0;
        while (b_q.size() != 0 || aw_q.size() != 0 || dut.u_wr.wr_giveup_q) @(negedge clk);
        aw_lo = (frame_no % 2) ? cm.base_b : cm.base_a;
        aw_hi = aw_lo + 32'(cm.height * cm.pitch - 1);
        aw_in_range = 0;
        run_frame(cm, cb, 0, use_ref);
        expect_use("first frame after the withheld responses", use_ref, 0);
        run_frame(cb, cb, 0, use_ref);
        expect_use("writing resumed after a full-ledger give-up", use_ref, 1);
        if (aw_in_range != 2 * cm.height)
          fail($sformatf("%0d bursts written after the give-up ended", aw_in_range));
        aw_lo = 32'hFFFF_FFFF;
        aw_hi = 32'h0;
      end

      // B released a few cycles before a full ledger's count expires. A B in the expiry cycle or
      // earlier restarts the count and the frame completes with no event; one cycle later gives up.
      if (wr_block_cases[1]) begin
        int hits;
        hits = 0;
        for (int lead = 1; lead <= 3; lead++) begin
          int b_before;
          int fires_before;
          b_before = wb_b_at_limit;
          fires_before = wb_fires;
          fork
            begin
              wait (tnr_wr_valid && tnr_wr_sb[ANT_SB_SOL]
                    && tnr_wr_sb[ANT_SB_LINE_LSB+:ANT_SB_LINE_W] == 12'd10);
              hang_b = 1;
              while (!(wb_out == 16 && !wvalid && !awvalid
                       && dut.u_wr.wr_wdog_cnt_q == 16'(cb.wr_wdog - lead)))
                @(negedge clk);
              hang_b = 0;
            end
          join_none
          run_frame(cb, cb, 0, use_ref);
          wait (!hang_b);
          repeat (1000) @(negedge clk);
          hits += wb_b_at_limit - b_before;
          $display("[%0d] B released %0d cycles before the limit: %0d watchdog events, %0d B in the expiry cycle",
                   cycle, lead, wb_fires - fires_before, wb_b_at_limit - b_before);
          run_frame(cb, cb, 0, use_ref);
          expect_use(wb_fires == fires_before ? "after a B just in time" : "after a B too late",
                     use_ref, wb_fires == fires_before);
          run_frame(cb, cb, 0, use_ref);
        end
        if (hits == 0) fail("no B in the cycle a full ledger's count would expire");
      end

      // B withheld from a frame's tail. With 16 held the ledger fills with the frame's last AW, its
      // deadline expires and the next frame meets 16 stale entries, so the watchdog fires exactly
      // WR_WDOG cycles after the deadline. With 6 held the next frame writes 10 bursts first.
      // Responses come fast, so only the held ones are outstanding at the deadline.
      for (int variant = 0; variant < 2; variant++) begin
        cfg_t cw;
        int held;
        int par;
        int aw_before;
        longint t_dl;
        longint t_wdog;
        if (!wr_block_cases[2+variant]) continue;
        held = variant == 0 ? 16 : 6;
        cw = cb;
        cw.deadline = 200;
        run_frame(cb, cw, 0, use_ref);
        ev_before = ev_count;
        lat_min = 30;
        lat_max = 30;
        par = frame_no % 2;
        hold_b_lo = (par ? cw.base_b : cw.base_a) + 32'((cw.height - held / 2) * cw.pitch);
        hold_b_hi = (par ? cw.base_b : cw.base_a) + 32'(cw.height * cw.pitch - 1);
        t_dl = -1;
        t_wdog = -1;
        fork
          begin
            while (!ref_ev[4]) @(negedge clk);
            t_dl = cycle;
            if (wb_out != held)
              fail($sformatf("%0d bursts outstanding at the deadline, %0d held", wb_out, held));
            while (!ref_ev[3]) @(negedge clk);
            t_wdog = cycle;
          end
        join_none
        run_frame(cw, cw, 0, use_ref);
        wr_wait_max = 0;
        run_frame(cw, cw, 0, use_ref);
        expect_use("frame after a deadline with held responses", use_ref, 0);
        repeat (20) @(negedge clk);
        if (t_dl < 0 || t_wdog < 0) fail("no B_DEADLINE or no WR_WDOG with the tail held");
        else if (variant == 0 && t_wdog - t_dl != cw.wr_wdog)
          fail($sformatf("EV_WR_WDOG %0d cycles after EV_B_DEADLINE, watchdog %0d", t_wdog - t_dl,
                         cw.wr_wdog));
        if (ev_count[3] - ev_before[3] != 1) fail("EV_WR_WDOG count with stale entries");
        if (wr_wait_max > cw.wr_wdog + 64)
          fail($sformatf("write stream held %0d cycles, watchdog %0d", wr_wait_max, cw.wr_wdog));
        $display("[%0d] %0d responses held: EV_WR_WDOG %0d cycles after EV_B_DEADLINE, longest stream wait %0d",
                 cycle, held, t_wdog - t_dl, wr_wait_max);

        aw_before = aw_count;
        run_frame(cw, cb, 0, use_ref);
        expect_use("second frame with stale entries", use_ref, 0);
        if (aw_count != aw_before) fail("AW issued in a frame that started in the give-up");
        hold_b_lo = 32'hFFFF_FFFF;
        hold_b_hi = 32'h0;
        lat_min = 100;
        lat_max = 400;
        while (b_q.size() != 0 || aw_q.size() != 0 || dut.u_wr.wr_giveup_q) @(negedge clk);
        run_frame(cb, cb, 0, use_ref);
        expect_use("first frame after the stale responses", use_ref, 0);
        run_frame(cb, cb, 0, use_ref);
        expect_use("writing resumed after stale entries", use_ref, 1);
        settle_and_check((frame_no - 1) % 2, cb);
      end

      run_frame(cb, c, 0, use_ref);
      run_frame(c, c, 0, use_ref);
      run_frame(c, c, 0, use_ref);
      expect_use("back to the narrow frames", use_ref, 1);
    end

    // Read watchdog: R stops in the middle of a fill, then recovers.
    begin
      ev_before = ev_count;
      cur_fail_known = 0;
      fork
        begin
          wait (ref_fill_valid && ref_fill_word != FillStop && ref_fill_line == 10);
          hang_r = 1;
          repeat (5000) @(negedge clk);
          hang_r = 0;
        end
      join_none
      run_frame(c, c, 0, use_ref);
      expect_use("frame with read watchdog", use_ref, 1);
      cur_fail_known = 1;
      if (ev_count[2] - ev_before[2] != 1) fail("EV_RD_WDOG count");
      run_frame(c, c, 0, use_ref);
      expect_use("after read watchdog", use_ref, 0);
      run_frame(c, c, 0, use_ref);
      expect_use("recovered after read watchdog", use_ref, 1);
    end

    // Read watchdog expiry in the cycle of the next frame's decision. The frame before sends no
    // MC request, so its writes complete while its fill still waits for R, and the next frame is
    // opened so that its decision falls in the expiry cycle. Both buffers are valid until then,
    // so only the expiry can make the decision restart.
    begin
      cfg_t   cw;
      longint t0;
      cw = c;
      cw.rd_wdog = 20000;
      run_frame(c, cw, 0, use_ref);
      expect_use("before the decision race", use_ref, 1);
      skip_mc = 1;
      hold_next_fs = 1;
      fork
        begin
          wait (ref_fill_valid && ref_fill_word != FillStop && ref_fill_line == 10);
          hang_r = 1;
        end
      join_none
      run_frame(cw, c, 0, use_ref);
      expect_use("frame whose reads hang", use_ref, 1);
      skip_mc = 0;
      hold_next_fs = 0;
      ev_before = ev_count;
      race_landed = 0;
      race_on = 1;
      t0 = cycle;
      // The expiry comes in the cycle in which the counter reaches limit - 1; the frame start
      // offered now gives its decision two cycles later.
      while (!(dut.ref_prev_done_q
          && dut.u_fill.rd_wdog_cnt_q == dut.u_fill.rd_wdog_limit - 16'd3)) begin
        if (!hang_r || dut.u_fill.fill_giveup_q || cycle - t0 > 30000) begin
          fail("decision race: watchdog not reached with the writes complete");
          break;
        end
        @(negedge clk);
      end
      if (ref_buf_valid != 2'b11) fail("decision race: buffers not valid before the expiry");
      cfg_bank[frame_no%2] = pack_cfg(c);
      ing_fs_valid = 1;
      ing_fs_parity = frame_no[0];
      @(negedge clk);
      ing_fs_valid = 0;
      while (!ref_dec_valid) @(negedge clk);
      if (ref_dec_use_ref) fail("decision race: use_ref 1 with the read watchdog expired");
      fork
        begin
          wait (ev_count[2] != ev_before[2]);
          repeat (30) @(negedge clk);
          hang_r = 0;
        end
      join_none
      run_frame(c, c, 0, use_ref);
      race_on = 0;
      if (!race_landed) fail("decision race: the expiry missed the decision cycle");
      expect_use("read watchdog in the decision cycle", use_ref, 0);
      if (ev_count[2] - ev_before[2] != 1) fail("EV_RD_WDOG count in the decision race");
      if (ev_count[5] - ev_before[5] != 1) fail("EV_REF_RESTART count in the decision race");
      run_frame(c, c, 0, use_ref);
      expect_use("after the decision race", use_ref, 1);
    end

    // Watchdog expiry and SLVERR in a cycle in which the fill decides its next read.
    begin
      cfg_t cs;
      int   hits;
      cs = c;
      cs.width = 48;
      cs.height = 16;
      cs.pitch = 512;
      run_frame(c, cs, 0, use_ref);
      ab_hit = 0;
      for (int i = 0; i < 4; i++) abandon_case(cs, 1, i, 20);
      hits = ab_hit;
      $display("[%0d] read watchdog in a read cycle: %0d of 4 frames", cycle, hits);
      if (hits == 0) fail("no watchdog expiry in a read cycle");
      ab_hit = 0;
      for (int i = 0; i < 4; i++) abandon_case(cs, 0, 0, 8 + i);
      $display("[%0d] read error in a read cycle: %0d of 4 frames", cycle, ab_hit);
      if (ab_hit == 0) fail("no read error in a read cycle");

      ar_refused_case(cs, 40);
      aw_after_w_case(cs);

      // The sweep must put the abort into B's decision cycle, its fill start cycle and the cycle
      // after. Two frames settle the buffers first.
      run_frame(cs, cs, 0, use_ref);
      run_frame(cs, cs, 0, use_ref);
      hold_next_fs = 1;
      run_frame(cs, cs, 0, use_ref);
      for (int w = 0; w < 2; w++) begin
        bit hit[3];
        hit = '{0, 0, 0};
        for (int k = 0; k < 5; k++) begin
          start_abort_case(cs, w == 0, (w == 0) ? k + 2 : k);
          if (sa_pos >= 0 && sa_pos <= 2) hit[sa_pos] = 1;
        end
        if (!hit[0] || !hit[1] || !hit[2])
          fail($sformatf("%s sweep missed the decision (%0b), fill start (%0b) or next cycle (%0b)",
                         (w == 0) ? "read watchdog" : "read error", hit[0], hit[1], hit[2]));
      end
      hold_next_fs = 0;
      pulse_fs(frame_no, cs);
      run_frame(cs, c, 0, use_ref);
    end

    // Reset in mid-traffic with bursts outstanding, the responder reset alike.
    begin
      fork
        run_frame(c, c, 0, use_ref);
      join_none
      repeat (3000) @(negedge clk);
      disable fork;
      do_reset(4);
      // First cycle after reset: a frame start and an MC request, answered with ok = 0.
      fork
        pulse_fs(0, c);
        mc_request(0, 0, 0, 0, 0);
      join
      repeat (20) @(negedge clk);
      if (mc_q.size() != 0) fail("MC request after reset not answered");
      if (ref_buf_valid != 2'b00) fail("buffers valid after reset");
      run_frame(c, c, 0, use_ref);
      expect_use("first frame after mid-traffic reset", use_ref, 0);
      run_frame(c, c, 0, use_ref);
      expect_use("second frame after reset", use_ref, 1);
      settle_and_check((frame_no - 1) % 2, c);
    end

    repeat (3000) @(negedge clk);
    $display(
        "checked %0d decisions, %0d MC responses (%0d ok, %0d spatial), %0d fill beats, %0d stop beats, %0d refine responses",
        steps, mc_checked, mc_ok_seen, mc_bad_seen, fill_checked, stops_checked, rf_checked);
    $display("events RD_ERR %0d WR_ERR %0d RD_WDOG %0d WR_WDOG %0d B_DEADLINE %0d RESTART %0d",
             ev_count[0], ev_count[1], ev_count[2], ev_count[3], ev_count[4], ev_count[5]);
    if (mc_checked < 1000 || fill_checked < 1000 || rf_checked < 10 || stops_checked < 10)
      fail("too little traffic checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("TEST FAILED (timeout)");
    $finish;
  end

endmodule
