// Motion-compensated reference requests and their responses, held against a credit count.
module ant_tnr_mc (
    clk,
    rst_n,
    tnr_req_push,
    tnr_req_in_ready,
    tnr_req_in,
    tnr_mc_req_valid,
    tnr_mc_req_line,
    tnr_mc_req_beat,
    tnr_mc_req_mvx,
    tnr_mc_req_mvy,
    ref_mc_req_ready,
    ref_mc_rsp_valid,
    ref_mc_rsp_data,
    ref_mc_rsp_ok,
    tnr_rsp_valid,
    tnr_rsp_pop,
    tnr_rsp_out,
    tnr_req_count,
    tnr_rsp_in_ready,
    tnr_rsp_count
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BeatW = ANT_MDATA_W;
  localparam integer ReqEntryW = ANT_Y_W + ANT_BEAT_W + 2 * ANT_MV_W;
  localparam integer RspEntryW = BeatW + 1;

  input wire clk;
  input wire rst_n;
  input wire tnr_req_push;
  output wire tnr_req_in_ready;
  input wire [ReqEntryW-1:0] tnr_req_in;
  output wire tnr_mc_req_valid;
  output wire [ANT_Y_W-1:0] tnr_mc_req_line;
  output wire [ANT_BEAT_W-1:0] tnr_mc_req_beat;
  output wire [ANT_MV_W-1:0] tnr_mc_req_mvx;
  output wire [ANT_MV_W-1:0] tnr_mc_req_mvy;
  input wire ref_mc_req_ready;
  input wire ref_mc_rsp_valid;
  input wire [BeatW-1:0] ref_mc_rsp_data;
  input wire ref_mc_rsp_ok;
  output wire tnr_rsp_valid;
  input wire tnr_rsp_pop;
  output wire [RspEntryW-1:0] tnr_rsp_out;
  output wire [TNR_REQ_CNT_W-1:0] tnr_req_count;
  output wire tnr_rsp_in_ready;
  output wire [TNR_MC_CNT_W-1:0] tnr_rsp_count;

  // REQUESTS
  wire tnr_req_valid;
  wire tnr_req_fire;
  wire tnr_mc_credit;
  wire [ReqEntryW-1:0] tnr_req_out;

  reg [TNR_MC_CNT_W-1:0] tnr_mc_cnt_q;

  ant_fifo #(
      .WIDTH  (ReqEntryW),
      .DEPTH  (TNR_REQ_DEPTH),
      .COUNT_W(TNR_REQ_CNT_W)
  ) u_req_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (tnr_req_push),
      .fifo_in_ready (tnr_req_in_ready),
      .fifo_in_data  (tnr_req_in),
      .fifo_out_valid(tnr_req_valid),
      .fifo_out_ready(tnr_req_fire),
      .fifo_out_data (tnr_req_out),
      .fifo_count    (tnr_req_count)
  );

  assign tnr_mc_credit    = (tnr_mc_cnt_q != TNR_MC_MAX[TNR_MC_CNT_W-1:0]);
  assign tnr_mc_req_valid = tnr_req_valid && tnr_mc_credit;
  assign tnr_req_fire     = tnr_mc_req_valid && ref_mc_req_ready;
  assign tnr_mc_req_line  = tnr_req_out[0+:ANT_Y_W];
  assign tnr_mc_req_beat  = tnr_req_out[ANT_Y_W+:ANT_BEAT_W];
  assign tnr_mc_req_mvx   = tnr_req_out[ANT_Y_W+ANT_BEAT_W+:ANT_MV_W];
  assign tnr_mc_req_mvy   = tnr_req_out[ANT_Y_W+ANT_BEAT_W+ANT_MV_W+:ANT_MV_W];

  // RESPONSES
  // The response has no ready. The credit count covers requests in flight and responses
  // held here, so the queue can never be full when one arrives.
  ant_fifo #(
      .WIDTH  (RspEntryW),
      .DEPTH  (TNR_MC_MAX),
      .COUNT_W(TNR_MC_CNT_W)
  ) u_rsp_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ref_mc_rsp_valid),
      .fifo_in_ready (tnr_rsp_in_ready),
      .fifo_in_data  ({ref_mc_rsp_ok, ref_mc_rsp_data}),
      .fifo_out_valid(tnr_rsp_valid),
      .fifo_out_ready(tnr_rsp_pop),
      .fifo_out_data (tnr_rsp_out),
      .fifo_count    (tnr_rsp_count)
  );

  // CREDITS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tnr_mc_cnt_q <= {TNR_MC_CNT_W{1'b0}};
    end else if (tnr_req_fire && !tnr_rsp_pop) begin
      tnr_mc_cnt_q <= tnr_mc_cnt_q + 1'b1;
    end else if (tnr_rsp_pop && !tnr_req_fire) begin
      tnr_mc_cnt_q <= tnr_mc_cnt_q - 1'b1;
    end
  end

endmodule
