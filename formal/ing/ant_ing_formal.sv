// Small ant_ing for proofs: four slots, 16-pixel lines, four-line frames, short timeouts.
module ant_ing_formal (
    input logic        clk,
    input logic        s_axis_tvalid,
    input logic [47:0] s_axis_tdata,
    input logic [ 3:0] s_axis_tuser,
    input logic        s_axis_tlast,
    input logic [ 1:0] cfg_expn,
    input logic        dpc_tri_ready
);

  `include "ant_params.vh"
  `include "ant_sideband.vh"
  `include "ant_regs.vh"

  localparam int HEIGHT = 4;
  localparam int FTO = 6;
  localparam int LTO = 5;
  // Release of four lines of four beats plus the pipeline, with the output always ready.
  localparam int CLOSE_BOUND = FTO + HEIGHT * 8 + 16;

  // RESET FOR THE FIRST CYCLE
  logic [1:0] init_q = 2'd0;
  logic rst_n;
  always_ff @(posedge clk) if (init_q != 2'd3) init_q <= init_q + 1'b1;
  assign rst_n = init_q != 2'd0;

  logic [ANT_CFG_W-1:0] cfg;
  always_comb begin
    cfg = '0;
    cfg[ANT_CFG_EN_LSB] = 1'b1;
    cfg[ANT_CFG_EXPN_LSB+:2] = cfg_expn;
    cfg[ANT_CFG_WIDTH_LSB+:12] = 12'd16;
    cfg[ANT_CFG_HEIGHT_LSB+:12] = HEIGHT[11:0];
    cfg[ANT_CFG_FTO_LSB+:24] = FTO[23:0];
    cfg[ANT_CFG_LTO_LSB+:16] = LTO[15:0];
  end

  logic fs_valid, fs_parity, busy;
  logic [8:0] ev;
  logic tri_valid;
  logic [ANT_TRIPLE_W-1:0] tri_data;
  logic [ANT_SB_W-1:0] tri_sb;

  ant_ing #(
      .SLOTS (4),
      .SLOT_W(2),
      .DEPTH (2),
      .ADDR_W(1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .csr_cfg_next (cfg),
      .ing_fs_valid (fs_valid),
      .ing_fs_parity(fs_parity),
      .ing_busy     (busy),
      .ing_ev       (ev),
      .ing_tri_valid(tri_valid),
      .ing_tri_data (tri_data),
      .ing_tri_sb   (tri_sb),
      .dpc_tri_ready(dpc_tri_ready)
  );

  // GEOMETRY TRACKING
  logic [2:0] beat_q;
  logic [3:0] line_q;
  logic [7:0] quiet_q;
  logic valid_q;
  logic [ANT_SB_W-1:0] sb_q;
  wire xfer = tri_valid && dpc_tri_ready;
  wire eol = tri_sb[ANT_SB_EOL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      line_q  <= '0;
      quiet_q <= '0;
      valid_q <= 1'b0;
      sb_q    <= '0;
    end else begin
      if (xfer) begin
        beat_q <= eol ? 3'd0 : beat_q + 1'b1;
        if (eol) line_q <= tri_sb[ANT_SB_EOF] ? 4'd0 : line_q + 1'b1;
      end
      if (!busy || s_axis_tvalid) quiet_q <= '0;
      else if (quiet_q != 8'hFF) quiet_q <= quiet_q + 1'b1;
      valid_q <= tri_valid && !dpc_tri_ready;
      sb_q    <= tri_sb;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      if (valid_q) assert (tri_valid && tri_sb == sb_q);
      if (xfer) assert (tri_sb[ANT_SB_SOL] == (beat_q == 3'd0));
      if (xfer) assert (eol == (beat_q == 3'd3));
      if (xfer) assert (tri_sb[ANT_SB_LINE_LSB+:4] == line_q);
      if (xfer) assert (tri_sb[ANT_SB_LINE_LSB+4+:8] == 8'd0);
      if (xfer) assert (tri_sb[ANT_SB_SOF] == (beat_q == 3'd0 && line_q == 4'd0));
      if (xfer) assert (tri_sb[ANT_SB_EOF] == (eol && line_q == HEIGHT - 1));
      assert (line_q < HEIGHT);
      assert (beat_q < 3'd4);
      if (tri_valid) assert (busy);
      assert (quiet_q <= CLOSE_BOUND);
    end
  end

  // The output is always ready for the close bound; geometry holds under any ready.
  always_comb if (quiet_q != 8'd0) assume (dpc_tri_ready);

endmodule
