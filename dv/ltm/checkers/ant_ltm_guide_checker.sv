// Bound assertions for ant_ltm_guide: fixed latency and the sideband passed unchanged.
module ant_ltm_guide_checker (
    clk,
    rst_n,
    ltm_in_valid,
    ltm_in_sb,
    ltm_guide_valid,
    ltm_guide_sb
);

  `include "ant_ltm_defs.vh"


  input logic clk;
  input logic rst_n;
  input logic ltm_in_valid;
  input logic [LTM_SB_W-1:0] ltm_in_sb;
  input logic ltm_guide_valid;
  input logic [LTM_SB_W-1:0] ltm_guide_sb;

  // REFERENCE DELAY LINE
  // The line restarts empty at every reset, as the unit's valid bits do.
  logic [LTM_GUIDE_LAT-1:0] valid_line;
  logic [LTM_SB_W-1:0] beat_line[LTM_GUIDE_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[LTM_GUIDE_LAT-2:0], ltm_in_valid};
    end
  end

  always_ff @(posedge clk) begin
    beat_line[0] <= ltm_in_sb;
    for (int stage = 1; stage < LTM_GUIDE_LAT; stage++) begin
      beat_line[stage] <= beat_line[stage-1];
    end
  end

  // ARMING
  // Nothing is checked before the first reset, so the random power-on state raises no failure.
  logic armed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  // verilog_format: off
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ltm_guide_valid == valid_line[LTM_GUIDE_LAT-1]);

  a_sideband_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n || !armed_q)
      ltm_guide_valid |->
      ltm_guide_sb == beat_line[LTM_GUIDE_LAT-1]);
  // verilog_format: on

endmodule

bind ant_ltm_guide ant_ltm_guide_checker u_guide_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ltm_in_valid   (ltm_in_valid),
    .ltm_in_sb      (ltm_in_sb),
    .ltm_guide_valid(ltm_guide_valid),
    .ltm_guide_sb   (ltm_guide_sb)
);
