// Guide unit: quad luma and log2 of every pair beat, log2 of every top pixel.
module ant_ltm_guide (
    clk,
    rst_n,
    ltm_csr_cfg_bank0,
    ltm_csr_cfg_bank1,
    ltm_in_valid,
    ltm_in_sb,
    ltm_in_pix_top,
    ltm_in_pix_bot,
    ltm_guide_valid,
    ltm_guide_sb,
    ltm_guide_l,
    ltm_guide_lf,
    ltm_guide_lp
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include files define many names this unit does not use.
  `include "ant_ltm_defs.vh"
  `include "ant_ltm_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Every output is the input of LTM_GUIDE_LAT cycles earlier. The luma takes stages 1 to 6 and
  // the log2 stages 7 to 11; the pixel log2 starts from the delayed beat at stage 6. Later units
  // work on the log2 values alone, so the pixels go no further.
  localparam integer Lat = LTM_GUIDE_LAT;
  localparam integer LumaDone = 6;

  input wire clk;
  input wire rst_n;

  // SHADOW BANKS
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank0;
  input wire [LTM_CFG_W-1:0] ltm_csr_cfg_bank1;

  // INPUT STREAM
  input wire ltm_in_valid;
  input wire [LTM_SB_W-1:0] ltm_in_sb;
  input wire [LTM_BEAT_W-1:0] ltm_in_pix_top;
  input wire [LTM_BEAT_W-1:0] ltm_in_pix_bot;

  // GUIDE STREAM
  output wire ltm_guide_valid;
  output wire [LTM_SB_W-1:0] ltm_guide_sb;
  output wire [LTM_QUADS*LTM_LOG_W-1:0] ltm_guide_l;
  output wire [LTM_QUADS*LTM_LOGF_W-1:0] ltm_guide_lf;
  output wire [LTM_LANES*LTM_LOGF_W-1:0] ltm_guide_lp;

  // STREAM DELAY
  reg [Lat:1] valid_q;
  reg [LTM_SB_W-1:0] sb_q[1:Lat];
  reg [LTM_BEAT_W-1:0] top_q[1:LumaDone];
  reg [LTM_BEAT_W-1:0] bot_q;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {Lat{1'b0}};
    end else begin
      valid_q <= {valid_q[Lat-1:1], ltm_in_valid};
    end
  end

  always @(posedge clk) begin
    sb_q[1]  <= ltm_in_sb;
    top_q[1] <= ltm_in_pix_top;
    bot_q    <= ltm_in_pix_bot;
    for (stage = 2; stage <= Lat; stage = stage + 1) begin
      sb_q[stage] <= sb_q[stage-1];
    end
    for (stage = 2; stage <= LumaDone; stage = stage + 1) begin
      top_q[stage] <= top_q[stage-1];
    end
  end

  // FRAME PARAMETERS
  /* verilator lint_off UNUSEDSIGNAL */
  // The guide reads the CFA phase and the luma coefficients only.
  wire [LTM_CFG_W-1:0] cfg_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] cfa_s1;
  reg [LTM_COEF_W-1:0] cr_s1;
  reg [LTM_COEF_W-1:0] cg_s1;
  reg [LTM_COEF_W-1:0] cb_s1;

  assign cfg_beat = ltm_in_sb[LTM_SB_PAR] ? ltm_csr_cfg_bank1 : ltm_csr_cfg_bank0;

  always @(posedge clk) begin
    cfa_s1 <= cfg_beat[LTM_CFG_CFA_LSB+:2];
    cr_s1  <= cfg_beat[LTM_CFG_CR_LSB+:LTM_COEF_W];
    cg_s1  <= cfg_beat[LTM_CFG_CG_LSB+:LTM_COEF_W];
    cb_s1  <= cfg_beat[LTM_CFG_CB_LSB+:LTM_COEF_W];
  end

  // QUAD LOG2
  genvar quad;
  genvar lane;
  generate
    for (quad = 0; quad < LTM_QUADS; quad = quad + 1) begin : g_quad
      wire [LTM_Y_FIX_W-1:0] quad_y;

      ant_ltm_guide_luma u_luma (
          .clk     (clk),
          .luma_cfa(cfa_s1),
          .luma_cr (cr_s1),
          .luma_cg (cg_s1),
          .luma_cb (cb_s1),
          .luma_top(top_q[1][quad*2*LTM_PIX_W+:2*LTM_PIX_W]),
          .luma_bot(bot_q[quad*2*LTM_PIX_W+:2*LTM_PIX_W]),
          .luma_y  (quad_y)
      );

      ant_ltm_guide_log2 u_log2 (
          .clk(clk),
          .log_y(quad_y),
          .log_l(ltm_guide_l[quad*LTM_LOG_W+:LTM_LOG_W]),
          .log_lf(ltm_guide_lf[quad*LTM_LOGF_W+:LTM_LOGF_W])
      );
    end

    // PIXEL LOG2
    for (lane = 0; lane < LTM_LANES; lane = lane + 1) begin : g_lane
      wire [LTM_Y_FIX_W-1:0] pix_y;
      // The map takes the pixel log2 in Q5.10 only.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  LTM_LOG_W-1:0] pix_l;
      /* verilator lint_on UNUSEDSIGNAL */

      assign pix_y = {
        {(LTM_Y_FIX_W - LTM_PIX_W - LTM_LOG_FRAC) {1'b0}},
        top_q[LumaDone][lane*LTM_PIX_W+:LTM_PIX_W],
        {LTM_LOG_FRAC{1'b0}}
      };

      ant_ltm_guide_log2 u_log2 (
          .clk(clk),
          .log_y(pix_y),
          .log_l(pix_l),
          .log_lf(ltm_guide_lp[lane*LTM_LOGF_W+:LTM_LOGF_W])
      );
    end
  endgenerate

  assign ltm_guide_valid = valid_q[Lat];
  assign ltm_guide_sb    = sb_q[Lat];

endmodule
