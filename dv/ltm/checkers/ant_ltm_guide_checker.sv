// Bound assertions for ant_ltm_guide: fixed latency and the stream passed unchanged.
module ant_ltm_guide_checker (
    clk,
    rst_n,
    ltm_in_valid,
    ltm_in_sb,
    ltm_in_pix_top,
    ltm_in_pix_bot,
    ltm_guide_valid,
    ltm_guide_sb,
    ltm_guide_pix_top,
    ltm_guide_pix_bot
);

  `include "ant_ltm_defs.vh"

  localparam integer StreamW = LTM_SB_W + 2 * LTM_BEAT_W;

  input logic clk;
  input logic rst_n;
  input logic ltm_in_valid;
  input logic [LTM_SB_W-1:0] ltm_in_sb;
  input logic [LTM_BEAT_W-1:0] ltm_in_pix_top;
  input logic [LTM_BEAT_W-1:0] ltm_in_pix_bot;
  input logic ltm_guide_valid;
  input logic [LTM_SB_W-1:0] ltm_guide_sb;
  input logic [LTM_BEAT_W-1:0] ltm_guide_pix_top;
  input logic [LTM_BEAT_W-1:0] ltm_guide_pix_bot;

  // REFERENCE DELAY LINE
  // The line restarts empty at every reset, as the unit's valid bits do.
  logic [LTM_GUIDE_LAT-1:0] valid_line;
  logic [StreamW-1:0] beat_line[LTM_GUIDE_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[LTM_GUIDE_LAT-2:0], ltm_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    beat_line[0] <= {ltm_in_sb, ltm_in_pix_top, ltm_in_pix_bot};
    for (int stage = 1; stage < LTM_GUIDE_LAT; stage++) begin
      beat_line[stage] <= beat_line[stage-1];
    end
  end

  // verilog_format: off
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_guide_valid == valid_line[LTM_GUIDE_LAT-1]);

  a_stream_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ltm_guide_valid |->
      {ltm_guide_sb, ltm_guide_pix_top, ltm_guide_pix_bot} == beat_line[LTM_GUIDE_LAT-1]);
  // verilog_format: on

endmodule

bind ant_ltm_guide ant_ltm_guide_checker u_guide_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ltm_in_valid     (ltm_in_valid),
    .ltm_in_sb        (ltm_in_sb),
    .ltm_in_pix_top   (ltm_in_pix_top),
    .ltm_in_pix_bot   (ltm_in_pix_bot),
    .ltm_guide_valid  (ltm_guide_valid),
    .ltm_guide_sb     (ltm_guide_sb),
    .ltm_guide_pix_top(ltm_guide_pix_top),
    .ltm_guide_pix_bot(ltm_guide_pix_bot)
);
