module ant_ltm_tb_top;
  import ant_ltm_tb_pkg::*;

  // CLOCK
  logic clk = 1'b0;
  always #1 clk = ~clk;

  ant_ltm_sys_if sys (.clk(clk));
  ant_ltm_in_if in (.clk(clk));
  ant_ltm_out_if out (.clk(clk));
  ant_ltm_apb_if apb (.clk(clk));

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

  // DUT
  ant_ltm_top u_dut (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .s_axis_tvalid(in.tvalid),
      .s_axis_tready(in.tready),
      .s_axis_tdata (in.tdata),
      .s_axis_tuser (in.tuser),
      .s_axis_tlast (in.tlast),
      .m_axis_tvalid(out.tvalid),
      .m_axis_tready(out.tready),
      .m_axis_tdata (out.tdata),
      .m_axis_tuser (out.tuser),
      .m_axis_tlast (out.tlast),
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
    ant_ltm_runner runner;
    runner = new(sys, in, out, apb);
    runner.run();
    $finish;
  end

endmodule
