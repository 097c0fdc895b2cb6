module ant_tb_top;
  import ant_tb_pkg::*;

  // CLOCK
  logic clk = 1'b0;
  always #1 clk = ~clk;

  ant_sys_if sys (.clk(clk));
  ant_sensor_if sen (.clk(clk));
  ant_out_if out (.clk(clk));
  ant_axi_if axi (.clk(clk));
  ant_apb_if apb (.clk(clk));

  // POWER-ON RESET
  // rst_n starts high and falls before the first edge, so every asynchronous reset sees an edge.
  initial begin
    sys.rst_n = 1'b1;
    #0.2;
    sys.rst_n = 1'b0;
  end

  // CYCLE COUNT
  initial sys.cycle = 0;
  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  // MOTION SEARCH PORTS
  wire me_rf_req = u_dut.u_me.u_me_ports.me_rf_req_valid;
  wire me_out_fire = u_dut.u_me.u_me_ports.me_out_valid && u_dut.u_me.u_me_ports.tnr_pix_ready;
  wire [12:0] me_out_mev = u_dut.u_me.u_me_ports.me_out_mev;

  // REFINE REQUESTS
  initial sys.refine_cycles = 0;
  always @(posedge clk) if (me_rf_req) sys.refine_cycles <= sys.refine_cycles + 1;

  // VECTORS SEEN
  // Only tests read these counts, to show that their scenes produced the motion they aim at.
  initial foreach (sys.vector_beats[i, j]) sys.vector_beats[i][j] = 0;
  always @(posedge clk)
    if (me_out_fire)
      sys.vector_beats[me_out_mev[12:7]][me_out_mev[6:1]] <=
          sys.vector_beats[me_out_mev[12:7]][me_out_mev[6:1]] + 1;

  // DUT
  ant_top u_dut (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .s_axis_tvalid(sen.tvalid),
      .s_axis_tdata (sen.tdata),
      .s_axis_tuser (sen.tuser),
      .s_axis_tlast (sen.tlast),
      .m_axis_tvalid(out.tvalid),
      .m_axis_tready(out.tready),
      .m_axis_tdata (out.tdata),
      .m_axis_tuser (out.tuser),
      .m_axis_tlast (out.tlast),
      .m_axi_awid   (axi.awid),
      .m_axi_awaddr (axi.awaddr),
      .m_axi_awlen  (axi.awlen),
      .m_axi_awsize (axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awcache(axi.awcache),
      .m_axi_awprot (axi.awprot),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata  (axi.wdata),
      .m_axi_wstrb  (axi.wstrb),
      .m_axi_wlast  (axi.wlast),
      .m_axi_wvalid (axi.wvalid),
      .m_axi_wready (axi.wready),
      .m_axi_bid    (axi.bid),
      .m_axi_bresp  (axi.bresp),
      .m_axi_bvalid (axi.bvalid),
      .m_axi_bready (axi.bready),
      .m_axi_arid   (axi.arid),
      .m_axi_araddr (axi.araddr),
      .m_axi_arlen  (axi.arlen),
      .m_axi_arsize (axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arcache(axi.arcache),
      .m_axi_arprot (axi.arprot),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid    (axi.rid),
      .m_axi_rdata  (axi.rdata),
      .m_axi_rresp  (axi.rresp),
      .m_axi_rlast  (axi.rlast),
      .m_axi_rvalid (axi.rvalid),
      .m_axi_rready (axi.rready),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .paddr        (apb.paddr),
      .pwdata       (apb.pwdata),
      .prdata       (apb.prdata),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (apb.irq)
  );

  // TEST
  initial begin
    ant_runner runner;
    runner = new(sys, sen, out, axi, apb);
    runner.run();
    $finish;
  end

endmodule

bind ant_top ant_top_checker u_top_checker (.*);
bind ant_me ant_me_port_if u_me_ports (.*);
