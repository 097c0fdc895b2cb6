// Reset of the netlist from an unknown state, with every control output checked afterwards.
`timescale 1ns / 1ps
module ant_gls_reset_tb;

  localparam integer ResetCycles = 8;
  localparam integer RunCycles = 16;

  reg             clk;
  reg             rst_n;
  wire            m_axis_tvalid;
  wire    [ 79:0] m_axis_tdata;
  wire    [  7:0] m_axis_tuser;
  wire            m_axis_tlast;
  wire    [  3:0] m_axi_awid;
  wire    [ 31:0] m_axi_awaddr;
  wire    [  7:0] m_axi_awlen;
  wire    [  2:0] m_axi_awsize;
  wire    [  1:0] m_axi_awburst;
  wire    [  3:0] m_axi_awcache;
  wire    [  2:0] m_axi_awprot;
  wire            m_axi_awvalid;
  wire    [255:0] m_axi_wdata;
  wire    [ 31:0] m_axi_wstrb;
  wire            m_axi_wlast;
  wire            m_axi_wvalid;
  wire            m_axi_bready;
  wire    [  3:0] m_axi_arid;
  wire    [ 31:0] m_axi_araddr;
  wire    [  7:0] m_axi_arlen;
  wire    [  2:0] m_axi_arsize;
  wire    [  1:0] m_axi_arburst;
  wire    [  3:0] m_axi_arcache;
  wire    [  2:0] m_axi_arprot;
  wire            m_axi_arvalid;
  wire            m_axi_rready;
  wire    [ 31:0] prdata;
  wire            pready;
  wire            pslverr;
  wire            irq;
  wire    [  8:0] control;
  integer         cycle;
  integer         errors;

  // DUT
  // Every input other than the clock and reset is held low, so only the netlist's own state
  // can be unknown.
  ant_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(1'b0),
      .s_axis_tdata (48'd0),
      .s_axis_tuser (4'd0),
      .s_axis_tlast (1'b0),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b0),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_bid    (4'd0),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid    (4'd0),
      .m_axi_rdata  (256'd0),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (12'd0),
      .pwdata       (32'd0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  assign control = {
    m_axis_tvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    pready,
    pslverr,
    irq
  };

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #0.87 clk = !clk;
  end

  initial begin
    errors = 0;
    rst_n  = 1'bx;
    #1.0 rst_n = 1'b0;
    for (cycle = 0; cycle < ResetCycles; cycle = cycle + 1) begin
      @(posedge clk);
    end
    #0.2 rst_n = 1'b1;

    // CONTROL OUTPUTS
    // The reset synchronizer holds the units in reset for two more edges, so the check starts
    // once those have passed.
    for (cycle = 0; cycle < RunCycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= 3 && ^control === 1'bx) begin
        $display("cycle %0d: control outputs %b", cycle, control);
        errors = errors + 1;
      end
    end
    if (^{m_axis_tdata, m_axis_tuser, m_axis_tlast, prdata} === 1'bx) begin
      $display("note: data outputs hold unknown bits after reset");
    end
    if (errors == 0) begin
      $display("RESET PASSED: every control output known after reset");
    end else begin
      $display("RESET FAILED: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
