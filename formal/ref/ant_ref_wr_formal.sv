// Write path of ant_ref for proofs: write watchdog, write ledger and W beats against AW handshakes.
module ant_ref_wr_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [ 11:0] ctx_width,
    input logic [ 31:0] ctx_base_wr,
    input logic [ 15:0] ctx_pitch,
    input logic [  2:0] cfg_wr_wdog,
    input logic [  2:0] cfg_deadline,
    input logic         wr_sof_allow,
    input logic         tnr_wr_valid,
    input logic [ 79:0] tnr_wr_data,
    input logic [ 23:0] tnr_wr_sb,
    input logic         m_axi_awready,
    input logic         m_axi_wready,
    input logic [  1:0] m_axi_bresp,
    input logic         m_axi_bvalid
);

  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"

  // DESIGN
  // The stream, its sideband and the frame settings are left free, and the limits are kept
  // small so that a count can reach them.
  wire  [ANT_CFG_WDOG_W-1:0] ctx_wr_wdog = {13'd0, cfg_wr_wdog};
  wire  [ANT_CFG_DEADLINE_W-1:0] ctx_deadline = {17'd0, cfg_deadline};
  logic                 ref_wr_ready;
  logic                 wr_ev_wdog;
  logic                 m_axi_awvalid;
  logic                 m_axi_wlast;
  logic                 m_axi_wvalid;
  logic                 m_axi_bready;

  ant_ref_wr dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ref_active    (1'b1),
      .ctx_width     (ctx_width),
      .ctx_base_wr   (ctx_base_wr),
      .ctx_pitch     (ctx_pitch),
      .ctx_wr_wdog   (ctx_wr_wdog),
      .ctx_deadline  (ctx_deadline),
      .wr_sof_allow  (wr_sof_allow),
      .tnr_wr_valid  (tnr_wr_valid),
      .tnr_wr_data   (tnr_wr_data),
      .tnr_wr_sb     (tnr_wr_sb),
      .ref_wr_ready  (ref_wr_ready),
      .wr_sof_take   (),
      .wr_eol_take   (),
      .wr_done       (),
      .wr_clean      (),
      .wr_ev_err     (),
      .wr_ev_wdog    (wr_ev_wdog),
      .wr_ev_deadline(),
      .m_axi_awid    (),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (4'd0),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready)
  );

  // ENVIRONMENT
  // Reset is asserted in the first cycle and may come again at any time. A B comes only while
  // an accepted AW still awaits it.
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  // LEDGER FROM THE HANDSHAKES
  logic [5:0] out_q;
  wire        aw_hs = m_axi_awvalid && m_axi_awready;
  wire        w_hs = m_axi_wvalid && m_axi_wready;
  wire        b_hs = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_q <= 6'd0;
    else out_q <= out_q + {5'd0, aw_hs} - {5'd0, b_hs};
  end

  always_comb if (m_axi_bvalid) assume (out_q != 6'd0);

  // BLOCKED CYCLES
  // The deadline window is the write path's own (wr_dl_phase); the bound checker and the unit
  // testbench derive it from the bus instead.
  logic [15:0] run_q;
  logic        due_q;
  wire         ledger_wait = out_q == 6'd16 && !b_hs && !dut.wr_dl_phase;
  wire         blocked = !aw_hs && !w_hs && (m_axi_awvalid || m_axi_wvalid || ledger_wait);
  wire  [15:0] run = !blocked ? 16'd0 : (run_q == 16'hFFFF) ? run_q : run_q + 16'd1;
  wire  [15:0] limit = (cfg_wr_wdog == 3'd0) ? 16'd1 : {13'd0, cfg_wr_wdog};
  wire         due = blocked && run >= limit && !dut.wr_giveup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 16'd0;
      due_q <= 1'b0;
    end else begin
      run_q <= run;
      due_q <= due;
    end
  end

  // W AGAINST AW
  // A W beat belongs to the burst after the last WLAST. Its AW is either accepted or the one on
  // offer, so W runs at most one burst ahead of the AW handshakes. Once every accepted burst has
  // its W beats, the offered burst's beats follow within a few cycles whatever AWREADY does.
  localparam integer WIdleMax = 3;
  logic signed [6:0] aw_owed_q;  // AW handshakes less WLAST handshakes
  logic        [3:0] w_idle_q;
  wire               wl_hs = w_hs && m_axi_wlast;
  wire               w_idle = m_axi_awvalid && aw_owed_q == 7'sd0 && !m_axi_wvalid;
  wire         [3:0] w_idle_run = !w_idle ? 4'd0 : (w_idle_q == 4'hF) ? w_idle_q : w_idle_q + 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_owed_q <= 7'sd0;
      w_idle_q  <= 4'd0;
    end else begin
      aw_owed_q <= aw_owed_q + (aw_hs ? 7'sd1 : 7'sd0) - (wl_hs ? 7'sd1 : 7'sd0);
      w_idle_q  <= w_idle_run;
    end
  end

  // W WORK INSIDE
  // Bursts whose WLAST is still to come: send jobs queued, the one being read out, and WLAST
  // beats in flight. A burst's beats reach WVALID three cycles after its job reaches the head.
  logic [3:0] job_sends;
  logic [2:0] wout_lasts;
  logic [4:0] w_pending;
  logic [1:0] w_stage;
  logic       w_open;
  logic       skip_queued;

  always_comb begin
    job_sends = 4'd0;
    for (int i = 0; i < 8; i++) begin
      if (i < dut.u_wjob.queue_count_q && dut.u_wjob.queue_mem[3'(dut.u_wjob.queue_rd_ptr_q + 3'(i))][4])
        job_sends = job_sends + 4'd1;
    end
    skip_queued = (dut.wr_wj_active_q && !dut.wr_wj_send_q) || job_sends != dut.u_wjob.queue_count_q;
    wout_lasts = 3'd0;
    for (int i = 0; i < 4; i++) begin
      if (i < dut.u_wout.queue_count_q && dut.u_wout.queue_mem[2'(dut.u_wout.queue_rd_ptr_q + 2'(i))][ANT_AXI_DATA_W])
        wout_lasts = wout_lasts + 3'd1;
    end
    w_pending = {1'b0, job_sends} + {4'd0, dut.wr_wj_active_q && dut.wr_wj_send_q}
        + {4'd0, dut.wr_rd_pend_q && dut.wr_rd_last_q} + {2'd0, wout_lasts};
    w_open = dut.wr_rd_pend_q ? !dut.wr_rd_last_q : dut.u_wout.queue_count_q != 3'd0
        && !dut.u_wout.queue_mem[2'(dut.u_wout.queue_wr_ptr_q - 2'd1)][ANT_AXI_DATA_W];
    w_stage = dut.wr_rd_pend_q ? 2'd1 : (dut.wr_wj_active_q && dut.wr_wj_send_q) ? 2'd2 : 2'd3;
  end

  // PROPERTIES
  // The event follows the expiry by one cycle. The ledger and count checks hold the induction.
  always_comb begin
    if (!init_q && rst_n) begin
      a_wdog_rule : assert (wr_ev_wdog == due_q);
      a_ledger : assert (out_q == {1'b0, dut.wr_live_q} + {1'b0, dut.wr_stale_q});
      a_ledger_bound : assert (out_q <= 6'd16 && (!m_axi_awvalid || out_q < 6'd16));
      a_count : assert (run_q == dut.wr_wdog_cnt_q);
      a_w_lead : assert (aw_owed_q >= -7'sd1);
      if (aw_owed_q == -7'sd1) a_w_lead_offered : assert (m_axi_awvalid && !m_axi_wvalid);
      if (m_axi_wvalid && aw_owed_q == 7'sd0) a_w_own_aw : assert (m_axi_awvalid);
      a_w_not_held : assert (w_idle_run <= WIdleMax);

      // W stage and queue lemmas
      a_w_pending : assert ({{5{aw_owed_q[6]}}, aw_owed_q} + {11'd0, m_axi_awvalid} == {7'd0, w_pending});
      if (w_idle) a_w_stage : assert ({2'd0, w_stage} + w_idle_q <= WIdleMax);
      a_wjob_ptr : assert (dut.u_wjob.queue_count_q <= 4'd8
          && dut.u_wjob.queue_wr_ptr_q == 3'(dut.u_wjob.queue_rd_ptr_q + dut.u_wjob.queue_count_q[2:0]));
      a_wout_ptr : assert (dut.u_wout.queue_count_q <= 3'd4
          && dut.u_wout.queue_wr_ptr_q == 2'(dut.u_wout.queue_rd_ptr_q + dut.u_wout.queue_count_q[1:0]));
      if (skip_queued) a_skip_queued : assert (dut.wr_giveup_q && !m_axi_awvalid);
      if (w_open) a_w_open : assert (dut.wr_wj_active_q && dut.wr_wj_send_q);
      if (dut.wr_wj_active_q) a_w_job_left : assert (dut.wr_wj_left_q != 5'd0 && dut.wr_wj_left_q <= 5'd16);
    end
  end

endmodule
