// Write path of ant_ref for proofs: the write watchdog fires exactly when the path was blocked long enough.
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
      .m_axi_wlast   (),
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

  // PROPERTIES
  // The event follows the expiry by one cycle. The ledger and count checks hold the induction.
  always_comb begin
    if (!init_q && rst_n) begin
      a_wdog_rule : assert (wr_ev_wdog == due_q);
      a_ledger : assert (out_q == {1'b0, dut.wr_live_q} + {1'b0, dut.wr_stale_q});
      a_ledger_bound : assert (out_q <= 6'd16 && (!m_axi_awvalid || out_q < 6'd16));
      a_count : assert (run_q == dut.wr_wdog_cnt_q);
    end
  end

endmodule
