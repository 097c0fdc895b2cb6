// Output queue and its fork to m_axis and the reference writer.
module ant_tnr_out (
    clk,
    rst_n,
    tnr_out_push,
    tnr_out_in,
    tnr_out_in_ready,
    tnr_out_count,
    tnr_retire,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    tnr_wr_valid,
    tnr_wr_data,
    tnr_wr_sb,
    ref_wr_ready,
    tnr_ev_frame_done
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BeatW = ANT_MDATA_W;
  localparam integer OutEntryW = BeatW + ANT_SB_W + 1;

  input wire clk;
  input wire rst_n;
  input wire tnr_out_push;
  input wire [OutEntryW-1:0] tnr_out_in;
  output wire tnr_out_in_ready;
  output wire [TNR_OUT_CNT_W-1:0] tnr_out_count;
  output wire tnr_retire;
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [BeatW-1:0] m_axis_tdata;
  output wire [ANT_M_TUSER_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;
  output wire tnr_wr_valid;
  output wire [BeatW-1:0] tnr_wr_data;
  output wire [ANT_SB_W-1:0] tnr_wr_sb;
  input wire ref_wr_ready;
  output wire tnr_ev_frame_done;

  // QUEUE
  wire tnr_out_valid;
  wire [OutEntryW-1:0] tnr_out_entry;
  wire [BeatW-1:0] tnr_out_data;
  wire [ANT_SB_W-1:0] tnr_out_sb;
  wire tnr_out_restart;

  ant_fifo #(
      .WIDTH  (OutEntryW),
      .DEPTH  (TNR_OUT_DEPTH),
      .COUNT_W(TNR_OUT_CNT_W)
  ) u_out_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (tnr_out_push),
      .fifo_in_ready (tnr_out_in_ready),
      .fifo_in_data  (tnr_out_in),
      .fifo_out_valid(tnr_out_valid),
      .fifo_out_ready(tnr_retire),
      .fifo_out_data (tnr_out_entry),
      .fifo_count    (tnr_out_count)
  );

  assign tnr_out_data    = tnr_out_entry[0+:BeatW];
  assign tnr_out_sb      = tnr_out_entry[BeatW+:ANT_SB_W];
  assign tnr_out_restart = tnr_out_entry[BeatW+ANT_SB_W];

  // FORK
  // Each side takes the head beat once. The beat leaves when both have taken it.
  wire tnr_axis_fire;
  wire tnr_wr_fire;

  reg  tnr_axis_done_q;
  reg  tnr_wr_done_q;
  reg  tnr_ev_done_q;

  assign m_axis_tvalid = tnr_out_valid && !tnr_axis_done_q;
  assign tnr_wr_valid = tnr_out_valid && !tnr_wr_done_q;
  assign tnr_axis_fire = m_axis_tvalid && m_axis_tready;
  assign tnr_wr_fire = tnr_wr_valid && ref_wr_ready;
  assign tnr_retire = tnr_out_valid && (tnr_axis_done_q || tnr_axis_fire)
      && (tnr_wr_done_q || tnr_wr_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_axis_done_q <= 1'b0;
      tnr_wr_done_q   <= 1'b0;
      tnr_ev_done_q   <= 1'b0;
    end else begin
      tnr_axis_done_q <= !tnr_retire && (tnr_axis_done_q || tnr_axis_fire);
      tnr_wr_done_q   <= !tnr_retire && (tnr_wr_done_q || tnr_wr_fire);
      tnr_ev_done_q   <= tnr_axis_fire && tnr_out_sb[ANT_SB_EOF];
    end
  end

  assign m_axis_tdata = tnr_out_data;
  assign m_axis_tuser = {
    tnr_out_restart,
    tnr_out_sb[ANT_SB_UNT_LSB+:3],
    tnr_out_sb[ANT_SB_REP_LSB+:3],
    tnr_out_sb[ANT_SB_SOF]
  };
  assign m_axis_tlast = tnr_out_sb[ANT_SB_EOL];
  assign tnr_wr_data = tnr_out_data;
  assign tnr_wr_sb = tnr_out_sb;
  assign tnr_ev_frame_done = tnr_ev_done_q;

endmodule
