// Edge-preserving same-color kernel over the taps that passed the edge test, stages 7 to 19.
module ant_tnr_spatial (
    clk,
    tnr_c_s6,
    tnr_edge_taps_s6,
    tnr_diag_taps_s6,
    tnr_edge_take_s6,
    tnr_diag_take_s6,
    tnr_wc_s6,
    tnr_we_s6,
    tnr_wd_s6,
    tnr_sp_s19
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this module does not use.
  `include "ant_params.vh"
  `include "ant_regs.vh"
  `include "ant_tnr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PixW = ANT_MPIX_W;
  localparam integer PairW = ANT_MPIX_W + 1;
  localparam integer QuadW = ANT_MPIX_W + 2;
  localparam integer SpwW = ANT_CFG_SPW_W;
  localparam integer CentreW = PixW + SpwW;
  localparam integer SideW = QuadW + SpwW;
  localparam integer ScaledW = TNR_SUM_W + TNR_RECIP_W;
  localparam integer KeptW = ScaledW - TNR_SP_SHIFT_MIN;
  localparam integer CountW = 3;
  localparam integer PartW = SpwW + CountW;

  input wire clk;
  input wire [PixW-1:0] tnr_c_s6;
  input wire [4*PixW-1:0] tnr_edge_taps_s6;
  input wire [4*PixW-1:0] tnr_diag_taps_s6;
  input wire [3:0] tnr_edge_take_s6;
  input wire [3:0] tnr_diag_take_s6;
  input wire [SpwW-1:0] tnr_wc_s6;
  input wire [SpwW-1:0] tnr_we_s6;
  input wire [SpwW-1:0] tnr_wd_s6;
  output wire [PixW-1:0] tnr_sp_s19;

  // STAGE 7, TAKEN PAIRS AND COUNTS
  wire [4*PixW-1:0] tnr_edge_kept_s6;
  wire [4*PixW-1:0] tnr_diag_kept_s6;

  reg  [ PairW-1:0] tnr_edge_a_s7;
  reg  [ PairW-1:0] tnr_edge_b_s7;
  reg  [ PairW-1:0] tnr_diag_a_s7;
  reg  [ PairW-1:0] tnr_diag_b_s7;
  reg  [CountW-1:0] tnr_edge_n_s7;
  reg  [CountW-1:0] tnr_diag_n_s7;
  reg  [  PixW-1:0] tnr_c_s7;
  reg  [  SpwW-1:0] tnr_wc_s7;
  reg  [  SpwW-1:0] tnr_we_s7;
  reg  [  SpwW-1:0] tnr_wd_s7;

  genvar tap;
  generate
    for (tap = 0; tap < 4; tap = tap + 1) begin : g_keep
      assign tnr_edge_kept_s6[tap*PixW+:PixW] = tnr_edge_take_s6[tap]
          ? tnr_edge_taps_s6[tap*PixW+:PixW] : {PixW{1'b0}};
      assign tnr_diag_kept_s6[tap*PixW+:PixW] = tnr_diag_take_s6[tap]
          ? tnr_diag_taps_s6[tap*PixW+:PixW] : {PixW{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    tnr_edge_a_s7 <= {1'b0, tnr_edge_kept_s6[0+:PixW]} + {1'b0, tnr_edge_kept_s6[PixW+:PixW]};
    tnr_edge_b_s7 <= {1'b0, tnr_edge_kept_s6[2*PixW+:PixW]}
        + {1'b0, tnr_edge_kept_s6[3*PixW+:PixW]};
    tnr_diag_a_s7 <= {1'b0, tnr_diag_kept_s6[0+:PixW]} + {1'b0, tnr_diag_kept_s6[PixW+:PixW]};
    tnr_diag_b_s7 <= {1'b0, tnr_diag_kept_s6[2*PixW+:PixW]}
        + {1'b0, tnr_diag_kept_s6[3*PixW+:PixW]};
    tnr_edge_n_s7 <= {2'd0, tnr_edge_take_s6[0]} + {2'd0, tnr_edge_take_s6[1]}
        + {2'd0, tnr_edge_take_s6[2]} + {2'd0, tnr_edge_take_s6[3]};
    tnr_diag_n_s7 <= {2'd0, tnr_diag_take_s6[0]} + {2'd0, tnr_diag_take_s6[1]}
        + {2'd0, tnr_diag_take_s6[2]} + {2'd0, tnr_diag_take_s6[3]};
    tnr_c_s7 <= tnr_c_s6;
    tnr_wc_s7 <= tnr_wc_s6;
    tnr_we_s7 <= tnr_we_s6;
    tnr_wd_s7 <= tnr_wd_s6;
  end

  // STAGE 8, SUMS AND WEIGHT PARTS
  reg [QuadW-1:0] tnr_edge_sum_s8;
  reg [QuadW-1:0] tnr_diag_sum_s8;
  reg [PartW-1:0] tnr_edge_part_s8;
  reg [PartW-1:0] tnr_diag_part_s8;
  reg [ PixW-1:0] tnr_c_s8;
  reg [ SpwW-1:0] tnr_wc_s8;
  reg [ SpwW-1:0] tnr_we_s8;
  reg [ SpwW-1:0] tnr_wd_s8;

  always @(posedge clk) begin
    tnr_edge_sum_s8  <= {1'b0, tnr_edge_a_s7} + {1'b0, tnr_edge_b_s7};
    tnr_diag_sum_s8  <= {1'b0, tnr_diag_a_s7} + {1'b0, tnr_diag_b_s7};
    tnr_edge_part_s8 <= {{CountW{1'b0}}, tnr_we_s7} * {{SpwW{1'b0}}, tnr_edge_n_s7};
    tnr_diag_part_s8 <= {{CountW{1'b0}}, tnr_wd_s7} * {{SpwW{1'b0}}, tnr_diag_n_s7};
    tnr_c_s8         <= tnr_c_s7;
    tnr_wc_s8        <= tnr_wc_s7;
    tnr_we_s8        <= tnr_we_s7;
    tnr_wd_s8        <= tnr_wd_s7;
  end

  // STAGE 9, TOTAL WEIGHT
  reg [TNR_W_W-1:0] tnr_w_s9;

  always @(posedge clk) begin
    tnr_w_s9 <= {{(TNR_W_W - SpwW) {1'b0}}, tnr_wc_s8} + {{(TNR_W_W - PartW) {1'b0}}, tnr_edge_part_s8}
        + {{(TNR_W_W - PartW) {1'b0}}, tnr_diag_part_s8};
  end

  // STAGES 9 AND 10, WEIGHTED TERMS
  wire [CentreW-1:0] tnr_centre_s10;
  wire [  SideW-1:0] tnr_edge_term_s10;
  wire [  SideW-1:0] tnr_diag_term_s10;

  ant_tnr_mul #(
      .A_W(PixW),
      .B_W(SpwW)
  ) u_centre_mul (
      .clk  (clk),
      .mul_a(tnr_c_s8),
      .mul_b(tnr_wc_s8),
      .mul_p(tnr_centre_s10)
  );

  ant_tnr_mul #(
      .A_W(QuadW),
      .B_W(SpwW)
  ) u_edge_mul (
      .clk  (clk),
      .mul_a(tnr_edge_sum_s8),
      .mul_b(tnr_we_s8),
      .mul_p(tnr_edge_term_s10)
  );

  ant_tnr_mul #(
      .A_W(QuadW),
      .B_W(SpwW)
  ) u_diag_mul (
      .clk  (clk),
      .mul_a(tnr_diag_sum_s8),
      .mul_b(tnr_wd_s8),
      .mul_p(tnr_diag_term_s10)
  );

  // STAGE 10, NORMALIZED WEIGHT
  // A power of two divides by shifting alone, since the reciprocal of 2^15 is not exact.
  reg [TNR_LEAD_W-1:0] tnr_lead_s9;
  reg [TNR_RECIP_W-1:0] tnr_m_s9;

  reg [TNR_RECIP_W-1:0] tnr_m_s10;
  reg [TNR_LEAD_W-1:0] tnr_lead_s10;
  reg tnr_pow2_s10;
  reg tnr_wzero_s10;

  integer bit_index;

  always @(*) begin
    tnr_lead_s9 = {TNR_LEAD_W{1'b0}};
    tnr_m_s9 = {TNR_RECIP_W{1'b0}};
    for (bit_index = 0; bit_index < TNR_W_W; bit_index = bit_index + 1) begin
      if (tnr_w_s9[bit_index]) begin
        tnr_lead_s9 = bit_index[TNR_LEAD_W-1:0];
        tnr_m_s9 = {tnr_w_s9, {(TNR_RECIP_W - TNR_W_W) {1'b0}}} << (TNR_W_W - 1 - bit_index);
      end
    end
  end

  always @(posedge clk) begin
    tnr_m_s10     <= tnr_m_s9;
    tnr_lead_s10  <= tnr_lead_s9;
    tnr_pow2_s10  <= ((tnr_w_s9 & (tnr_w_s9 - 1'b1)) == {TNR_W_W{1'b0}});
    tnr_wzero_s10 <= (tnr_w_s9 == {TNR_W_W{1'b0}});
  end

  // STAGES 11 TO 15, RECIPROCAL
  wire [TNR_RECIP_W-1:0] tnr_recip_s15;

  ant_mrg_recip u_recip (
      .clk     (clk),
      .recip_en(1'b1),
      .recip_m (tnr_m_s10),
      .recip_r (tnr_recip_s15)
  );

  // STAGES 11 AND 12, WEIGHTED SUM
  reg [TNR_SUM_W-1:0] tnr_part_s11;
  reg [SideW-1:0] tnr_diag_term_s11;
  reg [TNR_SUM_W-1:0] tnr_s_s12;

  always @(posedge clk) begin
    tnr_part_s11 <= {{(TNR_SUM_W - CentreW) {1'b0}}, tnr_centre_s10}
        + {{(TNR_SUM_W - SideW) {1'b0}}, tnr_edge_term_s10};
    tnr_diag_term_s11 <= tnr_diag_term_s10;
    tnr_s_s12 <= tnr_part_s11 + {{(TNR_SUM_W - SideW) {1'b0}}, tnr_diag_term_s11};
  end

  // WEIGHT FLAGS AND SUM ALONG THE RECIPROCAL
  wire [TNR_SUM_W-1:0] tnr_s_s15;
  wire [TNR_SUM_W-1:0] tnr_s_s17;
  wire [PixW-1:0] tnr_c_s18;
  wire [TNR_LEAD_W-1:0] tnr_lead_s17;
  wire tnr_pow2_s17;
  wire tnr_wzero_s18;

  ant_tnr_delay #(
      .WIDTH (TNR_SUM_W),
      .STAGES(3)
  ) u_s_delay (
      .clk      (clk),
      .delay_in (tnr_s_s12),
      .delay_out(tnr_s_s15)
  );

  ant_tnr_delay #(
      .WIDTH (TNR_SUM_W),
      .STAGES(2)
  ) u_s_late_delay (
      .clk      (clk),
      .delay_in (tnr_s_s15),
      .delay_out(tnr_s_s17)
  );

  ant_tnr_delay #(
      .WIDTH (PixW),
      .STAGES(10)
  ) u_c_delay (
      .clk      (clk),
      .delay_in (tnr_c_s8),
      .delay_out(tnr_c_s18)
  );

  ant_tnr_delay #(
      .WIDTH (TNR_LEAD_W + 1),
      .STAGES(7)
  ) u_flag_delay (
      .clk      (clk),
      .delay_in ({tnr_lead_s10, tnr_pow2_s10}),
      .delay_out({tnr_lead_s17, tnr_pow2_s17})
  );

  ant_tnr_delay #(
      .WIDTH (1),
      .STAGES(8)
  ) u_zero_delay (
      .clk      (clk),
      .delay_in (tnr_wzero_s10),
      .delay_out(tnr_wzero_s18)
  );

  // STAGES 16 AND 17, SCALED SUM
  wire [ScaledW-1:0] tnr_scaled_s17;

  ant_tnr_mul #(
      .A_W(TNR_SUM_W),
      .B_W(TNR_RECIP_W)
  ) u_scale_mul (
      .clk  (clk),
      .mul_a(tnr_s_s15),
      .mul_b(tnr_recip_s15),
      .mul_p(tnr_scaled_s17)
  );

  // STAGE 18, ALIGN
  // Both cases keep the scaled sum shifted right by 15 + L, one bit more than the result,
  // so that the rounding is a single increment.
  wire [ScaledW-1:0] tnr_chosen_s17;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ScaledW-1:0] tnr_shifted_s17;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [  KeptW-1:0] tnr_half_s18;

  assign tnr_chosen_s17 = tnr_pow2_s17 ? {tnr_s_s17, {TNR_RECIP_W{1'b0}}} : tnr_scaled_s17;
  assign tnr_shifted_s17 = tnr_chosen_s17 >> (TNR_SP_SHIFT_MIN[TNR_LEAD_W:0] + {1'b0, tnr_lead_s17});

  always @(posedge clk) begin
    tnr_half_s18 <= tnr_shifted_s17[KeptW-1:0];
  end

  // STAGE 19, ROUND AND SATURATE
  wire [PixW+1:0] tnr_round_s18;
  wire tnr_high_s18;

  reg [PixW-1:0] tnr_sp_q;

  assign tnr_round_s18 = {1'b0, tnr_half_s18[PixW:0]} + 1'b1;
  assign tnr_high_s18  = (|tnr_half_s18[KeptW-1:PixW+1]) || tnr_round_s18[PixW+1];

  always @(posedge clk) begin
    if (tnr_wzero_s18) begin
      tnr_sp_q <= tnr_c_s18;
    end else if (tnr_high_s18) begin
      tnr_sp_q <= {PixW{1'b1}};
    end else begin
      tnr_sp_q <= tnr_round_s18[PixW:1];
    end
  end

  assign tnr_sp_s19 = tnr_sp_q;

endmodule
