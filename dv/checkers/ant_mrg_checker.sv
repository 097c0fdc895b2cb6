// Bound assertions for ant_mrg: handshakes, sideband order, known output and ghost test.
module ant_mrg_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         dpc_out_valid,
    input logic [143:0] dpc_out_data,
    input logic [ 23:0] dpc_out_sb,
    input logic         mrg_tri_ready,
    input logic         mrg_pix_valid,
    input logic [ 79:0] mrg_pix_data,
    input logic [ 23:0] mrg_pix_sb,
    input logic         me_pix_ready,
    // pipeline internals
    input logic         valid_s15,
    input logic         valid_s18,
    input logic         ghost_en_s15,
    input logic [  1:0] expn_s15,
    input logic [  2:0] unt_s15,
    input logic [ 11:0] ghost_s15,
    input logic [ 63:0] weight_sum_s18
);

  // The shared include files define more names than the checker uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "ant_sideband.vh"
  `include "ant_mrg_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int Depth = 64;

  logic in_fire;
  logic out_fire;

  assign in_fire  = dpc_out_valid && mrg_tri_ready;
  assign out_fire = mrg_pix_valid && me_pix_ready;

  // RESET
  // Flops take their reset value only at a clock edge when the simulation starts in reset,
  // so the check starts one cycle into reset, with a flag that is known from time zero.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
  end
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */

  property p_reset_quiet;
    @(posedge clk) !rst_n && reset_seen |-> !mrg_tri_ready && !mrg_pix_valid;
  endproperty
  a_reset_quiet :
  assert property (p_reset_quiet)
  else $error("ant_mrg: handshake active in reset");

  // INPUT HANDSHAKE
  property p_in_hold;
    @(posedge clk) disable iff (!rst_n)
      dpc_out_valid && !mrg_tri_ready |=>
        dpc_out_valid && $stable(
        dpc_out_data
    ) && $stable(
        dpc_out_sb
    );
  endproperty
  a_in_hold :
  assert property (p_in_hold)
  else $error("ant_mrg: input beat changed while stalled");

  // A frame start waits for the frame constants, so it is never taken in its first cycle.
  property p_sof_waits;
    @(posedge clk) disable iff (!rst_n) dpc_out_valid && dpc_out_sb[ANT_SB_SOF] && !$past(
        dpc_out_valid && dpc_out_sb[ANT_SB_SOF]
    ) |-> !mrg_tri_ready;
  endproperty
  a_sof_waits :
  assert property (p_sof_waits)
  else $error("ant_mrg: frame start taken before setup");

  // One beat per clock when the output flows and no frame start waits.
  property p_no_bubble;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && me_pix_ready && !(dpc_out_valid && dpc_out_sb[ANT_SB_SOF]) |-> mrg_tri_ready;
  endproperty
  a_no_bubble :
  assert property (p_no_bubble)
  else $error("ant_mrg: input stalled without cause");

  // OUTPUT HANDSHAKE
  property p_out_hold;
    @(posedge clk) disable iff (!rst_n) mrg_pix_valid && !me_pix_ready |=> mrg_pix_valid && $stable(
        mrg_pix_data
    ) && $stable(
        mrg_pix_sb
    );
  endproperty
  a_out_hold :
  assert property (p_out_hold)
  else $error("ant_mrg: output beat changed while stalled");

  property p_out_known;
    @(posedge clk) disable iff (!rst_n) mrg_pix_valid |-> !$isunknown(
        mrg_pix_data
    ) && !$isunknown(
        mrg_pix_sb
    );
  endproperty
  a_out_known :
  assert property (p_out_known)
  else $error("ant_mrg: unknown output data");

  // SIDEBAND ORDER
  logic [ANT_SB_W-1:0] order_sb_q[Depth];
  logic [5:0] order_wr_q;
  logic [5:0] order_rd_q;
  logic [6:0] order_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q    <= '0;
      order_rd_q    <= '0;
      order_count_q <= '0;
    end else begin
      if (in_fire) begin
        order_sb_q[order_wr_q] <= dpc_out_sb;
        order_wr_q <= order_wr_q + 6'd1;
      end
      if (out_fire) begin
        order_rd_q <= order_rd_q + 6'd1;
      end
      order_count_q <= order_count_q + {6'd0, in_fire} - {6'd0, out_fire};
    end
  end

  property p_out_has_input;
    @(posedge clk) disable iff (!rst_n) out_fire |-> order_count_q != 7'd0;
  endproperty
  a_out_has_input :
  assert property (p_out_has_input)
  else $error("ant_mrg: output beat without an input beat");

  property p_sb_order;
    @(posedge clk) disable iff (!rst_n) out_fire |-> mrg_pix_sb == order_sb_q[order_rd_q];
  endproperty
  a_sb_order :
  assert property (p_sb_order)
  else $error("ant_mrg: sideband out of order");

  property p_in_flight;
    @(posedge clk) disable iff (!rst_n) order_count_q <= 7'(ANT_MRG_STAGES);
  endproperty
  a_in_flight :
  assert property (p_in_flight)
  else $error("ant_mrg: more beats in flight than stages");

  // GHOST TEST
  logic [2:0] enabled_s15;
  logic [3:0] ghost_ok_s15;
  logic [3:0] weight_ok_s18;

  assign enabled_s15 = (expn_s15 == 2'd3) ? 3'b111 : (expn_s15 == 2'd2) ? 3'b011 : 3'b001;

  // Every lane keeps an enabled exposure that passes the test. Its weight sum lies in 2^13 to
  // 3 * 2^14, which the share shift relies on.
  always_comb begin
    for (int l = 0; l < 4; l++) begin
      ghost_ok_s15[l] = (ghost_s15[3*l+:3] & ~enabled_s15) == 3'd0 &&
          (ghost_s15[3*l+:3] & unt_s15) == 3'd0 &&
          (ghost_s15[3*l+:3] | ~enabled_s15) != 3'b111;
      weight_ok_s18[l] = weight_sum_s18[16*l+:16] >= 16'h2000 &&
          weight_sum_s18[16*l+:16] < 16'hC000;
    end
  end

  property p_ghost_off;
    @(posedge clk) disable iff (!rst_n) valid_s15 && !ghost_en_s15 |-> ghost_s15 == 12'd0;
  endproperty
  a_ghost_off :
  assert property (p_ghost_off)
  else $error("ant_mrg: ghost flag with the ghost test disabled");

  property p_ghost_keeps_one;
    @(posedge clk) disable iff (!rst_n) valid_s15 |-> ghost_ok_s15 == 4'hF;
  endproperty
  a_ghost_keeps_one :
  assert property (p_ghost_keeps_one)
  else $error("ant_mrg: ghost flag on an untrusted, disabled or last exposure");

  property p_weight_sum;
    @(posedge clk) disable iff (!rst_n) valid_s18 |-> weight_ok_s18 == 4'hF;
  endproperty
  a_weight_sum :
  assert property (p_weight_sum)
  else $error("ant_mrg: weight sum out of range");

endmodule

bind ant_mrg ant_mrg_checker u_ant_mrg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .dpc_out_valid(dpc_out_valid),
    .dpc_out_data(dpc_out_data),
    .dpc_out_sb(dpc_out_sb),
    .mrg_tri_ready(mrg_tri_ready),
    .mrg_pix_valid(mrg_pix_valid),
    .mrg_pix_data(mrg_pix_data),
    .mrg_pix_sb(mrg_pix_sb),
    .me_pix_ready(me_pix_ready),
    .valid_s15(mrg_valid_q[15]),
    .valid_s18(mrg_valid_q[18]),
    .ghost_en_s15(mrg_fc_c15[ANT_MRG_FC_GEN_LSB]),
    .expn_s15(mrg_fc_c15[ANT_MRG_FC_N_LSB+:2]),
    .unt_s15(mrg_sb_q[15][ANT_SB_UNT_LSB+:3]),
    .ghost_s15({
      g_lane[3].u_lane.mrg_gh_s15,
      g_lane[2].u_lane.mrg_gh_s15,
      g_lane[1].u_lane.mrg_gh_s15,
      g_lane[0].u_lane.mrg_gh_s15
    }),
    .weight_sum_s18({
      g_lane[3].u_lane.mrg_w_s18,
      g_lane[2].u_lane.mrg_w_s18,
      g_lane[1].u_lane.mrg_w_s18,
      g_lane[0].u_lane.mrg_w_s18
    })
);
