// Formal wrapper of the fill path: outstanding-read bound and ledger count.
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

  logic        fill_we;
  logic [ 5:0] fill_slot;
  logic [ 1:0] fill_sub;
  logic [ 6:0] fill_addr;
  logic [11:0] fill_line;
  logic [ 7:0] fill_word;
  logic [255:0] fill_data;
  logic        fill_use_q;
  logic        fill_failed_q;
  logic [ 7:0] fill_fail_row_q;
  logic        fill_all_q;
  logic        fill_lim_ok_q;
  logic [ 7:0] fill_lim_row_q;
  logic        fill_giveup_q;
  logic        fill_abort;
  logic        fill_ev_err;
  logic        fill_ev_wdog;
  logic [ 4:0] fill_rd_count;
  logic [ 3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic        m_axi_arvalid;
  logic        m_axi_rready;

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
      .fill_slot      (fill_slot),
      .fill_sub       (fill_sub),
      .fill_addr      (fill_addr),
      .fill_line      (fill_line),
      .fill_word      (fill_word),
      .fill_data      (fill_data),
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

  // START IN RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  // SMALL FRAMES
  always_comb assume (ctx_width >= 12'd16 && ctx_width <= 12'd48 && ctx_width[3:0] == 4'd0);
  always_comb assume (ctx_height >= 12'd1 && ctx_height <= 12'd8);

  // IN-FLIGHT COUNT FROM THE HANDSHAKES
  logic [5:0] out_q;
  wire        ar_hs = m_axi_arvalid && m_axi_arready;
  wire        r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast && (out_q != 6'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_q <= 6'd0;
    else out_q <= out_q + {5'd0, ar_hs} - {5'd0, r_end};
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      assert (out_q <= 6'd16);
      assert ({1'b0, fill_rd_count} == out_q);
      assert (!m_axi_arvalid || fill_rd_count < 5'd16);
    end
  end

endmodule
